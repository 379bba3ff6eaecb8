// both repack engines hold growth repacks that ended for lack of chunks at the critical watermark
// when a repack command is given; an engine gives its repack up and takes the command, which
// ends, and once software has discarded pages the growth repacks finish and every line reads as
// written
task automatic test_crit_command();
  logic [31:0] status;
  longint unsigned growth_pages[2];
  longint unsigned page;
  longint unsigned first_filler;
  longint unsigned aborts_before;
  longint unsigned aborts;
  longint unsigned repacks_before;
  longint unsigned repacks;
  longint unsigned start;
  growth_pages = '{360, 361};
  page = 365;
  placement_begin();

  // the command's page: 32 lines of seven buckets, one to a block, rewritten as one-bucket lines in
  // their slots, so a tight repack needs one chunk where the page holds four and the page is never
  // a reclaim candidate
  for (int l = 0; l < 32; l++) begin
    serial_wr(page, l, line_of_size(7));
  end
  for (int l = 0; l < 32; l++) begin
    serial_wr(page, l, line_of_size(1));
  end

  // the growth pages: one chunk of one-bucket lines and a zero line, with all seven inflation
  // blocks in use, so with MODE_SLACK 15 a growth repack goes uniform with B 8 and needs six chunks
  // more than it frees; their tight layout needs the two chunks they hold, so a reclaim skips them
  foreach (growth_pages[i]) begin
    for (int l = 0; l < 63; l++) begin
      serial_wr(growth_pages[i], l, line_of_size(1));
    end
    for (int k = 0; k < 7; k++) begin
      serial_wr(growth_pages[i], 2 * k, line_of_size(8));
    end
  end
  expect_entries("written");

  // one-chunk filler pages take the pool to the critical watermark
  first_filler = filler_page;
  fill_pool_to(crit_wm);
  settle_repacks();
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) != 0, $sformatf("pool critical, STATUS %0h", status));

  // a raw write to each growth page defers; both repacks find the pool critical, end for lack of
  // chunks and wait on their engines
  read_stat("STAT_REPACK_ABORTS", aborts_before);
  read_stat("STAT_REPACKS", repacks_before);
  foreach (growth_pages[i]) begin
    wr(8'(i), line_addr(growth_pages[i], 14), line_of_size(8));
  end
  wait_idle();
  foreach (growth_pages[i]) begin
    count_ops(growth_pages[i], 1);
  end
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    read_stat("STAT_REPACK_ABORTS", aborts);
  end while (aborts < aborts_before + 2 && cycle - start < 20000);
  read_stat("STAT_REPACKS", repacks);
  check(aborts == aborts_before + 2 && repacks == repacks_before,
        $sformatf("both growth repacks ended for lack of chunks: REPACK_ABORTS +%0d, REPACKS +%0d",
                  aborts - aborts_before, repacks - repacks_before));

  imc_ref_model_pkg::repack_aborts += 2;

  // the repack command on the third page ends
  run_command(rv("CMD_KIND_REPACK"), page, 1, status, 40000);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED") |
                   rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack command with both engines waiting at critical, status %0h", status));

  // software discards the fillers; the growth repacks finish and every line reads back
  run_command(rv("CMD_KIND_DISCARD"), first_filler, filler_page - first_filler, status, 200000);
  for (longint unsigned p = first_filler; p < filler_page; p++) begin
    imc_ref_model_pkg::command_end(p);
    touched_pages.delete(p);
  end
  void'(imc_ref_model_pkg::command_repack(page));
  settle_repacks();
  expect_placement_stats(0);
  expect_entries("after the discards");
  readback_at_end = 1;
  walk_at_end = 1;
endtask
