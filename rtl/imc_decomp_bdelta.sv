module imc_decomp_bdelta #(
    parameter int unsigned LINE_W = imc_pkg::DATA_W,
    parameter int unsigned WORD_W = 64,
    parameter logic [2:0] FIRST_TAG = 3'd1,
    parameter int unsigned DELTA_KINDS = 3
) (
    input  logic              clk,
    input  logic [       1:0] advance,
    // bits above the longest encoding are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LINE_W-1:0] slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LINE_W-1:0] data
);

  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned BASE_LSB = TAG_W;
  localparam int unsigned MASK_LSB = BASE_LSB + WORD_W;
  localparam int unsigned DELTA_LSB = MASK_LSB + WORDS;

  // stage 2: deltas of the tag's width, sign extended
  logic [TAG_W-1:0] kind;
  logic [WORDS-1:0][WORD_W-1:0] delta;

  assign kind = slot[TAG_W-1:0] - FIRST_TAG;

  logic [DELTA_KINDS-1:0][WORDS-1:0][WORD_W-1:0] candidate;

  for (genvar k = 0; k < DELTA_KINDS; k++) begin : g_kind
    localparam int unsigned DELTA_W = 8 << k;
    for (genvar i = 0; i < WORDS; i++) begin : g_word
      logic [DELTA_W-1:0] field;
      assign field = slot[DELTA_LSB+DELTA_W*i+:DELTA_W];
      assign candidate[k][i] = WORD_W'($signed(field));
    end
  end

  always_comb begin
    delta = candidate[0];
    for (int k = 1; k < DELTA_KINDS; k++) begin
      if (kind == TAG_W'(k)) begin
        delta = candidate[k];
      end
    end
  end

  logic [WORDS-1:0][WORD_W-1:0] delta_q2;
  logic [WORDS-1:0] mask_q2;
  logic [WORD_W-1:0] base_q2;

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      delta_q2 <= delta;
      mask_q2  <= slot[MASK_LSB+:WORDS];
      base_q2  <= slot[BASE_LSB+:WORD_W];
    end
  end

  // stage 3: add the base where the mask is set
  logic [WORDS-1:0][WORD_W-1:0] word;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      word[i] = delta_q2[i] + (base_q2 & {WORD_W{mask_q2[i]}});
    end
  end

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      data <= word;
    end
  end

endmodule
