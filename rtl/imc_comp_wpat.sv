module imc_comp_wpat #(
    parameter int unsigned LINE_W  = imc_pkg::DATA_W,
    parameter int unsigned BITS_W  = imc_pkg::ENC_BITS_W,
    parameter int unsigned COUNT_W = 4
) (
    input  logic               clk,
    input  logic [        2:0] advance,
    input  logic [ LINE_W-1:0] line,
    output logic [ LINE_W-1:0] enc,
    output logic [ BITS_W-1:0] bits,
    output logic [COUNT_W-1:0] buckets
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned PAT_W = 3;
  localparam int unsigned HEAD_W = TAG_W + WORDS * PAT_W;
  localparam int unsigned PAYLOAD_W = LINE_W - HEAD_W;
  localparam int unsigned BUCKET_SHIFT = 6;
  localparam int unsigned BUCKET_BITS = 1 << BUCKET_SHIFT;

  // widths in nibbles, one level of the merge tree each
  localparam int unsigned WIDTH_W = 4;
  localparam int unsigned PAIR_W = 5;
  localparam int unsigned QUAD_W = 6;
  localparam int unsigned OCT_W = 7;
  localparam int unsigned TOTAL_W = 8;

  localparam int unsigned PAIRS = WORDS / 2;
  localparam int unsigned QUADS = WORDS / 4;
  localparam int unsigned PAIR_FIELD_W = 2 * WORD_W;
  localparam int unsigned QUAD_FIELD_W = 4 * WORD_W;
  localparam int unsigned OCT_FIELD_W = 8 * WORD_W;

  localparam logic [TAG_W-1:0] TAG_WPAT = 3'd0;

  localparam logic [PAT_W-1:0] PAT_ZERO = 3'd0;
  localparam logic [PAT_W-1:0] PAT_SEXT4 = 3'd1;
  localparam logic [PAT_W-1:0] PAT_SEXT8 = 3'd2;
  localparam logic [PAT_W-1:0] PAT_SEXT16 = 3'd3;
  localparam logic [PAT_W-1:0] PAT_HIGH_HALF = 3'd4;
  localparam logic [PAT_W-1:0] PAT_TWO_BYTES = 3'd5;
  localparam logic [PAT_W-1:0] PAT_REP_BYTE = 3'd6;
  localparam logic [PAT_W-1:0] PAT_WORD = 3'd7;

  function automatic logic sign_run(input logic [WORD_W-1:0] value, input logic [WORD_W-1:0] run);
    return ((value & run) == '0) || ((value & run) == run);
  endfunction

  // stage 1: classify each word
  logic [WORDS-1:0][  PAT_W-1:0] code;
  logic [WORDS-1:0][ WORD_W-1:0] payload;
  logic [WORDS-1:0][WIDTH_W-1:0] width;
  logic [PAIRS-1:0][ PAIR_W-1:0] pair_width;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic [WORD_W-1:0] word;
      logic is_zero;
      logic is_sext4;
      logic is_sext8;
      logic is_sext16;
      logic is_high_half;
      logic is_two_bytes;
      logic is_rep_byte;
      word = line[i*WORD_W+:WORD_W];
      is_zero = (word == '0);
      is_sext4 = sign_run(word, 32'hffff_fff8);
      is_sext8 = sign_run(word, 32'hffff_ff80);
      is_sext16 = sign_run(word, 32'hffff_8000);
      is_high_half = (word[15:0] == '0);
      is_two_bytes = sign_run(word, 32'h0000_ff80) && sign_run(word, 32'hff80_0000);
      is_rep_byte = (word[31:24] == word[7:0]) && (word[23:16] == word[7:0])
                    && (word[15:8] == word[7:0]);

      // smallest payload first, lower code on a tie
      if (is_zero) begin
        code[i] = PAT_ZERO;
        width[i] = 4'd0;
        payload[i] = '0;
      end else if (is_sext4) begin
        code[i] = PAT_SEXT4;
        width[i] = 4'd1;
        payload[i] = {28'h0, word[3:0]};
      end else if (is_sext8) begin
        code[i] = PAT_SEXT8;
        width[i] = 4'd2;
        payload[i] = {24'h0, word[7:0]};
      end else if (is_rep_byte) begin
        code[i] = PAT_REP_BYTE;
        width[i] = 4'd2;
        payload[i] = {24'h0, word[7:0]};
      end else if (is_sext16) begin
        code[i] = PAT_SEXT16;
        width[i] = 4'd4;
        payload[i] = {16'h0, word[15:0]};
      end else if (is_high_half) begin
        code[i] = PAT_HIGH_HALF;
        width[i] = 4'd4;
        payload[i] = {16'h0, word[31:16]};
      end else if (is_two_bytes) begin
        code[i] = PAT_TWO_BYTES;
        width[i] = 4'd4;
        payload[i] = {16'h0, word[23:16], word[7:0]};
      end else begin
        code[i] = PAT_WORD;
        width[i] = 4'd8;
        payload[i] = word;
      end
    end

    for (int p = 0; p < PAIRS; p++) begin
      pair_width[p] = PAIR_W'(width[2*p]) + PAIR_W'(width[2*p+1]);
    end
  end

  logic [WORDS-1:0][  PAT_W-1:0] code_q1;
  logic [WORDS-1:0][ WORD_W-1:0] payload_q1;
  logic [WORDS-1:0][WIDTH_W-1:0] width_q1;
  logic [PAIRS-1:0][ PAIR_W-1:0] pair_width_q1;

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      code_q1 <= code;
      payload_q1 <= payload;
      width_q1 <= width;
      pair_width_q1 <= pair_width;
    end
  end

  // stage 2: merge pairs and quads, sum the widths
  logic [PAIRS-1:0][PAIR_FIELD_W-1:0] pair_field;
  logic [QUADS-1:0][QUAD_FIELD_W-1:0] quad_field;
  logic [QUADS-1:0][QUAD_W-1:0] quad_width;
  logic [1:0][OCT_W-1:0] oct_width;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_field[p] = PAIR_FIELD_W'(payload_q1[2*p])
                      | (PAIR_FIELD_W'(payload_q1[2*p+1]) << {width_q1[2*p], 2'b00});
    end

    for (int q = 0; q < QUADS; q++) begin
      quad_field[q] = QUAD_FIELD_W'(pair_field[2*q])
                      | (QUAD_FIELD_W'(pair_field[2*q+1]) << {pair_width_q1[2*q], 2'b00});
      quad_width[q] = QUAD_W'(pair_width_q1[2*q]) + QUAD_W'(pair_width_q1[2*q+1]);
    end

    for (int o = 0; o < 2; o++) begin
      oct_width[o] = OCT_W'(quad_width[2*o]) + OCT_W'(quad_width[2*o+1]);
    end
  end

  logic [WORDS-1:0][PAT_W-1:0] code_q2;
  logic [QUADS-1:0][QUAD_FIELD_W-1:0] quad_field_q2;
  logic [1:0][QUAD_W-1:0] low_quad_width_q2;
  logic [1:0][OCT_W-1:0] oct_width_q2;

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      code_q2 <= code_q1;
      quad_field_q2 <= quad_field;
      low_quad_width_q2[0] <= quad_width[0];
      low_quad_width_q2[1] <= quad_width[2];
      oct_width_q2 <= oct_width;
    end
  end

  // stage 3: merge octets and the line, place the header
  logic [1:0][OCT_FIELD_W-1:0] oct_field;
  logic [PAYLOAD_W-1:0] payload_stream;
  logic [LINE_W-1:0] enc_next;
  logic [TOTAL_W-1:0] total_width;
  logic [BITS_W-1:0] bits_next;
  logic [BITS_W-1:0] bits_round;

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      oct_field[o] = OCT_FIELD_W'(quad_field_q2[2*o])
                     | (OCT_FIELD_W'(quad_field_q2[2*o+1]) << {low_quad_width_q2[o], 2'b00});
    end
    payload_stream = PAYLOAD_W'(oct_field[0])
                     | (PAYLOAD_W'(oct_field[1]) << {oct_width_q2[0], 2'b00});

    enc_next = {payload_stream, code_q2, TAG_WPAT};
    total_width = TOTAL_W'(oct_width_q2[0]) + TOTAL_W'(oct_width_q2[1]);
    bits_next = BITS_W'(HEAD_W) + {total_width, 2'b00};
    bits_round = bits_next + BITS_W'(BUCKET_BITS - 1);
  end

  always_ff @(posedge clk) begin
    if (advance[2]) begin
      enc <= enc_next;
      bits <= bits_next;
      buckets <= COUNT_W'(bits_round >> BUCKET_SHIFT);
    end
  end

endmodule
