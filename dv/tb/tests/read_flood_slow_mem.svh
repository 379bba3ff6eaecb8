// single-line reads of eight compressed pages in every cycle the host port takes AR, while the
// memory takes AR, AW and W in 30% of cycles and answers after 1 to 20 cycles
task automatic test_read_flood_slow_mem();
  longint unsigned checks_before;
  longint unsigned slverr_before;
  longint unsigned decerr_before;
  longint unsigned start;
  slow_mem_check_config();
  slow_mem_fill(SLOW_MEM_FIRST_PAGE, SLOW_MEM_PAGES);

  // flood
  slow_mem_on();
  host.clear_stats();
  checks_before = host.data_checks;
  slverr_before = host.slverr_beats;
  decerr_before = host.decerr_beats;
  start = cycle;
  $display("read_flood_slow_mem: flood from cycle %0d", start);
  slow_mem_watch_start();
  slow_mem_reads(SLOW_MEM_FIRST_PAGE, SLOW_MEM_PAGES, txns);
  wait_idle(SLOW_MEM_LIMIT);
  slow_mem_watch_on = 0;

  slow_mem_reads_done("read_flood_slow_mem", txns, checks_before, slverr_before, decerr_before);
  check(slow_mem_ar_gaps == 0,
        $sformatf("AR presented in every cycle the port was ready, %0d cycles without",
                  slow_mem_ar_gaps));
  $display("read_flood_slow_mem: %0d reads in %0d cycles, slowest %0d cycles", txns,
           cycle - start, host.latency_max);

  slow_mem_off();
  readback_at_end = 1;
endtask
