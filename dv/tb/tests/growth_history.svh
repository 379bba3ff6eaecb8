// the growth history that lays a page out uniform with B 8 holds growth repacks only: a page with a
// repack command and then one growth repack gets the normal mode choice, and a page with two
// growth repacks gets B 8 on the second; background repacks are off, so every growth repack
// follows a deferral, and the pool is never low
task automatic test_growth_history();
  localparam longint unsigned COMMANDED = 420;
  localparam longint unsigned TWICE = 430;
  logic [31:0] status;
  longint unsigned repacks;
  placement_begin();
  read_stat("STAT_REPACKS", repacks);
  check(repacks == 0, $sformatf("no repack before the test, REPACKS %0d", repacks));

  // two-bucket lines pack four to a block, 16 blocks in two chunks
  for (int l = 0; l < 64; l++) begin
    serial_wr(COMMANDED, l, line_of_size(2));
    serial_wr(TWICE, l, line_of_size(2));
  end

  // a raw line 0 inflates, so the tight layout takes chunk 2 and frees chunk 7
  serial_wr(COMMANDED, 0, line_of_size(8));
  run_command(rv("CMD_KIND_REPACK"), COMMANDED, 1, status);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack command on page %0d neither skipped nor failed, status %0h", COMMANDED,
                  status));
  check(imc_ref_model_pkg::command_repack(COMMANDED),
        $sformatf("model repacks page %0d by the command", COMMANDED));
  wait_quiet(500);
  expect_stat("STAT_REPACKS", 1);

  // eight raw rewrites each: seven inflate and the eighth defers, so each page has one growth
  // repack
  grow_raw(COMMANDED, 1);
  grow_raw(TWICE, 1);
  expect_stat("STAT_REPACKS", 3);
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  expect_mode(COMMANDED, MODE_PACKED, "after a repack command and one growth repack");
  expect_mode(TWICE, MODE_PACKED, "after its first growth repack");
  expect_entries("first growth repacks", 0);
  expect_placement_stats();

  // the second growth repack of the page, with the pool above LOW_WM
  apb_read("STATUS", status);
  check((status & rv("STATUS_LOW")) == 0, $sformatf("pool not low, STATUS %0h", status));
  grow_raw(TWICE, 9);
  expect_stat("STAT_REPACKS", 4);
  apb_read("STATUS", status);
  check((status & rv("STATUS_LOW")) == 0, $sformatf("pool not low, STATUS %0h", status));
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  expect_mode(TWICE, MODE_U8, "after its second growth repack");
  expect_entries("second growth repack", 0);
  expect_placement_stats();
  readback_at_end = 1;
  walk_at_end = 1;
endtask

// lines first to first + 7 rewritten raw one at a time; a raw line cannot grow into room and later
// lines hold slots, so seven fill the inflation blocks and the eighth is deferred
task automatic grow_raw(input longint unsigned page, input int unsigned first);
  longint unsigned deferrals;
  longint unsigned deferrals_before;
  read_stat("STAT_DEFERRALS", deferrals_before);
  for (int unsigned l = first; l < first + 8; l++) begin
    serial_wr(page, l, line_of_size(8));
  end
  read_stat("STAT_DEFERRALS", deferrals);
  check(deferrals == deferrals_before + 1,
        $sformatf("page %0d: one deferral, DEFERRALS up by %0d", page,
                  deferrals - deferrals_before));
endtask

// the mode of the entry in memory against the one the data gives; the model must agree, so a
// slip in the reasoning shows as a testbench error rather than as a design failure
task automatic expect_mode(input longint unsigned page, input logic [2:0] mode, input string when);
  imc_entry_t entry;
  entry = imc_entry_t'(dram.peek(meta_block + page));
  check(imc_ref_model_pkg::page_state(page).entry.mode == mode,
        $sformatf("testbench: page %0d %s, model mode %0d where the data gives %0d", page, when,
                  imc_ref_model_pkg::page_state(page).entry.mode, mode));
  check(entry.mode == mode,
        $sformatf("page %0d %s: mode %0d, expected %0d", page, when, entry.mode, mode));
endtask
