// Flipped entries of bank 0 read for the first time while the bank's update path is flooded by
// entry changes and hits. Each injected error must be counted once, and a poisoned entry logged
// once, whether or not its repair could be written at once.

localparam int unsigned REPAIR_STORM_PAGES = 16;

function automatic longint unsigned repair_page(input int unsigned set);
  return longint'(4 * set);
endfunction

// appends to fresh cached pages and four-line hits on written pages, all in bank 0, with one read
// of the flipped page let go after the given delay
task automatic repair_storm(input int unsigned round, input longint unsigned target,
                            input int unsigned delay);
  fork
    begin
      for (int n = 0; n < 4; n++) begin
        for (int k = 0; k < REPAIR_STORM_PAGES; k++) begin
          throttle(180);
          wr(8'(k), line_addr(repair_page(40 + k), 4 * round + n), gen_line(DC_SMALL));
        end
      end
    end
    begin
      for (int n = 0; n < 4; n++) begin
        for (int k = 0; k < REPAIR_STORM_PAGES; k++) begin
          throttle(180);
          rd(8'(16 + k), line_addr(repair_page(1 + k), 16 * n), 3);
        end
      end
    end
    begin
      repeat (delay) @(posedge clk);
      rd(8'd99, line_addr(target, 2));
    end
  join
  wait_quiet(500);
endtask

task automatic test_ecc_repair_count();
  int unsigned delays[8];
  int unsigned bits[8];
  bit dirty_double[8];
  longint unsigned target;
  longint unsigned corrected;
  longint unsigned uncorrected;
  longint unsigned corrected_after;
  longint unsigned uncorrected_after;
  longint unsigned corrected_total;
  longint unsigned uncorrected_total;
  logic [31:0] log;
  logic [31:0] logged_page;
  int unsigned log_count;
  int unsigned expect_corrected;
  int unsigned expect_uncorrected;
  int unsigned errors;
  int unsigned poisons;
  delays = '{4, 12, 24, 40, 8, 60, 18, 90};
  bits = '{3, 100, 250, 300, 460, 511, 460, 470};
  dirty_double = '{0, 0, 0, 1, 0, 0, 1, 0};

  // hit pages, append pages and target pages, each in a set of its own
  for (int k = 0; k < REPAIR_STORM_PAGES; k++) begin
    touched_pages[repair_page(1 + k)] = 1;
    touched_pages[repair_page(40 + k)] = 1;
    for (int l = 0; l < 64; l += 4) begin
      throttle(96);
      host.push_write(8'(l), line_addr(repair_page(1 + k), l), 3, class_beats(DC_SMALL), '1);
    end
    rd(8'd0, line_addr(repair_page(40 + k), 63));
  end
  foreach (delays[r]) begin
    write_serial(repair_page(80 + r), 0, 2, DC_SMALL);
  end
  wait_quiet(500);
  read_stat("STAT_ECC_CORRECTED", corrected_total);
  read_stat("STAT_ECC_UNCORRECTED", uncorrected_total);
  expect_corrected = 0;
  expect_uncorrected = 0;

  foreach (delays[r]) begin
    target = repair_page(80 + r);

    // flips carried by the array write of the target's next entry change
    repeat (200) @(posedge clk);
    clear_errors();
    read_stat("STAT_ECC_CORRECTED", corrected);
    read_stat("STAT_ECC_UNCORRECTED", uncorrected);
    if (dirty_double[r]) begin
      ecc_arm(0, 1, bits[r], bits[r] + 10);
    end else begin
      ecc_arm(0, 0, bits[r]);
    end
    write_serial(target, 2, 1, DC_SMALL);
    ecc_wait_applied();
    if (dirty_double[r]) begin
      for (int l = 0; l < 64; l++) begin
        imc_ref_model_pkg::mark_uncertain(target * 64 + l);
      end
      host.poisoned_pages[target] = 1;
    end

    repair_storm(r, target, delays[r]);

    // a second read after the repair must find the entry clean
    lone_read(target, 3, errors, poisons);
    read_stat("STAT_ECC_CORRECTED", corrected_after);
    read_stat("STAT_ECC_UNCORRECTED", uncorrected_after);
    apb_read("ERR_LOG", log);
    apb_read("ERR_ADDR_LO", logged_page);
    log_count = log >> rv("ERR_LOG_COUNT_SHIFT");
    $display("ecc_repair_count: round %0d page %0d %s, read %0d cycles into the storm: ECC_CORRECTED +%0d, ECC_UNCORRECTED +%0d, ERR_LOG 0x%0h",
             r, target, dirty_double[r] ? "dirty double flip" : "single flip", delays[r],
             corrected_after - corrected, uncorrected_after - uncorrected, log);
    if (dirty_double[r]) begin
      expect_uncorrected++;
      check(corrected_after == corrected && uncorrected_after == uncorrected + 1,
            $sformatf("round %0d: one uncorrectable error counted once, ECC_CORRECTED +%0d, ECC_UNCORRECTED +%0d",
                      r, corrected_after - corrected, uncorrected_after - uncorrected));
      check(log_count == 1 && (log & rv("ERR_LOG_KIND")) == rv("ERR_KIND_META_UNCORR") &&
            (log & rv("ERR_LOG_VALID")) != 0 && (log & rv("ERR_LOG_OVERFLOW")) == 0 &&
            logged_page == 32'(target),
            $sformatf("round %0d: one META_UNCORR of page %0d logged, ERR_LOG 0x%0h at 0x%0h", r,
                      target, log, logged_page));
      check(errors == 1 && poisons == 1,
            $sformatf("round %0d: poisoned page read gets %0d SLVERR, %0d RUSER", r, errors,
                      poisons));
    end else begin
      expect_corrected++;
      check(corrected_after == corrected + 1 && uncorrected_after == uncorrected,
            $sformatf("round %0d: one correctable error counted once, ECC_CORRECTED +%0d, ECC_UNCORRECTED +%0d",
                      r, corrected_after - corrected, uncorrected_after - uncorrected));
      check(log == 0, $sformatf("round %0d: nothing logged for a corrected error, ERR_LOG 0x%0h",
                                r, log));
      check(errors == 0 && poisons == 0,
            $sformatf("round %0d: read after the repair gets %0d SLVERR", r, errors));
    end
  end

  read_stat("STAT_ECC_CORRECTED", corrected_after);
  read_stat("STAT_ECC_UNCORRECTED", uncorrected_after);
  check(corrected_after - corrected_total == expect_corrected &&
        uncorrected_after - uncorrected_total == expect_uncorrected,
        $sformatf("ECC_CORRECTED +%0d of %0d injected, ECC_UNCORRECTED +%0d of %0d injected",
                  corrected_after - corrected_total, expect_corrected,
                  uncorrected_after - uncorrected_total, expect_uncorrected));

  // poisoned pages zeroed before the readback
  foreach (delays[r]) begin
    if (dirty_double[r]) begin
      host.poisoned_pages.delete(repair_page(80 + r));
      page_command("CMD_KIND_ZERO", repair_page(80 + r), 1);
    end
  end
  readback_at_end = 1;
endtask
