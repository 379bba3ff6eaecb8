// Injected flips at chosen positions of the data and tag arrays, each in an entry of its own. One
// flip is corrected, two flips in one 64-bit word of the entry or in the tag bits are not, in a
// clean and in a dirty entry. Last, a tag error and an entry error found in one cycle of a bank
// must count twice.

// one injection and its outcome; a dirty entry is written and takes the flips with the drain of
// its next update, a clean one takes them with its fill
task automatic ecc_position_case(input bit tag, input bit dirty, input bit two,
                                 input int unsigned bit0, input int unsigned bit1,
                                 input longint unsigned page);
  longint unsigned corrected;
  longint unsigned uncorrected;
  longint unsigned value;
  longint unsigned slverr;
  logic [31:0] log_word;
  logic [31:0] status;
  int unsigned errors;
  int unsigned poisons;
  bit poisoned;
  string what;

  what = $sformatf("%s %s flip%s at %0d%s, page %0d", dirty ? "dirty" : "clean",
                   tag ? "tag" : "entry", two ? "s" : "", bit0,
                   two ? $sformatf(" and %0d", bit1) : "", page);
  poisoned = dirty && two;
  if (dirty) begin
    write_serial(page, 0, 1, DC_SMALL);
  end
  repeat (200) @(posedge clk);
  read_stat("STAT_ECC_CORRECTED", corrected);
  read_stat("STAT_ECC_UNCORRECTED", uncorrected);
  clear_errors();

  ecc_arm(tag, two, bit0, bit1);
  if (dirty) begin
    write_serial(page, 1, 1, DC_SMALL);
  end else begin
    rd(8'd1, line_addr(page, 0));
    wait_idle();
  end
  ecc_wait_applied();
  if (poisoned) begin
    host.poisoned_pages[page] = 1;
    for (int l = 0; l < 64; l++) begin
      imc_ref_model_pkg::mark_uncertain(page * 64 + l);
    end
  end

  // the reads that find the error
  rd(8'd2, line_addr(page, 0));
  rd(8'd3, line_addr(page, 1));
  wait_idle();
  repeat (50) @(posedge clk);

  read_stat("STAT_ECC_CORRECTED", value);
  check(value - corrected == (two ? 0 : 1),
        $sformatf("%s: ECC_CORRECTED rose by %0d", what, value - corrected));
  read_stat("STAT_ECC_UNCORRECTED", value);
  check(value - uncorrected == (two ? 1 : 0),
        $sformatf("%s: ECC_UNCORRECTED rose by %0d", what, value - uncorrected));
  apb_read("STATUS", status);
  check((status & rv("STATUS_FATAL")) == 0, $sformatf("%s: STATUS.FATAL set", what));
  expect_cause("IRQ_FATAL", 0);

  if (poisoned) begin
    apb_read("ERR_LOG", log_word);
    check(log_word[31:16] == 16'd1, $sformatf("%s: %0d errors logged", what, log_word[31:16]));
    expect_log("ERR_KIND_META_UNCORR", 1, page);
    expect_cause("IRQ_META_UNCORR");
    lone_read(page, 5, errors, poisons);
    check(errors == 1 && poisons == 1,
          $sformatf("%s: read of the poisoned page drew %0d SLVERR, %0d RUSER", what, errors,
                    poisons));
    slverr = host.b_slverr;
    wr(8'd4, line_addr(page, 6), gen_line(DC_SMALL));
    wait_idle();
    check(host.b_slverr == slverr + 1, $sformatf("%s: write to the poisoned page not refused",
                                                 what));
  end else begin
    apb_read("ERR_LOG", log_word);
    check((log_word & rv("ERR_LOG_VALID")) == 0,
          $sformatf("%s: error logged, ERR_LOG 0x%08h", what, log_word));
    expect_cause("IRQ_META_UNCORR", 0);
    rd(8'd5, line_addr(page, 0));
    rd(8'd6, line_addr(page, 1));
    wait_idle();
  end
endtask

task automatic test_ecc_double_positions();
  localparam int unsigned TAG_BITS = imc_pkg::PAGE_W - $clog2(imc_pkg::IMC_CFG.meta_sets)
                                     - $clog2(imc_pkg::IMC_CFG.meta_banks);
  int unsigned clean_pairs[4][2];
  int unsigned dirty_pairs[4][2];
  int unsigned clean_singles[19];
  int unsigned dirty_singles[7];
  int unsigned tag_singles[5];
  int unsigned tag_pairs[4][2];
  longint unsigned clean_page;
  longint unsigned dirty_page;
  longint unsigned corrected;
  longint unsigned value;
  longint unsigned lead;
  longint unsigned other;
  int unsigned cases;

  clean_pairs   = '{'{0, 11}, '{0, 63}, '{20, 47}, '{62, 63}};
  dirty_pairs   = '{'{0, 11}, '{0, 63}, '{33, 34}, '{1, 62}};
  clean_singles = '{0, 1, 2, 3, 11, 63, 64, 75, 127, 255, 300, 448, 511,
                    512, 513, 519, 520, 547, 575};
  dirty_singles = '{0, 64, 75, 310, 511, 512, 575};
  tag_singles   = '{0, 9, TAG_BITS - 1, TAG_BITS, TAG_BITS + 5};
  tag_pairs     = '{'{0, 1}, '{0, TAG_BITS - 1}, '{5, 12}, '{TAG_BITS - 2, TAG_BITS - 1}};

  // clean entries with content, out of the cache
  clean_page = 1000;
  for (int i = 0; i < 64; i++) begin
    write_serial(clean_page + 5 * i, 0, 2, DC_SMALL);
  end
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  cases = 0;

  // two flips in each word, clean and dirty
  dirty_page = 2000;
  for (int w = 0; w < 8; w++) begin
    foreach (clean_pairs[i]) begin
      ecc_position_case(0, 0, 1, 64 * w + clean_pairs[i][0], 64 * w + clean_pairs[i][1],
                        clean_page + 5 * cases);
      cases++;
    end
    foreach (dirty_pairs[i]) begin
      ecc_position_case(0, 1, 1, 64 * w + dirty_pairs[i][0], 64 * w + dirty_pairs[i][1],
                        dirty_page);
      dirty_page += 5;
    end
  end

  // one flip, entry and check bits
  foreach (clean_singles[i]) begin
    ecc_position_case(0, 0, 0, clean_singles[i], 0, clean_page + 5 * cases);
    cases++;
  end
  foreach (dirty_singles[i]) begin
    ecc_position_case(0, 1, 0, dirty_singles[i], 0, dirty_page);
    dirty_page += 5;
  end

  // tag array, clean ways only, because a double flip in a dirty way's tag is fatal
  foreach (tag_singles[i]) begin
    ecc_position_case(1, 0, 0, tag_singles[i], 0, clean_page + 5 * cases);
    cases++;
  end
  foreach (tag_pairs[i]) begin
    ecc_position_case(1, 0, 1, tag_pairs[i][0], tag_pairs[i][1], clean_page + 5 * cases);
    cases++;
  end
  check(cases <= 64, $sformatf("%0d clean cases for 64 prepared pages", cases));

  // A tag error left by a prefetch that no op reads, and an entry error in a dirty entry of the
  // same bank. The two reads are issued a few cycles apart, so that in some pass the tag error is
  // found in c1 while the entry error is acted on in c3.
  dram.lat_min = 80;
  dram.lat_max = 80;
  for (int gap = 0; gap < 8; gap++) begin
    lead = 3000 + 64 * gap;
    other = 3200 + 64 * gap + ((lead + 2) % 4);
    write_serial(other, 0, 1, DC_SMALL);
    rd(8'd1, line_addr(lead, 1));
    wait_quiet(500);
    ecc_arm(1, 0, 5);
    rd(8'd1, line_addr(lead, 32));
    ecc_wait_applied();
    wait_quiet(500);
    ecc_arm(0, 0, 100);
    write_serial(other, 1, 1, DC_SMALL);
    ecc_wait_applied();
    wait_quiet(200);
    read_stat("STAT_ECC_CORRECTED", corrected);

    fork
      rd(8'd8, line_addr(other, 0));
      begin
        repeat (gap) @(posedge clk);
        rd(8'd9, line_addr(lead + 2, 0));
      end
    join
    wait_idle();

    // the other prefetched page, in case the tag flip went there
    rd(8'd10, line_addr(lead + 3, 0));
    wait_idle();
    repeat (50) @(posedge clk);
    read_stat("STAT_ECC_CORRECTED", value);
    check(value - corrected == 2,
          $sformatf("tag and entry errors %0d cycles apart: ECC_CORRECTED rose by %0d", gap,
                    value - corrected));
  end
endtask
