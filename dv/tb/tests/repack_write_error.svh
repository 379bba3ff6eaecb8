// the first write of a repack fails: the repack aborts and the page stays as it was
task automatic test_repack_write_error();
  logic [31:0] status;
  longint unsigned page;
  longint unsigned aborts;
  longint unsigned value;
  longint unsigned start;
  int unsigned failed_before;
  imc_entry_t entry_before;
  imc_entry_t entry_after;
  page = 970;
  write_serial(page, 0, 64, DC_SMALL);

  // three inflated lines, below the background threshold, so only the command repacks
  write_serial(page, 0, 1, DC_RANDOM);
  write_serial(page, 2, 1, DC_RANDOM);
  write_serial(page, 4, 1, DC_RANDOM);
  wait_quiet(2000);
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  entry_before = imc_entry_t'(dram.peek(meta_block + page));
  clear_errors();
  read_stat("STAT_REPACK_ABORTS", aborts);
  failed_before = dram.wr_err_count;
  dram.clear_counters();
  dram.inject_region(2, REG_POOL, 1, 1000);
  apb_write("CMD_PAGE", 32'(page));
  apb_write("CMD_COUNT", 1);
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_REPACK"));
  start = cycle;
  do begin
    repeat (8) @(posedge clk);
    apb_read("CMD_STATUS", status);
  end while ((status & rv("CMD_STATUS_DONE")) == 0 && cycle - start < 30000);
  check((status & rv("CMD_STATUS_DONE")) != 0, "repack command ends");
  check((status & rv("CMD_STATUS_ERROR")) != 0,
        $sformatf("failed repack sets CMD_STATUS.ERROR, status %0h", status));
  apb_write("CMD_STATUS", rv("CMD_STATUS_DONE") | rv("CMD_STATUS_ERROR"));
  wait_quiet(1000);
  dram.clear_rules();
  check(dram.wr_err_count == failed_before + 1, "one repack write failed");
  read_stat("STAT_REPACK_ABORTS", value);
  check(value > aborts, $sformatf("REPACK_ABORTS %0d, was %0d", value, aborts));
  read_stat("STAT_REPACKS", value);
  $display("repack command: REPACKS %0d, repack beats %0d read %0d written", value,
           dram.rd_beats[REG_POOL], dram.wr_beats[REG_POOL]);
  read_stat("STAT_INFLATIONS", value);
  $display("repack command: INFLATIONS %0d", value);
  expect_cause("IRQ_REPACK_ERR");
  expect_log("ERR_KIND_REPACK_WR", 1, page);
  for (int l = 0; l < 64; l++) begin
    rd(8'(l % 32), line_addr(page, l));
  end
  wait_idle();

  // the aborted repack leaves the entry as it was, pointers included
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  entry_after = imc_entry_t'(dram.peek(meta_block + page));
  check(entry_after == entry_before, $sformatf("entry unchanged by the aborted repack: %0h, was %0h",
                                               entry_after, entry_before));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
