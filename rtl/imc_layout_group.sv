module imc_layout_group #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::BUCKETS_PER_BLOCK-1:0][imc_pkg::SIZE_W-1:0] size,
  input  logic [imc_pkg::BUCKET_W-1:0]                               count,
  input  logic [imc_pkg::BUCKET_W-1:0]                               origin,
  output logic [imc_pkg::CURSOR_W-1:0]                               offset
);

  import imc_pkg::*;

  localparam int unsigned LEAVES = BUCKETS_PER_BLOCK;

  typedef logic [BUCKETS_PER_BLOCK-1:0][CURSOR_W-1:0] table_t;

  table_t            leaf  [LEAVES];
  table_t            pair  [LEAVES/2];
  table_t            quad  [LEAVES/4];
  table_t            whole;

  // leaves before the line only, so the last line of a group never counts
  for (genvar k = 0; k < LEAVES - 1; k++) begin : g_leaf
    imc_layout_leaf #(
      .CFG(CFG)
    ) u_leaf (
      .size  (size[k]),
      .enable(BUCKET_W'(k) < count),
      .place (leaf[k])
    );
  end

  always_comb begin
    for (int p = 0; p < BUCKETS_PER_BLOCK; p++) begin
      leaf[LEAVES-1][p] = CURSOR_W'(p);
    end
  end

  // composition tree
  for (genvar k = 0; k < LEAVES / 2; k++) begin : g_pair
    imc_layout_compose #(
      .CFG(CFG)
    ) u_compose (
      .first (leaf[2*k]),
      .second(leaf[2*k+1]),
      .result(pair[k])
    );
  end

  for (genvar k = 0; k < LEAVES / 4; k++) begin : g_quad
    imc_layout_compose #(
      .CFG(CFG)
    ) u_compose (
      .first (pair[2*k]),
      .second(pair[2*k+1]),
      .result(quad[k])
    );
  end

  imc_layout_compose #(
    .CFG(CFG)
  ) u_whole (
    .first (quad[0]),
    .second(quad[1]),
    .result(whole)
  );

  assign offset = whole[origin];

  logic unused_size;
  assign unused_size = ^size[LEAVES-1];

endmodule
