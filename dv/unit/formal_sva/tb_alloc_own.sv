module tb_alloc_own;

  import imc_pkg::*;
  import imc_tb_pkg::u64_t;
  import imc_tb_pkg::tb_rand_start;
  import imc_tb_pkg::tb_rand_next_range;
  import imc_tb_pkg::STREAM_TEST;

  localparam int unsigned CHUNKS = 16;
  localparam int unsigned PAGES = 4;
  localparam int unsigned PAGE_CHUNKS = 4;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic alloc_start = 1'b0;
  logic started = 1'b0;
  logic base_zero;
  logic [PTR_W-1:0] pool_base;
  logic [PTR_W-1:0] last_ptr;
  int unsigned pool_size;

  // The first rising edge comes at time 2 and reset falls at time 1, so a run from
  // random state sees the falling edge of reset on its own.
  initial begin
    #1;
    forever #1 clk = ~clk;
  end

  // stimulus from the testbench generator, seeded by +SEED, so that every
  // simulator draws the same values
  u64_t stim_rand;

  function automatic int unsigned draw_range(input int unsigned low, input int unsigned high);
    return tb_rand_next_range(stim_rand, high, low);
  endfunction

  logic             alloc_valid;
  logic [PTR_W-1:0] alloc_ptr;
  logic             alloc_pop;
  logic             free_valid;
  logic [PTR_W-1:0] free_ptr;
  logic             free_ready;
  logic [PTR_W:0]   free_count;
  logic             rd_ready;
  logic             rd_answer;
  logic             rd_answer_slot;
  logic             wr_ready;
  logic             wr_answer;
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
    .rd_ready      (rd_ready),
    .rd_answer     (rd_answer),
    .rd_answer_slot(rd_answer_slot),
    .wr_ready      (wr_ready),
    .wr_answer     (wr_answer),
    .stack_in_range(stack_in_range),
    .spilled       (spilled),
    .refilled      (refilled)
  );

  // owner table: chunk to page
  bit owned [CHUNKS+1];
  int unsigned owner [CHUNKS+1];
  int unsigned held [PAGES];
  int unsigned owned_count;
  int unsigned pop_page;
  int unsigned cycle;
  int unsigned pops;
  int unsigned frees;
  int unsigned reuses;
  int unsigned spills;
  int unsigned refills;
  int unsigned failed;
  int unsigned pop_pct;
  int unsigned free_pct;
  bit handed_before [CHUNKS+1];

  logic want_pop;
  logic want_free;
  int unsigned free_chunk;

  assign alloc_pop = started && want_pop && alloc_valid && (held[pop_page] != PAGE_CHUNKS);
  assign free_valid = started && want_free && owned[free_chunk];
  assign free_ptr = PTR_W'(free_chunk);

  // model first, on the values of the closing cycle, then the next stimulus
  // the model updates in place so that later lines of the same edge see it
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit pop_fire;
    bit free_fire;
    logic [4:0] popped;
    logic [4:0] freed;
    pop_fire = alloc_pop;
    free_fire = free_valid && free_ready;
    popped = alloc_ptr[4:0];
    freed = free_ptr[4:0];
    if (pop_fire && (alloc_ptr <= PTR_W'(CHUNKS))) begin
      owned[popped] = 1'b1;
      owner[popped] = pop_page;
      held[pop_page]++;
      owned_count++;
      pops++;
      if (handed_before[popped]) begin
        reuses++;
      end
      handed_before[popped] = 1'b1;
    end
    if (free_fire) begin
      owned[freed] = 1'b0;
      held[owner[freed]]--;
      owned_count--;
      frees++;
    end

    if ((cycle % 1000) == 0) begin
      pop_pct = draw_range(10, 90);
      free_pct = draw_range(10, 90);
    end
    cycle <= cycle + 1;
    spills <= spills + int'(u_core.mem_wr_resp_valid);
    refills <= refills + int'(u_core.mem_rd_resp_valid);
    pop_page <= draw_range(0, PAGES - 1);
    want_pop <= (draw_range(0, 99) < pop_pct);
    free_chunk <= draw_range(1, CHUNKS);
    want_free <= (draw_range(0, 99) < free_pct);
    rd_ready <= (draw_range(0, 3) != 0);
    rd_answer <= (draw_range(0, 2) == 0);
    rd_answer_slot <= 1'(draw_range(0, 1));
    wr_ready <= (draw_range(0, 3) != 0);
    wr_answer <= (draw_range(0, 2) == 0);
  end
  /* verilator lint_on BLKSEQ */

  // properties, as in the formal harness
  a_nonzero: assert property (@(posedge clk) disable iff (!rst_n) started && alloc_valid |-> (alloc_ptr != '0))
  else begin
    failed++;
    $error("pointer 0 offered");
  end

  a_in_pool: assert property (@(posedge clk) disable iff (!rst_n) started && alloc_valid |-> (alloc_ptr <= last_ptr))
  else begin
    failed++;
    $error("pointer %0d outside the pool", $sampled(alloc_ptr));
  end

  a_pop_offered: assert property (@(posedge clk) disable iff (!rst_n) started && alloc_pop |-> alloc_valid)
  else begin
    failed++;
    $error("testbench popped without an offer");
  end

  a_exclusive: assert property (@(posedge clk) disable iff (!rst_n)
    started && alloc_valid && alloc_pop |-> !owned[alloc_ptr[4:0]])
  else begin
    failed++;
    $error("pointer %0d handed out while owned by page %0d", $sampled(alloc_ptr),
           owner[$sampled(alloc_ptr[4:0])]);
  end

  a_conserved: assert property (@(posedge clk) disable iff (!rst_n)
    started |-> (int'(free_count) + int'(owned_count) == int'(pool_size)))
  else begin
    failed++;
    $error("free count %0d with %0d owned in a pool of %0d", $sampled(free_count),
           $sampled(owned_count), pool_size);
  end

  a_stack_range: assert property (@(posedge clk) disable iff (!rst_n) started |-> stack_in_range)
  else begin
    failed++;
    $error("stack access outside the stack");
  end

  initial begin
    stim_rand = tb_rand_start(STREAM_TEST);
    base_zero = 1'(draw_range(0, 1));
    pool_base = base_zero ? '0 : PTR_W'(1);
    last_ptr = PTR_W'(CHUNKS) - PTR_W'(base_zero);
    pool_size = CHUNKS - base_zero;
    foreach (owned[k]) begin
      owned[k] = 1'b0;
      owner[k] = 0;
      handed_before[k] = 1'b0;
    end
    foreach (held[k]) held[k] = 0;
    owned_count = 0;
    cycle = 0;
    pops = 0;
    frees = 0;
    reuses = 0;
    spills = 0;
    refills = 0;
    failed = 0;
    pop_page = 0;
    free_chunk = 1;
    want_pop = 1'b0;
    want_free = 1'b0;
    pop_pct = 50;
    free_pct = 50;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    alloc_start <= 1'b1;
    @(posedge clk);
    alloc_start <= 1'b0;
    started <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("pool %0d, pops %0d, frees %0d, pops of a reused chunk %0d, spills %0d, refills %0d",
             pool_size, pops, frees, reuses, spills, refills);
    if (!spilled || !refilled || (spills < 10) || (refills < 10)) begin
      failed++;
      $error("the stack was not exercised");
    end
    $display("%0d passed, %0d failed", pops + frees - failed, failed);
    if (failed != 0) begin
      $fatal(1, "formal_sva alloc_own failed");
    end
    $finish;
  end

endmodule
