// Dirty entries with two flips in four pages of bank 0 and four of bank 1, found by writes to the
// bank 0 pages and reads of the bank 1 pages. Each bank finds its pages one a cycle, and the
// reads start 0 to 14 cycles after the writes, so in some trials both banks find poisoned pages
// in the same cycles. Every page must be logged once: COUNT and ECC_UNCORRECTED both rise by
// eight in every trial.
task automatic poison_pair_trial(input longint unsigned first, input int unsigned delay);
  longint unsigned pages[8];
  longint unsigned uncorrected;
  longint unsigned value;
  logic [31:0] log_word;

  for (int k = 0; k < 4; k++) begin
    pages[k] = first + 8 * k;
    pages[4 + k] = first + 1 + 8 * k;
  end
  foreach (pages[i]) begin
    write_serial(pages[i], 0, 2, DC_SMALL);
  end
  wait_quiet(200);
  read_stat("STAT_ECC_UNCORRECTED", uncorrected);

  // two flips in word 7 of each entry, carried by the drain of an update
  foreach (pages[i]) begin
    ecc_arm(0, 1, 460, 470);
    write_serial(pages[i], 2, 1, DC_SMALL);
    ecc_wait_applied();
  end
  wait_quiet(200);
  read_stat("STAT_ECC_UNCORRECTED", value);
  check(value == uncorrected, $sformatf("ECC_UNCORRECTED %0d before any read of the flips, was %0d",
                                        value, uncorrected));
  foreach (pages[i]) begin
    host.poisoned_pages[pages[i]] = 1;
    for (int l = 0; l < 64; l++) begin
      imc_ref_model_pkg::mark_uncertain(pages[i] * 64 + l);
    end
  end
  clear_errors();

  // writes to bank 0, and reads of bank 1 a few cycles later
  fork
    for (int k = 0; k < 4; k++) begin
      wr(8'(k), line_addr(pages[k], 3), gen_line(DC_SMALL));
    end
    begin
      repeat (delay) @(posedge clk);
      for (int k = 0; k < 4; k++) begin
        rd(8'(16 + k), line_addr(pages[4 + k], 3));
      end
    end
  join
  wait_idle();

  read_stat("STAT_ECC_UNCORRECTED", value);
  apb_read("ERR_LOG", log_word);
  $display("poison_report_hold: delay %0d: ECC_UNCORRECTED %0d, ERR_LOG 0x%08h", delay,
           value - uncorrected, log_word);
  check(value - uncorrected == 8, $sformatf("delay %0d: ECC_UNCORRECTED rose by %0d for eight double flips",
                                            delay, value - uncorrected));
  check(log_word[31:16] == 16'd8, $sformatf("delay %0d: COUNT %0d for eight poisoned pages", delay,
                                            log_word[31:16]));
  check(64'(log_word[31:16]) == value - uncorrected,
        $sformatf("delay %0d: COUNT %0d against ECC_UNCORRECTED %0d", delay, log_word[31:16],
                  value - uncorrected));
  expect_log("ERR_KIND_META_UNCORR");
  expect_cause("IRQ_META_UNCORR");
endtask

task automatic test_poison_report_hold();
  for (int t = 0; t < 8; t++) begin
    poison_pair_trial(2000 + 64 * t, 2 * t);
  end
endtask
