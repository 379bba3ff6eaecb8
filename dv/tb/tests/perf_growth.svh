// 2:1 reads to writes on 128 IDs, and a set share of the writes grow their line
task automatic test_perf_growth();
  longint unsigned pages;
  int unsigned value;
  counters_t at_start;
  counters_t at_end;
  longint unsigned lines;
  pages = 64;
  if ($value$plusargs("FOOTPRINT=%d", value)) begin
    pages = value;
  end
  perf_setup();
  fill_pages(0, pages, '{10, 30, 20, 15, 15, 10}, 64);
  wait_quiet(4000);

  dram.clear_counters();
  take_counters(at_start);
  host.clear_stats();
  mix_writes = 0;
  mix_grown = 0;
  host_stalls_start();
  mix_traffic(0, pages, txns, 67, 10);
  wait_quiet(20000);
  take_counters(at_end);
  print_counters("growth", at_start, at_end);
  host_stalls_print("growth");
  print_model_beats("growth");
  lines = counter_delta(at_start, at_end, "STAT_HOST_RD_LINES") +
          counter_delta(at_start, at_end, "STAT_HOST_WR_LINES");
  $display("growth: %0d of %0d writes grew their line (%0.3f), memory model %0.3f beats per line",
           mix_grown, mix_writes, real'(mix_grown) / real'(mix_writes),
           model_beats_per_line(lines));
  check(mix_writes != 0 && real'(mix_grown) / real'(mix_writes) >= 0.08,
        "at least 8% of writes grew their line");

  // a run that sets MIN_REPACKS must reach repacks at their steady rate, so that the extra
  // traffic holds their cost and not only that of inflations
  if ($value$plusargs("MIN_REPACKS=%d", value)) begin
    check(counter_delta(at_start, at_end, "STAT_REPACKS") >= value,
          $sformatf("%0d repacks in the window, at least %0d", counter_delta(at_start, at_end,
                    "STAT_REPACKS"), value));
  end
  report_perf("growth_lines_per_cycle", mix_rate(), 0.75, 0);
  report_perf("growth_extra_traffic", extra_traffic(at_start, at_end), 0.25, 1);
  report_share("growth_grown_writes", mix_grown, mix_writes);
  readback_at_end = 1;
  $display("simulated cycles %0d", cycle);
endtask
