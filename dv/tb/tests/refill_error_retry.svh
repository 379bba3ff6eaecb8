// error responses of the free-chunk stack: two spill beats fail once each, then the first refill
// beat fails once and its retry succeeds, or (TWICE) fails twice and is skipped; every error
// response is counted, logged and raises STACK_ERR, and only the skip loses chunks
task automatic test_refill_error_retry();
  longint unsigned first_page;
  longint unsigned pages;
  longint unsigned counted_before;
  longint unsigned counted;
  longint unsigned alloc_beats_before;
  longint unsigned alloc_beats;
  longint unsigned stack_before;
  longint unsigned top;
  int unsigned rd_errors_before;
  int unsigned wr_errors_before;
  int unsigned depth;
  int unsigned twice;
  int unsigned clear_log;
  int unsigned refill_errors;
  int unsigned expected_count;
  logic [31:0] status;
  logic [31:0] value;
  logic [31:0] lost;
  logic [31:0] free_count;
  if (!$value$plusargs("TWICE=%d", twice)) begin
    twice = 0;
  end
  if (!$value$plusargs("CLEAR_LOG=%d", clear_log)) begin
    clear_log = 0;
  end
  refill_errors = (twice != 0) ? 2 : 1;
  first_page = 3000;
  pages = 700;

  // one chunk on each of 700 pages, taken from the never-used range
  for (longint unsigned p = first_page; p < first_page + pages; p++) begin
    throttle(64);
    wr(8'(p % 64), line_addr(p, 5), line_of_size(8));
  end
  wait_quiet(2000);
  apb_read("FREE_COUNT", free_count);
  check(free_count == pool_chunks - pages,
        $sformatf("FREE_COUNT %0d after %0d one-chunk pages", free_count, pages));

  // one discard frees them all; the first two spill beats each fail once
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", counted_before);
  read_stat("STAT_XB_ALLOC", alloc_beats_before);
  stack_before = dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK];
  rd_errors_before = dram.rd_err_count;
  wr_errors_before = dram.wr_err_count;
  dram.inject(2, stack_block, stack_block + 1, 1, 1000);
  dram.inject(2, stack_block + 1, stack_block + 2, 1, 1000);
  dram.log_writes = 1;
  dram.block_writes.delete();
  run_command(rv("CMD_KIND_DISCARD"), first_page, pages, status, 400000);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
        $sformatf("discard of %0d pages, status 0x%0h", pages, status));
  for (longint unsigned p = first_page; p < first_page + pages; p++) begin
    imc_ref_model_pkg::command_end(p);
    touched_pages.delete(p);
  end
  wait_quiet(2000);
  dram.log_writes = 0;
  dram.clear_rules();
  depth = 0;
  while (dram.block_writes.exists(stack_block + depth)) begin
    depth++;
  end
  check(depth >= 3 && dram.block_writes.num() == depth,
        $sformatf("%0d stack beats spilled from the bottom, %0d written", depth,
                  dram.block_writes.num()));
  check(dram.wr_err_count - wr_errors_before == 2,
        $sformatf("%0d spill beats failed, expected 2", dram.wr_err_count - wr_errors_before));
  expect_cause("IRQ_STACK_ERR");
  expect_log("ERR_KIND_STACK_SPILL", 1, (stack_block * 64) & 32'hffff_ffff);
  apb_read("ERR_LOG", value);
  check((value >> rv("ERR_LOG_COUNT_SHIFT")) == 2,
        $sformatf("ERR_LOG 0x%0h after two spill errors, expected a count of 2", value));
  apb_read("FREE_COUNT", free_count);
  check(free_count == pool_chunks, $sformatf("FREE_COUNT %0d with every page discarded",
                                             free_count));

  // the pages written again need more chunks than the pointer cache and the never-used range
  // hold, so the stack is refilled; its top beat gets an error response once or twice
  if (clear_log != 0) begin
    clear_errors();
  end else begin
    apb_write("IRQ_STATUS", rv("IRQ_ALL"));
  end
  top = stack_block + depth - 1;
  dram.inject(0, top, top + 1, int'(refill_errors), 1000);
  for (longint unsigned p = first_page; p < first_page + pages; p++) begin
    throttle(64);
    wr(8'(p % 64), line_addr(p, 5), line_of_size(8));
  end
  wait_quiet(2000);
  dram.clear_rules();
  check(dram.rd_err_count - rd_errors_before == refill_errors,
        $sformatf("%0d refill beats failed, expected %0d", dram.rd_err_count - rd_errors_before,
                  refill_errors));

  // every error response counted and logged
  read_stat("STAT_DRAM_ERRORS", counted);
  check(counted - counted_before == 2 + refill_errors,
        $sformatf("DRAM_ERRORS up by %0d, expected %0d", counted - counted_before,
                  2 + refill_errors));
  expected_count = (clear_log != 0) ? refill_errors : 2 + refill_errors;
  apb_read("ERR_LOG", value);
  check((value >> rv("ERR_LOG_COUNT_SHIFT")) == expected_count,
        $sformatf("ERR_LOG 0x%0h, expected a count of %0d", value, expected_count));
  if (clear_log != 0) begin
    expect_log("ERR_KIND_STACK_REFILL", 1, (top * 64) & 32'hffff_ffff);
  end else begin
    expect_log("ERR_KIND_STACK_SPILL", 1, (stack_block * 64) & 32'hffff_ffff);
  end
  expect_cause("IRQ_STACK_ERR");

  // only a skipped beat loses its sixteen pointers
  apb_read("LOST_CHUNKS", lost);
  apb_read("FREE_COUNT", free_count);
  if (twice != 0) begin
    check(lost == 16, $sformatf("LOST_CHUNKS %0d after a skipped refill beat, expected 16", lost));
    expect_cause("IRQ_CHUNKS_LOST");
  end else begin
    check(lost == 0, $sformatf("LOST_CHUNKS %0d after a refill that its retry recovered", lost));
    expect_cause("IRQ_CHUNKS_LOST", 0);
  end
  check(free_count == pool_chunks - pages - lost,
        $sformatf("FREE_COUNT %0d, expected %0d", free_count, pool_chunks - pages - lost));
  read_stat("STAT_XB_ALLOC", alloc_beats);
  check(alloc_beats - alloc_beats_before ==
        dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK] - stack_before,
        $sformatf("XB_ALLOC up by %0d, stack beats %0d", alloc_beats - alloc_beats_before,
                  dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK] - stack_before));
  clear_errors();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
