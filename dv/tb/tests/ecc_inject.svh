// metadata array errors: single-bit data and tag flips, and double-bit flips in a clean and
// in a dirty entry
task automatic test_ecc_inject();
  longint unsigned corrected;
  longint unsigned uncorrected;
  longint unsigned value;
  longint unsigned freed;
  logic [31:0] lost_before;
  logic [31:0] lost_after;
  imc_entry_t entry;
  int unsigned errors;
  int unsigned poisons;
  int unsigned held;
  int unsigned one_error;
  int unsigned one_poison;
  int unsigned probe_lines[4];
  probe_lines = '{0, 1, 17, 40};
  fill_pages(500, 3, '{0, 50, 0, 0, 50, 0}, 16);
  write_serial(503, 0, 16, DC_SMALL);
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  clear_errors();

  // one data flip in a chunk pointer, applied by the fill of page 500
  read_stat("STAT_ECC_CORRECTED", corrected);
  ecc_arm(0, 0, 3);
  rd(8'd1, line_addr(500, 0));
  wait_idle();
  ecc_wait_applied();
  for (int l = 0; l < 16; l++) begin
    rd(8'(l), line_addr(500, l));
  end
  wait_idle();
  read_stat("STAT_ECC_CORRECTED", value);
  check(value > corrected, $sformatf("ECC_CORRECTED %0d after a data flip, was %0d", value,
                                     corrected));

  // two flips in word 0 of a clean entry: dropped and fetched again
  read_stat("STAT_ECC_UNCORRECTED", uncorrected);
  ecc_arm(0, 1, 3, 40);
  rd(8'd1, line_addr(501, 0));
  wait_idle();
  ecc_wait_applied();
  for (int l = 0; l < 16; l++) begin
    rd(8'(l), line_addr(501, l));
  end
  wait_idle();
  read_stat("STAT_ECC_UNCORRECTED", value);
  check(value > uncorrected, $sformatf("ECC_UNCORRECTED %0d after a clean double flip, was %0d",
                                       value, uncorrected));
  expect_cause("IRQ_META_UNCORR", 0);

  // one tag flip
  read_stat("STAT_ECC_CORRECTED", corrected);
  ecc_arm(1, 0, 0);
  rd(8'd1, line_addr(502, 0));
  wait_idle();
  ecc_wait_applied();
  for (int l = 0; l < 16; l++) begin
    rd(8'(l), line_addr(502, l));
  end
  wait_idle();
  read_stat("STAT_ECC_CORRECTED", value);
  check(value > corrected, $sformatf("ECC_CORRECTED %0d after a tag flip, was %0d", value,
                                     corrected));
  expect_cause("IRQ_FATAL", 0);

  // two flips in word 7 of a dirty entry: the update of line 17 carries them
  rd(8'd1, line_addr(503, 0));
  wait_idle();
  write_serial(503, 16, 1, DC_RANDOM);
  repeat (200) @(posedge clk);
  read_stat("STAT_ECC_UNCORRECTED", uncorrected);
  clear_errors();
  ecc_arm(0, 1, 460, 470);
  write_serial(503, 17, 1, DC_RANDOM);
  ecc_wait_applied();
  for (int l = 0; l < 64; l++) begin
    imc_ref_model_pkg::mark_uncertain(503 * 64 + l);
  end
  rd(8'd1, line_addr(503, 1));
  wait_idle();
  host.poisoned_pages[503] = 1;
  errors = 0;
  poisons = 0;
  foreach (probe_lines[i]) begin
    lone_read(503, probe_lines[i], one_error, one_poison);
    errors += one_error;
    poisons += one_poison;
  end
  check(errors == 4 && poisons == 4,
        $sformatf("poisoned page: %0d of 4 reads SLVERR, %0d with RUSER", errors, poisons));
  value = host.b_slverr;
  wr(8'd2, line_addr(503, 2), gen_line(DC_SMALL));
  wait_idle();
  check(host.b_slverr == value + 1, "write to a poisoned page gets SLVERR");
  read_stat("STAT_ECC_UNCORRECTED", value);
  check(value > uncorrected, $sformatf("ECC_UNCORRECTED %0d after a dirty double flip, was %0d",
                                       value, uncorrected));
  expect_cause("IRQ_META_UNCORR");
  expect_log("ERR_KIND_META_UNCORR", 1, 503);

  // written back poisoned, filled again, still refused
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  entry = imc_entry_t'(dram.peek(meta_block + 503));
  check(entry.mode == MODE_POISON, $sformatf("entry of page 503 written back with mode %0d",
                                             entry.mode));
  held = entry_chunks(entry);
  check(held >= 2, $sformatf("poisoned entry holds %0d chunks", held));
  lone_read(503, 5, errors, poisons);
  check(errors == 1 && poisons == 1,
        $sformatf("poisoned page refused after a refill: %0d SLVERR, %0d RUSER", errors,
                  poisons));

  // zeroing frees nothing and counts the pointers as lost
  host.poisoned_pages.delete(503);
  clear_errors();
  read_stat("STAT_CHUNKS_FREED", freed);
  apb_read("LOST_CHUNKS", lost_before);
  page_command("CMD_KIND_ZERO", 503, 1);
  apb_read("LOST_CHUNKS", lost_after);
  check(lost_after == lost_before + held, $sformatf("LOST_CHUNKS %0d, was %0d, entry held %0d",
                                                    lost_after, lost_before, held));
  read_stat("STAT_CHUNKS_FREED", value);
  check(value == freed, $sformatf("zeroing a poisoned page freed %0d chunks", value - freed));
  expect_cause("IRQ_CHUNKS_LOST");
  expect_log("ERR_KIND_CHUNKS_LOST", 1, 503);
  for (int l = 0; l < 64; l += 3) begin
    rd(8'(l), line_addr(503, l));
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
