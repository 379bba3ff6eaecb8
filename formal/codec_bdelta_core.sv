`ifndef BD_KIND
`define BD_KIND 1
`endif

module codec_bdelta_core #(
  parameter int unsigned KIND = `BD_KIND
) (
  input  logic                       clk,
  input  logic [imc_pkg::DATA_W-1:0] line,
  output logic                       fits,
  output logic [imc_pkg::DATA_W-1:0] data
);

  import imc_pkg::*;

  localparam int unsigned WORD_W = (KIND <= 3) ? 64 : 32;
  localparam int unsigned DELTA_BYTES = (KIND == 1 || KIND == 4) ? 1 : 2;
  localparam logic [2:0] FIRST_TAG = (KIND <= 3) ? 3'd1 : 3'd4;
  localparam int unsigned DELTA_KINDS = 2;

  logic [DATA_W-1:0] line_q1;
  logic [DATA_W-1:0] line_q2;
  logic [DATA_W-1:0] enc;

  always_ff @(posedge clk) begin
    line_q1 <= line;
    line_q2 <= line_q1;
  end

  if (KIND == 3) begin : g_high_half
    // one register in front of the one-stage decoder keeps the latency of the others
    logic [DATA_W-1:0] enc_q;

    always_ff @(posedge clk) begin
      enc_q <= enc;
    end

    imc_comp_bdelta #(
      .LINE_W     (DATA_W),
      .WORD_W     (64),
      .DELTA_BYTES(4),
      .SHARED_HIGH(1'b1),
      .TAG        (3'(KIND))
    ) u_comp (
      .clk    (clk),
      .advance(3'b111),
      .line   (line),
      .line_q1(line_q1),
      .line_q2(line_q2),
      .valid  (fits),
      .enc    (enc)
    );

    imc_decomp_high_half #(
      .LINE_W(DATA_W)
    ) u_decomp (
      .clk    (clk),
      .advance(1'b1),
      .slot   (enc_q),
      .data   (data)
    );
  end else begin : g_delta
    imc_comp_bdelta #(
      .LINE_W     (DATA_W),
      .WORD_W     (WORD_W),
      .DELTA_BYTES(DELTA_BYTES),
      .TAG        (3'(KIND))
    ) u_comp (
      .clk    (clk),
      .advance(3'b111),
      .line   (line),
      .line_q1(line_q1),
      .line_q2(line_q2),
      .valid  (fits),
      .enc    (enc)
    );

    imc_decomp_bdelta #(
      .LINE_W     (DATA_W),
      .WORD_W     (WORD_W),
      .FIRST_TAG  (FIRST_TAG),
      .DELTA_KINDS(DELTA_KINDS)
    ) u_decomp (
      .clk    (clk),
      .advance(2'b11),
      .slot   (enc),
      .data   (data)
    );
  end

endmodule
