// a full write to a cold page whose entry fill fails late, and a read of the same line a few
// cycles behind it: the read must not see the write's data, since the write changes nothing
task automatic test_fwd_fill_error();
  longint unsigned page;
  longint unsigned meta;
  longint unsigned line;
  longint unsigned logged;
  longint unsigned counted_before;
  longint unsigned counted;
  longint unsigned slverr_before;
  longint unsigned poison_before;
  longint unsigned b_before;
  int unsigned rd_errors_before;
  int unsigned index;
  int unsigned gap;
  int unsigned rounds;
  int unsigned read_failed;
  logic [31:0] value;
  if (!$value$plusargs("ROUNDS=%d", rounds)) begin
    rounds = 12;
  end
  host.allow_mem_errors = 1;
  read_failed = 0;
  wait_quiet(500);

  for (int unsigned round = 0; round < rounds; round++) begin
    page = 4000 + 40 * round;
    meta = meta_block + page;
    index = 1 + (7 * round) % 31 + ((round % 2 == 1) ? 32 : 0);
    line = page * LINES_PER_PAGE + index;
    gap = 2 + round % 4;
    clear_errors();
    read_stat("STAT_DRAM_ERRORS", counted_before);
    rd_errors_before = dram.rd_err_count;
    slverr_before = host.slverr_beats;
    poison_before = host.poison_beats;
    b_before = host.b_slverr;

    // the entry's first fill fails, 300 cycles after its read
    dram.block_latency[meta] = 300;
    dram.inject(0, meta, meta + 1, 1, 1000);
    imc_ref_model_pkg::refused[line] = imc_ref_model_pkg::REFUSE_FILL;
    wr(8'd1, line_addr(page, index), gen_line(DC_RANDOM));
    repeat (gap) @(posedge clk);
    rd(8'd2, line_addr(page, index));
    wait_idle();

    // the write fails whole; the read is answered zero or SLVERR without RUSER
    check(dram.rd_err_count - rd_errors_before == 1,
          $sformatf("round %0d: %0d failed fills of page %0d, expected 1", round,
                    dram.rd_err_count - rd_errors_before, page));
    check(host.b_slverr - b_before == 1,
          $sformatf("round %0d: %0d B SLVERR for the write of line %0d of page %0d, expected 1",
                    round, host.b_slverr - b_before, index, page));
    check(host.slverr_beats - slverr_before <= 1 && host.poison_beats == poison_before,
          $sformatf("round %0d: %0d SLVERR and %0d RUSER beats on the read, at most 1 and 0",
                    round, host.slverr_beats - slverr_before, host.poison_beats - poison_before));
    read_failed += 32'(host.slverr_beats - slverr_before);
    imc_ref_model_pkg::uncertain.delete(line);
    expect_log("ERR_KIND_META_FILL", 1, page);
    apb_read("ERR_LOG", value);
    check((value >> rv("ERR_LOG_COUNT_SHIFT")) == 1,
          $sformatf("round %0d: ERR_LOG 0x%0h, expected a count of 1", round, value));
    read_stat("STAT_DRAM_ERRORS", counted);
    check(counted - counted_before == 1,
          $sformatf("round %0d: DRAM_ERRORS up by %0d, expected 1", round, counted - counted_before));

    // the fill now succeeds and the line still reads as it was
    slverr_before = host.slverr_beats;
    rd(8'd3, line_addr(page, index));
    wait_idle();
    check(host.slverr_beats == slverr_before,
          $sformatf("round %0d: later read of line %0d of page %0d got SLVERR", round, index, page));
    dram.block_latency.delete(meta);
    dram.clear_rules();
  end
  $display("fwd_fill_error: %0d of %0d reads behind a failing write answered SLVERR", read_failed,
           rounds);
  clear_errors();
  readback_at_end = 1;
endtask
