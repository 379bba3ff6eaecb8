module imc_comp_high_half #(
    parameter int unsigned LINE_W = imc_pkg::DATA_W,
    parameter logic [2:0] TAG = 3'd3
) (
    input  logic              clk,
    input  logic [       2:0] advance,
    input  logic [LINE_W-1:0] line,
    input  logic [LINE_W-1:0] line_q1,
    // only the low halves of the second copy are stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LINE_W-1:0] line_q2,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              valid,
    output logic [LINE_W-1:0] enc
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam logic [WORD_W-1:0] SIGN_RUN = {WORD_W{1'b1}} << (HALF_W - 1);

  function automatic logic fits_low(input logic [WORD_W-1:0] value);
    return ((value & SIGN_RUN) == '0) || ((value & SIGN_RUN) == SIGN_RUN);
  endfunction

  // stage 1: words that do not fit zero
  logic [WORDS-1:0] mask;
  logic [WORDS-1:0] mask_q1;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      mask[i] = !fits_low(line[i*WORD_W+:WORD_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      mask_q1 <= mask;
    end
  end

  // stage 2: the first masked word's high half, repeated by every masked word
  logic [WORDS-1:0] first;
  logic [HALF_W-1:0] base_high;
  logic [WORDS-1:0] word_fits;

  always_comb begin
    logic earlier;
    earlier = 1'b0;
    base_high = '0;
    for (int i = 0; i < WORDS; i++) begin
      first[i] = mask_q1[i] && !earlier;
      earlier |= mask_q1[i];
      base_high |= line_q1[i*WORD_W+HALF_W+:HALF_W] & {HALF_W{first[i]}};
    end
    for (int i = 0; i < WORDS; i++) begin
      word_fits[i] = !mask_q1[i] || (line_q1[i*WORD_W+HALF_W+:HALF_W] == base_high);
    end
  end

  logic [WORDS-1:0] word_fits_q2;
  logic [WORDS-1:0] mask_q2;
  logic [HALF_W-1:0] base_high_q2;

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      word_fits_q2 <= word_fits;
      mask_q2 <= mask_q1;
      base_high_q2 <= base_high;
    end
  end

  // stage 3: validity and layout
  logic [WORDS-1:0][HALF_W-1:0] low;

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      low[i] = line_q2[i*WORD_W+:HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    if (advance[2]) begin
      valid <= &word_fits_q2;
      enc   <= LINE_W'({low, mask_q2, base_high_q2, TAG});
    end
  end

endmodule
