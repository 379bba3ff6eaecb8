// a host size of one page: page 1 and the last page of the 512 GiB space get DECERR with no
// memory access, a stream on page 0 prefetches nothing past the host size, and page commands take
// page 0 alone
task automatic test_one_page();
  logic [31:0] status;
  longint unsigned top_page;
  longint unsigned lines_before;
  longint unsigned fills;
  longint unsigned memory_beats;
  top_page = 64'h7ff_ffff;
  check(host_pages == 1, $sformatf("run with +HOST_PAGES=1, HOST_PAGES is %0d", host_pages));
  expect_stat("STAT_XB_INIT", 1);
  dram.clear_counters();
  placement_begin();

  // page 0 written line by line, its entry cached from the first write
  for (int l = 0; l < 64; l++) begin
    serial_wr(0, l, line_of_size(1 + tb_rand_range(7)));
  end
  read_lines_of('{0});

  // reads and writes past the host size, at page 1 and at the top of the space, touch no memory
  read_stat("STAT_HOST_RD_LINES", lines_before);
  memory_beats = dram.reads_total + dram.writes_total;
  rd(8'd1, line_addr(1, 0));
  rd(8'd2, line_addr(top_page, 60), 3);
  wr(8'd3, line_addr(1, 5), gen_line(DC_SMALL));
  wr(8'd4, line_addr(top_page, 63), gen_line(DC_RANDOM));
  touched_pages.delete(1);
  touched_pages.delete(top_page);
  wait_idle();
  check(host.decerr_beats == 5 && host.b_decerr == 2,
        $sformatf("%0d DECERR read beats of 5, %0d DECERR write responses of 2",
                  host.decerr_beats, host.b_decerr));
  check(dram.reads_total + dram.writes_total == memory_beats,
        $sformatf("%0d memory beats for requests past the host size",
                  dram.reads_total + dram.writes_total - memory_beats));
  expect_stat("STAT_HOST_RD_LINES", lines_before);

  // hits on lines 0 and 32 would prefetch pages 3 and 2, which lie past the host size
  read_stat("STAT_XB_META_FILL", fills);
  rd(8'd5, line_addr(0, 0));
  rd(8'd6, line_addr(0, 32));
  wait_quiet(500);
  expect_stat("STAT_XB_META_FILL", fills);

  // commands on page 0 are taken, ranges past it rejected
  run_command(rv("CMD_KIND_REPACK"), 0, 2, status);
  check((status & rv("CMD_STATUS_REJECTED")) != 0, $sformatf("repack of pages 0 and 1, %0h",
                                                             status));
  run_command(rv("CMD_KIND_ZERO"), 1, 1, status);
  imc_ref_model_pkg::command_refused(1);
  check((status & rv("CMD_STATUS_REJECTED")) != 0, $sformatf("zero of page 1, %0h", status));
  for (int l = 0; l < 3; l++) begin
    serial_wr(0, 20 * l + 3, line_of_size(8));
  end
  run_command(rv("CMD_KIND_REPACK"), 0, 1, status);
  check((status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_ERROR"))) == 0,
        $sformatf("repack of page 0, %0h", status));
  void'(imc_ref_model_pkg::command_repack(0));
  wait_quiet(500);
  expect_placement_stats();
  read_lines_of('{0});
  run_command(rv("CMD_KIND_DISCARD"), 0, 1, status);
  imc_ref_model_pkg::command_end(0);
  check((status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_ERROR"))) == 0,
        $sformatf("discard of page 0, %0h", status));
  expect_placement_stats();
  read_lines_of('{0});
  check_stats(0);
  readback_at_end = 1;
endtask
