// a repack command whose own lookup hits, and whose repack reads then meet a failed fill: both
// engines are busy with long growth repacks when the command orders its page, reads of other pages
// of the page's set push its entry out while the command waits for an engine, and every read of
// the entry in memory fails
task automatic test_repack_fill_error();
  logic [31:0] status;
  longint unsigned first[string];
  longint unsigned last[string];
  longint unsigned page;
  longint unsigned big_pages[2];
  longint unsigned start;
  longint unsigned rd_errors;
  longint unsigned repacks_before;
  longint unsigned writes_before;
  int unsigned written_back;
  int unsigned latency[2];
  string names[$];
  imc_entry_t stored;
  page = 300;
  big_pages = '{310, 311};
  names = '{"STAT_REPACKS", "STAT_REPACK_ABORTS", "STAT_XB_REPACK_WR", "STAT_DRAM_ERRORS"};
  placement_begin();

  // the page: lines of one to seven buckets, a tight repack saves its dead slots; two full pages of
  // seven-bucket lines, one to a block, whose growth repacks write all 64 blocks
  for (int l = 0; l < 64; l++) begin
    serial_wr(page, l, line_of_size(1 + tb_rand_range(6)));
  end
  foreach (big_pages[i]) begin
    for (int l = 0; l < 64; l++) begin
      serial_wr(big_pages[i], l, line_of_size(7));
    end
  end
  expect_entries("written");

  // three raw rewrites inflate the page and leave its entry cached and dirty
  for (int l = 0; l < 3; l++) begin
    serial_wr(page, 5 * l + 2, line_of_size(8));
  end
  stored = imc_ref_model_pkg::page_state(page).entry;

  // slow memory stretches the growth repacks, eight reads at a time, far more than the fills of
  // the reads that push the entry out
  latency = '{dram.lat_min, dram.lat_max};
  dram.lat_min = 200;
  dram.lat_max = 260;
  dram.log_writes = 1;
  dram.block_writes.delete();
  dram.inject(0, meta_block + page, meta_block + page + 1, -1, 1000);
  clear_errors();
  foreach (names[i]) begin
    read_stat(names[i], first[names[i]]);
  end
  rd_errors = dram.rd_err_count;
  repacks_before = imc_ref_model_pkg::repacks;
  writes_before = imc_ref_model_pkg::repack_writes;

  // a raw write to each full page defers, and both engines take their growth repacks
  foreach (big_pages[i]) begin
    wr(8'(i), line_addr(big_pages[i], 5), line_of_size(8));
  end
  wait_idle();
  foreach (big_pages[i]) begin
    count_ops(big_pages[i], 1);
  end
  check(imc_ref_model_pkg::deferrals == 2, "model: both raw writes defer");

  // the command's lookup hits the cached entry; 23 pages of the same bank and set are read before
  // an engine is free
  apb_write("CMD_PAGE", 32'(page));
  apb_write("CMD_COUNT", 32'd1);
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_REPACK"));
  start = cycle;
  for (int k = 1; k < 24; k++) begin
    rd(8'(k), line_addr(page + 512 * k, 0));
  end
  while (!dram.block_writes.exists(meta_block + page) && cycle - start < 20000) begin
    @(posedge clk);
  end
  written_back = cycle - start;
  read_stat("STAT_REPACKS", last["STAT_REPACKS"]);
  $display("repack_fill_error: entry written back %0d cycles after GO, %0d growth repacks ended",
           written_back, last["STAT_REPACKS"] - first["STAT_REPACKS"]);
  check(dram.block_writes.exists(meta_block + page), "the entry was pushed out of the cache");
  wait_idle();
  start = cycle;
  do begin
    repeat (8) @(posedge clk);
    apb_read("CMD_STATUS", status);
  end while ((status & rv("CMD_STATUS_DONE")) == 0 && cycle - start < 60000);
  apb_write("CMD_STATUS", rv("CMD_STATUS_DONE") | rv("CMD_STATUS_ERROR") |
                          rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_SKIPPED"));
  void'(imc_ref_model_pkg::run_queued());
  imc_ref_model_pkg::repack_fill_failed(page);

  // the command ends with ERROR, neither skipped nor refused; the page's repack ends with nothing
  // written and is not started again, the growth repacks finish
  check((status & rv("CMD_STATUS_DONE")) != 0 && (status & rv("CMD_STATUS_ERROR")) != 0 &&
        (status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack command on page %0d ends with ERROR alone, status %0h", page, status));
  expect_cause("IRQ_CMD_DONE");
  expect_log("ERR_KIND_META_FILL", 1, page);
  repeat (4000) @(posedge clk);
  foreach (names[i]) begin
    read_stat(names[i], last[names[i]]);
  end
  check(last["STAT_REPACKS"] - first["STAT_REPACKS"] == imc_ref_model_pkg::repacks - repacks_before,
        $sformatf("REPACKS up by %0d, model %0d", last["STAT_REPACKS"] - first["STAT_REPACKS"],
                  imc_ref_model_pkg::repacks - repacks_before));
  check(last["STAT_REPACK_ABORTS"] - first["STAT_REPACK_ABORTS"] == 1,
        $sformatf("REPACK_ABORTS up by %0d for the page's failed fill",
                  last["STAT_REPACK_ABORTS"] - first["STAT_REPACK_ABORTS"]));
  check(last["STAT_XB_REPACK_WR"] - first["STAT_XB_REPACK_WR"] ==
        imc_ref_model_pkg::repack_writes - writes_before,
        $sformatf("XB_REPACK_WR up by %0d, the growth repacks write %0d",
                  last["STAT_XB_REPACK_WR"] - first["STAT_XB_REPACK_WR"],
                  imc_ref_model_pkg::repack_writes - writes_before));
  check(last["STAT_DRAM_ERRORS"] - first["STAT_DRAM_ERRORS"] == dram.rd_err_count - rd_errors &&
        dram.rd_err_count > rd_errors,
        $sformatf("DRAM_ERRORS up by %0d, memory gave %0d errors",
                  last["STAT_DRAM_ERRORS"] - first["STAT_DRAM_ERRORS"],
                  dram.rd_err_count - rd_errors));
  expect_placement_stats();

  // with its entry readable again the page reads and is stored as before
  dram.clear_rules();
  dram.lat_min = latency[0];
  dram.lat_max = latency[1];
  dram.log_writes = 0;
  for (int l = 0; l < 64; l++) begin
    rd(8'(l), line_addr(page, l));
  end
  wait_idle();
  expect_entries("after the failed repack");
  check(imc_ref_model_pkg::page_state(page).entry == stored, "model: the page is unchanged");

  // and the same command now repacks it
  run_command(rv("CMD_KIND_REPACK"), page, 1, status);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED") |
                   rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack of page %0d without error or skip, status %0h", page, status));
  check(imc_ref_model_pkg::command_repack(page), "model: the tight repack changes the page");
  wait_quiet(500);
  expect_placement_stats();
  expect_entries("repacked");
  readback_at_end = 1;
  walk_at_end = 1;
endtask
