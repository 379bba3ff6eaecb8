module imc_decomp_wpat #(
    parameter int unsigned LINE_W = imc_pkg::DATA_W
) (
    input  logic              clk,
    input  logic [       1:0] advance,
    // only the codes of the first copy and the codes and payload of the second are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LINE_W-1:0] slot,
    input  logic [LINE_W-1:0] slot_q2,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LINE_W-1:0] data
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = LINE_W / WORD_W;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned PAT_W = 3;
  localparam int unsigned HEAD_W = TAG_W + WORDS * PAT_W;
  localparam int unsigned PAYLOAD_W = LINE_W - HEAD_W;
  localparam int unsigned WIDTH_W = 4;
  localparam int unsigned OFFSET_W = 7;
  localparam int unsigned SCAN_LEVELS = $clog2(WORDS);

  localparam logic [PAT_W-1:0] PAT_ZERO = 3'd0;
  localparam logic [PAT_W-1:0] PAT_SEXT4 = 3'd1;
  localparam logic [PAT_W-1:0] PAT_SEXT8 = 3'd2;
  localparam logic [PAT_W-1:0] PAT_SEXT16 = 3'd3;
  localparam logic [PAT_W-1:0] PAT_HIGH_HALF = 3'd4;
  localparam logic [PAT_W-1:0] PAT_TWO_BYTES = 3'd5;
  localparam logic [PAT_W-1:0] PAT_REP_BYTE = 3'd6;

  function automatic logic [WIDTH_W-1:0] nibbles(input logic [PAT_W-1:0] code);
    case (code)
      PAT_ZERO:      return 4'd0;
      PAT_SEXT4:     return 4'd1;
      PAT_SEXT8:     return 4'd2;
      PAT_REP_BYTE:  return 4'd2;
      PAT_SEXT16:    return 4'd4;
      PAT_HIGH_HALF: return 4'd4;
      PAT_TWO_BYTES: return 4'd4;
      default:       return 4'd8;
    endcase
  endfunction

  // stage 2: payload offsets, an exclusive prefix sum in nibbles
  // the last word's width moves no payload
  logic [WORDS-2:0][PAT_W-1:0] code;
  logic [SCAN_LEVELS:0][WORDS-1:0][OFFSET_W-1:0] scan;

  assign code = slot[HEAD_W-PAT_W-1:TAG_W];

  for (genvar i = 0; i < WORDS; i++) begin : g_scan_leaf
    if (i == 0) begin : g_first
      assign scan[0][i] = '0;
    end else begin : g_rest
      assign scan[0][i] = OFFSET_W'(nibbles(code[i-1]));
    end
  end

  for (genvar l = 0; l < SCAN_LEVELS; l++) begin : g_scan_level
    for (genvar i = 0; i < WORDS; i++) begin : g_scan_node
      if (i >= (1 << l)) begin : g_add
        assign scan[l+1][i] = scan[l][i] + scan[l][i-(1<<l)];
      end else begin : g_pass
        assign scan[l+1][i] = scan[l][i];
      end
    end
  end

  logic [WORDS-1:0][OFFSET_W-1:0] offset_q2;

  always_ff @(posedge clk) begin
    if (advance[0]) begin
      offset_q2 <= scan[SCAN_LEVELS];
    end
  end

  // stage 3: extract and rebuild every word
  logic [WORDS-1:0][PAT_W-1:0] code_q2;
  logic [PAYLOAD_W-1:0] payload_q2;
  logic [WORDS-1:0][WORD_W-1:0] word;

  assign code_q2 = slot_q2[HEAD_W-1:TAG_W];
  assign payload_q2 = slot_q2[LINE_W-1:HEAD_W];

  always_comb begin
    for (int i = 0; i < WORDS; i++) begin
      logic [WORD_W-1:0] p;
      p = WORD_W'(payload_q2 >> {offset_q2[i], 2'b00});
      case (code_q2[i])
        PAT_ZERO:      word[i] = '0;
        PAT_SEXT4:     word[i] = {{28{p[3]}}, p[3:0]};
        PAT_SEXT8:     word[i] = {{24{p[7]}}, p[7:0]};
        PAT_SEXT16:    word[i] = {{16{p[15]}}, p[15:0]};
        PAT_HIGH_HALF: word[i] = {p[15:0], 16'h0};
        PAT_TWO_BYTES: word[i] = {{8{p[15]}}, p[15:8], {8{p[7]}}, p[7:0]};
        PAT_REP_BYTE:  word[i] = {4{p[7:0]}};
        default:       word[i] = p;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (advance[1]) begin
      data <= word;
    end
  end

endmodule
