  localparam longint unsigned SWEEP_PAGES = 8192;

  bit readback_at_end;
  bit walk_at_end;

  function automatic logic [MAX_BEATS-1:0][DATA_W-1:0] class_beats(input data_class_e cls);
    logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
    for (int b = 0; b < MAX_BEATS; b++) begin
      beats[b] = gen_line(cls);
    end
    return beats;
  endfunction

  // whole pages written in 256-byte bursts
  task automatic fill_pages(input longint unsigned first, input longint unsigned pages,
                            input int unsigned weights[DATA_CLASSES], input int unsigned ids);
    logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
    logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
    int unsigned n;
    n = 0;
    strbs = '1;
    for (longint unsigned p = first; p < first + pages; p++) begin
      touched_pages[p] = 1;
      for (int unsigned l = 0; l < 64; l += 4) begin
        for (int b = 0; b < MAX_BEATS; b++) begin
          beats[b] = gen_line(pick_class(weights));
        end
        throttle(96);
        host.push_write(8'(n % ids), line_addr(p, l), 3, beats, strbs);
        n++;
      end
    end
  endtask

  task automatic cycle_line(input longint unsigned page, input int unsigned line);
    data_class_e seq[8];
    seq = '{DC_ZERO, DC_SMALL, DC_RANDOM, DC_ZERO, DC_POINTER, DC_RANDOM, DC_SMALL, DC_DOUBLE};
    for (int s = 0; s < 8; s++) begin
      wr(8'(s), line_addr(page, line), gen_line(seq[s]));
      rd(8'(s + 8), line_addr(page, line));
      wait_idle();
    end
  endtask

  // performance

  task automatic perf_setup();
    host.bound = 200000;
    host.r_ready_rate = 100;
    host.b_ready_rate = 100;
    dram.ar_ready_rate = 100;
    dram.aw_ready_rate = 100;
    dram.w_ready_rate = 100;
    dram.r_valid_rate = 100;
    dram.b_valid_rate = 100;
  endtask

  task automatic perf_reads(input string name, input longint unsigned pages,
                            input int unsigned rd_pct, input real target);
    traffic_t t;
    real rate;
    longint unsigned start;
    t = default_traffic();
    t.page_lo = 0;
    t.pages = pages;
    t.rd_pct = rd_pct;
    t.partial_pct = 0;
    t.burst_pct = 0;
    t.ids = 128;
    t.max_out = 250;
    wait_quiet(2000);
    host.clear_stats();
    start = cycle;
    traffic(t, txns);
    wait_idle();
    rate = real'(host.r_beats + host.w_beats) /
           real'(((host.last_r_cycle > host.last_w_cycle) ? host.last_r_cycle :
                  host.last_w_cycle) - host.first_ar_cycle + 1);
    if (rd_pct == 100) begin
      rate = real'(host.r_beats) / real'(host.last_r_cycle - host.first_r_cycle + 1);
    end
    report_perf(name, rate, target, 0);
  endtask

  task automatic expect_stat(input string name, input longint unsigned expected);
    longint unsigned value;
    read_stat(name, value);
    check(value == expected, $sformatf("%s reads %0d, model %0d", name, value, expected));
  endtask

  // counters that the model predicts exactly, with the memory model's beat counts counted
  // from the end of initialization
  task automatic check_stats(input bit after_walk);
    longint unsigned alloc;
    longint unsigned freed;
    longint unsigned mapped;
    longint unsigned owned;
    logic [31:0] free_count;
    imc_entry_t entry;
    bit holds;
    expect_stat("STAT_HOST_RD_TXNS", imc_ref_model_pkg::rd_txns);
    expect_stat("STAT_HOST_WR_TXNS", imc_ref_model_pkg::wr_txns);
    expect_stat("STAT_HOST_RD_LINES", imc_ref_model_pkg::lines_read);
    expect_stat("STAT_HOST_WR_LINES", imc_ref_model_pkg::lines_written);
    expect_stat("STAT_PARTIAL_WRITES", imc_ref_model_pkg::partial_lines);
    expect_stat("STAT_COMP_BYTES", imc_ref_model_pkg::comp_bytes);
    expect_stat("STAT_COMP_LINES", imc_ref_model_pkg::comp_lines);
    expect_stat("STAT_DRAM_ERRORS", 0);
    expect_stat("STAT_XB_INIT", host_pages);
    expect_stat("STAT_XB_META_FILL", dram.rd_beats[REG_META]);
    expect_stat("STAT_XB_META_WB", dram.wr_beats[REG_META]);
    expect_stat("STAT_XB_ALLOC", dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK]);
    check(dram.rd_beats[REG_OTHER] + dram.wr_beats[REG_OTHER] == 0,
          $sformatf("%0d memory beats outside the three regions",
                    dram.rd_beats[REG_OTHER] + dram.wr_beats[REG_OTHER]));
    if (after_walk) begin
      read_stat("STAT_CHUNKS_ALLOC", alloc);
      read_stat("STAT_CHUNKS_FREED", freed);
      read_stat("STAT_MAPPED_PAGES", mapped);
      owned = 0;
      foreach (touched_pages[page]) begin
        entry = imc_entry_t'(dram.peek(meta_block + page));
        holds = 0;
        for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
          if (entry.chunk[c] != 0) begin
            owned++;
            holds = 1;
          end
        end
        if (holds) begin
          mapped--;
        end
      end
      check(mapped == 0, "MAPPED_PAGES equals the pages whose entry holds a chunk");
      check(alloc - freed == owned, $sformatf("CHUNKS_ALLOC %0d - CHUNKS_FREED %0d = owned %0d",
                                              alloc, freed, owned));
      apb_read("FREE_COUNT", free_count);
      check(free_count == pool_chunks - (alloc - freed),
            $sformatf("FREE_COUNT %0d = POOL_CHUNKS - allocated", free_count));
    end
  endtask

  // tests
  `include "tests/smoke.svh"
  `include "tests/random.svh"
  `include "tests/hazards.svh"
  `include "tests/id_order.svh"
  `include "tests/appends.svh"
  `include "tests/append_lines.svh"
  `include "tests/inflation.svh"
  `include "tests/growth.svh"
  `include "tests/partial_zero.svh"
  `include "tests/errors.svh"
  `include "tests/commands.svh"
  `include "tests/reset_mid.svh"
  `include "tests/first_cycle.svh"
  `include "tests/backpressure.svh"
  `include "tests/raw_after_write.svh"
  `include "tests/perf_common.svh"
  `include "tests/perf_random.svh"
  `include "tests/perf_sweep.svh"
  `include "tests/perf_growth.svh"
  `include "tests/perf_latency.svh"
  `include "tests/grow_evict.svh"
  `include "tests/meta_fill_race.svh"
  `include "tests/meta_update_bypass.svh"
  `include "tests/meta_victim_update.svh"
  `include "tests/meta_wake_race.svh"
  `include "tests/mem_reserved_room.svh"
  `include "tests/deferral_discard.svh"
  `include "tests/crit_discard_chain.svh"
  `include "tests/soak.svh"
  `include "tests/stats.svh"
  `include "tests/perf_ecr.svh"
  `include "tests/init_fail.svh"
  `include "tests/capacity.svh"
  `include "tests/ecc_inject.svh"
  `include "tests/meta_wb_error.svh"
  `include "tests/spill_error.svh"
  `include "tests/init_error.svh"
  `include "tests/crit_discard.svh"
  `include "tests/refill_error.svh"
  `include "tests/repack_read_error.svh"
  `include "tests/repack_write_error.svh"
  `include "tests/partial_vs_discard.svh"
  `include "tests/repack_common.svh"
  `include "tests/repack_reuse.svh"
  `include "tests/background_repack.svh"
  `include "tests/repack_cursors.svh"
  `include "tests/wb_error_append.svh"
  `include "tests/repack_command.svh"
  `include "tests/stats_exact.svh"
  `include "tests/crit_repack.svh"
  `include "tests/capacity_repack.svh"

  task automatic run_test(input string name);
    fork
      os_agent();
    join_none
    if (name == "capacity") begin
      pool_chunks = 1024;
      low_wm = 256;
      crit_wm = 16;
    end
    if (name == "spill_error" || name == "refill_error") begin
      pool_chunks = 1024;
      low_wm = 64;
      crit_wm = 16;
    end
    if (name == "crit_discard" || name == "crit_discard_chain") begin
      pool_chunks = 62;
      low_wm = 24;
      crit_wm = 16;
    end
    if (name == "background_repack") begin
      repack_setting = 32'h103;
    end
    if (name == "capacity_repack") begin
      pool_chunks = 640;
      low_wm = 96;
      crit_wm = 32;
    end
    if (name == "crit_repack") begin
      pool_chunks = 128;
      low_wm = 48;
      crit_wm = 32;
      repack_setting = 32'hf00;
    end
    if (name != "first_cycle" && name != "init_fail" && name != "init_error") begin
      bring_up();
    end
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "hazards": test_hazards();
      "id_order": test_id_order();
      "appends": test_appends();
      "inflation": test_inflation();
      "append_lines": test_append_lines();
      "growth": test_growth();
      "partial_zero": test_partial_zero();
      "errors": test_errors();
      "commands": test_commands();
      "reset_mid": test_reset_mid();
      "first_cycle": test_first_cycle();
      "backpressure": test_backpressure();
      "raw_after_write": test_raw_after_write();
      "perf_random": test_perf_random();
      "perf_sweep": test_perf_sweep();
      "perf_growth": test_perf_growth();
      "perf_latency": test_perf_latency();
      "grow_evict": test_grow_evict();
      "meta_fill_race": test_meta_fill_race();
      "meta_update_bypass": test_meta_update_bypass();
      "meta_victim_update": test_meta_victim_update();
      "meta_wake_race": test_meta_wake_race();
      "mem_reserved_room": test_mem_reserved_room();
      "deferral_discard": test_deferral_discard();
      "crit_discard_chain": test_crit_discard_chain();
      "soak": test_soak();
      "stats": test_stats();
      "perf_ecr": test_perf_ecr();
      "init_fail": test_init_fail();
      "capacity": test_capacity();
      "ecc_inject": test_ecc_inject();
      "meta_wb_error": test_meta_wb_error();
      "spill_error": test_spill_error();
      "init_error": test_init_error();
      "crit_discard": test_crit_discard();
      "refill_error": test_refill_error();
      "repack_read_error": test_repack_read_error();
      "repack_write_error": test_repack_write_error();
      "partial_vs_discard": test_partial_vs_discard();
      "repack_reuse": test_repack_reuse();
      "background_repack": test_background_repack();
      "repack_cursors": test_repack_cursors();
      "wb_error_append": test_wb_error_append();
      "repack_command": test_repack_command();
      "stats_exact": test_stats_exact();
      "crit_repack": test_crit_repack();
      "capacity_repack": test_capacity_repack();
      default: check(0, $sformatf("unknown test %s", name));
    endcase
    if (readback_at_end || walk_at_end) begin
      wait_idle();
      readback();
    end
    if (walk_at_end) begin
      evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
      meta_walk(1);
    end
  endtask
