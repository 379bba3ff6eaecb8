// candidates whose stored entry goes bad while they wait in the table: one is marked poisoned,
// so its reclaim ends at its first read with nothing written or freed, and every fill of another
// fails, so its reclaim ends with the page unchanged instead of retrying without bound
task automatic test_reclaim_poisoned();
  longint unsigned group[$];
  longint unsigned poisoned_page;
  longint unsigned unreadable_page;
  longint unsigned value;
  imc_entry_t entry;
  imc_entry_t stored;
  logic [31:0] lost;
  logic [31:0] status;
  longint unsigned aborts_before;
  int unsigned held;
  placement_begin();
  clear_errors();
  group = '{520, 521, 522, 523};
  poisoned_page = 521;
  unreadable_page = 523;
  make_inflated(group, 24);
  expect_placement_stats();

  // both entries are pushed out to memory; 521 is marked poisoned there, pointers kept, and every
  // read of the entry of 523 gets SLVERR
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  stored = imc_entry_t'(dram.peek(meta_block + poisoned_page));
  held = entry_chunks(stored);
  check(held == 4, $sformatf("page %0d holds %0d chunks before it is poisoned", poisoned_page,
                             held));
  stored.mode = MODE_W'(7);
  dram.poke(meta_block + poisoned_page, line_t'(stored));
  imc_ref_model_pkg::poison_page(poisoned_page);
  host.poisoned_pages[poisoned_page] = 1;
  dram.inject(0, meta_block + unreadable_page, meta_block + unreadable_page + 1, -1, 1000);
  imc_ref_model_pkg::fill_fails[unreadable_page] = 1;

  // below LOW_WM the four pages are taken in order: 520 and 522 give back three chunks each,
  // 521 ends at its read and 523 at its failed fill, each counted as an abort
  fill_pool_to(low_wm - 1);
  check(imc_ref_model_pkg::reclaims == 2 && imc_ref_model_pkg::repack_aborts == 2,
        "model: two reclaims and two aborts");
  repeat (4000) @(posedge clk);
  expect_placement_stats();
  read_stat("STAT_DRAM_ERRORS", value);
  check(value == dram.rd_err_count && value > 0,
        $sformatf("DRAM_ERRORS %0d, memory gave %0d errors", value, dram.rd_err_count));
  expect_log("ERR_KIND_META_FILL", 1, unreadable_page);
  apb_read("LOST_CHUNKS", lost);
  check(lost == 0, $sformatf("LOST_CHUNKS %0d before the poisoned page is zeroed", lost));
  entry = imc_entry_t'(dram.peek(meta_block + poisoned_page));
  check(entry == stored, "the poisoned entry is not written");

  // a repack command on the page whose fill fails skips it at the command's own lookup, so it
  // ends with ERROR and starts no repack
  clear_errors();
  read_stat("STAT_REPACK_ABORTS", aborts_before);
  run_command(rv("CMD_KIND_REPACK"), unreadable_page, 1, status);
  check((status & rv("CMD_STATUS_ERROR")) != 0 &&
        (status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack command on page %0d ends with ERROR, status %0h", unreadable_page,
                  status));
  expect_log("ERR_KIND_META_FILL", 1, unreadable_page);
  read_stat("STAT_REPACK_ABORTS", value);
  check(value == aborts_before, $sformatf("REPACK_ABORTS up by %0d for the command",
                                           value - aborts_before));

  // with the entry readable again the page is as it was
  dram.clear_rules();
  imc_ref_model_pkg::fill_fails.delete(unreadable_page);
  for (int l = 0; l < 24; l++) begin
    rd(8'(l), line_addr(poisoned_page, l));
  end
  wait_idle();
  read_lines_of('{520, 522, 523}, 24);

  // zeroing the poisoned page counts its pointers as lost instead of freeing them
  clear_errors();
  page_command("CMD_KIND_ZERO", poisoned_page, 1);
  host.poisoned_pages.delete(poisoned_page);
  apb_read("LOST_CHUNKS", lost);
  check(lost == held, $sformatf("LOST_CHUNKS %0d after zeroing, %0d pointers", lost, held));
  expect_cause("IRQ_CHUNKS_LOST");
  read_stat("STAT_REPACK_ABORTS", value);
  check(value == imc_ref_model_pkg::repack_aborts, $sformatf("REPACK_ABORTS %0d", value));
  read_lines_of(group, 24);
  expect_entries("after reclaim");
  meta_walk(1);
  expect_placement_stats();
  readback_at_end = 1;
endtask
