// the free-chunk stack from a fresh pool: chunks never used are handed out in increasing order from
// POOL_BASE with no stack traffic, a discard of 600 one-chunk pages spills whole beats of freed
// pointers to the bottom of the stack in DRAM, and the chunks taken again are each handed out once
task automatic test_alloc_order();
  int unsigned pages;
  longint unsigned first_page;
  longint unsigned value;
  longint unsigned ptr;
  longint unsigned beats;
  longint unsigned stack_beats;
  imc_entry_t entry;
  line_t beat;
  bit freed[longint unsigned];
  bit seen[longint unsigned];
  int unsigned bad;
  logic [31:0] status;
  first_page = 3000;
  pages = 600;
  placement_begin();

  // one raw line on each of 600 pages, one page at a time
  for (int unsigned n = 0; n < pages; n++) begin
    serial_wr(first_page + n, 0, line_of_size(8));
  end
  expect_entries("written");
  bad = 0;
  for (int unsigned n = 0; n < pages; n++) begin
    entry = imc_entry_t'(dram.peek(meta_block + first_page + n));
    ptr = longint'(entry.chunk[0]);
    if (ptr != pool_chunk + n || entry_chunks(entry) != 1) begin
      bad++;
      if (bad < 5) begin
        $display("page %0d holds chunk 0x%0h, expected 0x%0h", first_page + n, ptr,
                 pool_chunk + n);
      end
    end
    freed[ptr] = 1;
  end
  check(bad == 0, $sformatf("%0d pages hold other than the next never-used chunk", bad));
  expect_stat("STAT_XB_ALLOC", 0);
  check(dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK] == 0,
        "no stack traffic while only never-used chunks are handed out");

  // one discard frees them all; spilled beats fill the stack from its bottom, sixteen freed
  // pointers each, bits 31 to 29 zero
  dram.log_writes = 1;
  dram.block_writes.delete();
  run_command(rv("CMD_KIND_DISCARD"), first_page, pages, status, 400000);
  check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
        $sformatf("discard of %0d pages, status %0h", pages, status));
  for (int unsigned n = 0; n < pages; n++) begin
    imc_ref_model_pkg::command_end(first_page + n);
  end
  wait_quiet(2000);
  dram.log_writes = 0;
  for (int unsigned n = 0; n < pages; n++) begin
    touched_pages.delete(first_page + n);
  end
  expect_placement_stats();
  stack_beats = 0;
  while (dram.block_writes.exists(stack_block + stack_beats)) begin
    stack_beats++;
  end
  check(stack_beats != 0 && stack_beats == dram.block_writes.num(),
        $sformatf("%0d stack beats written, %0d of them from the bottom up",
                  dram.block_writes.num(), stack_beats));
  bad = 0;
  for (longint unsigned b = 0; b < stack_beats; b++) begin
    beat = dram.peek(stack_block + b);
    for (int unsigned k = 0; k < 16; k++) begin
      ptr = longint'(beat[32*k+:29]);
      if (beat[32*k+29+:3] != 0 || !freed.exists(ptr) || seen.exists(ptr)) begin
        bad++;
        if (bad < 5) begin
          $display("stack beat %0d word %0d holds 0x%0h", b, k, beat[32*k+:32]);
        end
      end
      seen[ptr] = 1;
    end
  end
  check(bad == 0, $sformatf("%0d stack words that are not a freed pointer held once", bad));
  $display("alloc_order: %0d beats spilled for %0d freed chunks", stack_beats, pages);

  // the same pages written again take free chunks, each once
  for (int unsigned n = 0; n < pages; n++) begin
    serial_wr(first_page + n, 0, line_of_size(8));
  end
  expect_placement_stats();
  read_stat("STAT_XB_ALLOC", value);
  beats = dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK];
  check(value == beats, $sformatf("XB_ALLOC %0d, stack beats %0d", value, beats));
  expect_entries("written again");
  meta_walk(1);
  readback_at_end = 1;
endtask
