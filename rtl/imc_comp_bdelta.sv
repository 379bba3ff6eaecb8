module imc_comp_bdelta #(
    parameter int unsigned LINE_W = imc_pkg::DATA_W,
    parameter int unsigned WORD_W = 64,
    parameter int unsigned DELTA_BYTES = 1,
    parameter logic [2:0] TAG = 3'd1
) (
    input  logic              clk,
    input  logic [       2:0] advance,
    input  logic [LINE_W-1:0] line,
    input  logic [LINE_W-1:0] line_q1,
    // only the high parts of the second copy are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LINE_W-1:0] line_q2,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              valid,
    output logic [LINE_W-1:0] enc
);

  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam int unsigned DELTA_W = 8 * DELTA_BYTES;
  localparam int unsigned HIGH_W = WORD_W - DELTA_W;
  localparam logic [WORD_W-1:0] SIGN_RUN = {WORD_W{1'b1}} << (DELTA_W - 1);

  function automatic logic fits_delta(input logic [WORD_W-1:0] value);
    return ((value & SIGN_RUN) == '0) || ((value & SIGN_RUN) == SIGN_RUN);
  endfunction

  // stage 1: words that do not fit zero
  logic [WORDS-1:0] mask;
  logic [WORDS-1:0] mask_q1;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      mask[i] = !fits_delta(line[i*WORD_W+:WORD_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      mask_q1 <= mask;
    end
  end

  // stage 2: base, its high part plus and minus one, and the low differences
  // the high part of word - base must repeat the delta's sign, so stage 3 compares it with
  // the base's high part, plus or minus one by the borrow and sign of the low difference
  logic [WORDS-1:0] first;
  logic [WORD_W-1:0] base;
  logic [HIGH_W-1:0] base_high;
  logic [WORDS-1:0][DELTA_W-1:0] delta;
  logic [WORDS-1:0] borrow;
  logic [WORDS-1:0] sign;

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    base = '0;
    for (int i = 0; i < WORDS; i++) begin
      first[i] = mask_q1[i] && !earlier;
      earlier |= mask_q1[i];
      base |= line_q1[i*WORD_W+:WORD_W] & {WORD_W{first[i]}};
    end
    base_high = base[WORD_W-1:DELTA_W];

    for (int i = 0; i < WORDS; i++) begin
      logic [DELTA_W-1:0] low;
      logic [DELTA_W:0] low_diff;
      low = line_q1[i*WORD_W+:DELTA_W];
      low_diff = {1'b0, low} - {1'b0, base[DELTA_W-1:0]};
      borrow[i] = low_diff[DELTA_W];
      sign[i] = low_diff[DELTA_W-1];
      delta[i] = mask_q1[i] ? low_diff[DELTA_W-1:0] : low;
    end
  end

  logic [WORDS-1:0][DELTA_W-1:0] delta_q2;
  logic [WORDS-1:0] borrow_q2;
  logic [WORDS-1:0] sign_q2;
  logic [WORDS-1:0] mask_q2;
  logic [WORD_W-1:0] base_q2;
  logic [HIGH_W-1:0] base_high_up_q2;
  logic [HIGH_W-1:0] base_high_down_q2;

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      delta_q2 <= delta;
      borrow_q2 <= borrow;
      sign_q2 <= sign;
      mask_q2 <= mask_q1;
      base_q2 <= base;
      base_high_up_q2 <= base_high + 1'b1;
      base_high_down_q2 <= base_high - 1'b1;
    end
  end

  // stage 3: validity and layout
  logic [WORDS-1:0] word_fits;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic [HIGH_W-1:0] high;
      logic [HIGH_W-1:0] expect_high;
      high = line_q2[i*WORD_W+DELTA_W+:HIGH_W];
      expect_high = (borrow_q2[i] == sign_q2[i]) ? base_q2[WORD_W-1:DELTA_W]
                  : (borrow_q2[i] ? base_high_up_q2 : base_high_down_q2);
      word_fits[i] = !mask_q2[i] || (high == expect_high);
    end
  end

  always_ff @(posedge clk) begin
    if (advance[2]) begin
      valid <= &word_fits;
      enc   <= LINE_W'({delta_q2, mask_q2, base_q2, TAG});
    end
  end

endmodule
