module imc_decomp_high_half #(
    parameter int unsigned LINE_W = imc_pkg::DATA_W
) (
    input  logic              clk,
    input  logic              advance,
    // bits above the encoding are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LINE_W-1:0] slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LINE_W-1:0] data
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned BASE_LSB = TAG_W;
  localparam int unsigned MASK_LSB = BASE_LSB + HALF_W;
  localparam int unsigned LOW_LSB = MASK_LSB + WORDS;

  // masked words take the base's high half, the others are sign extended
  logic [HALF_W-1:0] base_high;
  logic [WORDS-1:0] mask;
  logic [WORDS-1:0][WORD_W-1:0] word;

  assign base_high = slot[BASE_LSB+:HALF_W];
  assign mask = slot[MASK_LSB+:WORDS];

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic [HALF_W-1:0] low;
      low = slot[LOW_LSB+HALF_W*i+:HALF_W];
      word[i] = mask[i] ? {base_high, low} : {{HALF_W{low[HALF_W-1]}}, low};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      data <= word;
    end
  end

endmodule
