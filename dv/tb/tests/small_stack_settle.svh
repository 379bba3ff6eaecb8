// one chunk on each of 300 to 700 pages, freed by one discard: the free-chunk stack must come to
// rest once the command is done, with no spill or refill while the block is quiet
task automatic test_small_stack_settle();
  localparam longint unsigned QUIET = 30000;
  longint unsigned first_page;
  int unsigned pages;
  longint unsigned alloc_before;
  longint unsigned alloc_after;
  longint unsigned beats_before;
  longint unsigned beats_after;
  longint unsigned stack_beats;
  logic [31:0] status;
  logic [31:0] free_count;
  check(DUT_CFG.ptr_cache == 64 && DUT_CFG.ptr_burst == 16,
        "the block is built with the small configuration");
  first_page = 100;
  pages = 300 + tb_rand_range(400);
  check(pool_chunks > pages, $sformatf("pool of %0d chunks for %0d pages", pool_chunks, pages));

  // one line of 1 to 8 buckets a page
  for (int unsigned n = 0; n < pages; n++) begin
    throttle(32);
    wr(8'(n), line_addr(first_page + n, n % LINES_PER_PAGE), line_of_size(1 + tb_rand_range(7)));
  end
  wait_quiet(2000);
  apb_read("FREE_COUNT", free_count);
  check(free_count == pool_chunks - pages,
        $sformatf("FREE_COUNT %0d with %0d of %0d chunks taken", free_count, pages, pool_chunks));

  // one discard covers every page
  run_command(rv("CMD_KIND_DISCARD"), first_page, pages, status, 400000);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
        $sformatf("discard of %0d pages, status %0h", pages, status));
  for (int unsigned n = 0; n < pages; n++) begin
    imc_ref_model_pkg::command_end(first_page + n);
    touched_pages.delete(first_page + n);
  end
  wait_quiet(2000);
  apb_read("FREE_COUNT", free_count);
  check(free_count == pool_chunks, $sformatf("FREE_COUNT %0d after the discard, pool %0d",
                                             free_count, pool_chunks));

  // nothing is asked of the block, so the allocator must not touch the stack
  read_stat("STAT_XB_ALLOC", alloc_before);
  beats_before = dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK];
  repeat (QUIET) @(posedge clk);
  read_stat("STAT_XB_ALLOC", alloc_after);
  beats_after = dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK];
  check(alloc_after == alloc_before,
        $sformatf("XB_ALLOC %0d after %0d quiet cycles, %0d before", alloc_after, QUIET,
                  alloc_before));
  check(beats_after == beats_before,
        $sformatf("%0d stack beats on m_axi in %0d quiet cycles", beats_after - beats_before,
                  QUIET));
  check(alloc_after == beats_after, $sformatf("XB_ALLOC %0d, stack beats %0d", alloc_after,
                                              beats_after));
  stack_beats = beats_before;

  // the chunks are handed out again and the data reads back
  for (int unsigned n = 0; n < pages; n++) begin
    throttle(32);
    wr(8'(n), line_addr(first_page + n, (n + 1) % LINES_PER_PAGE),
       line_of_size(1 + tb_rand_range(7)));
  end
  wait_quiet(2000);
  apb_read("FREE_COUNT", free_count);
  check(free_count == pool_chunks - pages,
        $sformatf("FREE_COUNT %0d with %0d chunks taken again", free_count, pages));
  read_stat("STAT_XB_ALLOC", alloc_after);
  beats_after = dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK];
  check(alloc_after == beats_after, $sformatf("XB_ALLOC %0d, stack beats %0d", alloc_after,
                                              beats_after));
  $display("small_stack_settle: %0d pages, %0d stack beats up to the quiet cycles, %0d in all", pages,
           stack_beats, beats_after);
  readback_at_end = 1;
endtask
