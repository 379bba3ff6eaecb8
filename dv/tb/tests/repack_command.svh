// the repack command on one page and on a range, with a skipped page and host traffic
task automatic test_repack_command();
  logic [31:0] status;
  logic [31:0] value;
  longint unsigned repacks;
  longint unsigned page;
  int unsigned stray;
  imc_entry_t entry;
  int unsigned delay;
  placement_begin();

  // rejected commands touch nothing
  run_command(3, 340, 1, status);
  check((status & rv("CMD_STATUS_REJECTED")) != 0, $sformatf("kind 3 rejected, %0h", status));
  run_command(rv("CMD_KIND_REPACK"), 340, 0, status);
  check((status & rv("CMD_STATUS_REJECTED")) != 0, $sformatf("count 0 rejected, %0h", status));
  run_command(rv("CMD_KIND_REPACK"), host_pages - 1, 2, status);
  check((status & rv("CMD_STATUS_REJECTED")) != 0,
        $sformatf("range past HOST_PAGES rejected, %0h", status));

  // 340 and 343 hold inflated lines, 341 is tight already and 342 is zero
  for (page = 340; page < 344; page++) begin
    if (page != 342) begin
      for (int l = 0; l < 64; l++) begin
        serial_wr(page, l, line_of_size(1 + tb_rand_range(6)));
      end
    end
  end
  for (int l = 0; l < 3; l++) begin
    serial_wr(340, 5 * l + 2, line_of_size(8));
  end
  serial_wr(343, 1, line_of_size(8));
  serial_wr(343, 30, line_of_size(8));
  expect_entries("written");

  // the fill of 343 fails, so the range ends with ERROR and 343 is skipped
  clear_errors();
  dram.inject(0, meta_block + 343, meta_block + 344, 1, 1000);
  run_command(rv("CMD_KIND_REPACK"), 340, 4, status);
  dram.clear_rules();
  check((status & rv("CMD_STATUS_ERROR")) != 0 && (status & rv("CMD_STATUS_REJECTED")) == 0,
        $sformatf("range with a failed fill ends with ERROR, status %0h", status));
  check((status & rv("CMD_STATUS_SKIPPED")) != 0,
        $sformatf("the tight page and the zero page are skipped, status %0h", status));
  expect_log("ERR_KIND_META_FILL", 1, 343);
  expect_cause("IRQ_CMD_DONE");
  void'(imc_ref_model_pkg::command_repack(340));
  void'(imc_ref_model_pkg::command_repack(341));
  void'(imc_ref_model_pkg::command_repack(342));
  wait_quiet(500);
  expect_placement_stats();
  expect_entries("range repacked");

  // the skipped page alone
  run_command(rv("CMD_KIND_REPACK"), 343, 1, status);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED") |
                   rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack of page 343 without error or skip, status %0h", status));
  void'(imc_ref_model_pkg::command_repack(343));
  wait_quiet(500);
  expect_placement_stats();
  expect_entries("page repacked");
  for (page = 340; page < 344; page++) begin
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
  end
  wait_idle();

  // writes whose B came before GO are ordered before the repack, so none stays inflated
  imc_ref_model_pkg::placement_on = 0;
  fill_pages(344, 2, '{10, 60, 10, 10, 5, 5}, 16);
  wait_idle();
  for (int l = 0; l < 6; l++) begin
    wr(8'(l), line_addr(344, 4 * l), gen_line(DC_RANDOM));
    wr(8'(l + 8), line_addr(345, 4 * l), gen_line(DC_RANDOM));
  end
  wait_idle();
  run_command(rv("CMD_KIND_REPACK"), 344, 2, status);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
        $sformatf("repack of pages 344 and 345 without error, status %0h", status));
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  stray = 0;
  for (page = 344; page < 346; page++) begin
    entry = imc_entry_t'(dram.peek(meta_block + page));
    for (int l = 0; l < 64; l++) begin
      if (entry.code[l] >= 9) begin
        stray++;
      end
    end
    if (entry.dead != '0) begin
      stray++;
    end
  end
  check(stray == 0, $sformatf("%0d inflated lines or dead slots left after the command", stray));

  // the command races reads, partial writes and growth on the same pages
  for (int round = 0; round < 6; round++) begin
    traffic_t t;
    t = default_traffic();
    t.page_lo = 344;
    t.pages = 2;
    t.partial_pct = 30;
    t.weights = '{10, 30, 10, 10, 30, 10};
    // the start is drawn ahead, because only one branch of the fork may draw
    delay = tb_rand_range(300);
    fork
      traffic(t, 150);
      begin
        repeat (delay) @(posedge clk);
        run_command(rv("CMD_KIND_REPACK"), 344, 2, status);
        check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
              $sformatf("repack under traffic without error, status %0h", status));
      end
    join
  end
  wait_idle();
  read_stat("STAT_REPACKS", repacks);
  $display("repack command: REPACKS %0d", repacks);
  apb_read("CMD_STATUS", value);
  check((value & rv("CMD_STATUS_BUSY")) == 0, "no command busy at the end");
  readback_at_end = 1;
  walk_at_end = 1;
endtask
