module imc_layout_group #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::BUCKETS_PER_BLOCK-1:0][imc_pkg::CODE_W-1:0] code,
  input  logic [imc_pkg::INFL_BLOCKS-1:0][imc_pkg::DEAD_W-1:0]       dead,
  input  logic [imc_pkg::BUCKETS_PER_BLOCK-2:0]                      counted,
  input  logic [imc_pkg::CURSOR_W-1:0]                               start,
  output logic [imc_pkg::CURSOR_W-1:0]                               cursor,
  output logic [imc_pkg::CURSOR_W-1:0]                               cursor_up,
  output logic [3:0]                                                 first_blocks,
  output logic [3:0]                                                 passed
);

  import imc_pkg::*;

  localparam int unsigned LEAVES = BUCKETS_PER_BLOCK;
  localparam int unsigned BLOCKS_W = CURSOR_W - BUCKET_W;
  localparam int unsigned SIZES = BUCKETS_PER_BLOCK + 1;
  localparam int unsigned CODES = 1 << CODE_W;
  localparam int unsigned DEAD_SIZES = 1 << DEAD_W;
  // seven lines pass at most two blocks each
  localparam int unsigned STEP_W = 4;
  localparam int unsigned TOP_W = BLOCKS_W - STEP_W;

  // a move from a start bucket: the blocks passed, and the bucket reached as a
  // one-hot vector, so that a table is read by an and-or instead of a decode
  typedef struct packed {
    logic [STEP_W-1:0]            blocks;
    logic [BUCKETS_PER_BLOCK-1:0] spot;
  } move_t;

  typedef move_t table_t[BUCKETS_PER_BLOCK];

  function automatic move_t apply(input table_t fn, input move_t at);
    move_t             result;
    logic [STEP_W-1:0] gained;
    result.spot = '0;
    gained      = '0;
    for (int j = 0; j < BUCKETS_PER_BLOCK; j++) begin
      result.spot = result.spot | (fn[j].spot & {BUCKETS_PER_BLOCK{at.spot[j]}});
      gained      = gained | (fn[j].blocks & {STEP_W{at.spot[j]}});
    end
    result.blocks = at.blocks + gained;
    return result;
  endfunction

  // move of a line of s buckets set from bucket p; a line that does not fit
  // the rest of the block starts the next one
  function automatic move_t move_of(input int unsigned p, input int unsigned s);
    int unsigned landing;
    move_t       result;
    landing       = (p + s > BUCKETS_PER_BLOCK) ? BUCKETS_PER_BLOCK + s : p + s;
    result.blocks = STEP_W'(landing / BUCKETS_PER_BLOCK);
    result.spot   = BUCKETS_PER_BLOCK'(1) << (landing % BUCKETS_PER_BLOCK);
    return result;
  endfunction

  logic [INFL_BLOCKS-1:0][DEAD_SIZES-1:0] dead_hot;
  table_t                                 dead_leaf [INFL_BLOCKS];
  table_t                                 leaf      [LEAVES-1];
  table_t                                 pair      [LEAVES/2];
  table_t                                 quad      [LEAVES/4];
  move_t                                  first_row;
  logic [BLOCKS_W-1:0]                    start_blocks;
  logic [TOP_W-1:0]                       top;
  logic [BUCKET_W-1:0]                    second_bucket [BUCKETS_PER_BLOCK];
  logic [BUCKET_W-1:0]                    whole_bucket;

  // An inflated line keeps the size of the slot it left, from its dead entry.
  // The moves of the seven dead sizes are formed beside the code decode, so a
  // leaf is one and-or of its code over fixed moves and these.
  for (genvar b = 0; b < INFL_BLOCKS; b++) begin : g_dead
    assign dead_hot[b] = DEAD_SIZES'(1) << dead[b];

    for (genvar p = 0; p < BUCKETS_PER_BLOCK; p++) begin : g_place
      always_comb begin
        dead_leaf[b][p] = '0;
        for (int s = 0; s < DEAD_SIZES; s++) begin
          dead_leaf[b][p] = dead_leaf[b][p] | (move_of(p, s) & {$bits(move_t){dead_hot[b][s]}});
        end
      end
    end
  end

  // a line that is not counted moves nothing, as a zero line
  for (genvar k = 0; k < LEAVES - 1; k++) begin : g_leaf
    logic [CODES-1:0] code_hot;

    assign code_hot = counted[k] ? CODES'(1) << code[k] : CODES'(1);

    for (genvar p = 0; p < BUCKETS_PER_BLOCK; p++) begin : g_place
      always_comb begin
        leaf[k][p] = '0;
        for (int c = 0; c < SIZES; c++) begin
          leaf[k][p] = leaf[k][p] | (move_of(p, c) & {$bits(move_t){code_hot[c]}});
        end
        for (int b = 0; b < INFL_BLOCKS; b++) begin
          leaf[k][p] = leaf[k][p] | (dead_leaf[b][p] & {$bits(move_t){code_hot[int'(CODE_INFL0)+b]}});
        end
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

  // only the start's row of the whole table is needed
  assign first_row    = quad[0][start[BUCKET_W-1:0]];
  assign start_blocks = start[CURSOR_W-1:BUCKET_W];

  // the second half's buckets are encoded beside the read of the first half's
  // row, so the and-or by its spot gives the cursor's bucket directly
  always_comb begin
    for (int j = 0; j < BUCKETS_PER_BLOCK; j++) begin
      second_bucket[j] = '0;
      for (int b = 0; b < BUCKETS_PER_BLOCK; b++) begin
        if (quad[1][j].spot[b]) begin
          second_bucket[j] = second_bucket[j] | BUCKET_W'(b);
        end
      end
    end
  end

  always_comb begin
    passed       = '0;
    whole_bucket = '0;
    for (int j = 0; j < BUCKETS_PER_BLOCK; j++) begin
      passed       = passed | (quad[1][j].blocks & {STEP_W{first_row.spot[j]}});
      whole_bucket = whole_bucket | (second_bucket[j] & {BUCKET_W{first_row.spot[j]}});
    end
  end

  // Neither half's blocks are added here. The user adds both to the start's
  // low blocks a cycle later, and the carry of that sum picks cursor_up.
  assign top          = start_blocks[BLOCKS_W-1:STEP_W];
  assign first_blocks = first_row.blocks;

  assign cursor    = {top, start_blocks[STEP_W-1:0], whole_bucket};
  assign cursor_up = {top + 1'b1, start_blocks[STEP_W-1:0], whole_bucket};

  if (STEP_W != $bits(passed) || STEP_W != $bits(first_blocks)) begin : g_step_check
    $error("imc_layout_group: passed and first_blocks are four bits wide");
  end

  logic unused_code;
  assign unused_code = ^code[LEAVES-1];

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
