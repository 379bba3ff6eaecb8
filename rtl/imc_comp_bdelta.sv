module imc_comp_bdelta #(
    parameter int unsigned LINE_W = imc_pkg::DATA_W,
    parameter int unsigned WORD_W = 64,
    parameter int unsigned DELTA_BYTES = 1,
    parameter bit SHARED_HIGH = 1'b0,
    parameter logic [2:0] TAG = 3'd1
) (
    input  logic              clk,
    input  logic [       2:0] advance,
    input  logic [LINE_W-1:0] line,
    input  logic [LINE_W-1:0] line_q1,
    // only the high parts, or the low halves, of the second copy are read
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

  if (SHARED_HIGH && (WORD_W != 64 || DELTA_BYTES != 4)) begin : g_shared_check
    $error("imc_comp_bdelta: the shared high half takes 64-bit words and 4-byte deltas");
  end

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

  // stage 2: base, the first word that does not fit zero
  logic [ WORDS-1:0] first;
  logic [WORD_W-1:0] base;

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    base = '0;
    for (int i = 0; i < WORDS; i++) begin
      first[i] = mask_q1[i] && !earlier;
      earlier |= mask_q1[i];
      base |= line_q1[i*WORD_W+:WORD_W] & {WORD_W{first[i]}};
    end
  end

  if (SHARED_HIGH) begin : g_shared
    // stage 2: every masked word repeats the base's high half
    logic [HIGH_W-1:0] base_high;
    logic [ WORDS-1:0] word_fits;
    logic [ WORDS-1:0] word_fits_q2;
    logic [ WORDS-1:0] mask_q2;
    logic [HIGH_W-1:0] base_high_q2;

    assign base_high = base[WORD_W-1:DELTA_W];

    always_comb begin
      for (int i = 0; i < WORDS; i++) begin
        word_fits[i] = !mask_q1[i] || (line_q1[i*WORD_W+DELTA_W+:HIGH_W] == base_high);
      end
    end

    always_ff @(posedge clk) begin
      if (advance[1]) begin
        word_fits_q2 <= word_fits;
        mask_q2 <= mask_q1;
        base_high_q2 <= base_high;
      end
    end

    // stage 3: validity and layout, every word by its low half
    logic [WORDS-1:0][DELTA_W-1:0] low;

    always_comb begin
      for (int i = 0; i < WORDS; i++) begin
        low[i] = line_q2[i*WORD_W+:DELTA_W];
      end
    end

    always_ff @(posedge clk) begin
      if (advance[2]) begin
        valid <= &word_fits_q2;
        enc   <= LINE_W'({low, mask_q2, base_high_q2, TAG});
      end
    end
  end else begin : g_delta
    // The low difference of each word is taken in two halves, the lower one
    // in stage 2 behind the base select and the upper one with its borrow in
    // stage 3, so that neither stage holds a carry chain of a whole delta.
    localparam int unsigned LOWER_W = DELTA_W / 2;
    localparam int unsigned UPPER_W = DELTA_W - LOWER_W;

    logic [WORDS-1:0][LOWER_W-1:0] lower_diff;
    logic [WORDS-1:0] lower_borrow;

    always_comb begin
      for (int i = 0; i < WORDS; i++) begin
        {lower_borrow[i], lower_diff[i]} = {1'b0, line_q1[i*WORD_W+:LOWER_W]}
                                           - {1'b0, base[LOWER_W-1:0]};
      end
    end

    logic [WORDS-1:0] mask_q2;
    logic [WORD_W-1:0] base_q2;
    logic [WORDS-1:0][LOWER_W-1:0] lower_diff_q2;
    logic [WORDS-1:0] lower_borrow_q2;

    always_ff @(posedge clk) begin
      if (advance[1]) begin
        mask_q2 <= mask_q1;
        base_q2 <= base;
        lower_diff_q2 <= lower_diff;
        lower_borrow_q2 <= lower_borrow;
      end
    end

    // Stage 3: the upper half of the low differences, and a check that the
    // high part of word - base repeats the sign of the delta. That high part
    // is high + ~base_high + !borrow, and whether such a sum equals all zeros
    // or all ones is checked bit by bit from the carries it would need, so no
    // carry chain wider than half a delta lies on the path.
    logic [HIGH_W-1:0] base_high_q2;
    logic [WORDS-1:0][DELTA_W-1:0] delta;
    logic [WORDS-1:0] word_fits;

    assign base_high_q2 = base_q2[WORD_W-1:DELTA_W];

    always_comb begin
      for (int i = 0; i < WORDS; i++) begin
        logic [DELTA_W-1:0] low;
        logic [UPPER_W-1:0] upper_diff;
        logic borrow;
        logic sign;
        logic [HIGH_W-1:0] high;
        logic [HIGH_W-1:0] half_sum;
        logic [HIGH_W-1:0] carry_if_zero;
        logic [HIGH_W-1:0] carry_if_ones;
        logic high_zero;
        logic high_ones;
        low = line_q2[i*WORD_W+:DELTA_W];
        {borrow, upper_diff} = {1'b0, low[DELTA_W-1:LOWER_W]} - {1'b0, base_q2[DELTA_W-1:LOWER_W]}
                               - (UPPER_W + 1)'(lower_borrow_q2[i]);
        sign = upper_diff[UPPER_W-1];
        delta[i] = mask_q2[i] ? {upper_diff, lower_diff_q2[i]} : low;
        high = line_q2[i*WORD_W+DELTA_W+:HIGH_W];
        half_sum = high ~^ base_high_q2;
        carry_if_zero = {high[HIGH_W-2:0] | ~base_high_q2[HIGH_W-2:0], !borrow};
        carry_if_ones = {high[HIGH_W-2:0] & ~base_high_q2[HIGH_W-2:0], !borrow};
        high_zero = (half_sum == carry_if_zero);
        high_ones = (~half_sum == carry_if_ones);
        word_fits[i] = !mask_q2[i] || (sign ? high_ones : high_zero);
      end
    end

    always_ff @(posedge clk) begin
      if (advance[2]) begin
        valid <= &word_fits;
        enc   <= LINE_W'({delta, mask_q2, base_q2, TAG});
      end
    end
  end

endmodule
