module imc_layout_compose #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::CURSOR_W-1:0] first  [imc_pkg::BUCKETS_PER_BLOCK],
  input  logic [imc_pkg::CURSOR_W-1:0] second [imc_pkg::BUCKETS_PER_BLOCK],
  output logic [imc_pkg::CURSOR_W-1:0] result [imc_pkg::BUCKETS_PER_BLOCK]
);

  import imc_pkg::*;

  // entry p is the cursor, relative to the block start, after placing from
  // bucket p; the second function starts where the first one ends
  always_comb begin
    for (int p = 0; p < BUCKETS_PER_BLOCK; p++) begin
      result[p] = {first[p][CURSOR_W-1:BUCKET_W], BUCKET_W'(0)}
                + second[first[p][BUCKET_W-1:0]];
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
