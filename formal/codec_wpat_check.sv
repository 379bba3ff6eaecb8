`ifndef WORD
`define WORD 0
`endif
`ifndef NARROW_OTHERS
`define NARROW_OTHERS 0
`endif

// the proof starts from the declared values of the checker's registers
/* verilator lint_off PROCASSINIT */
module codec_wpat_check #(
  parameter int unsigned WORD = `WORD,
  parameter bit          NARROW_OTHERS = `NARROW_OTHERS
) (
  input logic clk
);

  localparam int unsigned LINE_W = 512;
  localparam int unsigned ENC_LATENCY = 3;
  localparam int unsigned LATENCY = 5;

  // one free line, held: the pipeline has no feedback, so each line's result
  // depends on that line alone
  logic [LINE_W-1:0] line;

  always_ff @(posedge clk) begin
    line <= line;
  end

  // the words below the checked one may be held to sign-extended bytes, so their
  // codes take widths of 0, 1 or 2 nibbles and the checked word's offset stays symbolic
  logic others_narrow;

  always_comb begin
    others_narrow = 1'b1;
    // with WORD at 0 the loop is empty
    /* verilator lint_off UNSIGNED */
    for (int i = 0; i < WORD; i++) begin
      if ((line[i*32+7+:25] != '0) && (line[i*32+7+:25] != '1)) begin
        others_narrow = 1'b0;
      end
    end
    /* verilator lint_on UNSIGNED */
    if (NARROW_OTHERS) begin
      assume (others_narrow);
    end
  end

  // the encoded line is checked only through its decode
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_W-1:0] enc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [9:0]        bits;
  logic [3:0]        buckets;
  logic [LINE_W-1:0] data;

  codec_wpat_core u_core (
    .clk    (clk),
    .line   (line),
    .enc    (enc),
    .bits   (bits),
    .buckets(buckets),
    .data   (data)
  );

  logic [2:0] filled = '0;

  always_ff @(posedge clk) begin
    if (filled != 3'(LATENCY)) begin
      filled <= filled + 1'b1;
    end
  end

  // each word of a line whose encoding fits one line decodes back to itself
  a_round_trip: assert property (@(posedge clk)
    (filled != 3'(LATENCY)) || (bits > 10'(LINE_W)) || (data[WORD*32+:32] == line[WORD*32+:32]));

  a_buckets: assert property (@(posedge clk)
    (filled < 3'(ENC_LATENCY)) || (4'((11'(bits) + 11'd63) >> 6) == buckets));

  c_fits: cover property (@(posedge clk) (filled == 3'(LATENCY)) && (bits == 10'd447));
  c_words: cover property (@(posedge clk) (filled == 3'(LATENCY)) && (bits <= 10'd448)
                           && (line[31:0] == 32'h1234_5678) && (line[511:480] == 32'hff80_0000));

endmodule
