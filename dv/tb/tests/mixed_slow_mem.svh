// random reads and writes on every ID over eight compressed pages, with bursts and partial
// writes, while the memory takes AR, AW and W in 30% of cycles and answers after 1 to 20 cycles
task automatic test_mixed_slow_mem();
  traffic_t t;
  longint unsigned checks_before;
  longint unsigned slverr_before;
  longint unsigned decerr_before;
  longint unsigned b_errors_before;
  longint unsigned start;
  slow_mem_check_config();
  slow_mem_fill(SLOW_MEM_FIRST_PAGE, SLOW_MEM_PAGES);

  t = default_traffic();
  t.page_lo = SLOW_MEM_FIRST_PAGE;
  t.pages = SLOW_MEM_PAGES;
  t.rd_pct = 60;
  t.ids = IDS;
  t.max_out = 250;

  // traffic
  slow_mem_on();
  host.clear_stats();
  checks_before = host.data_checks;
  slverr_before = host.slverr_beats;
  decerr_before = host.decerr_beats;
  b_errors_before = host.b_slverr + host.b_decerr;
  start = cycle;
  $display("mixed_slow_mem: traffic from cycle %0d", start);
  traffic(t, txns);
  wait_idle(SLOW_MEM_LIMIT);

  // every line of the pages is written, so every read beat is compared
  check(host.rd_done + host.wr_done == txns,
        $sformatf("mixed_slow_mem: %0d reads and %0d writes answered of %0d", host.rd_done,
                  host.wr_done, txns));
  check(host.data_checks - checks_before == host.r_beats,
        $sformatf("mixed_slow_mem: %0d of %0d read beats compared with the model",
                  host.data_checks - checks_before, host.r_beats));
  check(host.slverr_beats == slverr_before && host.decerr_beats == decerr_before &&
        host.b_slverr + host.b_decerr == b_errors_before,
        $sformatf("mixed_slow_mem: %0d SLVERR and %0d DECERR read beats, %0d error writes",
                  host.slverr_beats - slverr_before, host.decerr_beats - decerr_before,
                  host.b_slverr + host.b_decerr - b_errors_before));
  $display("mixed_slow_mem: %0d reads and %0d writes in %0d cycles, slowest read %0d cycles",
           host.rd_done, host.wr_done, cycle - start, host.latency_max);

  slow_mem_off();
  wait_quiet(4000);
  stats_bounds();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
