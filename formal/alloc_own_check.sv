`ifndef FIXED_MEMORY
`define FIXED_MEMORY 0
`endif

// the proof starts from the declared values of the checker's registers
/* verilator lint_off PROCASSINIT */
module alloc_own_check #(
  parameter bit FIXED_MEMORY = `FIXED_MEMORY
) (
  input logic       clk,
  input logic       want_pop,
  input logic [1:0] pop_page,
  input logic       want_free,
  input logic [4:0] free_chunk,
  input logic       rd_ready,
  input logic       rd_answer,
  input logic       rd_answer_slot,
  input logic       wr_ready,
  input logic       wr_answer
);

  localparam int unsigned PTR_W = 29;
  localparam int unsigned CHUNKS = 16;
  localparam int unsigned PAGES = 4;
  localparam int unsigned PAGE_CHUNKS = 4;
  localparam int unsigned IDX_W = 5;
  localparam int unsigned OWNED_W = 5;

  // reset in step 0, start in step 1
  logic [1:0] phase = '0;
  logic       rst_n;
  logic       alloc_start;
  logic       started;

  always_ff @(posedge clk) begin
    if (phase != 2'd2) begin
      phase <= phase + 1'b1;
    end
  end

  assign rst_n = (phase != 2'd0);
  assign alloc_start = (phase == 2'd1);
  assign started = (phase == 2'd2);

  // a pool at 0 gives up pointer 0 and holds 15 chunks
  // a register that only holds its first value stands for a free constant
  logic base_zero;

  always_ff @(posedge clk) begin
    base_zero <= base_zero;
  end

  logic [PTR_W-1:0] pool_base;
  logic [PTR_W-1:0] last_ptr;
  logic [OWNED_W:0] pool_size;

  assign pool_base = base_zero ? '0 : PTR_W'(1);
  assign last_ptr = PTR_W'(CHUNKS) - PTR_W'(base_zero);
  assign pool_size = (OWNED_W + 1)'(CHUNKS) - (OWNED_W + 1)'(base_zero);

  logic             alloc_valid;
  logic [PTR_W-1:0] alloc_ptr;
  logic             alloc_pop;
  logic             free_valid;
  logic [PTR_W-1:0] free_ptr;
  logic             free_ready;
  logic [PTR_W:0]   free_count;
  logic             stack_in_range;
  logic             spilled;
  logic             refilled;

  alloc_own_core u_core (
    .clk           (clk),
    .rst_n         (rst_n),
    .pool_base     (pool_base),
    .pool_chunks   (PTR_W'(CHUNKS)),
    .alloc_start   (alloc_start),
    .alloc_valid   (alloc_valid),
    .alloc_ptr     (alloc_ptr),
    .alloc_pop     (alloc_pop),
    .free_valid    (free_valid),
    .free_ptr      (free_ptr),
    .free_ready    (free_ready),
    .free_count    (free_count),
    .rd_ready      (FIXED_MEMORY || rd_ready),
    .rd_answer     (FIXED_MEMORY || rd_answer),
    .rd_answer_slot(rd_answer_slot),
    .wr_ready      (FIXED_MEMORY || wr_ready),
    .wr_answer     (FIXED_MEMORY || wr_answer),
    .stack_in_range(stack_in_range),
    .spilled       (spilled),
    .refilled      (refilled)
  );

  // owner table: chunk to page, and chunks held by each page
  logic [CHUNKS:0]                owned = '0;
  logic [CHUNKS:0][1:0]           owner;
  logic [PAGES-1:0][2:0]          held = '0;
  logic [OWNED_W:0]               owned_count = '0;
  logic [IDX_W-1:0]               pop_idx;
  logic                           pop_fire;
  logic                           free_fire;

  assign pop_idx   = alloc_ptr[IDX_W-1:0];
  assign alloc_pop = started && want_pop && alloc_valid && (held[pop_page] != 3'(PAGE_CHUNKS));
  assign pop_fire  = alloc_pop;
  assign free_valid = started && want_free && (free_chunk != '0) && (free_chunk <= 5'(CHUNKS))
                      && owned[free_chunk];
  assign free_ptr  = PTR_W'(free_chunk);
  assign free_fire = free_valid && free_ready;

  always_ff @(posedge clk) begin
    if (pop_fire && (alloc_ptr <= PTR_W'(CHUNKS))) begin
      owned[pop_idx] <= 1'b1;
      owner[pop_idx] <= pop_page;
    end
    if (free_fire) begin
      owned[free_chunk] <= 1'b0;
    end
    for (int p = 0; p < PAGES; p++) begin
      held[p] <= held[p] + 3'(pop_fire && (pop_page == 2'(p)))
                 - 3'(free_fire && (owner[free_chunk] == 2'(p)));
    end
    owned_count <= owned_count + (OWNED_W + 1)'(pop_fire) - (OWNED_W + 1)'(free_fire);
  end

  // properties
  a_nonzero: assert property (@(posedge clk) !started || !alloc_valid || (alloc_ptr != '0));

  a_in_pool: assert property (@(posedge clk) !started || !alloc_valid || (alloc_ptr <= last_ptr));

  a_exclusive: assert property (@(posedge clk) !pop_fire || !owned[pop_idx]);

  a_conserved: assert property (@(posedge clk)
    !started || ((PTR_W + 1)'(free_count) + (PTR_W + 1)'(owned_count) == (PTR_W + 1)'(pool_size)));

  a_stack_range: assert property (@(posedge clk) !started || stack_in_range);

  // reach: a spill, a refill, and a pointer back from the stack handed out
  c_spill: cover property (@(posedge clk) spilled);
  c_refill: cover property (@(posedge clk) refilled);
  c_reuse: cover property (@(posedge clk) refilled && pop_fire);
  c_all_owned: cover property (@(posedge clk) started && (owned_count == pool_size));

endmodule
