  // traffic shape
  typedef struct {
    int unsigned rd_pct;
    int unsigned partial_pct;
    int unsigned burst_pct;
    int unsigned bad_pct;
    int unsigned oob_pct;
    longint unsigned page_lo;
    longint unsigned pages;
    int unsigned lines;
    int unsigned ids;
    int unsigned hot_pct;
    int unsigned hot_lines;
    int unsigned max_out;
    int unsigned weights[DATA_CLASSES];
  } traffic_t;

  longint unsigned touched_pages[longint unsigned];
  longint unsigned hot_set[$];
  longint unsigned free_pages[$];
  bit os_agent_on;
  int unsigned os_discards;

  function automatic traffic_t default_traffic();
    traffic_t t;
    t.rd_pct = 50;
    t.partial_pct = 20;
    t.burst_pct = 25;
    t.bad_pct = 0;
    t.oob_pct = 0;
    t.page_lo = 0;
    t.pages = 64;
    t.lines = 64;
    t.ids = 64;
    t.hot_pct = 0;
    t.hot_lines = 16;
    t.max_out = 128;
    t.weights = '{10, 25, 20, 15, 15, 15};
    return t;
  endfunction

  // reset and initialization

  // reset is asserted away from the clock edge to keep the checks free of races, and at
  // time 1 for the first reset, so a design started from random state sees a falling edge
  // before the first rising clock edge at time 2
  task automatic assert_reset();
    if ($time == 0) begin
      #1;
    end else begin
      @(negedge clk);
    end
    rst_n = 1'b0;
    imc_ref_model_pkg::clear(host_pages * LINES_PER_PAGE);
    touched_pages.delete();
  endtask

  task automatic release_reset(input int unsigned cycles = 8);
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // single requests

  function automatic logic [HOST_ADDR_W-1:0] line_addr(input longint unsigned page,
                                                       input int unsigned line);
    return HOST_ADDR_W'(page * 4096 + line * 64);
  endfunction

  function automatic bit acceptable_now(input longint unsigned line, input line_t data);
    line_t values[$];
    imc_ref_model_pkg::acceptable(line, values);
    foreach (values[i]) begin
      if (values[i] == data) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned entry_chunks(input imc_entry_t entry);
    int unsigned count;
    count = 0;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      if (entry.chunk[c] != 0) begin
        count++;
      end
    end
    return count;
  endfunction

  // The steps are static methods of a class, so that the Verilator build keeps one copy
  // of each rather than one in every test that calls it. The tasks after the class only
  // forward to them.
  class tb_steps;

    static task apb_write(input string name, input logic [31:0] value, input bit expect_err = 0);
      logic slverr;
      apb.write(ra(name), value, slverr);
      check(slverr == expect_err, $sformatf("PSLVERR %0b on write of %s, expected %0b", slverr,
                                            name, expect_err));
    endtask

    static task apb_read(input string name, output logic [31:0] value);
      logic slverr;
      apb.read(ra(name), value, slverr);
      if (slverr) begin
        check(0, $sformatf("PSLVERR on read of %s", name));
      end
    endtask

    static task read_stat(input string name, output longint unsigned value);
      logic [31:0] lo;
      logic [31:0] hi;
      logic slverr;
      logic [11:0] addr;
      addr = 12'(rv("STAT_BASE") + rv("STAT_STRIDE") * rv(name));
      apb.read(addr, lo, slverr);
      apb.read(addr + 12'd4, hi, slverr);
      value = {16'h0, hi[15:0], lo};
    endtask

    static task program_regions();
      dram.set_region(REG_META, meta_block * 64, host_pages * 64);
      dram.set_region(REG_STACK, stack_block * 64, ((pool_chunks + 15) / 16) * 64);
      dram.set_region(REG_POOL, pool_chunk * 512, pool_chunks * 512);
      apb_write("META_BASE", 32'(meta_block));
      apb_write("STACK_BASE", 32'(stack_block));
      apb_write("POOL_BASE", 32'(pool_chunk));
      apb_write("POOL_CHUNKS", 32'(pool_chunks));
      apb_write("HOST_PAGES", 32'(host_pages));
      apb_write("LOW_WM", 32'(low_wm));
      apb_write("CRIT_WM", 32'(crit_wm));
      if (repack_setting != rv("REPACK_RESET")) begin
        apb_write("REPACK", repack_setting);
      end
    endtask

    static task wait_init(input bit expect_fail = 0);
      logic [31:0] status;
      longint unsigned start;
      start = cycle;
      do begin
        repeat (64) @(posedge clk);
        apb_read("STATUS", status);
      end while ((status & (rv("STATUS_INIT_DONE") | rv("STATUS_INIT_FAILED"))) == 0 &&
                 cycle - start < 64 * host_pages + 100000);
      if (expect_fail) begin
        check((status & rv("STATUS_INIT_FAILED")) != 0, "initialization reports failure");
        check((status & rv("STATUS_HOST_OPEN")) == 0, "host port stays closed after a failure");
      end else begin
        check((status & rv("STATUS_INIT_DONE")) != 0 && (status & rv("STATUS_HOST_OPEN")) != 0,
              $sformatf("initialization done and host port open, STATUS 0x%0h", status));
        check(dram.meta_written >= host_pages,
              $sformatf("initialization wrote %0d of %0d entries", dram.meta_written, host_pages));
      end
    endtask

    static task bring_up();
      logic [31:0] value;
      assert_reset();
      release_reset();
      repeat (4) @(posedge clk);
      apb_read("ID", value);
      check(value == rv("ID_VALUE"), $sformatf("ID reads 0x%0h", value));
      apb_read("CRIT_WM", value);
      check(value == rv("CRIT_WM_RESET"), $sformatf("CRIT_WM reset value 0x%0h", value));
      apb_read("STATUS", value);
      check((value & rv("STATUS_HOST_OPEN")) == 0, "host port closed before enable");
      program_regions();
      apb_write("CTRL", rv("CTRL_ENABLE"));
      wait_init();
      apb_write("HOST_PAGES", 32'(host_pages), 1'b1);
    endtask

    // waiting

    // registers and counters printed when traffic does not drain
    static task diagnose();
      logic [31:0] value;
      longint unsigned count;
      string names[$];
      names = '{"STATUS", "FREE_COUNT", "LOST_CHUNKS", "CMD_STATUS", "IRQ_STATUS", "ERR_LOG",
                "ERR_ADDR_LO"};
      foreach (names[i]) begin
        apb_read(names[i], value);
        $display("diagnose: %s 0x%0h", names[i], value);
      end
      for (int n = 0; n < int'(rv("STAT_COUNT")); n++) begin
        logic [31:0] lo;
        logic [31:0] hi;
        logic slverr;
        apb.read(12'(rv("STAT_BASE") + rv("STAT_STRIDE") * n), lo, slverr);
        apb.read(12'(rv("STAT_BASE") + rv("STAT_STRIDE") * n + 4), hi, slverr);
        $display("diagnose: counter %0d = %0d", n, {hi[15:0], lo});
      end
      $display("diagnose: host %0d reads and %0d writes outstanding, %0d W beats queued",
               host.reads_out, host.writes_out, host.w_q.size());
      $display("diagnose: memory %0d reads and %0d writes pending", dram.rd_pend.size(),
               dram.b_pend.size());
    endtask

    static task wait_idle(input longint unsigned limit = 60000);
      longint unsigned start;
      start = cycle;
      while (!host.idle() && cycle - start < limit) begin
        @(posedge clk);
      end
      if (!host.idle()) begin
        diagnose();
      end
      check(host.idle(), $sformatf("host traffic drained within %0d cycles (%0d reads, %0d writes left)",
                                   limit, host.reads_out, host.writes_out));
      repeat (4) @(posedge clk);
    endtask

    static task wait_quiet(input int unsigned cycles = 2000);
      wait_idle();
      repeat (cycles) @(posedge clk);
    endtask

    static task throttle(input int unsigned max_out);
      longint unsigned start;
      start = cycle;
      while (host.reads_out + host.writes_out >= max_out || host.rd_q.size() > 2 ||
             host.wr_q.size() > 2) begin
        @(posedge clk);
        if (cycle - start > 60000) begin
          diagnose();
          check(0, "host requests made no progress for 60000 cycles");
          finish_test();
        end
      end
    endtask

    static task rd(input logic [7:0] id, input logic [HOST_ADDR_W-1:0] addr,
                   input int unsigned len = 0);
      host.push_read(id, addr, len);
    endtask

    static task wr(input logic [7:0] id, input logic [HOST_ADDR_W-1:0] addr, input line_t data,
                   input strb_t strb = '1);
      logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
      logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
      beats = '0;
      strbs = '0;
      beats[0] = data;
      strbs[0] = strb;
      touched_pages[addr >> 12] = 1;
      host.push_write(id, addr, 0, beats, strbs);
    endtask

    // random traffic

    static task random_txn(input traffic_t t);
      logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
      logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
      longint unsigned page;
      int unsigned line;
      int unsigned len;
      int unsigned size;
      logic [1:0] burst;
      logic [7:0] id;
      bit is_read;
      int unsigned roll;
      logic [HOST_ADDR_W-1:0] addr;
      page = t.page_lo + tb_rand_range(32'(t.pages - 1));
      line = tb_rand_range(t.lines - 1);
      if (t.hot_pct != 0 && hot_set.size() != 0 && tb_rand_range(99) < t.hot_pct) begin
        page = hot_set[tb_rand_range(hot_set.size() - 1)] / 64;
        line = 32'(hot_set[tb_rand_range(hot_set.size() - 1)] % 64);
      end
      len = 0;
      if (tb_rand_range(99) < t.burst_pct) begin
        len = tb_rand_range(3);
        if (line + len > 63) begin
          line = 63 - len;
        end
      end
      size = 6;
      burst = BURST_INCR;
      if (t.oob_pct != 0 && tb_rand_range(99) < t.oob_pct) begin
        page = host_pages + tb_rand_range(1000);
      end
      if (page < host_pages && t.bad_pct != 0 && tb_rand_range(99) < t.bad_pct) begin
        roll = tb_rand_range(4);
        case (roll)
          0: size = tb_rand_range(5);
          1: len = 4 + tb_rand_range(3);
          2: begin
            burst = BURST_WRAP;
            len = 1 + tb_rand_range(2);
          end
          3: begin
            burst = BURST_FIXED;
            len = 1 + tb_rand_range(2);
          end
          default: begin
            line = 62;
            len = 2 + tb_rand_range(1);
          end
        endcase
        if (line + (len > 3 ? 3 : len) > 63 && roll != 4) begin
          line = 60;
        end
      end
      if (t.bad_pct != 0 && burst == BURST_FIXED && len == 0) begin
        burst = BURST_INCR;
      end
      addr = line_addr(page, line);
      id = 8'(tb_rand_range(t.ids - 1));
      is_read = (tb_rand_range(99) < t.rd_pct);
      throttle(t.max_out);
      if (is_read) begin
        host.push_read(id, addr, len, size, burst);
      end else begin
        beats = '0;
        strbs = '0;
        for (int b = 0; b < MAX_BEATS; b++) begin
          beats[b] = gen_line(pick_class(t.weights));
          strbs[b] = '1;
          if (tb_rand_range(99) < t.partial_pct) begin
            strbs[b] = gen_strb(1 + tb_rand_range(2));
          end
        end
        if (page < host_pages && size == 6 && len < 4 && burst == BURST_INCR) begin
          touched_pages[page] = 1;
        end
        host.push_write(id, addr, len, beats, strbs, size, burst);
      end
    endtask

    static task traffic(input traffic_t t, input int unsigned count);
      for (int unsigned n = 0; n < count; n++) begin
        random_txn(t);
      end
    endtask

    // read every line the model holds, and a sample of zero lines around them
    static task readback(input int unsigned ids = 32);
      longint unsigned line;
      int unsigned n;
      n = 0;
      if (imc_ref_model_pkg::golden.first(line)) begin
        do begin
          throttle(128);
          host.push_read(8'(n % ids), HOST_ADDR_W'(line * 64), 0);
          n++;
        end while (imc_ref_model_pkg::golden.next(line));
      end
      foreach (touched_pages[page]) begin
        throttle(128);
        host.push_read(8'(n % ids), line_addr(page, tb_rand_range(63)), 0);
        n++;
      end
      wait_idle();
    endtask

    // reading enough other pages to push every dirty entry out of the on-chip cache
    static task evict_sweep(input longint unsigned first_page, input longint unsigned pages);
      for (longint unsigned p = 0; p < pages; p++) begin
        throttle(160);
        host.push_read(8'(p % 64), line_addr(first_page + p, 0), 0);
      end
      wait_quiet(4000);
    endtask

    // the table in memory against the golden memory, and chunk ownership against FREE_COUNT
    static task meta_walk(input bit accounting);
      imc_entry_t entry;
      imc_ref_model_pkg::slot_t slot;
      imc_ref_codec_pkg::ref_dec_t decoded;
      line_t block;
      line_t data;
      longint unsigned owner[longint unsigned];
      longint unsigned owned;
      longint unsigned line;
      logic [31:0] free_count;
      logic [31:0] lost;
      string problem;
      int unsigned bad_pages;
      int unsigned bad_lines;
      bad_pages = 0;
      bad_lines = 0;
      owned = 0;
      foreach (touched_pages[page]) begin
        entry = imc_entry_t'(dram.peek(meta_block + page));
        problem = imc_ref_model_pkg::entry_problem(entry);
        if (problem != "") begin
          bad_pages++;
          if (bad_pages < 5) begin
            $display("page 0x%0h entry 0x%0h: %s", page, entry, problem);
          end
        end
        if (mode_poisoned(entry.mode)) begin
          continue;
        end
        for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
          if (entry.chunk[c] != 0) begin
            owned++;
            if (owner.exists(entry.chunk[c])) begin
              bad_pages++;
              $display("chunk 0x%0h owned by pages 0x%0h and 0x%0h", entry.chunk[c],
                       owner[entry.chunk[c]], page);
            end
            owner[entry.chunk[c]] = page;
            if (entry.chunk[c] < pool_chunk || entry.chunk[c] >= pool_chunk + pool_chunks) begin
              bad_pages++;
              $display("page 0x%0h chunk 0x%0h outside the pool", page, entry.chunk[c]);
            end
          end
        end
        for (int unsigned i = 0; i < LINES_PER_PAGE; i++) begin
          line = page * 64 + i;
          slot = imc_ref_model_pkg::line_slot(entry, i);
          if (!slot.stored) begin
            data = '0;
          end else begin
            block = dram.peek(imc_ref_model_pkg::block_addr(entry, slot.block) >> 6);
            if (slot.raw) begin
              data = block;
            end else begin
              decoded = imc_ref_codec_pkg::decode(block, slot.bucket);
              data = decoded.data;
            end
          end
          if (imc_ref_model_pkg::known(line) && !acceptable_now(line, data)) begin
            bad_lines++;
            if (bad_lines < 5) begin
              $display("page 0x%0h line %0d code %0d stored 0x%0h expected 0x%0h", page, i,
                       entry.code[i], data, imc_ref_model_pkg::read_line(line));
            end
          end
        end
      end
      check(bad_pages == 0, $sformatf("metadata walk: %0d entry problems", bad_pages));
      check(bad_lines == 0, $sformatf("metadata walk: %0d lines differ from the model", bad_lines));
      if (accounting) begin
        apb_read("FREE_COUNT", free_count);
        apb_read("LOST_CHUNKS", lost);
        check(owned + free_count + lost == pool_chunks,
              $sformatf("owned %0d + free %0d + lost %0d = pool %0d", owned, free_count, lost,
                        pool_chunks));
      end
    endtask

    // page commands

    static task page_command(input string kind, input longint unsigned page,
                             input longint unsigned count, input bit wait_done = 1);
      logic [31:0] status;
      longint unsigned start;
      apb_write("CMD_PAGE", 32'(page));
      apb_write("CMD_COUNT", 32'(count));
      apb_write("CMD", rv("CMD_GO") | rv(kind));
      if (wait_done) begin
        start = cycle;
        do begin
          repeat (8) @(posedge clk);
          apb_read("CMD_STATUS", status);
        end while ((status & rv("CMD_STATUS_DONE")) == 0 && cycle - start < 30000);
        check((status & rv("CMD_STATUS_DONE")) != 0, $sformatf("%s of page 0x%0h ends", kind, page));
        if (kind != "CMD_KIND_REPACK") begin
          for (longint unsigned p = page; p < page + count; p++) begin
            imc_ref_model_pkg::command_end(p);
          end
        end
        check((status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
              $sformatf("%s of page 0x%0h without error, status 0x%0h", kind, page, status));
        apb_write("CMD_STATUS", rv("CMD_STATUS_DONE"));
      end
    endtask

    // the OS agent answers the low-watermark cause by discarding pages marked free
    static task os_agent();
      logic [31:0] status;
      longint unsigned page;
      forever begin
        @(posedge clk);
        if (irq && os_agent_on) begin
          apb_read("IRQ_STATUS", status);
          if ((status & rv("IRQ_LOW_WM")) != 0) begin
            while (free_pages.size() != 0) begin
              page = free_pages.pop_front();
              page_command("CMD_KIND_DISCARD", page, 1);
              os_discards++;
            end
          end
          apb_write("IRQ_STATUS", status);
        end
      end
    endtask

    static task report_perf(input string name, input real figure, input real target,
                            input bit at_most);
      bit met;
      met = at_most ? (figure <= target) : (figure >= target);
      $display("PERF %s %0.3f target %0.3f %s", name, figure, target, met ? "MET" : "MISSED");
      check(met, $sformatf("%s %0.3f against the target of %0.3f", name, figure, target));
    endtask

    static task finish_test();
      int unsigned model_failed;
      wait_idle();
      model_failed = host.errors + dram.errors + apb.errors + reset_violations + idle_violations;
      passed += 32'(host.data_checks);
      failed += model_failed;
      $display("host: %0d reads, %0d writes, %0d data checks, %0d SLVERR beats, %0d DECERR beats",
               host.ar_count, host.aw_count, host.data_checks, host.slverr_beats,
               host.decerr_beats);
      for (int i = 0; i < 9; i++) begin
        $display("COVER write_size_%0d %0d", i, host.cover_size[i]);
      end
      for (int i = 0; i < 4; i++) begin
        $display("COVER burst_len_%0d %0d", i, host.cover_burst[i]);
      end
      $display("COVER partial_write %0d", host.cover_partial);
      $display("COVER refused_burst %0d", host.cover_refused);
      $display("COVER same_cycle_read_write %0d", host.cover_same_cycle);
      $display("COVER read_during_command %0d", host.cover_multi);
      $display("COVER host_r_stall %0d", host.cover_r_stall);
      $display("COVER host_b_stall %0d", host.cover_b_stall);
      $display("COVER mem_out_of_order %0d", dram.cover_out_of_order);
      $display("COVER mem_stall_ar_aw_w_r_b %0d %0d %0d %0d %0d", dram.cover_stall[0],
               dram.cover_stall[1], dram.cover_stall[2], dram.cover_stall[3], dram.cover_stall[4]);
      $display("COVER mem_errors_rd_poison_wr %0d %0d %0d", dram.rd_err_count,
               dram.rd_poison_count, dram.wr_err_count);
      $display("cycles %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $error("test %s failed", test_name);
      end
      $finish;
    endtask

    // error reporting

    static task clear_errors();
      apb_write("ERR_LOG", rv("ERR_LOG_VALID"));
      apb_write("IRQ_STATUS", rv("IRQ_ALL"));
    endtask

    static task expect_cause(input string cause, input bit expected = 1);
      logic [31:0] value;
      apb_read("IRQ_STATUS", value);
      check(((value & rv(cause)) != 0) == expected,
            $sformatf("%s %s, IRQ_STATUS 0x%0h", cause, expected ? "raised" : "not raised", value));
    endtask

    // kind of the first logged error, and its page or address when given
    static task expect_log(input string kind, input bit check_addr = 0,
                           input longint unsigned addr = 0);
      logic [31:0] value;
      logic [31:0] logged;
      apb_read("ERR_LOG", value);
      apb_read("ERR_ADDR_LO", logged);
      check((value & rv("ERR_LOG_VALID")) != 0 && (value & rv("ERR_LOG_KIND")) == rv(kind),
            $sformatf("error log holds %s, ERR_LOG 0x%0h", kind, value));
      if (check_addr) begin
        check(logged == 32'(addr), $sformatf("%s logged at 0x%0h, expected 0x%0h", kind, logged, addr));
      end
    endtask

    // metadata array error injection

    static task ecc_arm(input bit tag, input bit two, input int unsigned bit0,
                        input int unsigned bit1 = 0);
      logic [31:0] value;
      value = rv("ECC_INJECT_ARM") | (tag ? rv("ECC_INJECT_TAG") : 0) |
              (two ? rv("ECC_INJECT_TWO") : 0) | (32'(bit0) << rv("ECC_INJECT_BIT0_SHIFT")) |
              (32'(bit1) << rv("ECC_INJECT_BIT1_SHIFT"));
      apb_write("ECC_INJECT", value);
    endtask

    static task ecc_wait_applied();
      logic [31:0] value;
      longint unsigned start;
      start = cycle;
      do begin
        repeat (16) @(posedge clk);
        apb_read("ECC_INJECT", value);
      end while ((value & rv("ECC_INJECT_ARM")) != 0 && cycle - start < 20000);
      check((value & rv("ECC_INJECT_ARM")) == 0, "ECC_INJECT applied and ARM cleared");
    endtask

    // single lines written one at a time, in index order
    static task write_serial(input longint unsigned page, input int unsigned first,
                             input int unsigned count, input data_class_e cls);
      for (int unsigned l = first; l < first + count; l++) begin
        wr(8'(l), line_addr(page, l), gen_line(cls));
        wait_idle();
      end
    endtask

    // a read or write burst alone, and the SLVERR and RUSER beats it drew
    static task lone_read(input longint unsigned page, input int unsigned line,
                          output int unsigned errors, output int unsigned poisons);
      longint unsigned slverr_before;
      longint unsigned poison_before;
      slverr_before = host.slverr_beats;
      poison_before = host.poison_beats;
      rd(8'd7, line_addr(page, line));
      wait_idle();
      errors = 32'(host.slverr_beats - slverr_before);
      poisons = 32'(host.poison_beats - poison_before);
    endtask
  endclass

  task automatic apb_write(input string name, input logic [31:0] value, input bit expect_err = 0);
    tb_steps::apb_write(name, value, expect_err);
  endtask

  task automatic apb_read(input string name, output logic [31:0] value);
    tb_steps::apb_read(name, value);
  endtask

  task automatic read_stat(input string name, output longint unsigned value);
    tb_steps::read_stat(name, value);
  endtask

  task automatic program_regions();
    tb_steps::program_regions();
  endtask

  task automatic wait_init(input bit expect_fail = 0);
    tb_steps::wait_init(expect_fail);
  endtask

  task automatic bring_up();
    tb_steps::bring_up();
  endtask

  task automatic diagnose();
    tb_steps::diagnose();
  endtask

  task automatic wait_idle(input longint unsigned limit = 60000);
    tb_steps::wait_idle(limit);
  endtask

  task automatic wait_quiet(input int unsigned cycles = 2000);
    tb_steps::wait_quiet(cycles);
  endtask

  task automatic throttle(input int unsigned max_out);
    tb_steps::throttle(max_out);
  endtask

  task automatic rd(input logic [7:0] id, input logic [HOST_ADDR_W-1:0] addr,
                    input int unsigned len = 0);
    tb_steps::rd(id, addr, len);
  endtask

  task automatic wr(input logic [7:0] id, input logic [HOST_ADDR_W-1:0] addr, input line_t data,
                    input strb_t strb = '1);
    tb_steps::wr(id, addr, data, strb);
  endtask

  task automatic random_txn(input traffic_t t);
    tb_steps::random_txn(t);
  endtask

  task automatic traffic(input traffic_t t, input int unsigned count);
    tb_steps::traffic(t, count);
  endtask

  task automatic readback(input int unsigned ids = 32);
    tb_steps::readback(ids);
  endtask

  task automatic evict_sweep(input longint unsigned first_page, input longint unsigned pages);
    tb_steps::evict_sweep(first_page, pages);
  endtask

  task automatic meta_walk(input bit accounting);
    tb_steps::meta_walk(accounting);
  endtask

  task automatic page_command(input string kind, input longint unsigned page,
                              input longint unsigned count, input bit wait_done = 1);
    tb_steps::page_command(kind, page, count, wait_done);
  endtask

  task automatic os_agent();
    tb_steps::os_agent();
  endtask

  task automatic report_perf(input string name, input real figure, input real target,
                             input bit at_most);
    tb_steps::report_perf(name, figure, target, at_most);
  endtask

  task automatic finish_test();
    tb_steps::finish_test();
  endtask

  task automatic clear_errors();
    tb_steps::clear_errors();
  endtask

  task automatic expect_cause(input string cause, input bit expected = 1);
    tb_steps::expect_cause(cause, expected);
  endtask

  task automatic expect_log(input string kind, input bit check_addr = 0,
                            input longint unsigned addr = 0);
    tb_steps::expect_log(kind, check_addr, addr);
  endtask

  task automatic ecc_arm(input bit tag, input bit two, input int unsigned bit0,
                         input int unsigned bit1 = 0);
    tb_steps::ecc_arm(tag, two, bit0, bit1);
  endtask

  task automatic ecc_wait_applied();
    tb_steps::ecc_wait_applied();
  endtask

  task automatic write_serial(input longint unsigned page, input int unsigned first,
                              input int unsigned count, input data_class_e cls);
    tb_steps::write_serial(page, first, count, cls);
  endtask

  task automatic lone_read(input longint unsigned page, input int unsigned line,
                           output int unsigned errors, output int unsigned poisons);
    tb_steps::lone_read(page, line, errors, poisons);
  endtask
