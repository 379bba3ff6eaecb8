task automatic test_stats();
  traffic_t t;
  dram.clear_counters();
  t = default_traffic();
  t.pages = 128;
  t.bad_pct = 3;
  t.oob_pct = 2;
  traffic(t, txns);
  wait_quiet(2000);
  check_stats(0);
  stats_bounds();
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  meta_walk(1);
  check_stats(1);
  stats_bounds();
endtask
