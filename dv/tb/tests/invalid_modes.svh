// entries filled from memory with the invalid modes 5 and 6 are treated as poisoned: reads get
// SLVERR with RUSER, writes get B SLVERR and change nothing, and a discard counts the pointers as
// lost instead of freeing them; the pages then work as zero pages
task automatic test_invalid_modes();
  longint unsigned group[$];
  imc_entry_t stored[2];
  logic [31:0] lost;
  logic [31:0] expected_lost;
  longint unsigned freed;
  longint unsigned slverr_before;
  longint unsigned poison_before;
  longint unsigned b_before;
  int unsigned errors;
  int unsigned poisons;
  group = '{440, 441};
  placement_begin();
  foreach (group[i]) begin
    for (int l = 0; l < 24; l++) begin
      serial_wr(group[i], l, line_of_size(1 + tb_rand_range(7)));
    end
  end
  expect_entries("written");

  // the entries in memory get modes 5 and 6, pointers kept
  expected_lost = 0;
  foreach (group[i]) begin
    stored[i] = imc_entry_t'(dram.peek(meta_block + group[i]));
    stored[i].mode = MODE_W'(5 + i);
    dram.poke(meta_block + group[i], line_t'(stored[i]));
    imc_ref_model_pkg::poison_page(group[i]);
    host.poisoned_pages[group[i]] = 1;
    touched_pages.delete(group[i]);
    expected_lost += entry_chunks(stored[i]);
  end

  // reads and a burst get SLVERR with RUSER on every beat, full and partial writes get SLVERR
  clear_errors();
  foreach (group[i]) begin
    lone_read(group[i], 3, errors, poisons);
    check(errors == 1 && poisons == 1,
          $sformatf("mode %0d read: %0d SLVERR, %0d RUSER", 5 + i, errors, poisons));
    slverr_before = host.slverr_beats;
    poison_before = host.poison_beats;
    rd(8'd4, line_addr(group[i], 8), 3);
    wait_idle();
    check(host.slverr_beats == slverr_before + 4 && host.poison_beats == poison_before + 4,
          $sformatf("mode %0d burst: %0d SLVERR, %0d RUSER beats of 4", 5 + i,
                    host.slverr_beats - slverr_before, host.poison_beats - poison_before));
    b_before = host.b_slverr;
    wr(8'd5, line_addr(group[i], 2), line_of_size(3));
    wr(8'd6, line_addr(group[i], 30), line_of_size(2), gen_strb(1));
    wait_idle();
    check(host.b_slverr == b_before + 2, $sformatf("mode %0d writes: %0d B SLVERR of 2", 5 + i,
                                                   host.b_slverr - b_before));
  end
  read_stat("STAT_CHUNKS_FREED", freed);
  check(freed == imc_ref_model_pkg::chunks_freed, "nothing freed by the refused writes");

  // the entries are written back unchanged, and a discard counts their pointers as lost
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  foreach (group[i]) begin
    check(imc_entry_t'(dram.peek(meta_block + group[i])) == stored[i],
          $sformatf("mode %0d entry unchanged in memory", 5 + i));
  end
  clear_errors();
  page_command("CMD_KIND_DISCARD", group[0], 2);
  foreach (group[i]) begin
    host.poisoned_pages.delete(group[i]);
    touched_pages[group[i]] = 1;
  end
  apb_read("LOST_CHUNKS", lost);
  check(lost == expected_lost, $sformatf("LOST_CHUNKS %0d for %0d pointers", lost,
                                         expected_lost));
  expect_cause("IRQ_CHUNKS_LOST");
  expect_log("ERR_KIND_CHUNKS_LOST", 1, group[0]);
  expect_placement_stats();

  // the pages now read zero and take new writes
  read_lines_of(group, 24);
  foreach (group[i]) begin
    for (int l = 0; l < 4; l++) begin
      serial_wr(group[i], l, line_of_size(2));
    end
  end
  expect_placement_stats();
  expect_entries("after the discard");
  readback_at_end = 1;
  walk_at_end = 1;
endtask
