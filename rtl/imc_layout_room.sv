module imc_layout_room #(
  parameter imc_pkg::imc_cfg_t CFG = imc_pkg::IMC_CFG
) (
  input  logic [imc_pkg::MODE_W-1:0]                        mode,
  input  logic [imc_pkg::LINE_IDX_W-1:0]                    line,
  input  logic [imc_pkg::CODE_W-1:0]                        code,
  input  logic [imc_pkg::SIZE_W-1:0]                        size,
  input  logic [imc_pkg::SIZE_W-1:0]                        size_new,
  input  logic [imc_pkg::CURSOR_W-1:0]                      cursor,
  input  logic [imc_pkg::CURSOR_W-1:0]                      tail,
  input  logic [imc_pkg::INFL_BLOCKS-1:0]                   used,
  input  logic                                              later_empty,
  input  logic                                              next_valid,
  input  logic [imc_pkg::SIZE_W-1:0]                        next_size,
  input  logic                                              fw_blocked,
  input  logic [imc_pkg::CURSOR_W-imc_pkg::BUCKET_W-1:0]    fw_start_block,
  output logic                                              poisoned,
  output logic                                              uniform,
  output logic [imc_pkg::SIZE_W-1:0]                        uniform_size,
  output logic [imc_pkg::CURSOR_W-1:0]                      slot_start,
  output logic [imc_pkg::CURSOR_W-1:0]                      slot_pos,
  output logic                                              slot_raw,
  output logic [imc_pkg::SIZE_W-1:0]                        slot_size,
  output logic                                              inflated,
  output logic [$clog2(imc_pkg::INFL_BLOCKS)-1:0]           infl_index,
  output logic                                              grow_ok,
  output logic [imc_pkg::CURSOR_W-1:0]                      append_start,
  output logic [imc_pkg::CURSOR_W-1:0]                      append_end,
  output logic [imc_pkg::CURSOR_W-imc_pkg::BUCKET_W-1:0]    append_block,
  output logic                                              append_ok,
  output logic                                              infl_ok,
  output logic [$clog2(imc_pkg::INFL_BLOCKS)-1:0]           infl_new
);

  import imc_pkg::*;

  localparam int unsigned BLOCK_POS_W = CURSOR_W - BUCKET_W;
  localparam int unsigned INFL_W = $clog2(INFL_BLOCKS);
  localparam logic [BLOCK_POS_W-1:0] LAST_BLOCK = BLOCK_POS_W'(LINES_PER_PAGE - 1);
  localparam logic [SIZE_W-1:0] FULL_SLOT = SIZE_W'(BUCKETS_PER_BLOCK);

  // page mode
  assign poisoned     = mode_poisoned(mode);
  assign uniform      = mode_uniform(mode);
  assign uniform_size = SIZE_W'(uniform_buckets(mode));

  // placement of a cursor for a line of a given size
  function automatic logic [CURSOR_W-1:0] align(input logic [CURSOR_W-1:0] at,
                                                input logic [SIZE_W-1:0]   slot);
    if ((SIZE_W'(at[BUCKET_W-1:0]) + slot) > FULL_SLOT) begin
      return {at[CURSOR_W-1:BUCKET_W] + 1'b1, BUCKET_W'(0)};
    end
    return at;
  endfunction

  // the line's present slot
  logic [CURSOR_W-1:0] uniform_pos;

  assign slot_start  = align(cursor, size);
  assign inflated    = (code >= CODE_INFL0);
  assign infl_index  = INFL_W'(code - CODE_INFL0);
  assign uniform_pos = CURSOR_W'(line) * CURSOR_W'(uniform_size);
  assign slot_raw    = (code >= CODE_RAW) || (uniform && (uniform_size == FULL_SLOT));
  assign slot_size   = uniform ? uniform_size : size;

  always_comb begin
    if (inflated) begin
      slot_pos = {LAST_BLOCK - BLOCK_POS_W'(infl_index), BUCKET_W'(0)};
    end else if (uniform) begin
      slot_pos = uniform_pos;
    end else begin
      slot_pos = slot_start;
    end
  end

  // growth into room
  logic [SIZE_W-1:0] slot_end;
  logic              blocked_stale;
  logic              blocked;

  assign slot_end      = SIZE_W'(slot_start[BUCKET_W-1:0]) + size;
  assign blocked_stale = next_valid && (slot_end < FULL_SLOT) && ((slot_end + next_size) <= FULL_SLOT);

  always_comb begin
    if (fw_blocked) begin
      blocked = (fw_start_block == slot_start[CURSOR_W-1:BUCKET_W]);
    end else begin
      blocked = blocked_stale;
    end
  end

  assign grow_ok = !uniform && (code != CODE_ZERO) && (code < CODE_RAW) && (size_new < FULL_SLOT)
                && !blocked && ((SIZE_W'(slot_start[BUCKET_W-1:0]) + size_new) <= FULL_SLOT);

  // append after the last earlier line
  logic              used_any;
  logic [INFL_W-1:0] used_top;

  assign append_start = align(cursor, size_new);
  assign append_end   = append_start + CURSOR_W'(size_new);
  assign append_block = append_start[CURSOR_W-1:BUCKET_W];
  assign used_any     = |used;

  always_comb begin
    used_top = '0;
    for (int k = 0; k < INFL_BLOCKS; k++) begin
      if (used[k]) begin
        used_top = INFL_W'(k);
      end
    end
  end

  // The new data blocks end at append_block + 1, below block 63 - used_top.
  // The bound is taken from the inflation blocks alone, to keep an adder off
  // the path from the cursor to the allocator pop.
  logic [BLOCK_POS_W-1:0] append_limit;

  assign append_limit = LAST_BLOCK - BLOCK_POS_W'(used_top);
  assign append_ok    = !uniform && later_empty && (!used_any || (append_block < append_limit));

  // inflation
  logic [BLOCK_POS_W:0] data_blocks;
  logic                 infl_free;

  always_comb begin
    if (uniform) begin
      data_blocks = (BLOCK_POS_W + 1)'(uniform_size) << BUCKET_W;
    end else begin
      data_blocks = (BLOCK_POS_W + 1)'(tail[CURSOR_W-1:BUCKET_W]) + (BLOCK_POS_W + 1)'(|tail[BUCKET_W-1:0]);
    end
  end

  always_comb begin
    infl_free = 1'b0;
    infl_new  = '0;
    for (int k = INFL_BLOCKS - 1; k >= 0; k--) begin
      if (!used[k]) begin
        infl_free = 1'b1;
        infl_new  = INFL_W'(k);
      end
    end
  end

  assign infl_ok = infl_free && (((BLOCK_POS_W + 1)'(LAST_BLOCK) - (BLOCK_POS_W + 1)'(infl_new)) >= data_blocks);

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
