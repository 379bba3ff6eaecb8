// line 0 of the page rewritten raw; its reclaim reads the page and leaves it
task automatic no_gain_reclaim(input longint unsigned page);
  longint unsigned reads_before;
  longint unsigned reads_after;
  read_stat("STAT_XB_REPACK_RD", reads_before);
  serial_wr(page, 0, line_of_size(8));
  repeat (2000) @(posedge clk);
  read_stat("STAT_XB_REPACK_RD", reads_after);
  check(reads_after > reads_before,
        $sformatf("the reclaim of page %0d read it (XB_REPACK_RD %0d to %0d)", page, reads_before,
                  reads_after));
  check(imc_ref_model_pkg::in_list(imc_ref_model_pkg::no_gain, page),
        $sformatf("model: page %0d gave nothing back", page));
endtask

// the list of pages whose reclaim gave nothing back forgets its oldest page when it is full, even
// after a page has left the list and a newer one has taken its place
task automatic test_reclaim_list_age();
  longint unsigned first[$];
  longint unsigned group[$];
  longint unsigned left_page;
  longint unsigned young_page;
  longint unsigned new_page;
  longint unsigned oldest_page;
  longint unsigned reads_before;
  longint unsigned reads_after;
  placement_begin();

  // pages of one-bucket lines, one chunk each, with reclaim already on
  fill_pool_to(low_wm - 1);
  first = '{640, 641, 642, 643, 644, 645, 646, 647};
  left_page = first[0];
  oldest_page = first[1];
  young_page = 648;
  new_page = 649;
  group = first;
  group.push_back(young_page);
  group.push_back(new_page);
  write_rows(group, 64, 1);
  expect_placement_stats();

  // an inflated line makes a page a candidate whose tight layout needs the two chunks it holds
  foreach (first[i]) begin
    no_gain_reclaim(first[i]);
  end
  check(imc_ref_model_pkg::no_gain.size() == 8, "model: eight pages remembered");
  expect_placement_stats();

  // a repack command swaps the entry of the first page, so the list holds seven
  page_command("CMD_KIND_REPACK", left_page, 1);
  check(imc_ref_model_pkg::command_repack(left_page), "model: the repack command swaps the entry");
  wait_quiet(500);
  check(!imc_ref_model_pkg::in_list(imc_ref_model_pkg::no_gain, left_page),
        "model: the swapped page has left the list");
  expect_placement_stats();

  // one page fills the list again and the next must push out the oldest
  no_gain_reclaim(young_page);
  no_gain_reclaim(new_page);
  check(imc_ref_model_pkg::in_list(imc_ref_model_pkg::no_gain, young_page) &&
        !imc_ref_model_pkg::in_list(imc_ref_model_pkg::no_gain, oldest_page),
        "model: the oldest page is forgotten, the young one kept");
  expect_placement_stats();

  // the oldest page was forgotten and is taken again, which gives nothing back, so the next
  // oldest is forgotten in its place
  read_stat("STAT_XB_REPACK_RD", reads_before);
  serial_wr(oldest_page, 5, line_of_size(8));
  repeat (2000) @(posedge clk);
  read_stat("STAT_XB_REPACK_RD", reads_after);
  check(reads_after > reads_before,
        $sformatf("page %0d forgotten and taken again, XB_REPACK_RD %0d to %0d", oldest_page,
                  reads_before, reads_after));
  expect_placement_stats();

  // the young page is still remembered
  check(imc_ref_model_pkg::in_list(imc_ref_model_pkg::no_gain, young_page),
        $sformatf("model: page %0d still remembered", young_page));
  read_stat("STAT_XB_REPACK_RD", reads_before);
  serial_wr(young_page, 5, line_of_size(8));
  repeat (3000) @(posedge clk);
  read_stat("STAT_XB_REPACK_RD", reads_after);
  check(reads_after == reads_before,
        $sformatf("page %0d still remembered, XB_REPACK_RD %0d to %0d", young_page, reads_before,
                  reads_after));
  expect_placement_stats();

  read_lines_of(group);
  expect_entries("end");
  meta_walk(1);
  expect_placement_stats();
  readback_at_end = 1;
endtask
