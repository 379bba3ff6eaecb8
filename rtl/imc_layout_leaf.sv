module imc_layout_leaf #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::SIZE_W-1:0]   size,
  input  logic                         enable,
  output logic [imc_pkg::CURSOR_W-1:0] place [imc_pkg::BUCKETS_PER_BLOCK]
);

  import imc_pkg::*;

  // one line placed from bucket p of a block
  for (genvar p = 0; p < BUCKETS_PER_BLOCK; p++) begin : g_place
    logic [SIZE_W:0] reach;

    assign reach = (SIZE_W + 1)'(p) + (SIZE_W + 1)'(size);

    always_comb begin
      if (!enable) begin
        place[p] = CURSOR_W'(p);
      end else if (reach > (SIZE_W + 1)'(BUCKETS_PER_BLOCK)) begin
        place[p] = CURSOR_W'(BUCKETS_PER_BLOCK) + CURSOR_W'(size);
      end else begin
        place[p] = CURSOR_W'(reach);
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
