// Two dirty entries of one bank carry double flips, and reads of both pages follow each other
// within a few cycles, so the second poison report comes while the first is still on its way to
// the log. Both must be counted, the first kept in the log.

// a dirty entry of the page written to the data array with two flips in word 7
task automatic poison_pair_inject(input longint unsigned page);
  write_serial(page, 0, 4, DC_SMALL);
  repeat (200) @(posedge clk);
  ecc_arm(0, 1, 460, 470);
  write_serial(page, 4, 1, DC_SMALL);
  ecc_wait_applied();
  for (int l = 0; l < 64; l++) begin
    imc_ref_model_pkg::mark_uncertain(page * 64 + l);
  end
endtask

task automatic test_poison_report_pair();
  longint unsigned first;
  longint unsigned second;
  longint unsigned uncorrected;
  longint unsigned uncorrected_after;
  longint unsigned slverr_before;
  longint unsigned poison_before;
  logic [31:0] log;
  logic [31:0] logged_page;
  int unsigned count;
  int unsigned errors;
  int unsigned poisons;
  longint unsigned spread[8];
  longint unsigned b_slverr_before;
  longint unsigned page;
  bit logged_known;

  for (int gap = 0; gap < 4; gap++) begin
    first = 4001 + 64 * gap;
    second = first + 4 * (1 + gap);
    poison_pair_inject(first);
    poison_pair_inject(second);
    wait_quiet(200);
    host.poisoned_pages[first] = 1;
    host.poisoned_pages[second] = 1;
    clear_errors();
    read_stat("STAT_ECC_UNCORRECTED", uncorrected);
    slverr_before = host.slverr_beats;
    poison_before = host.poison_beats;

    // both reads of bank 1, the second AR gap cycles after the first is pushed
    rd(8'd1, line_addr(first, 1));
    repeat (gap) @(posedge clk);
    rd(8'd2, line_addr(second, 1));
    wait_quiet(200);

    read_stat("STAT_ECC_UNCORRECTED", uncorrected_after);
    apb_read("ERR_LOG", log);
    apb_read("ERR_ADDR_LO", logged_page);
    count = log >> rv("ERR_LOG_COUNT_SHIFT");
    errors = 32'(host.slverr_beats - slverr_before);
    poisons = 32'(host.poison_beats - poison_before);
    $display("poison_report_pair: pages %0d and %0d, %0d cycles apart: ECC_UNCORRECTED +%0d, ERR_LOG 0x%0h, ERR_ADDR_LO %0d",
             first, second, gap, uncorrected_after - uncorrected, log, logged_page);
    check(errors == 2 && poisons == 2,
          $sformatf("gap %0d: both reads SLVERR with RUSER, %0d SLVERR, %0d RUSER", gap, errors,
                    poisons));
    check(uncorrected_after == uncorrected + 2,
          $sformatf("gap %0d: ECC_UNCORRECTED +%0d, expected 2", gap,
                    uncorrected_after - uncorrected));
    check(count == 2, $sformatf("gap %0d: ERR_LOG COUNT %0d after two poisoned entries", gap,
                                count));
    check((log & rv("ERR_LOG_VALID")) != 0 && (log & rv("ERR_LOG_OVERFLOW")) != 0 &&
          (log & rv("ERR_LOG_KIND")) == rv("ERR_KIND_META_UNCORR"),
          $sformatf("gap %0d: META_UNCORR kept with OVERFLOW, ERR_LOG 0x%0h", gap, log));
    check(logged_page == 32'(first),
          $sformatf("gap %0d: first error's page %0d logged, ERR_ADDR_LO %0d", gap, first,
                    logged_page));
    expect_cause("IRQ_META_UNCORR");

    // both entries stay poisoned
    lone_read(first, 2, errors, poisons);
    check(errors == 1 && poisons == 1, $sformatf("page %0d poisoned", first));
    lone_read(second, 2, errors, poisons);
    check(errors == 1 && poisons == 1, $sformatf("page %0d poisoned", second));
  end

  // two entries in every bank, met by a write and a read of different banks in the same
  // cycles, so that reports arrive faster than the log takes them; the write of bank s + 1 and
  // the read of bank s + 1 come a step apart, and the reads are let go later and later to line
  // them up with the write ops, which pass the compressor first
  for (int variant = 0; variant < 8; variant++) begin
    for (int b = 0; b < 4; b++) begin
      spread[b] = 5000 + 128 * variant + b;
      spread[4 + b] = 5000 + 128 * variant + 64 + b;
      poison_pair_inject(spread[b]);
      poison_pair_inject(spread[4 + b]);
    end
    wait_quiet(200);
    foreach (spread[n]) begin
      host.poisoned_pages[spread[n]] = 1;
    end
    clear_errors();
    read_stat("STAT_ECC_UNCORRECTED", uncorrected);
    slverr_before = host.slverr_beats;
    poison_before = host.poison_beats;
    b_slverr_before = host.b_slverr;
    for (int s = 0; s < 4; s++) begin
      wr(8'(4 + s), line_addr(spread[4 + (s + 1) % 4], 6), gen_line(DC_SMALL));
    end
    repeat (2 * variant) @(posedge clk);
    for (int s = 0; s < 4; s++) begin
      rd(8'(s), line_addr(spread[s], 1));
    end
    wait_quiet(200);

    read_stat("STAT_ECC_UNCORRECTED", uncorrected_after);
    apb_read("ERR_LOG", log);
    apb_read("ERR_ADDR_LO", logged_page);
    count = log >> rv("ERR_LOG_COUNT_SHIFT");
    errors = 32'(host.slverr_beats - slverr_before);
    poisons = 32'(host.poison_beats - poison_before);
    logged_known = 0;
    foreach (spread[n]) begin
      logged_known |= (logged_page == 32'(spread[n]));
    end
    $display("poison_report_pair: eight entries over four banks, reads %0d cycles after the writes: ECC_UNCORRECTED +%0d, ERR_LOG 0x%0h, ERR_ADDR_LO %0d",
             2 * variant, uncorrected_after - uncorrected, log, logged_page);
    check(errors == 4 && poisons == 4 && host.b_slverr == b_slverr_before + 4,
          $sformatf("reads %0d cycles late: 4 reads SLVERR with RUSER (%0d, %0d) and 4 writes SLVERR (%0d)",
                    2 * variant, errors, poisons, host.b_slverr - b_slverr_before));
    check(uncorrected_after == uncorrected + 8,
          $sformatf("reads %0d cycles late: ECC_UNCORRECTED +%0d, expected 8", 2 * variant,
                    uncorrected_after - uncorrected));
    check(count == 8, $sformatf("reads %0d cycles late: ERR_LOG COUNT %0d after eight poisoned entries",
                                2 * variant, count));
    check((log & rv("ERR_LOG_VALID")) != 0 && (log & rv("ERR_LOG_OVERFLOW")) != 0 &&
          (log & rv("ERR_LOG_KIND")) == rv("ERR_KIND_META_UNCORR") && logged_known,
          $sformatf("reads %0d cycles late: META_UNCORR of one of the pages kept with OVERFLOW, ERR_LOG 0x%0h, ERR_ADDR_LO %0d",
                    2 * variant, log, logged_page));
  end

  for (int gap = 0; gap < 4; gap++) begin
    first = 4001 + 64 * gap;
    second = first + 4 * (1 + gap);
    host.poisoned_pages.delete(first);
    host.poisoned_pages.delete(second);
    page_command("CMD_KIND_ZERO", first, 1);
    page_command("CMD_KIND_ZERO", second, 1);
  end
  for (int variant = 0; variant < 8; variant++) begin
    for (int n = 0; n < 8; n++) begin
      page = 5000 + 128 * variant + 64 * (n / 4) + n % 4;
      host.poisoned_pages.delete(page);
      page_command("CMD_KIND_ZERO", page, 1);
    end
  end
  readback_at_end = 1;
endtask
