// single-line reads of eight compressed pages, pushed as fast as the host port takes them, while
// the memory accepts addresses and data in 30% of cycles and answers after 1 to 20 cycles
task automatic test_small_read_flood();
  localparam int unsigned PAGES = 8;
  localparam int unsigned READS = 3000;
  longint unsigned first_page;
  longint unsigned checks_before;
  longint unsigned start;
  longint unsigned page;
  int unsigned line;
  check(DUT_CFG.mem_read_queue == 8 && DUT_CFG.read_trackers == 48,
        "the block is built with the small configuration");
  first_page = 16;

  // every line of the pages holds 1 to 7 buckets
  for (longint unsigned p = first_page; p < first_page + PAGES; p++) begin
    for (int unsigned l = 0; l < LINES_PER_PAGE; l++) begin
      throttle(64);
      wr(8'(l), line_addr(p, l), line_of_size(1 + tb_rand_range(6)));
    end
  end
  wait_quiet(1000);

  // slow, out-of-order memory
  dram.ar_ready_rate = 30;
  dram.aw_ready_rate = 30;
  dram.w_ready_rate = 30;
  dram.lat_min = 1;
  dram.lat_max = 20;
  dram.wlat_min = 1;
  dram.wlat_max = 20;

  // the whole flood is queued at once, so a read is presented as soon as the last one is taken
  host.clear_stats();
  checks_before = host.data_checks;
  start = cycle;
  for (int unsigned n = 0; n < READS; n++) begin
    page = first_page + tb_rand_range(PAGES - 1);
    line = tb_rand_range(LINES_PER_PAGE - 1);
    rd(8'(tb_rand_range(IDS - 1)), line_addr(page, line));
  end
  wait_idle(60000);
  check(host.rd_done == READS,
        $sformatf("%0d of %0d reads answered", host.rd_done, READS));
  check(host.data_checks - checks_before == READS,
        $sformatf("%0d of %0d reads compared with the model", host.data_checks - checks_before,
                  READS));
  $display("small_read_flood: %0d reads in %0d cycles, slowest %0d cycles", READS,
           cycle - start, host.latency_max);

  dram.ar_ready_rate = 100;
  dram.aw_ready_rate = 100;
  dram.w_ready_rate = 100;
  dram.lat_min = 60;
  dram.lat_max = 120;
  dram.wlat_min = 20;
  dram.wlat_max = 60;
  readback_at_end = 1;
endtask
