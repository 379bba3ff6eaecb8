// An overwrite sweep whose lines fit their slots. The image's entries are evicted by clean
// entries of other pages before the sweep, so every fill of the sweep evicts a clean entry, and
// the sweep's own entries are evicted after it, so that any writeback they cost is counted.
task automatic test_perf_sweep_fit();
  longint unsigned pages;
  longint unsigned grown;
  longint unsigned repeated;
  longint unsigned flush_writebacks;
  longint unsigned beats;
  longint unsigned txns;
  int unsigned value;
  counters_t at_start;
  counters_t at_end;
  counters_t after_flush;
  pages = 512;
  if ($value$plusargs("SWEEP=%d", value)) begin
    pages = value;
  end
  check(pages + 2 * 9216 <= host_pages, $sformatf("%0d host pages hold the sweep", host_pages));
  perf_setup();

  // image, then its entries evicted
  write_classed(0, pages, '{10, 30, 20, 15, 15, 10}, 64, 0, grown, repeated);
  wait_quiet(4000);
  clean_entries(pages, 9216);

  // rewrite with data of each line's class that fits its slot
  dram.clear_counters();
  take_counters(at_start);
  host.clear_stats();
  write_classed(0, pages, '{10, 30, 20, 15, 15, 10}, 64, 1, grown, repeated);
  wait_quiet(4000);
  take_counters(at_end);
  print_counters("fit_overwrite_sweep", at_start, at_end);
  print_model_beats("fit_overwrite_sweep");
  report_perf("fit_overwrite_sweep_lines_per_cycle",
              window_rate(host.w_beats, host.first_w_cycle, host.last_w_cycle), 0.85, 0);
  report_share("fit_overwrite_sweep_grown_lines", grown, pages * 64);
  report_share("fit_overwrite_sweep_repeated_lines", repeated, pages * 64);
  check(counter_delta(at_start, at_end, "STAT_XB_META_FILL") == dram.rd_beats[REG_META] &&
        counter_delta(at_start, at_end, "STAT_XB_META_WB") == dram.wr_beats[REG_META],
        "metadata beats of the counters equal the memory model's");
  check_sweep_fills("fit_overwrite_sweep", pages, at_start, at_end);

  // evict the sweep's entries and count their writebacks with the sweep
  clean_entries(pages + 9216, 9216);
  take_counters(after_flush);
  flush_writebacks = counter_delta(at_end, after_flush, "STAT_XB_META_WB");
  $display("COUNT fit_overwrite_sweep flush_meta_wb %0d", flush_writebacks);
  beats = counter_delta(at_start, at_end, "STAT_XB_META_FILL") +
          counter_delta(at_start, at_end, "STAT_XB_META_WB") + flush_writebacks;
  txns = counter_delta(at_start, at_end, "STAT_HOST_RD_TXNS") +
         counter_delta(at_start, at_end, "STAT_HOST_WR_TXNS");
  report_perf("fit_overwrite_sweep_meta_per_txn", (txns == 0) ? 0.0 : real'(beats) / real'(txns),
              0.08, 1);

  // the flush counts only if it took the sweep's entries out of the cache
  clean_entries(0, pages);
  take_counters(at_end);
  check(2 * counter_delta(after_flush, at_end, "STAT_META_FILLS") >= pages,
        $sformatf("%0d fills on reading the %0d swept pages after the flush",
                  counter_delta(after_flush, at_end, "STAT_META_FILLS"), pages));
  readback_at_end = 1;
  $display("simulated cycles %0d", cycle);
endtask
