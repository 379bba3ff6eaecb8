// a page whose dirty entry was pushed out of the cache, read and written while its fills fail

typedef enum int {
  VICTIM_HELD,
  VICTIM_REFUSED,
  VICTIM_LANDED
} victim_case_e;

class victim_steps;

  static function string case_name(input victim_case_e how);
    case (how)
      VICTIM_HELD: return "held";
      VICTIM_REFUSED: return "refused";
      default: return "landed";
    endcase
  endfunction

  // reads of line 5, which starts no prefetch, of 22 other pages of the page's bank and set
  static task push_out(input longint unsigned page);
    for (int k = 2; k < 24; k++) begin
      rd(8'(k), line_addr(page + 512 * k, 5));
    end
    wait_idle();
  endtask

  // lines of the page that the entry in memory does not hold as the model has them
  static function int unsigned stored_mismatches(input longint unsigned page);
    imc_entry_t entry;
    imc_ref_model_pkg::slot_t slot;
    imc_ref_codec_pkg::ref_dec_t decoded;
    line_t data;
    longint unsigned line;
    int unsigned bad;
    entry = imc_entry_t'(dram.peek(meta_block + page));
    bad = 0;
    if (imc_ref_model_pkg::entry_problem(entry) != "" || mode_poisoned(entry.mode)) begin
      $display("victim: page %0d entry 0x%0h: %s", page, entry,
               imc_ref_model_pkg::entry_problem(entry));
      return LINES_PER_PAGE;
    end
    for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
      line = page * LINES_PER_PAGE + i;
      slot = imc_ref_model_pkg::line_slot(entry, i);
      data = '0;
      if (slot.stored) begin
        data = dram.peek(imc_ref_model_pkg::block_addr(entry, slot.block) >> 6);
        if (!slot.raw) begin
          decoded = imc_ref_codec_pkg::decode(data, slot.bucket);
          data = decoded.data;
        end
      end
      if (imc_ref_model_pkg::known(line) && data != imc_ref_model_pkg::read_line(line)) begin
        bad++;
      end
    end
    return bad;
  endfunction

  static task run_case(input victim_case_e how, input longint unsigned page, input bit poison);
    longint unsigned meta;
    longint unsigned neighbour;
    longint unsigned bystander;
    longint unsigned start;
    longint unsigned slverr_before;
    longint unsigned poison_before;
    longint unsigned b_before;
    longint unsigned counted_before;
    longint unsigned counted;
    int unsigned rd_errors_before;
    int unsigned wr_errors_before;
    int unsigned page_beats;
    int unsigned page_writes;
    int unsigned rd_errors;
    int unsigned wr_errors;
    int unsigned mismatches;
    logic [31:0] value;
    imc_entry_t written_back;
    strb_t low_bytes;
    string name;
    bit fails;
    name = case_name(how);
    if (poison) begin
      name = {name, " poisoned"};
    end
    fails = (how == VICTIM_LANDED);
    meta = meta_block + page;
    neighbour = page + 512;
    bystander = page + 16;
    low_bytes = '0;
    low_bytes[7:0] = '1;

    // the page, a page of its set and one of another set
    for (int l = 0; l < 24; l++) begin
      wr(8'(l), line_addr(page, l), line_of_size(1 + tb_rand_range(7)));
    end
    for (int l = 0; l < 8; l++) begin
      wr(8'(32 + l), line_addr(neighbour, l), gen_line(DC_POINTER));
      wr(8'(40 + l), line_addr(bystander, l), gen_line(DC_MIXED));
    end
    wait_quiet(500);

    // every fill of the entry fails from here on
    clear_errors();
    read_stat("STAT_DRAM_ERRORS", counted_before);
    rd_errors_before = dram.rd_err_count;
    wr_errors_before = dram.wr_err_count;
    dram.inject(poison ? 1 : 0, meta, meta + 1, -1, 1000);
    if (how == VICTIM_HELD) begin
      dram.b_hold_lo = meta;
      dram.b_hold_hi = meta + 1;
    end
    if (how == VICTIM_REFUSED) begin
      dram.inject(2, meta, meta + 1, -1, 1000);
    end
    dram.log_writes = 1;
    dram.block_writes.delete();
    push_out(page);
    check(dram.block_writes.exists(meta),
          $sformatf("%s: the entry of page %0d was written back", name, page));
    if (how == VICTIM_HELD) begin
      check(dram.wr_out.exists(meta), $sformatf("%s: the writeback waits for its B", name));
    end
    if (how == VICTIM_LANDED) begin
      start = cycle;
      while (dram.wr_out.exists(meta) && cycle - start < 5000) begin
        @(posedge clk);
      end
      check(!dram.wr_out.exists(meta), $sformatf("%s: the writeback got its B", name));
      written_back = imc_entry_t'(dram.peek(meta));
      check(stored_mismatches(page) == 0,
            $sformatf("%s: the written-back entry holds every line of page %0d", name, page));
    end

    // reads of lines 0 to 7 and a burst over unwritten lines 24 to 27; full writes of lines 8
    // to 15 and 40, partial writes of lines 16 and 17; other pages meanwhile
    slverr_before = host.slverr_beats;
    poison_before = host.poison_beats;
    b_before = host.b_slverr;
    page_beats = 0;
    page_writes = 0;
    for (int n = 0; n < 8; n++) begin
      rd(8'(n), line_addr(page, n));
      page_beats++;
      if (fails) begin
        imc_ref_model_pkg::refused[page * 64 + 8 + n] = imc_ref_model_pkg::REFUSE_FILL;
      end
      wr(8'(16 + n), line_addr(page, 8 + n), line_of_size(1 + tb_rand_range(7)));
      page_writes++;
      rd(8'(32 + n), line_addr(neighbour, n));
      rd(8'(40 + n), line_addr(bystander, n));
      wr(8'(48 + n), line_addr(bystander, 8 + n), gen_line(DC_SMALL));
    end
    rd(8'd8, line_addr(page, 24), 3);
    page_beats += 4;
    for (int l = 16; l < 18; l++) begin
      if (fails) begin
        imc_ref_model_pkg::refused[page * 64 + l] = imc_ref_model_pkg::REFUSE_FILL;
      end
      wr(8'(l + 8), line_addr(page, l), gen_line(DC_RANDOM), low_bytes);
      page_writes++;
    end
    if (fails) begin
      imc_ref_model_pkg::refused[page * 64 + 40] = imc_ref_model_pkg::REFUSE_FILL;
    end
    wr(8'd26, line_addr(page, 40), gen_line(DC_DOUBLE));
    page_writes++;
    wait_idle();
    repeat (200) @(posedge clk);
    rd_errors = dram.rd_err_count - rd_errors_before;
    wr_errors = dram.wr_err_count - wr_errors_before;
    $display("victim %s: %0d failed fills, %0d refused writebacks by cycle %0d", name, rd_errors,
             wr_errors, cycle);

    // with the entry in the writeback buffer every request is served; once it has landed,
    // every request of the page fails without RUSER and every other one is served
    check(host.slverr_beats - slverr_before == (fails ? page_beats : 0) &&
          host.poison_beats == poison_before,
          $sformatf("%s: %0d SLVERR and %0d RUSER beats, expected %0d and none", name,
                    host.slverr_beats - slverr_before, host.poison_beats - poison_before,
                    fails ? page_beats : 0));
    check(host.b_slverr - b_before == (fails ? page_writes : 0),
          $sformatf("%s: %0d B SLVERR, expected %0d", name, host.b_slverr - b_before,
                    fails ? page_writes : 0));
    if (fails) begin
      check(rd_errors != 0, $sformatf("%s: the entry's fill met %0d errors", name, rd_errors));
      for (int l = 8; l < 18; l++) begin
        imc_ref_model_pkg::uncertain.delete(page * 64 + l);
      end
      imc_ref_model_pkg::uncertain.delete(page * 64 + 40);
      expect_log("ERR_KIND_META_FILL", 1, page);
      apb_read("ERR_LOG", value);
      check((value >> rv("ERR_LOG_COUNT_SHIFT")) == rd_errors,
            $sformatf("%s: the log counts %0d errors for %0d failed fills", name,
                      value >> rv("ERR_LOG_COUNT_SHIFT"), rd_errors));
    end else begin
      check(rd_errors == 0, $sformatf("%s: %0d failed fills of an entry in the writeback buffer",
                                      name, rd_errors));
    end
    if (how == VICTIM_HELD) begin
      check(dram.wr_out.exists(meta),
            $sformatf("%s: every request was answered while the writeback waited", name));
      apb_read("ERR_LOG", value);
      check((value & rv("ERR_LOG_VALID")) == 0, $sformatf("%s: ERR_LOG 0x%0h", name, value));
    end
    if (how == VICTIM_REFUSED) begin
      check(wr_errors != 0, $sformatf("%s: %0d writebacks refused", name, wr_errors));
      expect_log("ERR_KIND_META_WB", 1, page);
    end
    apb_read("IRQ_STATUS", value);
    check(value == ((how == VICTIM_REFUSED) ? rv("IRQ_META_WB_ERR") : 0),
          $sformatf("%s: IRQ_STATUS 0x%0h", name, value));

    // memory answers again
    dram.clear_rules();
    dram.b_hold_lo = 0;
    dram.b_hold_hi = 0;
    wait_quiet(1000);
    read_stat("STAT_DRAM_ERRORS", counted);
    check(counted - counted_before == dram.rd_err_count - rd_errors_before +
                                      dram.wr_err_count - wr_errors_before,
          $sformatf("%s: DRAM_ERRORS up by %0d, memory gave %0d", name, counted - counted_before,
                    dram.rd_err_count - rd_errors_before + dram.wr_err_count - wr_errors_before));
    if (how == VICTIM_LANDED) begin
      dram.block_writes.delete();
      push_out(page);
      wait_quiet(500);
      check(imc_entry_t'(dram.peek(meta)) == written_back && !dram.block_writes.exists(meta),
            $sformatf("%s: the entry in memory is still the written-back one", name));
    end
    clear_errors();

    // the page is served as before, and its entry reaches memory whole
    slverr_before = host.slverr_beats;
    b_before = host.b_slverr;
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    for (int l = 8; l < 12; l++) begin
      wr(8'(l), line_addr(page, l), line_of_size(1 + tb_rand_range(7)));
    end
    wait_idle();
    for (int l = 0; l < 16; l++) begin
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    check(host.slverr_beats == slverr_before && host.b_slverr == b_before,
          $sformatf("%s: page %0d served again, %0d SLVERR beats and %0d B SLVERR", name, page,
                    host.slverr_beats - slverr_before, host.b_slverr - b_before));
    dram.block_writes.delete();
    push_out(page);
    wait_quiet(500);
    mismatches = stored_mismatches(page);
    check(dram.block_writes.exists(meta) && mismatches == 0,
          $sformatf("%s: page %0d written back again (%0b) with every line, %0d differ", name,
                    page, dram.block_writes.exists(meta), mismatches));
    dram.log_writes = 0;
    apb_read("IRQ_STATUS", value);
    check(value == 0, $sformatf("%s: IRQ_STATUS 0x%0h at the end", name, value));
  endtask

  // the page's requests at a random point of the push-out, so they meet its entry cached, in
  // flight to memory or gone; a read is served or fails without RUSER, a write lands or fails
  // and leaves its line as it was
  static task race(input longint unsigned page, input bit poison, input int unsigned rounds);
    line_t old_data[longint unsigned];
    longint unsigned meta;
    longint unsigned slverr_before;
    longint unsigned poison_before;
    longint unsigned b_before;
    int unsigned rd_errors_before;
    int unsigned first;
    int unsigned failed_rounds;
    int unsigned failed_writes;
    int unsigned failed_beats;
    int unsigned round_writes;
    int unsigned mismatches;
    int unsigned issued[3];
    int unsigned failed_in[3];
    int unsigned state;
    longint unsigned start;
    meta = meta_block + page;
    issued = '{0, 0, 0};
    failed_in = '{0, 0, 0};
    dram.log_writes = 1;
    failed_rounds = 0;
    failed_writes = 0;
    failed_beats = 0;
    for (int l = 0; l < 32; l++) begin
      wr(8'(l), line_addr(page, l), line_of_size(1 + tb_rand_range(7)));
    end
    wait_quiet(500);

    for (int round = 0; round < rounds; round++) begin
      wr(8'd0, line_addr(page, 32 + round % 32), line_of_size(1 + tb_rand_range(7)));
      wait_idle();
      first = 4 * (round % 8);
      old_data.delete();
      for (int l = first; l < first + 4; l++) begin
        old_data[page * 64 + l] = imc_ref_model_pkg::read_line(page * 64 + l);
      end
      slverr_before = host.slverr_beats;
      poison_before = host.poison_beats;
      b_before = host.b_slverr;
      rd_errors_before = dram.rd_err_count;
      dram.inject(poison ? 1 : 0, meta, meta + 1, -1, 1000);
      dram.block_writes.delete();
      for (int k = 2; k < 24; k++) begin
        rd(8'(k), line_addr(page + 512 * k, 5));
      end
      start = cycle;
      case (round % 3)
        0: repeat (tb_rand_range(300)) @(posedge clk);
        1: begin
          while (!dram.block_writes.exists(meta) && cycle - start < 5000) begin
            @(posedge clk);
          end
          repeat (tb_rand_range(40)) @(posedge clk);
        end
        default: begin
          while ((!dram.block_writes.exists(meta) || dram.wr_out.exists(meta)) &&
                 cycle - start < 5000) begin
            @(posedge clk);
          end
          repeat (tb_rand_range(200)) @(posedge clk);
        end
      endcase
      state = !dram.block_writes.exists(meta) ? 0 : dram.wr_out.exists(meta) ? 1 : 2;
      issued[state]++;
      for (int l = first; l < first + 4; l++) begin
        wr(8'(120 + l - first), line_addr(page, l), line_of_size(1 + tb_rand_range(7)));
        rd(8'(100 + l - first), line_addr(page, (first + 4 + 2 * (l - first)) % 32));
        rd(8'(104 + l - first), line_addr(page, (first + 5 + 2 * (l - first)) % 32));
      end
      wait_idle();
      dram.clear_rules();

      // a write that failed leaves its line as it was
      round_writes = 0;
      foreach (old_data[line]) begin
        if (imc_ref_model_pkg::uncertain.exists(line)) begin
          imc_ref_model_pkg::uncertain.delete(line);
          if (old_data[line] == '0) begin
            imc_ref_model_pkg::golden.delete(line);
          end else begin
            imc_ref_model_pkg::golden[line] = old_data[line];
          end
          round_writes++;
        end
      end
      check(host.b_slverr - b_before == round_writes && host.poison_beats == poison_before &&
            host.slverr_beats - slverr_before <= 8,
            $sformatf("race round %0d: %0d B SLVERR, %0d failed writes, %0d SLVERR, %0d RUSER",
                      round, host.b_slverr - b_before, round_writes,
                      host.slverr_beats - slverr_before, host.poison_beats - poison_before));
      if (dram.rd_err_count == rd_errors_before) begin
        check(round_writes == 0 && host.slverr_beats == slverr_before,
              $sformatf("race round %0d: requests failed with no failed fill", round));
      end else begin
        failed_rounds++;
        failed_in[state]++;
      end
      failed_writes += round_writes;
      failed_beats += 32'(host.slverr_beats - slverr_before);
      clear_errors();
    end
    $display("victim race: %0d of %0d rounds met a failed fill, %0d beats and %0d writes failed",
             failed_rounds, rounds, failed_beats, failed_writes);
    $display("victim race: requests before the writeback %0d (%0d failed), during its B %0d (%0d), after it %0d (%0d)",
             issued[0], failed_in[0], issued[1], failed_in[1], issued[2], failed_in[2]);
    check(failed_rounds != 0 && failed_rounds != rounds,
          $sformatf("race: %0d of %0d rounds met a failed fill, expected some and not all",
                    failed_rounds, rounds));

    // the page is served again, and its entry reaches memory whole
    slverr_before = host.slverr_beats;
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    wr(8'd0, line_addr(page, 63), line_of_size(1 + tb_rand_range(7)));
    wait_idle();
    check(host.slverr_beats == slverr_before,
          $sformatf("race: page %0d served again, %0d SLVERR beats", page,
                    host.slverr_beats - slverr_before));
    dram.log_writes = 1;
    dram.block_writes.delete();
    push_out(page);
    wait_quiet(500);
    mismatches = stored_mismatches(page);
    check(dram.block_writes.exists(meta) && mismatches == 0,
          $sformatf("race: the entry of page %0d written back (%0b) holds every line, %0d differ",
                    page, dram.block_writes.exists(meta), mismatches));
    dram.log_writes = 0;
  endtask

endclass

task automatic test_victim_fill_error();
  int unsigned poison;
  if (!$value$plusargs("POISON=%d", poison)) begin
    poison = 0;
  end
  host.allow_mem_errors = 1;
  victim_steps::run_case(VICTIM_HELD, 40, poison != 0);
  victim_steps::run_case(VICTIM_REFUSED, 41, poison != 0);
  victim_steps::run_case(VICTIM_LANDED, 42, poison != 0);
  victim_steps::race(43, poison != 0, 18);
  readback_at_end = 1;
  walk_at_end = 1;
endtask
