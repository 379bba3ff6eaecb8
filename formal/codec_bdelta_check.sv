// the proof starts from the declared values of the checker's registers
/* verilator lint_off PROCASSINIT */
module codec_bdelta_check (
  input logic clk
);

  localparam int unsigned LINE_W = 512;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned FITS_LATENCY = 3;

  // one free line, held: the pipeline has no feedback, so each line's result
  // depends on that line alone
  logic [LINE_W-1:0] line;

  always_ff @(posedge clk) begin
    line <= line;
  end

  logic              fits;
  logic [LINE_W-1:0] data;

  codec_bdelta_core u_core (
    .clk (clk),
    .line(line),
    .fits(fits),
    .data(data)
  );

  logic [2:0] filled = '0;
  logic       fits_seen;

  always_ff @(posedge clk) begin
    if (filled != 3'(LATENCY)) begin
      filled <= filled + 1'b1;
    end
    if (filled == 3'(FITS_LATENCY)) begin
      fits_seen <= fits;
    end
  end

  // a line the encoder accepts decodes back to itself
  a_round_trip: assert property (@(posedge clk)
    (filled != 3'(LATENCY)) || !fits_seen || (data == line));

  // the encoder's answer does not change while the line is held
  a_fits_steady: assert property (@(posedge clk)
    (filled != 3'(LATENCY)) || (fits == fits_seen));

  c_fits: cover property (@(posedge clk) (filled == 3'(LATENCY)) && fits_seen && (line[63:60] != '0));

endmodule
