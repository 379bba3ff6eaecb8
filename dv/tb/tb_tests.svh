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

  // counters that depend on timing, against the bounds the traffic sets
  task automatic stats_bounds();
    longint unsigned value[string];
    string names[$];
    logic [31:0] setting;
    longint unsigned threshold;
    longint unsigned ops;
    names = '{"STAT_HOST_RD_LINES", "STAT_HOST_WR_LINES", "STAT_PARTIAL_WRITES", "STAT_FWD_READS",
              "STAT_INFLATIONS", "STAT_DEFERRALS", "STAT_REPACKS", "STAT_REPACK_ABORTS",
              "STAT_META_HITS", "STAT_META_MISSES", "STAT_META_FILLS", "STAT_META_WRITEBACKS",
              "STAT_XB_META_FILL", "STAT_XB_META_WB", "STAT_XB_RMW_READ", "STAT_XB_REPACK_RD",
              "STAT_XB_REPACK_WR", "STAT_COMP_LINES", "STAT_ECC_CORRECTED", "STAT_ECC_UNCORRECTED",
              "STAT_UNREADABLE", "STAT_RECLAIMS"};
    foreach (names[i]) begin
      read_stat(names[i], value[names[i]]);
    end
    apb_read("REPACK", setting);
    threshold = longint'(setting & rv("REPACK_INFL_THRESHOLD"));

    // reads from pending writes, and placements by inflation or deferral, come from counted lines
    check(value["STAT_FWD_READS"] <= value["STAT_HOST_RD_LINES"],
          $sformatf("FWD_READS %0d within %0d read lines", value["STAT_FWD_READS"],
                    value["STAT_HOST_RD_LINES"]));
    check(value["STAT_INFLATIONS"] + value["STAT_DEFERRALS"] <= value["STAT_HOST_WR_LINES"],
          $sformatf("INFLATIONS %0d + DEFERRALS %0d within %0d write lines",
                    value["STAT_INFLATIONS"], value["STAT_DEFERRALS"],
                    value["STAT_HOST_WR_LINES"]));

    // with no command and no error, every repack follows a deferral or a threshold crossing
    check(value["STAT_REPACKS"] <= value["STAT_DEFERRALS"] +
                                   ((threshold == 0) ? 0 : value["STAT_INFLATIONS"] / threshold),
          $sformatf("REPACKS %0d within %0d deferrals and %0d inflations", value["STAT_REPACKS"],
                    value["STAT_DEFERRALS"], value["STAT_INFLATIONS"]));
    check(value["STAT_REPACK_ABORTS"] == 0,
          $sformatf("REPACK_ABORTS %0d with a full pool", value["STAT_REPACK_ABORTS"]));

    // every fill and writeback is at least one beat
    check(value["STAT_META_FILLS"] <= value["STAT_XB_META_FILL"],
          $sformatf("META_FILLS %0d, metadata read beats %0d", value["STAT_META_FILLS"],
                    value["STAT_XB_META_FILL"]));
    check(value["STAT_META_WRITEBACKS"] <= value["STAT_XB_META_WB"],
          $sformatf("META_WRITEBACKS %0d, metadata write beats %0d", value["STAT_META_WRITEBACKS"],
                    value["STAT_XB_META_WB"]));
    // the traffic writes no line without a strobe, so every counted write line is an op
    ops = value["STAT_HOST_RD_LINES"] - value["STAT_FWD_READS"] + value["STAT_HOST_WR_LINES"];
    check(value["STAT_META_HITS"] >= ops,
          $sformatf("META_HITS %0d, at least one for each of %0d ops", value["STAT_META_HITS"],
                    ops));

    // pool beats are host lines, partial-write reads and repack beats, and nothing else
    check(value["STAT_XB_RMW_READ"] <= value["STAT_PARTIAL_WRITES"],
          $sformatf("XB_RMW_READ %0d within %0d partial writes", value["STAT_XB_RMW_READ"],
                    value["STAT_PARTIAL_WRITES"]));
    check(value["STAT_XB_RMW_READ"] + value["STAT_XB_REPACK_RD"] <= dram.rd_beats[REG_POOL] &&
          dram.rd_beats[REG_POOL] <= value["STAT_XB_RMW_READ"] + value["STAT_XB_REPACK_RD"] +
                                      value["STAT_HOST_RD_LINES"],
          $sformatf("pool reads %0d against XB_RMW_READ %0d, XB_REPACK_RD %0d and %0d read lines",
                    dram.rd_beats[REG_POOL], value["STAT_XB_RMW_READ"],
                    value["STAT_XB_REPACK_RD"], value["STAT_HOST_RD_LINES"]));
    check(value["STAT_XB_REPACK_WR"] <= dram.wr_beats[REG_POOL] &&
          dram.wr_beats[REG_POOL] <= value["STAT_XB_REPACK_WR"] + value["STAT_HOST_WR_LINES"],
          $sformatf("pool writes %0d against XB_REPACK_WR %0d and %0d write lines",
                    dram.wr_beats[REG_POOL], value["STAT_XB_REPACK_WR"],
                    value["STAT_HOST_WR_LINES"]));
    check(value["STAT_COMP_LINES"] <= value["STAT_HOST_WR_LINES"], "COMP_LINES within write lines");

    // no error is injected and the pool never runs low, so these stay 0; META_MISSES has no bound
    // that holds whatever the timing, and is only printed
    check(value["STAT_ECC_CORRECTED"] == 0 && value["STAT_ECC_UNCORRECTED"] == 0,
          $sformatf("ECC_CORRECTED %0d and ECC_UNCORRECTED %0d with no injection",
                    value["STAT_ECC_CORRECTED"], value["STAT_ECC_UNCORRECTED"]));
    check(value["STAT_UNREADABLE"] == 0, $sformatf("UNREADABLE %0d with no memory error",
                                                   value["STAT_UNREADABLE"]));
    check(value["STAT_RECLAIMS"] == 0, $sformatf("RECLAIMS %0d with the pool never low",
                                                 value["STAT_RECLAIMS"]));
    $display("stats: META_HITS %0d, META_MISSES %0d, META_FILLS %0d, REPACKS %0d",
             value["STAT_META_HITS"], value["STAT_META_MISSES"], value["STAT_META_FILLS"],
             value["STAT_REPACKS"]);
  endtask

  // tests
  `TB_TEST_FILE(smoke)
  `TB_TEST_FILE(random)
  `TB_TEST_FILE(hazards)
  `TB_TEST_FILE(id_order)
  `TB_TEST_FILE(appends)
  `TB_TEST_FILE(append_lines)
  `TB_TEST_FILE(inflation)
  `TB_TEST_FILE(growth)
  `TB_TEST_FILE(partial_zero)
  `TB_TEST_FILE(errors)
  `TB_TEST_FILE(commands)
  `TB_TEST_FILE(reset_mid)
  `TB_TEST_FILE(first_cycle)
  `TB_TEST_FILE(backpressure)
  `TB_TEST_FILE(raw_after_write)
  `include "tests/perf_common.svh"
  `include "tests/op_window.svh"
  `TB_TEST_FILE(perf_random)
  `TB_TEST_FILE(perf_sweep)
  `TB_TEST_FILE(perf_sweep_fit)
  `TB_TEST_FILE(perf_growth)
  `TB_TEST_FILE(perf_latency)
  `TB_TEST_FILE(grow_evict)
  `TB_TEST_FILE(meta_fill_race)
  `TB_TEST_FILE(meta_update_bypass)
  `TB_TEST_FILE(meta_victim_update)
  `TB_TEST_FILE(meta_wake_race)
  `TB_TEST_FILE(mem_reserved_room)
  `TB_TEST_FILE(deferral_discard)
  `TB_TEST_FILE(crit_discard_chain)
  `TB_TEST_FILE(soak)
  `TB_TEST_FILE(stats)
  `TB_TEST_FILE(perf_ecr)
  `TB_TEST_FILE(init_fail)
  `TB_TEST_FILE(capacity)
  `TB_TEST_FILE(ecc_inject)
  `TB_TEST_FILE(ecc_inject_rearm)
  `TB_TEST_FILE(meta_wb_error)
  `TB_TEST_FILE(spill_error)
  `TB_TEST_FILE(init_error)
  `TB_TEST_FILE(crit_discard)
  `TB_TEST_FILE(refill_error)
  `TB_TEST_FILE(repack_read_error)
  `TB_TEST_FILE(repack_write_error)
  `TB_TEST_FILE(partial_vs_discard)
  `include "tests/repack_common.svh"
  `TB_TEST_FILE(repack_reuse)
  `TB_TEST_FILE(background_repack)
  `TB_TEST_FILE(repack_cursors)
  `TB_TEST_FILE(wb_error_append)
  `TB_TEST_FILE(repack_command)
  `TB_TEST_FILE(stats_exact)
  `TB_TEST_FILE(crit_repack)
  `TB_TEST_FILE(capacity_repack)
  `TB_TEST_FILE(reclaim)
  `TB_TEST_FILE(reclaim_no_gain)
  `TB_TEST_FILE(reclaim_poisoned)
  `TB_TEST_FILE(reclaim_deferral)
  `TB_TEST_FILE(reclaim_list_age)
  `TB_TEST_FILE(pending_fill)
  `TB_TEST_FILE(repack_fill_error)
  `TB_TEST_FILE(client_errors)
  `TB_TEST_FILE(watermarks)
  `TB_TEST_FILE(command_edges)
  `TB_TEST_FILE(alloc_order)
  `TB_TEST_FILE(command_errors)
  `TB_TEST_FILE(registers)
  `TB_TEST_FILE(crit_command)
  `TB_TEST_FILE(repack_range_error)
  `TB_TEST_FILE(crit_wait)
  `TB_TEST_FILE(one_page)
  `TB_TEST_FILE(invalid_modes)
  `TB_TEST_FILE(victim_fill_error)
  `TB_TEST_FILE(perf_random_large)
  `TB_TEST_FILE(mshr_full)
  `TB_TEST_FILE(prefetch_random)
  `TB_TEST_FILE(stress)
  `TB_TEST_FILE(err_log_saturation)
  `TB_TEST_FILE(tag_flip_refill)
  `TB_TEST_FILE(repack_race)
  `TB_TEST_FILE(zero_repack)
  `TB_TEST_FILE(deferral_repack)
  `TB_TEST_FILE(repack_go_window)
  `TB_TEST_FILE(repack_room_wait)
  `TB_TEST_FILE(burst_shapes)
  `TB_TEST_FILE(same_cycle)
  `TB_TEST_FILE(growth_history)
  `TB_TEST_FILE(crit_repack_wait)
  `TB_TEST_FILE(crit_zero_burst)
  `TB_TEST_FILE(deferral_read_order)
  `TB_TEST_FILE(ecc_repair_count)
  `TB_TEST_FILE(poison_report_pair)
  `TB_TEST_FILE(prefetch_recent_lru)
  `TB_TEST_FILE(deferral_read_order_mix)
  `TB_TEST_FILE(prefetch_refresh)
  `TB_TEST_FILE(ecc_count_busy)
  `TB_TEST_FILE(ecc_double_positions)
  `TB_TEST_FILE(poison_report_hold)
  `TB_TEST_FILE(command_read_window)
  `include "tests/bank_wait_common.svh"
  `TB_TEST_FILE(bank_wait_mix)
  `TB_TEST_FILE(bank_wait_ecc)
  `TB_TEST_FILE(bank_wait_repack)
  `TB_TEST_FILE(bank_wait_reset)
  `TB_TEST_FILE(bank_wait_quiet)
  `TB_TEST_FILE(bank_wait_prefetch)
  `TB_TEST_FILE(bank_wait_command)
  `TB_TEST_FILE(bank_wait_share)
  `TB_TEST_FILE(bank_wait_engine)
  `TB_TEST_FILE(bank_wait_fill_error)
  `TB_TEST_FILE(small_read_flood)
  `TB_TEST_FILE(small_stack_settle)
  `TB_TEST_FILE(fwd_fill_error)
  `TB_TEST_FILE(fwd_poisoned)
  `TB_TEST_FILE(wb_buffer_hits)
  `TB_TEST_FILE(refill_error_retry)
  `TB_TEST_FILE(crit_read_wait)
  `include "tests/slow_mem_common.svh"
  `TB_TEST_FILE(read_flood_slow_mem)
  `TB_TEST_FILE(mixed_slow_mem)
  `TB_TEST_FILE(read_flood_stall)

  task automatic run_test(input string name);
    fork
      os_agent();
    join_none
    repack_setting = rv("REPACK_RESET");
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
    if (name == "crit_discard" || name == "crit_discard_chain" || name == "crit_wait" ||
        name == "crit_repack_wait" || name == "crit_zero_burst") begin
      pool_chunks = 62;
      low_wm = 24;
      crit_wm = 16;
    end
    if (name == "background_repack") begin
      repack_setting = 32'h103;
    end
    if (name == "repack_reuse") begin
      repack_setting = 32'h104;
    end
    if (name == "growth_history") begin
      repack_setting = 32'h100;
    end
    if (name == "capacity_repack") begin
      pool_chunks = 640;
      low_wm = 96;
      crit_wm = 32;
    end
    if (name == "crit_repack" || name == "crit_command" || name == "deferral_read_order") begin
      pool_chunks = 128;
      low_wm = 33;
      crit_wm = 32;
      repack_setting = 32'hf00;
    end
    if (name == "crit_read_wait") begin
      pool_chunks = 128;
      low_wm = 33;
      crit_wm = 32;
      repack_setting = 32'hf00;
    end
    if (name == "reclaim" || name == "reclaim_no_gain" || name == "reclaim_poisoned" ||
        name == "reclaim_deferral" || name == "reclaim_list_age") begin
      pool_chunks = 256;
      low_wm = 64;
      crit_wm = 16;
      repack_setting = (name == "reclaim") ? 32'hf02 : 32'h100;
    end
    if (name == "alloc_order" || name == "refill_error_retry") begin
      pool_chunks = 1024;
      low_wm = 64;
      crit_wm = 16;
    end
    if (name == "small_stack_settle") begin
      pool_chunks = 768;
      low_wm = 64;
      crit_wm = 16;
    end
    if (name == "watermarks") begin
      pool_chunks = 36;
      low_wm = 40;
      crit_wm = 20;
    end
    if (name != "first_cycle" && name != "init_fail" && name != "init_error" &&
        name != "watermarks" && name != "registers") begin
      bring_up();
    end
    case (name)
      `TB_TEST_CASE(smoke)
      `TB_TEST_CASE(random)
      `TB_TEST_CASE(hazards)
      `TB_TEST_CASE(id_order)
      `TB_TEST_CASE(appends)
      `TB_TEST_CASE(inflation)
      `TB_TEST_CASE(append_lines)
      `TB_TEST_CASE(growth)
      `TB_TEST_CASE(partial_zero)
      `TB_TEST_CASE(errors)
      `TB_TEST_CASE(commands)
      `TB_TEST_CASE(reset_mid)
      `TB_TEST_CASE(first_cycle)
      `TB_TEST_CASE(backpressure)
      `TB_TEST_CASE(raw_after_write)
      `TB_TEST_CASE(perf_random)
      `TB_TEST_CASE(perf_sweep)
      `TB_TEST_CASE(perf_sweep_fit)
      `TB_TEST_CASE(perf_growth)
      `TB_TEST_CASE(perf_latency)
      `TB_TEST_CASE(grow_evict)
      `TB_TEST_CASE(meta_fill_race)
      `TB_TEST_CASE(meta_update_bypass)
      `TB_TEST_CASE(meta_victim_update)
      `TB_TEST_CASE(meta_wake_race)
      `TB_TEST_CASE(mem_reserved_room)
      `TB_TEST_CASE(deferral_discard)
      `TB_TEST_CASE(crit_discard_chain)
      `TB_TEST_CASE(soak)
      `TB_TEST_CASE(stats)
      `TB_TEST_CASE(perf_ecr)
      `TB_TEST_CASE(init_fail)
      `TB_TEST_CASE(capacity)
      `TB_TEST_CASE(ecc_inject)
      `TB_TEST_CASE(ecc_inject_rearm)
      `TB_TEST_CASE(meta_wb_error)
      `TB_TEST_CASE(spill_error)
      `TB_TEST_CASE(init_error)
      `TB_TEST_CASE(crit_discard)
      `TB_TEST_CASE(refill_error)
      `TB_TEST_CASE(repack_read_error)
      `TB_TEST_CASE(repack_write_error)
      `TB_TEST_CASE(partial_vs_discard)
      `TB_TEST_CASE(repack_reuse)
      `TB_TEST_CASE(background_repack)
      `TB_TEST_CASE(repack_cursors)
      `TB_TEST_CASE(wb_error_append)
      `TB_TEST_CASE(repack_command)
      `TB_TEST_CASE(stats_exact)
      `TB_TEST_CASE(crit_repack)
      `TB_TEST_CASE(capacity_repack)
      `TB_TEST_CASE(reclaim)
      `TB_TEST_CASE(reclaim_no_gain)
      `TB_TEST_CASE(reclaim_poisoned)
      `TB_TEST_CASE(reclaim_deferral)
      `TB_TEST_CASE(reclaim_list_age)
      `TB_TEST_CASE(pending_fill)
      `TB_TEST_CASE(repack_fill_error)
      `TB_TEST_CASE(client_errors)
      `TB_TEST_CASE(watermarks)
      `TB_TEST_CASE(command_edges)
      `TB_TEST_CASE(alloc_order)
      `TB_TEST_CASE(command_errors)
      `TB_TEST_CASE(registers)
      `TB_TEST_CASE(crit_command)
      `TB_TEST_CASE(repack_range_error)
      `TB_TEST_CASE(crit_wait)
      `TB_TEST_CASE(one_page)
      `TB_TEST_CASE(invalid_modes)
      `TB_TEST_CASE(victim_fill_error)
      `TB_TEST_CASE(perf_random_large)
      `TB_TEST_CASE(mshr_full)
      `TB_TEST_CASE(prefetch_random)
      `TB_TEST_CASE(stress)
      `TB_TEST_CASE(err_log_saturation)
      `TB_TEST_CASE(tag_flip_refill)
      `TB_TEST_CASE(repack_race)
      `TB_TEST_CASE(zero_repack)
      `TB_TEST_CASE(deferral_repack)
      `TB_TEST_CASE(repack_go_window)
      `TB_TEST_CASE(repack_room_wait)
      `TB_TEST_CASE(burst_shapes)
      `TB_TEST_CASE(same_cycle)
      `TB_TEST_CASE(growth_history)
      `TB_TEST_CASE(crit_repack_wait)
      `TB_TEST_CASE(crit_zero_burst)
      `TB_TEST_CASE(deferral_read_order)
      `TB_TEST_CASE(ecc_repair_count)
      `TB_TEST_CASE(poison_report_pair)
      `TB_TEST_CASE(prefetch_recent_lru)
      `TB_TEST_CASE(deferral_read_order_mix)
      `TB_TEST_CASE(prefetch_refresh)
      `TB_TEST_CASE(ecc_count_busy)
      `TB_TEST_CASE(ecc_double_positions)
      `TB_TEST_CASE(poison_report_hold)
      `TB_TEST_CASE(command_read_window)
      `TB_TEST_CASE(bank_wait_mix)
      `TB_TEST_CASE(bank_wait_ecc)
      `TB_TEST_CASE(bank_wait_repack)
      `TB_TEST_CASE(bank_wait_reset)
      `TB_TEST_CASE(bank_wait_quiet)
      `TB_TEST_CASE(bank_wait_prefetch)
      `TB_TEST_CASE(bank_wait_command)
      `TB_TEST_CASE(bank_wait_share)
      `TB_TEST_CASE(bank_wait_engine)
      `TB_TEST_CASE(bank_wait_fill_error)
      `TB_TEST_CASE(small_read_flood)
      `TB_TEST_CASE(small_stack_settle)
      `TB_TEST_CASE(fwd_fill_error)
      `TB_TEST_CASE(fwd_poisoned)
      `TB_TEST_CASE(wb_buffer_hits)
      `TB_TEST_CASE(refill_error_retry)
      `TB_TEST_CASE(crit_read_wait)
      `TB_TEST_CASE(read_flood_slow_mem)
      `TB_TEST_CASE(mixed_slow_mem)
      `TB_TEST_CASE(read_flood_stall)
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
