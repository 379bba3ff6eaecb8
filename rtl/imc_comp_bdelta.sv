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

  // stage 1: mask and base, with the base's high part plus and minus one
  logic [ WORDS-1:0] mask;
  logic [ WORDS-1:0] first;
  logic [WORD_W-1:0] base;
  logic [HIGH_W-1:0] base_high_up;
  logic [HIGH_W-1:0] base_high_down;

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    base = '0;
    base_high_up = '0;
    base_high_down = '0;
    for (int i = 0; i < WORDS; i++) begin
      mask[i]  = !fits_delta(line[i*WORD_W+:WORD_W]);
      first[i] = mask[i] && !earlier;
      earlier |= mask[i];
    end
    for (int i = 0; i < WORDS; i++) begin
      logic [WORD_W-1:0] word;
      logic [HIGH_W-1:0] high;
      word = line[i*WORD_W+:WORD_W];
      high = word[WORD_W-1:DELTA_W];
      base |= word & {WORD_W{first[i]}};
      base_high_up |= (high + 1'b1) & {HIGH_W{first[i]}};
      base_high_down |= (high - 1'b1) & {HIGH_W{first[i]}};
    end
  end

  logic [ WORDS-1:0] mask_q1;
  logic [WORD_W-1:0] base_q1;
  logic [HIGH_W-1:0] base_high_up_q1;
  logic [HIGH_W-1:0] base_high_down_q1;

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      mask_q1 <= mask;
      base_q1 <= base;
      base_high_up_q1 <= base_high_up;
      base_high_down_q1 <= base_high_down;
    end
  end

  // stage 2: deltas against the base
  // the high part of word - base must repeat the delta's sign, so it is compared with the
  // base's high part, plus or minus one, and only the delta's own width has a carry chain
  logic [WORDS-1:0][DELTA_W-1:0] delta;
  logic [WORDS-1:0] word_fits;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic [WORD_W-1:0] word;
      logic [HIGH_W-1:0] high;
      logic [HIGH_W-1:0] base_high;
      logic [DELTA_W:0] low_diff;
      logic borrow;
      logic sign;
      logic high_fits;
      word = line_q1[i*WORD_W+:WORD_W];
      high = word[WORD_W-1:DELTA_W];
      base_high = base_q1[WORD_W-1:DELTA_W];
      low_diff = {1'b0, word[DELTA_W-1:0]} - {1'b0, base_q1[DELTA_W-1:0]};
      borrow = low_diff[DELTA_W];
      sign = low_diff[DELTA_W-1];
      case ({
        borrow, sign
      })
        2'b01:   high_fits = (high == base_high_down_q1);
        2'b10:   high_fits = (high == base_high_up_q1);
        default: high_fits = (high == base_high);
      endcase
      delta[i] = mask_q1[i] ? low_diff[DELTA_W-1:0] : word[DELTA_W-1:0];
      word_fits[i] = !mask_q1[i] || high_fits;
    end
  end

  logic [WORDS-1:0][DELTA_W-1:0] delta_q2;
  logic [WORDS-1:0] word_fits_q2;
  logic [WORDS-1:0] mask_q2;
  logic [WORD_W-1:0] base_q2;

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      delta_q2 <= delta;
      word_fits_q2 <= word_fits;
      mask_q2 <= mask_q1;
      base_q2 <= base_q1;
    end
  end

  // stage 3: validity and layout
  always_ff @(posedge clk) begin
    if (advance[2]) begin
      valid <= &word_fits_q2;
      enc   <= LINE_W'({delta_q2, mask_q2, base_q2, TAG});
    end
  end

endmodule
