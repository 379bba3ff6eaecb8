module imc_layout_lines #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::LINES_PER_PAGE-1:0][imc_pkg::CODE_W-1:0] code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0]    dead,
  input  logic [imc_pkg::LINE_IDX_W-1:0]                          line,
  output logic [imc_pkg::LINES_PER_PAGE-1:0][imc_pkg::SIZE_W-1:0] size,
  output logic [imc_pkg::LINES_PER_PAGE-1:0]                      earlier,
  output logic [imc_pkg::LINES_PER_PAGE-1:0]                      later,
  output logic [imc_pkg::CODE_W-1:0]                              line_code,
  output logic [imc_pkg::SIZE_W-1:0]                              line_size,
  output logic                                                    later_empty,
  output logic [imc_pkg::SIZE_W-1:0]                              next_size,
  output logic [imc_pkg::INFL_BLOCKS-1:0]                         infl_used
);

  import imc_pkg::*;

  logic [LINES_PER_PAGE-1:0] holds;
  logic [LINES_PER_PAGE-1:0] above;
  logic [LINES_PER_PAGE-1:0] below;
  logic [LINES_PER_PAGE-1:0] next_hot;

  // slot size of every line
  for (genvar k = 0; k < LINES_PER_PAGE; k++) begin : g_size
    imc_layout_size #(
      .CFG(CFG)
    ) u_size (
      .code(code[k]),
      .dead(dead),
      .size(size[k])
    );

    assign holds[k] = (size[k] != '0);
  end

  assign line_code = code[line];
  assign line_size = size[line];

  // lines with a slot after and before the line
  always_comb begin
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      above[k] = (LINE_IDX_W'(k) > line);
      below[k] = (LINE_IDX_W'(k) < line);
    end
  end

  assign later       = holds & above;
  assign earlier     = holds & below;
  assign later_empty = ~|later;

  // size of the first later line with a slot, by isolating the lowest set bit
  assign next_hot = later & (~later + 1'b1);

  always_comb begin
    next_size = '0;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      next_size = next_size | (size[k] & {SIZE_W{next_hot[k]}});
    end
  end

  // inflation blocks in use
  for (genvar b = 0; b < INFL_BLOCKS; b++) begin : g_infl
    logic [LINES_PER_PAGE-1:0] in_block;

    for (genvar k = 0; k < LINES_PER_PAGE; k++) begin : g_line
      assign in_block[k] = (code[k] == CODE_INFL0 + CODE_W'(b));
    end

    assign infl_used[b] = |in_block;
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
