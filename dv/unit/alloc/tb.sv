module tb;

  import imc_pkg::*;

  function automatic imc_cfg_t test_cfg();
    imc_cfg_t cfg;
    cfg = IMC_CFG;
`ifdef ALLOC_SMALL
    cfg.ptr_cache = 64;
`endif
    return cfg;
  endfunction

  localparam imc_cfg_t CFG = test_cfg();
  localparam int unsigned BURST = CFG.ptr_burst;
  localparam int unsigned ROWS = CFG.ptr_cache / BURST;
  localparam int unsigned FILL_ROUNDS = 4;
  // a quiet cache spills at most four beats down to its spill level, or
  // refills at most two up to its refill level, and then moves nothing
  localparam int unsigned QUIET_BEATS = 4;
  localparam int unsigned QUIET_CYCLES = 6000;
  localparam logic [BLOCK_W-1:0] STACK_BASE = 32'h0010_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  imc_regs_t regs;
  logic alloc_start;
  logic alloc_ready;
  logic alloc_valid;
  logic [PTR_W-1:0] alloc_ptr;
  logic alloc_pop;
  logic free_valid;
  logic [PTR_W-1:0] free_ptr;
  logic free_ready;
  logic [PTR_W:0] free_count;
  logic low_wm_hit;
  logic crit_wm_hit;
  logic mem_rd_valid;
  mem_rd_req_t mem_rd;
  logic mem_rd_ready;
  logic mem_rd_resp_valid;
  mem_rd_resp_t mem_rd_resp;
  logic mem_wr_valid;
  mem_wr_req_t mem_wr;
  logic mem_wr_ready;
  logic mem_wr_resp_valid;
  mem_wr_resp_t mem_wr_resp;
  logic ev_alloc;
  logic ev_free;
  logic ev_spill_err;
  logic ev_refill_err;
  logic ev_lost;
  logic [PTR_W:0] ev_lost_count;

  // seeded draws (splitmix64) with a stream per process, so both simulators see the same stimulus
  localparam int unsigned STREAM_MEM = 0;
  localparam int unsigned STREAM_HOST = 1;

  logic [63:0] rand_state[2];

  function automatic logic [63:0] rand_mix(input logic [63:0] value);
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  function automatic void rand_seed(input int unsigned seed);
    for (int k = 0; k < 2; k++) begin
      rand_state[k] = rand_mix(64'(seed) + rand_mix(64'(k) + 64'h2545_f491_4f6c_dd1d));
    end
  endfunction

  function automatic int unsigned rand_below(input int unsigned stream, input int unsigned bound);
    rand_state[stream] += 64'h9e37_79b9_7f4a_7c15;
    return 32'((rand_mix(rand_state[stream]) >> 32) % 64'(bound));
  endfunction

  imc_alloc #(
    .CFG(CFG)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs             (regs),
    .alloc_start      (alloc_start),
    .alloc_ready      (alloc_ready),
    .alloc_valid      (alloc_valid),
    .alloc_ptr        (alloc_ptr),
    .alloc_pop        (alloc_pop),
    .free_valid       (free_valid),
    .free_ptr         (free_ptr),
    .free_ready       (free_ready),
    .free_count       (free_count),
    .low_wm_hit       (low_wm_hit),
    .crit_wm_hit      (crit_wm_hit),
    .mem_rd_valid     (mem_rd_valid),
    .mem_rd           (mem_rd),
    .mem_rd_ready     (mem_rd_ready),
    .mem_rd_resp_valid(mem_rd_resp_valid),
    .mem_rd_resp      (mem_rd_resp),
    .mem_wr_valid     (mem_wr_valid),
    .mem_wr           (mem_wr),
    .mem_wr_ready     (mem_wr_ready),
    .mem_wr_resp_valid(mem_wr_resp_valid),
    .mem_wr_resp      (mem_wr_resp),
    .ev_alloc         (ev_alloc),
    .ev_free          (ev_free),
    .ev_spill_err     (ev_spill_err),
    .ev_refill_err    (ev_refill_err),
    .ev_lost          (ev_lost),
    .ev_lost_count    (ev_lost_count)
  );

  // The first rising edge comes at time 2 and reset falls at time 1, so a run from
  // random state sees the falling edge of reset on its own.
  initial begin
    #1;
    forever #1 clk = ~clk;
  end

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0d: %s", cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // behavioral model: which pointers are owned, lost, and how many are free
  bit owned [logic [PTR_W-1:0]];
  bit lost [logic [PTR_W-1:0]];
  logic [PTR_W-1:0] owned_list [$];
  longint model_free;
  int unsigned model_lost;
  int unsigned allocs;
  int unsigned frees;
  int unsigned spills_ok;
  int unsigned refills_ok;
  int unsigned spill_errs_seen;
  int unsigned refill_errs_seen;
  int unsigned lost_events;
  int unsigned stack_requests;
  logic [PTR_W-1:0] pool_lo;
  logic [PTR_W-1:0] pool_hi;
  bit checking;

  // stack memory model with latency, backpressure and error injection
  typedef struct {
    logic [MEM_TAG_W-1:0] tag;
    logic [BLOCK_W-1:0]   block;
    longint unsigned      due;
  } job_t;

  logic [DATA_W-1:0] stack_mem [logic [BLOCK_W-1:0]];
  int unsigned rd_fail_left [logic [BLOCK_W-1:0]];
  int unsigned wr_fail_next;
  int unsigned stack_written_top;
  job_t rd_jobs [$];
  job_t wr_jobs [$];
  logic [DATA_W-1:0] wr_data [$];
  int unsigned ready_pct;
  int unsigned fail_reads_once;
  int unsigned fail_reads_twice;
  int unsigned read_wait;
  int unsigned refills_out;

  bit twice [logic [BLOCK_W-1:0]];
  bit retry [logic [BLOCK_W-1:0]];
  bit cur_lost;
  bit cur_fail;
  int unsigned pop_pct;
  int unsigned free_pct;
  int unsigned pop_left;
  int unsigned free_left;
  logic free_ready_q;

  // cycles in which a free waits on rows that are full but for the refills still out
  int unsigned refill_wait;
  int unsigned held_cycles;
  int unsigned held_rounds;

  // One process in a fixed order: outputs against the model, then this edge's
  // handshakes, then the stack memory. The stack region as the model sees it holds
  // the beats written with an OKAY response.
  always @(posedge clk) begin
    if (rst_n && checking) begin
      check(free_count == (PTR_W + 1)'(model_free),
            $sformatf("free count %0d, model %0d", free_count, model_free));
      check(low_wm_hit == (model_free < longint'(regs.low_wm)), "low watermark");
      check(crit_wm_hit == (model_free <= longint'(regs.crit_wm)), "critical watermark");
      if (alloc_valid) begin
        check(alloc_ptr != '0, "pointer 0 offered");
      end
      if (alloc_valid && alloc_pop) begin
        check(!owned.exists(alloc_ptr), $sformatf("pointer %0h handed out twice", alloc_ptr));
        check(!lost.exists(alloc_ptr), $sformatf("pointer %0h from a failed read used", alloc_ptr));
        check(alloc_ptr >= pool_lo && alloc_ptr < pool_hi, $sformatf("pointer %0h out of the pool", alloc_ptr));
        owned[alloc_ptr] = 1'b1;
        owned_list.push_back(alloc_ptr);
        model_free--;
        allocs++;
        if (pop_left > 0) pop_left--;
      end
      if (free_valid && free_ready) begin
        model_free++;
        frees++;
      end
      check(ev_alloc == (alloc_valid && alloc_pop), "alloc event");
      check(ev_free == (free_valid && free_ready), "free event");
      check(ev_lost == (mem_rd_resp_valid && cur_lost), "lost event when both tries fail");
      check(ev_refill_err == (mem_rd_resp_valid && cur_fail), "refill error reported at every error response");
      if (mem_rd_resp_valid && cur_lost) begin
        check(ev_lost_count == BURST, "lost count");
        model_free = model_free - BURST;
        model_lost = model_lost + BURST;
        lost_events++;
      end
      if (ev_spill_err) spill_errs_seen++;
      if (ev_refill_err) refill_errs_seen++;
      if (free_valid && !free_ready && refills_out > 0 && 32'(u_dut.row_cnt) < ROWS
          && 32'(u_dut.row_cnt) + refills_out >= ROWS) begin
        held_cycles++;
      end
    end
    free_ready_q = free_valid && free_ready;

    if (rst_n) begin
      stack_requests += 32'(mem_rd_valid && mem_rd_ready) + 32'(mem_wr_valid && mem_wr_ready);
      if (mem_rd_valid && mem_rd_ready) begin
        job_t j;
        j.tag   = mem_rd.tag;
        j.block = mem_rd.block;
        j.due   = cycle + 8 + rand_below(STREAM_MEM, 40) + read_wait;
        if (retry.exists(j.block)) begin
          retry.delete(j.block);
        end else begin
          check(mem_rd.block >= STACK_BASE && (mem_rd.block - STACK_BASE) < stack_written_top,
                $sformatf("refill of beat %0d at or above the stack top %0d", mem_rd.block - STACK_BASE,
                          stack_written_top));
          stack_written_top--;
          refills_out++;
          if (fail_reads_twice > 0) begin
            rd_fail_left[j.block] = 2;
            twice[j.block] = 1'b1;
            fail_reads_twice--;
          end else if (fail_reads_once > 0) begin
            rd_fail_left[j.block] = 1;
            fail_reads_once--;
          end else begin
            rd_fail_left[j.block] = 0;
          end
        end
        rd_jobs.push_back(j);
      end
      if (mem_wr_valid && mem_wr_ready) begin
        job_t j;
        j.tag   = mem_wr.tag;
        j.block = mem_wr.block;
        j.due   = cycle + 8 + rand_below(STREAM_MEM, 40);
        check(mem_wr.strb == '1, "spill writes the whole beat");
        check(mem_wr.block == STACK_BASE + stack_written_top, "spill goes to the stack top");
        for (int k = 0; k < BURST; k++) begin
          logic [PTR_W-1:0] p;
          p = mem_wr.data[32*k+:PTR_W];
          check(mem_wr.data[32*k+PTR_W+:32-PTR_W] == '0, "spill word upper bits");
          check(!owned.exists(p) && p != 0, $sformatf("spilled pointer %0h is owned or zero", p));
        end
        wr_jobs.push_back(j);
        wr_data.push_back(mem_wr.data);
      end

      mem_rd_resp_valid <= 1'b0;
      cur_lost = 1'b0;
      cur_fail = 1'b0;
      if (rd_jobs.size() > 0 && rd_jobs[0].due <= cycle) begin
        job_t j;
        j = rd_jobs.pop_front();
        mem_rd_resp_valid  <= 1'b1;
        mem_rd_resp.tag    <= j.tag;
        mem_rd_resp.data   <= stack_mem[j.block];
        mem_rd_resp.poison <= 1'b0;
        mem_rd_resp.err    <= 1'b0;
        if (rd_fail_left.exists(j.block) && rd_fail_left[j.block] > 0) begin
          rd_fail_left[j.block] = rd_fail_left[j.block] - 1;
          cur_fail = 1'b1;
          if (rand_below(STREAM_MEM, 2) == 0) begin
            mem_rd_resp.err <= 1'b1;
          end else begin
            mem_rd_resp.poison <= 1'b1;
          end
          if (rd_fail_left[j.block] == 0 && twice.exists(j.block)) begin
            for (int k = 0; k < BURST; k++) begin
              lost[stack_mem[j.block][32*k+:PTR_W]] = 1'b1;
            end
            cur_lost = 1'b1;
            refills_out--;
            twice.delete(j.block);
          end else begin
            retry[j.block] = 1'b1;
          end
        end else begin
          refills_ok++;
          refills_out--;
        end
        if (rd_fail_left.exists(j.block) && rd_fail_left[j.block] == 0) begin
          rd_fail_left.delete(j.block);
        end
      end

      mem_wr_resp_valid <= 1'b0;
      if (wr_jobs.size() > 0 && wr_jobs[0].due <= cycle) begin
        job_t j;
        logic [DATA_W-1:0] d;
        j = wr_jobs.pop_front();
        d = wr_data.pop_front();
        mem_wr_resp_valid <= 1'b1;
        mem_wr_resp.tag   <= j.tag;
        if (wr_fail_next > 0) begin
          wr_fail_next--;
          mem_wr_resp.err <= 1'b1;
        end else begin
          mem_wr_resp.err <= 1'b0;
          stack_mem[j.block] = d;
          stack_written_top++;
          spills_ok++;
        end
      end
      mem_rd_ready <= rand_below(STREAM_MEM, 100) < ready_pct;
      mem_wr_ready <= rand_below(STREAM_MEM, 100) < ready_pct;
    end
  end

  // alloc_valid is settled before the pop is decided
  always @(negedge clk) begin
    alloc_pop <= alloc_valid && (pop_left > 0 || rand_below(STREAM_HOST, 100) < pop_pct);
    if (!free_valid || free_ready_q) begin
      free_valid <= 1'b0;
      if (owned_list.size() > 0 && (free_left > 0 || rand_below(STREAM_HOST, 100) < free_pct)) begin
        int unsigned idx;
        if (free_left > 0) free_left--;
        idx = rand_below(STREAM_HOST, owned_list.size());
        free_ptr   <= owned_list[idx];
        free_valid <= 1'b1;
        owned.delete(owned_list[idx]);
        owned_list.delete(idx);
      end
    end
  end

  task automatic start_pool(input logic [PTR_W-1:0] base, input logic [PTR_W-1:0] chunks);
    checking = 1'b0;
    pop_pct = 0;
    free_pct = 0;
    repeat (3) @(posedge clk);
    regs.pool_base   = base;
    regs.pool_chunks = chunks;
    owned.delete();
    owned_list.delete();
    lost.delete();
    stack_mem.delete();
    stack_written_top = 0;
    pool_lo = base;
    pool_hi = base + chunks;
    model_free = chunks - ((base == 0) ? 1 : 0);
    // the pool registers settle before the start, as the initialization command orders them
    @(posedge clk);
    @(negedge clk);
    alloc_start = 1'b1;
    @(negedge clk);
    alloc_start = 1'b0;
    check(alloc_ready, "ready after start");
    checking = 1'b1;
  endtask

  task automatic run(input int unsigned cycles, input int unsigned pop_p, input int unsigned free_p);
    pop_pct  = pop_p;
    free_pct = free_p;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic settle();
    pop_pct  = 0;
    free_pct = 0;
    repeat (300) @(posedge clk);
  endtask

  // exactly this many pops or frees, one a cycle
  task automatic take(input int unsigned count);
    pop_pct  = 0;
    free_pct = 0;
    pop_left = count;
    while (pop_left > 0) @(posedge clk);
  endtask

  task automatic give(input int unsigned count);
    pop_pct   = 0;
    free_pct  = 0;
    free_left = count;
    while (free_left > 0 || free_valid) @(posedge clk);
  endtask

  // with no pop and no free the stack settles within a few beats
  task automatic quiet(input string what);
    int unsigned requests_at_start;
    pop_pct  = 0;
    free_pct = 0;
    while (free_valid) @(posedge clk);
    requests_at_start = stack_requests;
    repeat (QUIET_CYCLES) @(posedge clk);
    check(stack_requests - requests_at_start <= QUIET_BEATS,
          $sformatf("%0d stack beats moved in %0d quiet cycles %s", stack_requests - requests_at_start,
                    QUIET_CYCLES, what));
  endtask

  task automatic wait_refills(input bit out, input int unsigned bound, input string what);
    int unsigned waited;
    waited = 0;
    while (((refills_out > 0) != out) && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    check((refills_out > 0) == out, what);
  endtask

  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    model_lost = 0;
    allocs = 0;
    frees = 0;
    spills_ok = 0;
    refills_ok = 0;
    lost_events = 0;
    stack_requests = 0;
    spill_errs_seen = 0;
    refill_errs_seen = 0;
    wr_fail_next = 0;
    fail_reads_once = 0;
    fail_reads_twice = 0;
    read_wait = 0;
    refills_out = 0;
    held_cycles = 0;
    held_rounds = 0;
    checking = 1'b0;
    ready_pct = 70;
    pop_pct = 0;
    free_pct = 0;
    pop_left = 0;
    free_left = 0;
    alloc_pop = 1'b0;
    free_valid = 1'b0;
    free_ptr = '0;
    alloc_start = 1'b0;
    mem_rd_ready = 1'b0;
    mem_wr_ready = 1'b0;
    mem_rd_resp_valid = 1'b0;
    mem_wr_resp_valid = 1'b0;
    mem_rd_resp = '0;
    mem_wr_resp = '0;
    regs = '0;
    regs.stack_base = STACK_BASE;
    regs.low_wm = 29'd200;
    regs.crit_wm = 29'd40;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("refill_wait=%d", refill_wait)) refill_wait = 0;
    rand_seed(seed);
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check(!alloc_ready && !alloc_valid, "idle before start");

    // a pool at 0 never gives pointer 0; take most of it, return it all, take it again
    start_pool(29'd0, 29'd900);
    run(800, 100, 0);
    settle();
    check(allocs == 800, $sformatf("first allocations %0d", allocs));

    // Half a beat over whole beats is returned and then whole beats are taken
    // again, so neither a spill nor a refill leaves the cache on a beat edge.
    give(38 * BURST + BURST / 2);
    settle();
    check(spills_ok > 0, $sformatf("spills %0d after the frees", spills_ok));
    quiet("after the frees");
    take(20 * BURST);
    settle();
    check(refills_ok > 0, $sformatf("refills %0d after the allocations", refills_ok));
    quiet("after the allocations");
    run(3000, 0, 60);
    settle();
    check(owned_list.size() == 0, "every pointer returned");
    check(spills_ok > 0, $sformatf("spills %0d", spills_ok));
    run(2000, 60, 5);
    settle();
    check(refills_ok > 0, $sformatf("refills %0d", refills_ok));

    // random mix with the stack busy
    run(20000, 45, 45);
    settle();

    // a failed spill keeps its pointers and goes again
    wr_fail_next = 2;
    run(1500, 0, 80);
    settle();
    check(spill_errs_seen == 2, $sformatf("spill errors seen %0d", spill_errs_seen));
    check(wr_fail_next == 0, "spill errors used");

    // a refill read that fails once is retried; one that fails twice is skipped
    fail_reads_once = 1;
    run(3000, 70, 0);
    settle();
    check(fail_reads_once == 0, "single refill error used");
    check(lost_events == 0 && model_lost == 0, "a retried refill loses nothing");
    check(refill_errs_seen == 1, $sformatf("refill errors reported %0d after one error response",
                                           refill_errs_seen));
    run(1000, 0, 90);
    settle();
    check(stack_written_top > 0, "stack holds beats before the double error");
    fail_reads_twice = 1;
    run(3000, 70, 0);
    settle();
    check(lost_events == 1 && model_lost == BURST, $sformatf("lost events %0d lost %0d", lost_events, model_lost));
    check(refill_errs_seen == 3, $sformatf("refill errors reported %0d after three error responses",
                                           refill_errs_seen));

    // drain: everything the model counts as free can be taken, and nothing more
    ready_pct = 100;
    run(20000, 100, 0);
    settle();
    check(model_free == 0 && free_count == 0, $sformatf("pool drained, model %0d", model_free));
    check(!alloc_valid, "nothing offered once drained");
    check(owned_list.size() + model_lost == 900 - 1, $sformatf("owned %0d lost %0d", owned_list.size(), model_lost));

    // a pool away from 0 starts at its base
    start_pool(29'd5000, 29'd300);
    check(alloc_valid && alloc_ptr == 29'd5000, "first pointer is the pool base");
    run(400, 100, 0);
    settle();
    check(owned_list.size() == 300 && !alloc_valid, "whole pool taken");
    run(2000, 30, 40);
    settle();

    // rows fill while refills are out
    if (refill_wait > 0) begin
      ready_pct = 70;
      start_pool(29'd20000, 29'd3000);
      run(1200, 100, 0);
      settle();
      run(3000, 0, 100);
      settle();
      check(owned_list.size() == 0 && stack_written_top > 0, "pool returned to the stack");

      // The refill answers are held back by refill_wait cycles, and the host
      // takes pointers past the refill and then returns them all at once, so
      // the rows fill while the refills are out.
      read_wait = refill_wait;
      for (int round = 0; round < FILL_ROUNDS; round++) begin
        int unsigned held_before;
        held_before = held_cycles;
        pop_pct  = 100;
        free_pct = 0;
        wait_refills(1'b1, 2000, $sformatf("refill sent in round %0d", round));
        run(120 + 40 * round, 100, 0);
        run(refill_wait + 500, 0, 100);
        wait_refills(1'b0, 4 * refill_wait, $sformatf("refills answered in round %0d", round));
        run(1000, 0, 100);
        settle();
        check(owned_list.size() == 0, $sformatf("pointers returned in round %0d", round));
        if (held_cycles > held_before) held_rounds++;
      end
      read_wait = 0;
      check(held_rounds == FILL_ROUNDS, $sformatf("rows full with refills out in %0d of %0d rounds",
                                                  held_rounds, FILL_ROUNDS));

      ready_pct = 100;
      run(8000, 100, 0);
      settle();
      check(model_free == 0 && free_count == 0 && !alloc_valid,
            $sformatf("pool drained after the refill rounds, model %0d", model_free));
      check(owned_list.size() == 3000, $sformatf("owned %0d of 3000", owned_list.size()));
      $display("rows full with refills out: %0d cycles in %0d of %0d rounds", held_cycles, held_rounds,
               FILL_ROUNDS);
    end

    $display("allocs %0d, frees %0d, spills %0d, refills %0d", allocs, frees, spills_ok, refills_ok);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "imc_alloc unit test failed");
    end
    $finish;
  end

endmodule
