// one data block of a page reads poisoned while a growth repack of the page runs
task automatic test_repack_read_error();
  imc_entry_t entry;
  imc_ref_model_pkg::slot_t slot;
  longint unsigned page;
  longint unsigned repacks;
  longint unsigned unreadable;
  longint unsigned value;
  longint unsigned block;
  int unsigned victims[$];
  int unsigned errors;
  int unsigned poisons;
  int unsigned bad;
  int unsigned rewrites;
  page = 960;
  fill_pages(page, 1, '{0, 100, 0, 0, 0, 0}, 8);
  wait_idle();
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  entry = imc_entry_t'(dram.peek(meta_block + page));
  for (int unsigned l = 0; l < 64; l++) begin
    slot = imc_ref_model_pkg::line_slot(entry, l);
    if (slot.stored && slot.block == 0 && entry.code[l] < 9) begin
      victims.push_back(l);
    end
  end
  check(victims.size() != 0, "block 0 of the page holds lines");
  block = imc_ref_model_pkg::block_addr(entry, 0) >> 6;
  clear_errors();
  read_stat("STAT_REPACKS", repacks);
  read_stat("STAT_UNREADABLE", unreadable);
  dram.inject(1, block, block + 1, -1, 1000);

  // raw rewrites of lines past block 0 use up the inflation blocks
  rewrites = 0;
  for (int unsigned l = 0; l < 64 && rewrites < 24; l++) begin
    bit victim;
    victim = 0;
    foreach (victims[v]) begin
      if (victims[v] == l) begin
        victim = 1;
      end
    end
    if (victim) begin
      continue;
    end
    write_serial(page, l, 1, DC_RANDOM);
    rewrites++;
    repeat (300) @(posedge clk);
    read_stat("STAT_REPACKS", value);
    if (value > repacks) begin
      break;
    end
  end
  wait_quiet(3000);
  dram.clear_rules();
  read_stat("STAT_REPACKS", value);
  check(value > repacks, $sformatf("growth repack ran (%0d rewrites)", rewrites));
  read_stat("STAT_UNREADABLE", value);
  check(value - unreadable == victims.size(),
        $sformatf("UNREADABLE rose by %0d for %0d lines of the failed block", value - unreadable,
                  victims.size()));
  expect_cause("IRQ_REPACK_ERR");
  expect_log("ERR_KIND_REPACK_RD", 1, page);
  bad = 0;
  foreach (victims[v]) begin
    imc_ref_model_pkg::mark_uncertain(page * 64 + victims[v]);
    lone_read(page, victims[v], errors, poisons);
    if (errors != 1 || poisons != 1) begin
      bad++;
      $display("unreadable line %0d: %0d SLVERR, %0d RUSER", victims[v], errors, poisons);
    end
  end
  check(bad == 0, $sformatf("%0d of %0d unreadable lines not refused with RUSER", bad,
                            victims.size()));
  write_serial(page, victims[0], 1, DC_POINTER);
  rd(8'd1, line_addr(page, victims[0]));
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
