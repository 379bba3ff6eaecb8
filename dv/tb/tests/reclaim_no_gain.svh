// a page whose reclaim gives nothing back is not taken again until a repack or a zero-page
// command replaces its entry, and the block remembers eight such pages
task automatic test_reclaim_no_gain();
  longint unsigned group[$];
  longint unsigned reads_before;
  longint unsigned reads_after;
  placement_begin();

  // the pool below LOW_WM before any candidate exists, so reclaim is on and waits
  fill_pool_to(low_wm - 1);
  group = '{600, 601, 602, 603, 604, 605, 606, 607, 608};
  write_rows(group, 64, 1);
  expect_placement_stats();

  // one inflated line makes each page a candidate in turn; its tight layout needs two chunks, as
  // many as the page holds, so the reclaim reads the page and leaves it, and the ninth page
  // pushes the first out of the remembered eight
  foreach (group[i]) begin
    read_stat("STAT_XB_REPACK_RD", reads_before);
    serial_wr(group[i], 0, line_of_size(8));
    repeat (2000) @(posedge clk);
    read_stat("STAT_XB_REPACK_RD", reads_after);
    check(reads_after > reads_before,
          $sformatf("the reclaim of page %0d read it (XB_REPACK_RD %0d to %0d)", group[i],
                    reads_before, reads_after));
  end
  expect_placement_stats();

  // a remembered page is not read again when a write inflates another line
  read_stat("STAT_XB_REPACK_RD", reads_before);
  serial_wr(601, 5, line_of_size(8));
  repeat (3000) @(posedge clk);
  read_stat("STAT_XB_REPACK_RD", reads_after);
  check(reads_after == reads_before,
        $sformatf("page 601 not taken again, XB_REPACK_RD %0d to %0d", reads_before, reads_after));
  expect_placement_stats();

  // the forgotten page is taken again
  read_stat("STAT_XB_REPACK_RD", reads_before);
  serial_wr(600, 5, line_of_size(8));
  repeat (2000) @(posedge clk);
  read_stat("STAT_XB_REPACK_RD", reads_after);
  check(reads_after > reads_before,
        $sformatf("page 600 taken again, XB_REPACK_RD %0d to %0d", reads_before, reads_after));
  expect_placement_stats();

  // a repack command replaces the entry of 602 and a zero-page command clears 603, so both are
  // candidates again, and each reclaim now gives back a chunk
  read_stat("STAT_XB_REPACK_RD", reads_before);
  serial_wr(602, 5, line_of_size(8));
  repeat (2000) @(posedge clk);
  read_stat("STAT_XB_REPACK_RD", reads_after);
  check(reads_after == reads_before,
        $sformatf("page 602 not taken before the command, XB_REPACK_RD %0d to %0d", reads_before,
                  reads_after));
  page_command("CMD_KIND_REPACK", 602, 1);
  void'(imc_ref_model_pkg::command_repack(602));
  wait_quiet(500);
  serial_wr(602, 9, line_of_size(8));
  check(imc_ref_model_pkg::reclaims == 1, "model: the reclaim of 602 swaps its entry");
  expect_placement_stats();
  page_command("CMD_KIND_ZERO", 603, 1);
  wait_quiet(500);
  serial_wr(603, 0, line_of_size(1));
  serial_wr(603, 1, line_of_size(1));
  serial_wr(603, 0, line_of_size(8));
  check(imc_ref_model_pkg::reclaims == 2, "model: the reclaim of 603 swaps its entry");
  expect_placement_stats();

  read_lines_of(group);
  expect_entries("end");
  meta_walk(1);
  expect_placement_stats();
  readback_at_end = 1;
endtask
