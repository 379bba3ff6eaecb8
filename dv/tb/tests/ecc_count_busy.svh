// Array errors found while a stream of writes keeps the update buffer of their bank full, so
// their repairs cannot be written at once. Each injected error must still count once: two single
// flips (a clean entry and a dirty one) and one double flip in a dirty entry, which is logged
// once as META_UNCORR.

// single full-line writes, round robin over eight fresh pages of bank 0
task automatic ecc_write_stream(input longint unsigned first);
  for (int l = 0; l < 48; l++) begin
    for (int k = 0; k < 8; k++) begin
      throttle(64);
      wr(8'(k), line_addr(first + 4 * k, l), gen_line(DC_SMALL));
    end
  end
endtask

task automatic test_ecc_count_busy();
  longint unsigned corrected;
  longint unsigned uncorrected;
  longint unsigned value;
  longint unsigned fills;
  longint unsigned fills_after;
  logic [31:0] log_word;
  longint unsigned lead;
  longint unsigned clean;
  longint unsigned dirty_single;
  longint unsigned dirty_double;

  // fixed memory latency, so the prefetch of page lead + 2 installs before that of lead + 3
  dram.lat_min = 80;
  dram.lat_max = 80;
  lead = 1002;
  clean = lead + 2;
  dirty_single = 1008;
  dirty_double = 1012;
  write_serial(dirty_single, 0, 2, DC_SMALL);
  write_serial(dirty_double, 0, 2, DC_SMALL);
  rd(8'd1, line_addr(lead, 1));
  wait_quiet(500);
  read_stat("STAT_ECC_CORRECTED", corrected);
  read_stat("STAT_ECC_UNCORRECTED", uncorrected);
  clear_errors();

  // a clean entry with one flip, installed by a prefetch that no op reads
  read_stat("STAT_META_FILLS", fills);
  ecc_arm(0, 0, 3);
  rd(8'd1, line_addr(lead, 32));
  ecc_wait_applied();
  wait_quiet(500);
  read_stat("STAT_META_FILLS", fills_after);
  check(fills_after - fills == 2, $sformatf("line 32 of page %0d prefetched %0d entries, expected 2",
                                            lead, fills_after - fills));

  // dirty entries, one flip in word 1 and two in word 7, carried by the drain of an update
  ecc_arm(0, 0, 70);
  write_serial(dirty_single, 2, 1, DC_SMALL);
  ecc_wait_applied();
  ecc_arm(0, 1, 460, 470);
  write_serial(dirty_double, 2, 1, DC_SMALL);
  ecc_wait_applied();
  wait_quiet(200);
  host.poisoned_pages[dirty_double] = 1;
  for (int l = 0; l < 64; l++) begin
    imc_ref_model_pkg::mark_uncertain(dirty_double * 64 + l);
  end
  read_stat("STAT_ECC_CORRECTED", value);
  check(value == corrected, $sformatf("ECC_CORRECTED %0d before any read of the flips, was %0d",
                                      value, corrected));

  // the three pages read while the write stream runs in their bank
  fork
    ecc_write_stream(1100);
    begin
      repeat (220) @(posedge clk);
      rd(8'd20, line_addr(clean, 3));
      rd(8'd21, line_addr(dirty_single, 3));
      rd(8'd22, line_addr(dirty_double, 3));
    end
  join
  wait_idle();

  // the other prefetched page, in case the flip went there
  rd(8'd23, line_addr(lead + 3, 3));
  wait_idle();

  read_stat("STAT_ECC_CORRECTED", value);
  $display("ecc_count_busy: ECC_CORRECTED %0d", value - corrected);
  check(value - corrected == 2, $sformatf("ECC_CORRECTED rose by %0d for two single flips",
                                          value - corrected));
  read_stat("STAT_ECC_UNCORRECTED", value);
  $display("ecc_count_busy: ECC_UNCORRECTED %0d", value - uncorrected);
  check(value - uncorrected == 1, $sformatf("ECC_UNCORRECTED rose by %0d for one double flip",
                                            value - uncorrected));
  apb_read("ERR_LOG", log_word);
  $display("ecc_count_busy: ERR_LOG 0x%08h", log_word);
  check(log_word[31:16] == 16'd1 && !log_word[9],
        $sformatf("one error logged, COUNT %0d, OVERFLOW %0d", log_word[31:16], log_word[9]));
  expect_log("ERR_KIND_META_UNCORR", 1, dirty_double);
  expect_cause("IRQ_META_UNCORR");
endtask
