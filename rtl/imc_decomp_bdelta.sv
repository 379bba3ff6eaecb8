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

  // The base is added in chunks of CHUNK_W bits. Stage 2 adds each chunk on
  // its own, and stage 3 passes the carries along the chunks and adds one to
  // the chunks that take a carry, so that no stage holds a carry chain of a
  // whole word.
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = WORD_W / CHUNK_W;

  logic [WORDS-1:0] mask;
  logic [WORD_W-1:0] base;
  logic [WORDS-1:0][CHUNKS-1:0][CHUNK_W-1:0] chunk_sum;
  logic [WORDS-1:0][CHUNKS-1:0] chunk_carry;

  assign mask = slot[MASK_LSB+:WORDS];
  assign base = slot[BASE_LSB+:WORD_W];

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      for (int c = 0; c < CHUNKS; c++) begin
        {chunk_carry[i][c], chunk_sum[i][c]} = {1'b0, delta[i][c*CHUNK_W+:CHUNK_W]}
            + {1'b0, base[c*CHUNK_W+:CHUNK_W] & {CHUNK_W{mask[i]}}};
      end
    end
  end

  logic [WORDS-1:0][CHUNKS-1:0][CHUNK_W-1:0] chunk_sum_q2;
  logic [WORDS-1:0][CHUNKS-1:0] chunk_carry_q2;

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      chunk_sum_q2   <= chunk_sum;
      chunk_carry_q2 <= chunk_carry;
    end
  end

  // stage 3: carries from chunk to chunk
  logic [WORDS-1:0][WORD_W-1:0] word;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic carry;
      carry = 1'b0;
      for (int c = 0; c < CHUNKS; c++) begin
        word[i][c*CHUNK_W+:CHUNK_W] = chunk_sum_q2[i][c] + CHUNK_W'(carry);
        carry = chunk_carry_q2[i][c] || (carry && (&chunk_sum_q2[i][c]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      data <= word;
    end
  end

endmodule
