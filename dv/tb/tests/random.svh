task automatic test_random();
  traffic_t t;
  dram.clear_counters();
  t = default_traffic();
  t.pages = 256;
  t.bad_pct = 3;
  t.oob_pct = 2;
  host.r_ready_rate = 80;
  host.b_ready_rate = 80;
  dram.ar_ready_rate = 90;
  dram.r_valid_rate = 90;
  dram.aw_ready_rate = 90;
  dram.w_ready_rate = 90;
  traffic(t, txns);
  wait_quiet(2000);

  // counters exact where the model predicts them and bounded elsewhere, before and after the
  // readback and the walk
  check_stats(0);
  stats_bounds();
  readback();
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  meta_walk(1);
  check_stats(1);
  stats_bounds();
endtask
