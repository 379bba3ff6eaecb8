function automatic bit sweep_phase(input string phases, input string name);
  int start;
  start = 0;
  for (int i = 0; i <= phases.len(); i++) begin
    if (i == phases.len() || phases[i] == ",") begin
      if (phases.substr(start, i - 1) == name) begin
        return 1;
      end
      start = i + 1;
    end
  end
  return 0;
endfunction

task automatic report_meta(input string name, input real figure, input bit checked);
  if (checked) begin
    report_perf(name, figure, 0.08, 1);
  end else begin
    $display("PERF %s %0.3f (target checked in another run)", name, figure);
  end
endtask

// The metadata cache holds 4096 entries. Before each sweep shorter than 16384 pages it is
// filled with entries of other pages, dirty before the write sweeps and clean before the read
// sweep, so every fill of the sweep evicts one entry as it would deep into a long sweep. Twice
// the cache is used, because victims need not be taken in age order.
// +PHASES=new,read,overwrite picks the sweeps, which run in that order, and +PROGRESS=N prints
// the cycle count every N cycles, so that a run of hours can be timed while it goes on.
// +META_PHASES names the sweeps whose metadata figure is checked against its target (all by
// default); the figure of any other sweep is printed without a check, because another run of
// the list checks it
task automatic test_perf_sweep();
  longint unsigned pages;
  longint unsigned others;
  longint unsigned clean;
  longint unsigned grown;
  int unsigned value;
  counters_t at_start;
  counters_t at_end;
  imc_probe_pkg::op_totals_t ops_start;
  imc_probe_pkg::op_totals_t run_ops_start;
  counters_t run_start;
  real meta;
  bit prepare;
  string phases;
  string meta_phases;
  pages = 2048;
  if ($value$plusargs("SWEEP=%d", value)) begin
    pages = value;
  end
  phases = "new,read,overwrite";
  void'($value$plusargs("PHASES=%s", phases));
  meta_phases = phases;
  void'($value$plusargs("META_PHASES=%s", meta_phases));
  check(sweep_phase(phases, "new") || sweep_phase(phases, "read") ||
        sweep_phase(phases, "overwrite"), $sformatf("+PHASES=%s names a sweep", phases));
  if ($value$plusargs("PROGRESS=%d", value) && value > 0) begin
    fork
      forever begin
        repeat (value) @(posedge clk);
        $display("progress: cycle %0d", cycle);
        $fflush();
      end
    join_none
  end
  others = pages;
  clean = others + 9216;
  prepare = (pages < 16384);
  check(!prepare || clean + 9216 <= host_pages,
        $sformatf("%0d host pages hold the sweep", host_pages));
  perf_setup();
  take_counters(run_start);
  run_ops_start = imc_probe_pkg::totals;

  // new-page write sweep
  if (sweep_phase(phases, "new")) begin
    if (prepare) begin
      dirty_entries(others, 9216, 0);
    end
    dram.clear_counters();
    take_counters(at_start);
    ops_start = imc_probe_pkg::totals;
    host.clear_stats();
    fill_pages(0, pages, '{10, 30, 20, 15, 15, 10}, 64);
    wait_quiet(4000);
    take_counters(at_end);
    print_counters("write_sweep_new_pages", at_start, at_end);
    report_ops("write_sweep_new_pages", ops_start, at_start, at_end);
    print_model_beats("write_sweep_new_pages");
    report_perf("write_sweep_new_pages_lines_per_cycle",
                window_rate(host.w_beats, host.first_w_cycle, host.last_w_cycle), 0.85, 0);
    meta = meta_per_txn(at_start, at_end);
    check(counter_delta(at_start, at_end, "STAT_XB_META_FILL") == dram.rd_beats[REG_META] &&
          counter_delta(at_start, at_end, "STAT_XB_META_WB") == dram.wr_beats[REG_META],
          "metadata beats of the counters equal the memory model's");
    check_sweep_fills("write_sweep_new_pages", pages, at_start, at_end);
    report_meta("write_sweep_new_pages_meta_per_txn", meta, sweep_phase(meta_phases, "new"));
  end

  // read sweep
  if (sweep_phase(phases, "read")) begin
    if (prepare) begin
      clean_entries(clean, 9216);
    end
    dram.clear_counters();
    take_counters(at_start);
    ops_start = imc_probe_pkg::totals;
    host.clear_stats();
    read_pages(0, pages);
    wait_quiet(4000);
    take_counters(at_end);
    print_counters("read_sweep", at_start, at_end);
    report_ops("read_sweep", ops_start, at_start, at_end);
    print_model_beats("read_sweep");
    report_perf("read_sweep_lines_per_cycle",
                window_rate(host.r_beats, host.first_r_cycle, host.last_r_cycle), 0.85, 0);
    check(counter_delta(at_start, at_end, "STAT_XB_META_FILL") == dram.rd_beats[REG_META] &&
          counter_delta(at_start, at_end, "STAT_XB_META_WB") == dram.wr_beats[REG_META],
          "metadata beats of the counters equal the memory model's");
    check_sweep_fills("read_sweep", pages, at_start, at_end);
    report_meta("read_sweep_meta_per_txn", meta_per_txn(at_start, at_end),
                sweep_phase(meta_phases, "read"));
  end

  // overwrite sweep with new data of the same mix
  if (sweep_phase(phases, "overwrite")) begin
    if (prepare) begin
      dirty_entries(others, 9216, 1);
    end
    dram.clear_counters();
    take_counters(at_start);
    ops_start = imc_probe_pkg::totals;
    host.clear_stats();
    rewrite_pages(0, pages, '{10, 30, 20, 15, 15, 10}, 64, grown);
    wait_quiet(4000);
    take_counters(at_end);
    print_counters("overwrite_sweep", at_start, at_end);
    report_ops("overwrite_sweep", ops_start, at_start, at_end);
    print_model_beats("overwrite_sweep");
    report_perf("overwrite_sweep_lines_per_cycle",
                window_rate(host.w_beats, host.first_w_cycle, host.last_w_cycle), 0.85, 0);
    report_share("overwrite_sweep_grown_lines", grown, pages * 64);
    check(counter_delta(at_start, at_end, "STAT_XB_META_FILL") == dram.rd_beats[REG_META] &&
          counter_delta(at_start, at_end, "STAT_XB_META_WB") == dram.wr_beats[REG_META],
          "metadata beats of the counters equal the memory model's");
    check_sweep_fills("overwrite_sweep", pages, at_start, at_end);
    report_meta("overwrite_sweep_meta_per_txn", meta_per_txn(at_start, at_end),
                sweep_phase(meta_phases, "overwrite"));
  end

  // the whole run, whose cache fills between the sweeps miss on every page
  report_ops("sweep_run", run_ops_start, run_start, at_end);
  $display("simulated cycles %0d", cycle);
endtask
