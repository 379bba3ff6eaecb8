module imc_layout_lines #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::LINES_PER_PAGE-1:0][imc_pkg::CODE_W-1:0] code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0]    dead,
  input  logic [imc_pkg::LINES_PER_PAGE-1:0]                      line_hot,
  input  logic [imc_pkg::LINES_PER_PAGE-1:0]                      below,
  output logic [imc_pkg::LINES_PER_PAGE-1:0]                      earlier,
  output logic [imc_pkg::LINES_PER_PAGE-1:0]                      later,
  output logic [imc_pkg::CODE_W-1:0]                              line_code,
  output logic [imc_pkg::SIZE_W-1:0]                              line_size,
  output logic                                                    later_empty,
  output logic [imc_pkg::SIZE_W-1:0]                              next_size,
  output logic [imc_pkg::INFL_BLOCKS-1:0]                         infl_used
);

  import imc_pkg::*;

  localparam int unsigned INFL_W     = $clog2(INFL_BLOCKS);
  localparam int unsigned DEAD_SLOTS = 1 << INFL_W;

  logic [DEAD_SLOTS-1:0]     dead_held;
  logic [DEAD_SLOTS-1:0]     infl_seen;
  logic [LINES_PER_PAGE-1:0] holds;
  logic [LINES_PER_PAGE-1:0] above;
  logic [SIZE_W-1:0]         size [LINES_PER_PAGE];

  // lines holding a slot; an inflated line still holds the slot it left, whose
  // size is in its dead entry, so only the dead entries that are not zero are needed
  always_comb begin
    dead_held = '0;
    for (int b = 0; b < INFL_BLOCKS; b++) begin
      dead_held[b] = (dead[b] != '0);
    end
  end

  always_comb begin
    logic [CODE_W-1:0] step;
    infl_seen = '0;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      step = code[k] - CODE_INFL0;
      if (code[k] >= CODE_INFL0) begin
        holds[k]                     = dead_held[step[INFL_W-1:0]];
        infl_seen[step[INFL_W-1:0]] = 1'b1;
      end else begin
        holds[k] = (code[k] != CODE_ZERO);
      end
    end
  end

  assign infl_used = infl_seen[INFL_BLOCKS-1:0];

  // lines with a slot after and before the line
  assign above = ~(below | line_hot);

  assign later       = holds & above;
  assign earlier     = holds & below;
  assign later_empty = ~|later;

  // Every line's size is looked up beside the slot masks, and the first later
  // line with a slot is picked by size, so no lookup follows the pick.
  for (genvar k = 0; k < LINES_PER_PAGE; k++) begin : g_size
    imc_layout_size #(
      .CFG(CFG)
    ) u_size (
      .code(code[k]),
      .dead(dead),
      .size(size[k])
    );
  end

  // size of the first later line with a slot, by a tree of first-of-two picks
  // whose node n has the children 2n and 2n+1; it is zero when no later line
  // holds a slot
  logic              pick_found [1:2*LINES_PER_PAGE-1];
  logic [SIZE_W-1:0] pick_size  [1:2*LINES_PER_PAGE-1];

  always_comb begin
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      pick_found[LINES_PER_PAGE+k] = later[k];
      pick_size[LINES_PER_PAGE+k]  = later[k] ? size[k] : '0;
    end
    for (int n = LINES_PER_PAGE - 1; n >= 1; n--) begin
      pick_found[n] = pick_found[2*n] || pick_found[2*n+1];
      pick_size[n]  = pick_found[2*n] ? pick_size[2*n] : pick_size[2*n+1];
    end
  end

  assign next_size = pick_size[1];

  always_comb begin
    line_code = '0;
    line_size = '0;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      line_code = line_code | (code[k] & {CODE_W{line_hot[k]}});
      line_size = line_size | (size[k] & {SIZE_W{line_hot[k]}});
    end
  end

endmodule
