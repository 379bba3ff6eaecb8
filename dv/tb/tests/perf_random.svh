task automatic test_perf_random();
  counters_t at_start;
  counters_t at_end;
  imc_probe_pkg::op_totals_t ops_start;
  perf_setup();
  fill_pages(0, 2048, '{10, 30, 20, 15, 15, 10}, 64);
  wait_quiet(4000);

  // random reads within 8 MiB
  take_counters(at_start);
  ops_start = imc_probe_pkg::totals;
  host.clear_stats();
  mix_traffic(0, 2048, txns, 100, -1);
  wait_quiet(2000);
  take_counters(at_end);
  print_counters("random_read", at_start, at_end);
  report_ops("random_read", ops_start, at_start, at_end);
  report_perf("random_read_lines_per_cycle",
              window_rate(host.r_beats, host.first_r_cycle, host.last_r_cycle), 0.90, 0);

  // two reads per write, data drawn from the image mix
  take_counters(at_start);
  ops_start = imc_probe_pkg::totals;
  host.clear_stats();
  mix_writes = 0;
  mix_grown = 0;
  mix_traffic(0, 2048, txns, 67, -1);
  wait_quiet(2000);
  take_counters(at_end);
  print_counters("mix_2to1", at_start, at_end);
  report_ops("mix_2to1", ops_start, at_start, at_end);
  report_perf("mix_2to1_lines_per_cycle", mix_rate(), 0.85, 0);
  report_share("mix_2to1_grown_writes", mix_grown, mix_writes);
  $display("simulated cycles %0d", cycle);
endtask
