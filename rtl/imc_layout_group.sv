module imc_layout_group #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::BUCKETS_PER_BLOCK-1:0][imc_pkg::CODE_W-1:0] code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0]       dead,
  input  logic [imc_pkg::BUCKET_W-1:0]                               count,
  input  logic [imc_pkg::CURSOR_W-1:0]                               start,
  output logic [imc_pkg::CURSOR_W-1:0]                               cursor
);

  import imc_pkg::*;

  localparam int unsigned LEAVES = BUCKETS_PER_BLOCK;
  localparam int unsigned BLOCKS_W = CURSOR_W - BUCKET_W;

  // a move from a start bucket: the blocks passed, and the bucket reached as a
  // one-hot vector, so that a table is read by an and-or instead of a decode
  typedef struct packed {
    logic [BLOCKS_W-1:0]          blocks;
    logic [BUCKETS_PER_BLOCK-1:0] spot;
  } move_t;

  typedef move_t table_t[BUCKETS_PER_BLOCK];

  function automatic move_t apply(input table_t fn, input move_t at);
    move_t               result;
    logic [BLOCKS_W-1:0] passed;
    result.spot = '0;
    passed      = '0;
    for (int j = 0; j < BUCKETS_PER_BLOCK; j++) begin
      result.spot = result.spot | (fn[j].spot & {BUCKETS_PER_BLOCK{at.spot[j]}});
      passed      = passed | (fn[j].blocks & {BLOCKS_W{at.spot[j]}});
    end
    result.blocks = at.blocks + passed;
    return result;
  endfunction

  logic [SIZE_W-1:0] size [LEAVES-1];
  table_t            leaf [LEAVES-1];
  table_t            pair [LEAVES/2];
  table_t            quad [LEAVES/4];
  move_t             first_row;
  move_t             first_half;
  move_t             whole;

  // slot sizes of the group's lines, looked up after the group select so that
  // each dead entry drives eight lookups, not sixty-four
  for (genvar k = 0; k < LEAVES - 1; k++) begin : g_leaf
    imc_layout_size #(
      .CFG(CFG)
    ) u_size (
      .code(code[k]),
      .dead(dead),
      .size(size[k])
    );

    // leaves before the line only, so the last line of a group never counts
    for (genvar p = 0; p < BUCKETS_PER_BLOCK; p++) begin : g_place
      logic [SIZE_W:0] reach;
      logic [SIZE_W:0] place;

      assign reach = (SIZE_W + 1)'(p) + (SIZE_W + 1)'(size[k]);

      always_comb begin
        if (BUCKET_W'(k) >= count) begin
          place = (SIZE_W + 1)'(p);
        end else if (reach > (SIZE_W + 1)'(BUCKETS_PER_BLOCK)) begin
          place = (SIZE_W + 1)'(BUCKETS_PER_BLOCK) + (SIZE_W + 1)'(size[k]);
        end else begin
          place = reach;
        end
        leaf[k][p].blocks = BLOCKS_W'(place[SIZE_W:BUCKET_W]);
        leaf[k][p].spot   = BUCKETS_PER_BLOCK'(1) << place[BUCKET_W-1:0];
      end
    end
  end

  // composition tree over lines 0 to 6
  for (genvar k = 0; k < LEAVES / 2 - 1; k++) begin : g_pair
    for (genvar p = 0; p < BUCKETS_PER_BLOCK; p++) begin : g_place
      assign pair[k][p] = apply(leaf[2*k+1], leaf[2*k][p]);
    end
  end

  assign pair[LEAVES/2-1] = leaf[LEAVES-2];

  for (genvar k = 0; k < LEAVES / 4; k++) begin : g_quad
    for (genvar p = 0; p < BUCKETS_PER_BLOCK; p++) begin : g_place
      assign quad[k][p] = apply(pair[2*k+1], pair[2*k][p]);
    end
  end

  // only the start's row of the whole table is needed: the first half is read
  // at the start bucket, the start block is added beside the second half's
  // tree, and the second half is applied to that move
  assign first_row         = quad[0][start[BUCKET_W-1:0]];
  assign first_half.spot   = first_row.spot;
  assign first_half.blocks = first_row.blocks + start[CURSOR_W-1:BUCKET_W];
  assign whole             = apply(quad[1], first_half);

  always_comb begin
    cursor = {whole.blocks, BUCKET_W'(0)};
    for (int j = 0; j < BUCKETS_PER_BLOCK; j++) begin
      if (whole.spot[j]) begin
        cursor[BUCKET_W-1:0] = cursor[BUCKET_W-1:0] | BUCKET_W'(j);
      end
    end
  end

  logic unused_code;
  assign unused_code = ^code[LEAVES-1];

endmodule
