// a full write to a page cached as poisoned, and a read of the same line 0 to 3 cycles behind
// it: the write is refused, so the read gets SLVERR with RUSER as every read of the page does
task automatic test_fwd_poisoned();
  longint unsigned page;
  imc_entry_t entry;
  longint unsigned slverr_before;
  longint unsigned poison_before;
  longint unsigned b_before;
  int unsigned index;
  int unsigned gap;
  int unsigned mode;
  int unsigned errors;
  int unsigned poisons;
  wait_quiet(500);

  for (int unsigned round = 0; round < 12; round++) begin
    page = 5000 + 40 * round;
    mode = 5 + (round + 2) % 3;
    index = 1 + (5 * round) % 31 + ((round % 2 == 0) ? 32 : 0);
    gap = round % 4;

    // the page's entry in memory holds an invalid or poisoned mode
    entry = '0;
    entry.mode = MODE_W'(mode);
    dram.poke(meta_block + page, line_t'(entry));
    host.poisoned_pages[page] = 1;
    imc_ref_model_pkg::poison_page(page);

    // a first read caches the entry as poisoned
    lone_read(page, (index + 3) % 64, errors, poisons);
    check(errors == 1 && poisons == 1,
          $sformatf("round %0d, mode %0d: first read %0d SLVERR, %0d RUSER, expected 1 and 1",
                    round, mode, errors, poisons));

    // the write and the read of one line
    slverr_before = host.slverr_beats;
    poison_before = host.poison_beats;
    b_before = host.b_slverr;
    wr(8'd2, line_addr(page, index), gen_line(DC_RANDOM));
    touched_pages.delete(page);
    repeat (gap) @(posedge clk);
    rd(8'd3, line_addr(page, index));
    wait_idle();
    check(host.b_slverr - b_before == 1,
          $sformatf("round %0d, mode %0d: %0d B SLVERR for the write of line %0d, expected 1",
                    round, mode, host.b_slverr - b_before, index));
    check(host.slverr_beats - slverr_before == 1 && host.poison_beats - poison_before == 1,
          $sformatf("round %0d, mode %0d: read %0d cycles behind the write got %0d SLVERR and %0d RUSER, expected 1 and 1",
                    round, mode, gap, host.slverr_beats - slverr_before,
                    host.poison_beats - poison_before));

    // later reads of the line still fail
    lone_read(page, index, errors, poisons);
    check(errors == 1 && poisons == 1,
          $sformatf("round %0d, mode %0d: later read %0d SLVERR, %0d RUSER, expected 1 and 1",
                    round, mode, errors, poisons));
  end
  readback_at_end = 1;
endtask
