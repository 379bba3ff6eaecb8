module imc_layout_leaf #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::CODE_W-1:0]                                   code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0]         dead,
  input  logic                                                         enable,
  output logic [imc_pkg::SIZE_W-1:0]                                   size,
  output logic [imc_pkg::BUCKETS_PER_BLOCK-1:0][imc_pkg::CURSOR_W-1:0] place
);

  import imc_pkg::*;

  localparam int unsigned INFL_W     = $clog2(INFL_BLOCKS);
  localparam int unsigned DEAD_SLOTS = 1 << INFL_W;

  logic [SIZE_W-1:0]                 slot;
  logic [SIZE_W:0]                   reach;
  logic [DEAD_SLOTS-1:0][DEAD_W-1:0] dead_table;
  logic [INFL_W-1:0]                 infl;

  // the dead table is padded to a power of two, so no read passes its end
  assign dead_table = (DEAD_SLOTS * DEAD_W)'(dead);
  assign infl       = INFL_W'(code - CODE_INFL0);

  // packed slot size
  always_comb begin
    if (code >= CODE_INFL0) begin
      slot = SIZE_W'(dead_table[infl]);
    end else begin
      slot = code;
    end
  end

  assign size = slot;

  // one line placed from bucket p of a block
  always_comb begin
    for (int p = 0; p < BUCKETS_PER_BLOCK; p++) begin
      reach = (SIZE_W + 1)'(p) + (SIZE_W + 1)'(slot);
      if (!enable) begin
        place[p] = CURSOR_W'(p);
      end else if (reach > (SIZE_W + 1)'(BUCKETS_PER_BLOCK)) begin
        place[p] = CURSOR_W'(BUCKETS_PER_BLOCK) + CURSOR_W'(slot);
      end else begin
        place[p] = CURSOR_W'(reach);
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
