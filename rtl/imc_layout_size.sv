module imc_layout_size #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::CODE_W-1:0]                           code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0] dead,
  output logic [imc_pkg::SIZE_W-1:0]                           size
);

  import imc_pkg::*;

  localparam int unsigned INFL_W     = $clog2(INFL_BLOCKS);
  localparam int unsigned DEAD_SLOTS = 1 << INFL_W;

  logic [DEAD_SLOTS-1:0][DEAD_W-1:0] dead_table;
  logic [INFL_W-1:0]                 infl;

  // an inflated line keeps the size of the slot it left, from the dead table;
  // the table is padded to a power of two, so no read passes its end
  assign dead_table = (DEAD_SLOTS * DEAD_W)'(dead);
  assign infl       = INFL_W'(code - CODE_INFL0);
  assign size       = (code >= CODE_INFL0) ? SIZE_W'(dead_table[infl]) : code;

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
