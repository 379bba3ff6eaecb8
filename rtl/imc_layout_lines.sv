module imc_layout_lines #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::LINES_PER_PAGE-1:0][imc_pkg::CODE_W-1:0] code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0]    dead,
  input  logic [imc_pkg::LINE_IDX_W-1:0]                          line,
  output logic [imc_pkg::CODE_W-1:0]                              line_code,
  output logic [imc_pkg::SIZE_W-1:0]                              line_size,
  output logic                                                    later_empty,
  output logic                                                    next_valid,
  output logic [imc_pkg::LINE_IDX_W-1:0]                          next_line,
  output logic [imc_pkg::SIZE_W-1:0]                              next_size,
  output logic                                                    prev_valid,
  output logic [imc_pkg::LINE_IDX_W-1:0]                          prev_line,
  output logic [imc_pkg::INFL_BLOCKS-1:0]                         infl_used
);

  import imc_pkg::*;

  localparam int unsigned INFL_W     = $clog2(INFL_BLOCKS);
  localparam int unsigned DEAD_SLOTS = 1 << INFL_W;

  logic [DEAD_SLOTS-1:0][DEAD_W-1:0]     dead_table;
  logic [LINES_PER_PAGE-1:0][SIZE_W-1:0] size;
  logic [LINES_PER_PAGE-1:0]             holds;
  logic [LINES_PER_PAGE-1:0]             above;
  logic [LINES_PER_PAGE-1:0]             below;
  logic [LINES_PER_PAGE-1:0]             later;
  logic [LINES_PER_PAGE-1:0]             earlier;
  logic [LINES_PER_PAGE-1:0]             earlier_rev;
  logic [LINES_PER_PAGE-1:0]             next_hot;
  logic [LINES_PER_PAGE-1:0]             prev_rev_hot;
  logic [LINES_PER_PAGE-1:0]             prev_hot;

  // slot size of every line; the dead table is padded to a power of two
  assign dead_table = (DEAD_SLOTS * DEAD_W)'(dead);

  always_comb begin
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      if (code[k] >= CODE_INFL0) begin
        size[k] = SIZE_W'(dead_table[INFL_W'(code[k] - CODE_INFL0)]);
      end else begin
        size[k] = code[k];
      end
      holds[k] = (size[k] != '0);
    end
  end

  assign line_code = code[line];
  assign line_size = size[line];

  // lines after and before the line
  always_comb begin
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      above[k] = (LINE_IDX_W'(k) > line);
      below[k] = (LINE_IDX_W'(k) < line);
    end
  end

  assign later   = holds & above;
  assign earlier = holds & below;

  // first later and last earlier line with a slot, by isolating the lowest set bit
  assign next_hot = later & (~later + 1'b1);

  always_comb begin
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      earlier_rev[k] = earlier[LINES_PER_PAGE-1-k];
    end
  end

  assign prev_rev_hot = earlier_rev & (~earlier_rev + 1'b1);

  always_comb begin
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      prev_hot[k] = prev_rev_hot[LINES_PER_PAGE-1-k];
    end
  end

  assign later_empty = ~|later;
  assign next_valid  = |later;
  assign prev_valid  = |earlier;

  always_comb begin
    next_line = '0;
    prev_line = '0;
    next_size = '0;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      if (next_hot[k]) begin
        next_line = next_line | LINE_IDX_W'(k);
        next_size = next_size | size[k];
      end
      if (prev_hot[k]) begin
        prev_line = prev_line | LINE_IDX_W'(k);
      end
    end
  end

  // inflation blocks in use
  always_comb begin
    infl_used = '0;
    for (int k = 0; k < LINES_PER_PAGE; k++) begin
      for (int b = 0; b < INFL_BLOCKS; b++) begin
        if (code[k] == CODE_INFL0 + CODE_W'(b)) begin
          infl_used[b] = 1'b1;
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
