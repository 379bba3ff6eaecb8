// page commands that meet errors: a discard over four pages whose third page's entry cannot be
// filled zeroes the other three and skips that one with its data, and a repack command on a
// poisoned page leaves it as it is; both end with ERROR, and the poisoned page is then zeroed
task automatic test_command_errors();
  logic [31:0] status;
  logic [31:0] pending;
  longint unsigned group[$];
  longint unsigned unreadable_page;
  longint unsigned poisoned_page;
  longint unsigned freed;
  longint unsigned value;
  imc_entry_t stored;
  int unsigned errors;
  int unsigned poisons;
  group = '{420, 421, 422, 423};
  unreadable_page = 422;
  poisoned_page = 425;
  placement_begin();
  foreach (group[i]) begin
    for (int l = 0; l < 16; l++) begin
      serial_wr(group[i], l, line_of_size(1 + tb_rand_range(7)));
    end
  end
  for (int l = 0; l < 16; l++) begin
    serial_wr(poisoned_page, l, line_of_size(1 + tb_rand_range(7)));
  end
  expect_entries("written");

  // every read of one entry fails while the discard runs
  host.allow_mem_errors = 1;
  clear_errors();
  dram.inject(0, meta_block + unreadable_page, meta_block + unreadable_page + 1, -1, 1000);
  run_command(rv("CMD_KIND_DISCARD"), group[0], group.size(), status);
  dram.clear_rules();
  foreach (group[i]) begin
    if (group[i] == unreadable_page) begin
      imc_ref_model_pkg::command_refused(group[i]);
    end else begin
      imc_ref_model_pkg::command_end(group[i]);
    end
  end
  check((status & rv("CMD_STATUS_ERROR")) != 0 &&
        (status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("discard with a failed fill ends with ERROR, status %0h", status));
  expect_log("ERR_KIND_META_FILL", 1, unreadable_page);
  apb_read("IRQ_STATUS", pending);
  check(pending == rv("IRQ_CMD_DONE"), $sformatf("CMD_DONE alone, IRQ_STATUS %0h", pending));
  expect_placement_stats();
  read_lines_of(group, 16);
  expect_entries("after the discard");

  // the poisoned page: its entry in memory marked mode 7, pointers kept
  stored = imc_entry_t'(dram.peek(meta_block + poisoned_page));
  stored.mode = MODE_W'(7);
  dram.poke(meta_block + poisoned_page, line_t'(stored));
  imc_ref_model_pkg::poison_page(poisoned_page);
  host.poisoned_pages[poisoned_page] = 1;
  touched_pages.delete(poisoned_page);
  lone_read(poisoned_page, 3, errors, poisons);
  check(errors == 1 && poisons == 1, $sformatf("poisoned page read: %0d SLVERR, %0d RUSER",
                                               errors, poisons));
  clear_errors();
  read_stat("STAT_CHUNKS_FREED", freed);
  run_command(rv("CMD_KIND_REPACK"), poisoned_page, 1, status);
  check((status & rv("CMD_STATUS_ERROR")) != 0 &&
        (status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack of a poisoned page ends with ERROR, status %0h", status));
  expect_log_state("ERR_KIND_POISONED", poisoned_page, 1);
  apb_read("IRQ_STATUS", pending);
  check(pending == rv("IRQ_CMD_DONE"), $sformatf("CMD_DONE alone, IRQ_STATUS %0h", pending));
  expect_stat("STAT_CHUNKS_FREED", freed);
  read_stat("STAT_REPACKS", value);
  check(value == imc_ref_model_pkg::repacks, $sformatf("REPACKS %0d, none for the poisoned page",
                                                       value));
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  check(imc_entry_t'(dram.peek(meta_block + poisoned_page)) == stored,
        "the poisoned entry is unchanged in memory");
  lone_read(poisoned_page, 3, errors, poisons);
  check(errors == 1 && poisons == 1,
        $sformatf("poisoned page read after the command: %0d SLVERR, %0d RUSER", errors, poisons));

  // zeroing it counts its pointers as lost
  page_command("CMD_KIND_ZERO", poisoned_page, 1);
  host.poisoned_pages.delete(poisoned_page);
  apb_read("LOST_CHUNKS", pending);
  check(pending == entry_chunks(stored), $sformatf("LOST_CHUNKS %0d for %0d pointers", pending,
                                                   entry_chunks(stored)));
  expect_placement_stats();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
