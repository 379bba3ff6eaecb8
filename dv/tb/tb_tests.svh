  localparam longint unsigned SWEEP_PAGES = 8192;

  bit readback_at_end;
  bit walk_at_end;

  function automatic logic [MAX_BEATS-1:0][DATA_W-1:0] class_beats(input data_class_e cls);
    logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
    for (int b = 0; b < MAX_BEATS; b++) begin
      beats[b] = gen_line(cls);
    end
    return beats;
  endfunction

  // whole pages written in 256-byte bursts
  task automatic fill_pages(input longint unsigned first, input longint unsigned pages,
                            input int unsigned weights[DATA_CLASSES], input int unsigned ids);
    logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
    logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
    int unsigned n;
    n = 0;
    strbs = '1;
    for (longint unsigned p = first; p < first + pages; p++) begin
      touched_pages[p] = 1;
      for (int unsigned l = 0; l < 64; l += 4) begin
        for (int b = 0; b < MAX_BEATS; b++) begin
          beats[b] = gen_line(pick_class(weights));
        end
        throttle(96);
        host.push_write(8'(n % ids), line_addr(p, l), 3, beats, strbs);
        n++;
      end
    end
  endtask

  task automatic test_smoke();
    line_t data;
    for (int i = 0; i < 8; i++) begin
      wr(8'(i), line_addr(1, i), gen_line(data_class_e'(i % DATA_CLASSES)));
    end
    wait_idle();
    for (int i = 0; i < 8; i++) begin
      rd(8'(i), line_addr(1, i));
    end
    rd(8'd9, line_addr(2, 5));
    rd(8'd10, line_addr(1, 0), 3);
    wait_idle();
    data = gen_line(DC_RANDOM);
    wr(8'd3, line_addr(1, 2), data, 64'h0000_0000_ffff_0000);
    wr(8'd4, line_addr(2, 7), data, 64'h00ff_0000_0000_0000);
    rd(8'd3, line_addr(1, 2));
    rd(8'd4, line_addr(2, 7));
    rd(8'd5, line_addr(host_pages, 0));
    wait_idle();
    check(host.decerr_beats == 1, "read above the host size gets DECERR");
    readback_at_end = 1;
  endtask

  task automatic test_random();
    traffic_t t;
    t = default_traffic();
    t.pages = 256;
    t.bad_pct = 3;
    t.oob_pct = 2;
    host.r_ready_rate = 80;
    host.b_ready_rate = 80;
    dram.ar_ready_rate = 90;
    dram.r_valid_rate = 90;
    dram.aw_ready_rate = 90;
    dram.w_ready_rate = 90;
    traffic(t, txns);
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  task automatic test_hazards();
    traffic_t t;
    line_t data;
    for (int i = 0; i < 6; i++) begin
      hot_set.push_back(64 * (3 + i / 3) + 64'(i * 7));
    end
    // write then read, read then write, and both in one cycle, on one line
    for (int round = 0; round < 50; round++) begin
      data = gen_line(pick_class('{10, 30, 20, 10, 20, 10}));
      case (round % 5)
        0: begin
          wr(8'd1, line_addr(3, 0), data);
          rd(8'd2, line_addr(3, 0));
        end
        1: begin
          rd(8'd2, line_addr(3, 0));
          wr(8'd1, line_addr(3, 0), data);
        end
        2: begin
          wr(8'd1, line_addr(3, 0), data, gen_strb(1));
          rd(8'd2, line_addr(3, 0));
          wr(8'd3, line_addr(3, 0), gen_line(DC_SMALL));
          rd(8'd4, line_addr(3, 0));
        end
        3: begin
          wr(8'd1, line_addr(3, 0), data);
          @(posedge clk iff (s_axi_awvalid && s_axi_awready));
          rd(8'd2, line_addr(3, 0));
        end
        default: begin
          wr(8'd1, line_addr(3, 0), data, gen_strb(3));
          wr(8'd5, line_addr(3, 0), gen_line(DC_ZERO), gen_strb(2));
          rd(8'd2, line_addr(3, 0), 1);
        end
      endcase
      repeat ($urandom_range(3)) @(posedge clk);
    end
    wait_idle();
    t = default_traffic();
    t.hot_pct = 90;
    t.partial_pct = 30;
    t.burst_pct = 10;
    t.ids = 16;
    traffic(t, txns);
    wait_idle();
    readback_at_end = 1;
  endtask

  task automatic test_id_order();
    traffic_t t;
    dram.window = 64;
    t = default_traffic();
    t.ids = 4;
    t.pages = 512;
    t.rd_pct = 70;
    t.burst_pct = 60;
    t.max_out = 200;
    traffic(t, txns);
    wait_idle();
    t.ids = 1;
    traffic(t, txns / 4);
    wait_idle();
    readback_at_end = 1;
  endtask

  task automatic test_appends();
    fill_pages(16, 8, '{10, 30, 20, 15, 15, 10}, 32);
    wait_idle();
    for (int unsigned l = 0; l < 64; l++) begin
      wr(8'(l), line_addr(30, l), gen_line(DC_SMALL));
    end
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // one new page written line by line, one write at a time or all at once
  task automatic test_append_lines();
    int unsigned serial;
    int unsigned shuffle;
    int unsigned order[64];
    int unsigned pick;
    int unsigned swap;
    if (!$value$plusargs("SERIAL=%d", serial)) begin
      serial = 0;
    end
    if (!$value$plusargs("SHUFFLE=%d", shuffle)) begin
      shuffle = 0;
    end
    for (int i = 0; i < 64; i++) begin
      order[i] = i;
    end
    for (int i = 63; i > 0 && shuffle != 0; i--) begin
      pick = $urandom_range(i);
      swap = order[i];
      order[i] = order[pick];
      order[pick] = swap;
    end
    for (int unsigned l = 0; l < 64; l++) begin
      wr(8'(l), line_addr(30, order[l]), gen_line(DC_SMALL));
      if (serial != 0) begin
        wait_idle();
      end
    end
    wait_idle();
    readback_at_end = 1;
  endtask

  task automatic test_inflation();
    int unsigned order[64];
    int unsigned swap;
    int unsigned pick;
    for (int p = 40; p < 44; p++) begin
      for (int i = 0; i < 64; i++) begin
        order[i] = i;
      end
      for (int i = 63; i > 0; i--) begin
        pick = $urandom_range(i);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
      for (int i = 0; i < 64; i++) begin
        wr(8'(i), line_addr(p, order[i]), gen_line(DC_SMALL));
      end
      wait_idle();
      // growth of early lines forces raw writes out of their slots
      for (int i = 0; i < 9; i++) begin
        wr(8'(i), line_addr(p, $urandom_range(40)), gen_line(DC_RANDOM));
        wait_idle();
      end
    end
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  task automatic cycle_line(input longint unsigned page, input int unsigned line);
    data_class_e seq[8];
    seq = '{DC_ZERO, DC_SMALL, DC_RANDOM, DC_ZERO, DC_POINTER, DC_RANDOM, DC_SMALL, DC_DOUBLE};
    for (int s = 0; s < 8; s++) begin
      wr(8'(s), line_addr(page, line), gen_line(seq[s]));
      rd(8'(s + 8), line_addr(page, line));
      wait_idle();
    end
  endtask

  task automatic test_growth();
    // packed slots
    fill_pages(50, 1, '{0, 100, 0, 0, 0, 0}, 8);
    wait_idle();
    for (int l = 0; l < 64; l += 9) begin
      cycle_line(50, l);
    end
    // inflated slots
    for (int l = 0; l < 8; l++) begin
      wr(8'(l), line_addr(50, l), gen_line(DC_RANDOM));
    end
    wait_idle();
    for (int l = 0; l < 8; l++) begin
      cycle_line(50, l);
    end
    // uniform slots after a repack of a page with zero lines
    for (int l = 0; l < 64; l += 2) begin
      wr(8'(l), line_addr(51, l), gen_line(DC_SMALL));
    end
    wait_idle();
    page_command("CMD_KIND_REPACK", 51, 1);
    for (int l = 0; l < 64; l += 5) begin
      cycle_line(51, l);
    end
    for (int l = 0; l < 64; l += 2) begin
      wr(8'(l), line_addr(52, l), gen_line(DC_RANDOM));
    end
    wait_idle();
    page_command("CMD_KIND_REPACK", 52, 1);
    for (int l = 0; l < 64; l += 7) begin
      cycle_line(52, l);
    end
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  task automatic test_partial_zero();
    for (int i = 0; i < 64; i++) begin
      wr(8'(i), line_addr(60, i), gen_line(pick_class('{0, 30, 20, 10, 40, 0})),
         gen_strb(1 + i % 3));
      if (i % 4 == 0) begin
        rd(8'(i), line_addr(60, i));
      end
    end
    wait_idle();
    wr(8'd1, line_addr(61, 5), gen_line(DC_ZERO), gen_strb(2));
    wr(8'd2, line_addr(61, 6), gen_line(DC_RANDOM), 64'h1);
    page_command("CMD_KIND_ZERO", 60, 1);
    wr(8'd3, line_addr(60, 9), gen_line(DC_SMALL), gen_strb(3));
    wait_idle();
    readback_at_end = 1;
  endtask

  // the one host read that met an injected error gets it, and nothing else does
  task automatic test_errors();
    logic [31:0] value;
    traffic_t t;
    longint unsigned count_before;
    host.allow_mem_errors = 1;
    fill_pages(70, 4, '{10, 30, 20, 15, 15, 10}, 16);
    wr(8'd1, line_addr(70, 3), gen_line(DC_RANDOM));
    wr(8'd2, line_addr(71, 10), gen_line(DC_SMALL));
    wait_quiet(500);
    rd(8'd1, line_addr(70, 3));
    rd(8'd2, line_addr(71, 10));
    wait_quiet(500);
    // data read error
    dram.inject_region(0, REG_POOL, 1, 1000);
    count_before = host.slverr_beats;
    rd(8'd1, line_addr(70, 3));
    wait_idle();
    check(host.slverr_beats == count_before + 1, "data read SLVERR reaches the host read");
    dram.clear_rules();
    rd(8'd1, line_addr(70, 3));
    rd(8'd2, line_addr(70, 4));
    wait_idle();
    check(host.slverr_beats == count_before + 1, "later reads are not affected");
    // poison
    dram.inject_region(1, REG_POOL, 1, 1000);
    rd(8'd1, line_addr(71, 10));
    wait_idle();
    check(host.poison_beats == 1, "poison reaches the host read as RUSER");
    dram.clear_rules();
    apb_read("ERR_LOG", value);
    check((value & rv("ERR_LOG_VALID")) != 0, "read errors are logged");
    apb_write("ERR_LOG", rv("ERR_LOG_VALID"));
    // metadata fill error on a page whose entry is not cached
    host.allow_mem_errors = 1;
    dram.inject_region(0, REG_META, 1, 1000);
    count_before = host.slverr_beats;
    for (int i = 0; i < 4; i++) begin
      rd(8'(i), line_addr(200, i));
    end
    wait_idle();
    check(host.slverr_beats >= count_before + 1 && host.slverr_beats <= count_before + 4,
          "metadata fill error reaches the waiting reads");
    dram.clear_rules();
    count_before = host.slverr_beats;
    rd(8'd1, line_addr(200, 0));
    wait_idle();
    check(host.slverr_beats == count_before, "a later read of that page retries the fill");
    // write error on host data: B is already sent and the line is lost
    dram.inject_region(2, REG_POOL, 1, 1000);
    wr(8'd1, line_addr(72, 1), gen_line(DC_RANDOM));
    wait_quiet(500);
    for (int i = 0; i < 64; i++) begin
      imc_ref_model_pkg::mark_uncertain(72 * 64 + i);
    end
    apb_read("IRQ_STATUS", value);
    check((value & rv("IRQ_HOST_WR_ERR")) != 0, "host write error raises its cause");
    apb_write("IRQ_STATUS", value);
    dram.clear_rules();
    // random read errors under read traffic, so that no write can fail unseen
    t = default_traffic();
    t.page_lo = 70;
    t.pages = 4;
    t.rd_pct = 100;
    dram.inject_region(0, REG_POOL, -1, 20);
    dram.inject_region(1, REG_POOL, -1, 5);
    dram.inject_region(0, REG_META, -1, 50);
    traffic(t, txns);
    wait_idle();
    dram.clear_rules();
    readback_at_end = 1;
  endtask

  task automatic test_commands();
    traffic_t t;
    fill_pages(80, 8, '{10, 30, 20, 15, 15, 10}, 16);
    t = default_traffic();
    t.page_lo = 80;
    t.pages = 8;
    t.partial_pct = 40;
    for (int round = 0; round < 16; round++) begin
      fork
        traffic(t, txns / 16);
        begin
          repeat ($urandom_range(200)) @(posedge clk);
          page_command(($urandom_range(1) != 0) ? "CMD_KIND_ZERO" : "CMD_KIND_DISCARD",
                       80 + $urandom_range(7), 1 + $urandom_range(1));
        end
      join
    end
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  task automatic test_reset_mid();
    traffic_t t;
    t = default_traffic();
    t.pages = 128;
    for (int round = 0; round < 3; round++) begin
      fork
        begin
          fork
            traffic(t, txns);
            begin
              repeat (200 + $urandom_range(2000)) @(posedge clk);
              assert_reset();
            end
          join_any
          disable fork;
        end
      join
      if (rst_n) begin
        assert_reset();
      end
      host.drop_all();
      release_reset();
      repeat (4) @(posedge clk);
      program_regions();
      apb_write("CTRL", rv("CTRL_ENABLE"));
      wait_init();
      traffic(t, txns / 4);
      wait_idle();
      readback();
    end
  endtask

  task automatic test_first_cycle();
    assert_reset();
    rd(8'd1, line_addr(5, 5));
    wr(8'd2, line_addr(5, 6), gen_line(DC_SMALL));
    release_reset();
    repeat (20) @(posedge clk);
    check(!(s_axi_arvalid && s_axi_arready), "no read accepted count_before enable");
    program_regions();
    fork
      begin
        wait (dram.meta_written + 1 >= host_pages);
        rd(8'd3, line_addr(5, 6));
        wr(8'd4, line_addr(5, 7), gen_line(DC_POINTER));
        rd(8'd5, line_addr(5, 7));
      end
      apb_write("CTRL", rv("CTRL_ENABLE"));
    join
    wait_init();
    wait_idle();
    readback_at_end = 1;
  endtask

  task automatic test_backpressure();
    traffic_t t;
    host.r_ready_rate = 30;
    host.b_ready_rate = 30;
    host.w_rate = 50;
    dram.ar_ready_rate = 30;
    dram.aw_ready_rate = 30;
    dram.w_ready_rate = 30;
    dram.r_valid_rate = 40;
    dram.b_valid_rate = 30;
    t = default_traffic();
    t.pages = 64;
    traffic(t, txns);
    wait_idle(400000);
    readback_at_end = 1;
  endtask

  task automatic test_raw_after_write();
    traffic_t t;
    fill_pages(100, 32, '{10, 30, 20, 15, 15, 10}, 16);
    wait_idle();
    t = default_traffic();
    t.page_lo = 100;
    t.pages = 32;
    t.rd_pct = 100;
    t.ids = 64;
    host.bound = 5000;
    fork
      traffic(t, txns * 2);
      for (int i = 0; i < txns / 20; i++) begin
        wr(8'd200, line_addr(140, i % 64), gen_line(DC_MIXED));
        rd(8'd201, line_addr(140, i % 64));
        repeat (10) @(posedge clk);
      end
    join
    wait_idle();
    readback_at_end = 1;
  endtask

  // performance

  task automatic perf_setup();
    host.bound = 200000;
    host.r_ready_rate = 100;
    host.b_ready_rate = 100;
    dram.ar_ready_rate = 100;
    dram.aw_ready_rate = 100;
    dram.w_ready_rate = 100;
    dram.r_valid_rate = 100;
    dram.b_valid_rate = 100;
  endtask

  task automatic perf_reads(input string name, input longint unsigned pages,
                            input int unsigned rd_pct, input real target);
    traffic_t t;
    real rate;
    longint unsigned start;
    t = default_traffic();
    t.page_lo = 0;
    t.pages = pages;
    t.rd_pct = rd_pct;
    t.partial_pct = 0;
    t.burst_pct = 0;
    t.ids = 128;
    t.max_out = 250;
    wait_quiet(2000);
    host.clear_stats();
    start = cycle;
    traffic(t, txns);
    wait_idle();
    rate = real'(host.r_beats + host.w_beats) /
           real'(((host.last_r_cycle > host.last_w_cycle) ? host.last_r_cycle :
                  host.last_w_cycle) - host.first_ar_cycle + 1);
    if (rd_pct == 100) begin
      rate = real'(host.r_beats) / real'(host.last_r_cycle - host.first_r_cycle + 1);
    end
    report_perf(name, rate, target, 0);
  endtask

  task automatic test_perf_random();
    perf_setup();
    fill_pages(0, 2048, '{10, 30, 20, 15, 15, 10}, 64);
    wait_idle();
    perf_reads("random_read_lines_per_cycle", 2048, 100, 0.90);
    perf_reads("mix_2to1_lines_per_cycle", 2048, 67, 0.85);
  endtask

  task automatic test_perf_sweep();
    longint unsigned pages;
    longint unsigned meta_beats;
    longint unsigned txns_issued;
    real rate;
    int unsigned value;
    pages = 2048;
    if ($value$plusargs("SWEEP=%d", value)) begin
      pages = value;
    end
    perf_setup();
    dram.clear_counters();
    host.clear_stats();
    fill_pages(0, pages, '{10, 30, 20, 15, 15, 10}, 64);
    wait_idle();
    report_perf("write_sweep_lines_per_cycle",
                real'(host.w_beats) / real'(host.last_w_cycle - host.first_w_cycle + 1), 0.85, 0);
    meta_beats = dram.rd_beats[REG_META] + dram.wr_beats[REG_META];
    txns_issued = pages * 16;
    report_perf("write_sweep_new_pages_meta_per_txn", real'(meta_beats) / real'(txns_issued),
                0.08, 1);
    wait_quiet(2000);
    dram.clear_counters();
    host.clear_stats();
    for (longint unsigned p = 0; p < pages; p++) begin
      for (int l = 0; l < 64; l += 4) begin
        throttle(240);
        host.push_read(8'((p * 16 + l / 4) % 64), line_addr(p, l), 3);
      end
    end
    wait_idle();
    rate = real'(host.r_beats) / real'(host.last_r_cycle - host.first_r_cycle + 1);
    report_perf("read_sweep_lines_per_cycle", rate, 0.85, 0);
    meta_beats = dram.rd_beats[REG_META] + dram.wr_beats[REG_META];
    report_perf("read_sweep_meta_per_txn", real'(meta_beats) / real'(txns_issued), 0.08, 1);
  endtask

  task automatic test_perf_latency();
    longint unsigned added;
    longint unsigned worst;
    longint unsigned reads_before;
    int unsigned samples;
    perf_setup();
    fill_pages(300, 4, '{10, 30, 20, 15, 15, 10}, 8);
    wait_idle();
    for (int i = 0; i < 8; i++) begin
      rd(8'd1, line_addr(300 + i % 4, i));
    end
    wait_quiet(500);
    worst = 0;
    samples = 0;
    for (int i = 0; i < 64; i++) begin
      reads_before = dram.reads_total;
      rd(8'd1, line_addr(300 + i % 4, $urandom_range(63)));
      wait_idle();
      if (dram.reads_total == reads_before + 1) begin
        added = host.last_ar_latency - dram.last_rd_latency;
        samples++;
        if (added > worst) begin
          worst = added;
        end
      end
    end
    check(samples > 32, $sformatf("%0d latency samples with one memory read", samples));
    report_perf("added_read_latency_cycles", real'(worst), 14.0, 1);
  endtask

  task automatic test_soak();
    traffic_t t;
    t = default_traffic();
    t.pages = 512;
    t.bad_pct = 2;
    t.oob_pct = 1;
    host.r_ready_rate = 85;
    host.b_ready_rate = 85;
    dram.ar_ready_rate = 85;
    dram.r_valid_rate = 85;
    dram.aw_ready_rate = 85;
    dram.w_ready_rate = 85;
    dram.b_valid_rate = 85;
    for (int round = 0; round < 4; round++) begin
      if (round == 1) begin
        fork
          begin
            fork
              traffic(t, txns / 4);
              begin
                repeat (1000 + $urandom_range(20000)) @(posedge clk);
                assert_reset();
              end
            join_any
            disable fork;
          end
        join
        if (rst_n) begin
          assert_reset();
        end
        host.drop_all();
        release_reset();
        repeat (4) @(posedge clk);
        program_regions();
        apb_write("CTRL", rv("CTRL_ENABLE"));
        wait_init();
      end else begin
        traffic(t, txns / 4);
      end
      wait_idle();
      readback();
    end
  endtask

  task automatic expect_stat(input string name, input longint unsigned expected);
    longint unsigned value;
    read_stat(name, value);
    check(value == expected, $sformatf("%s reads %0d, model %0d", name, value, expected));
  endtask

  // counters that the model predicts exactly, with the memory model's beat counts counted
  // from the end of initialization
  task automatic check_stats(input bit after_walk);
    longint unsigned alloc;
    longint unsigned freed;
    longint unsigned mapped;
    longint unsigned owned;
    logic [31:0] free_count;
    imc_entry_t entry;
    bit holds;
    expect_stat("STAT_HOST_RD_TXNS", imc_ref_model_pkg::rd_txns);
    expect_stat("STAT_HOST_WR_TXNS", imc_ref_model_pkg::wr_txns);
    expect_stat("STAT_HOST_RD_LINES", imc_ref_model_pkg::lines_read);
    expect_stat("STAT_HOST_WR_LINES", imc_ref_model_pkg::lines_written);
    expect_stat("STAT_PARTIAL_WRITES", imc_ref_model_pkg::partial_lines);
    expect_stat("STAT_COMP_BYTES", imc_ref_model_pkg::comp_bytes);
    expect_stat("STAT_COMP_LINES", imc_ref_model_pkg::comp_lines);
    expect_stat("STAT_DRAM_ERRORS", 0);
    expect_stat("STAT_XB_INIT", host_pages);
    expect_stat("STAT_XB_META_FILL", dram.rd_beats[REG_META]);
    expect_stat("STAT_XB_META_WB", dram.wr_beats[REG_META]);
    expect_stat("STAT_XB_ALLOC", dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK]);
    check(dram.rd_beats[REG_OTHER] + dram.wr_beats[REG_OTHER] == 0,
          $sformatf("%0d memory beats outside the three regions",
                    dram.rd_beats[REG_OTHER] + dram.wr_beats[REG_OTHER]));
    if (after_walk) begin
      read_stat("STAT_CHUNKS_ALLOC", alloc);
      read_stat("STAT_CHUNKS_FREED", freed);
      read_stat("STAT_MAPPED_PAGES", mapped);
      owned = 0;
      foreach (touched_pages[page]) begin
        entry = imc_entry_t'(dram.peek(meta_block + page));
        holds = 0;
        for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
          if (entry.chunk[c] != 0) begin
            owned++;
            holds = 1;
          end
        end
        if (holds) begin
          mapped--;
        end
      end
      check(mapped == 0, "MAPPED_PAGES equals the pages whose entry holds a chunk");
      check(alloc - freed == owned, $sformatf("CHUNKS_ALLOC %0d - CHUNKS_FREED %0d = owned %0d",
                                              alloc, freed, owned));
      apb_read("FREE_COUNT", free_count);
      check(free_count == pool_chunks - (alloc - freed),
            $sformatf("FREE_COUNT %0d = POOL_CHUNKS - allocated", free_count));
    end
  endtask

  task automatic test_stats();
    traffic_t t;
    dram.clear_counters();
    t = default_traffic();
    t.pages = 128;
    t.bad_pct = 3;
    t.oob_pct = 2;
    traffic(t, txns);
    wait_quiet(2000);
    check_stats(0);
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    meta_walk(1);
    check_stats(1);
  endtask

  // integer-heavy image: half small integers, a fifth zero lines, pointers, and a little noise
  task automatic test_perf_ecr();
    longint unsigned alloc;
    longint unsigned freed;
    longint unsigned lines;
    longint unsigned comp_bytes;
    real ecr;
    real cr;
    perf_setup();
    fill_pages(0, 1024, '{20, 50, 15, 0, 5, 10}, 64);
    wait_quiet(2000);
    read_stat("STAT_CHUNKS_ALLOC", alloc);
    read_stat("STAT_CHUNKS_FREED", freed);
    read_stat("STAT_HOST_WR_LINES", lines);
    read_stat("STAT_COMP_BYTES", comp_bytes);
    check(lines == imc_ref_model_pkg::lines_written, "HOST_WR_LINES equals the model");
    check(comp_bytes == imc_ref_model_pkg::comp_bytes, "COMP_BYTES equals the model");
    cr = real'(comp_bytes) / real'(64 * lines);
    ecr = real'(512 * (alloc - freed)) / real'(64 * lines);
    $display("image: CR %0.3f ECR %0.3f IFR %0.3f MER %0.3f", cr, ecr, ecr - cr, 1.0 / ecr - 1.0);
    report_perf("ecr_integer_image", ecr, 0.55, 1);
    readback_at_end = 1;
  endtask

  task automatic test_init_fail();
    logic [31:0] value;
    assert_reset();
    release_reset();
    repeat (4) @(posedge clk);
    program_regions();
    dram.inject_region(2, REG_META, 1, 1000);
    apb_write("CTRL", rv("CTRL_ENABLE"));
    wait_init(1);
    apb_read("IRQ_STATUS", value);
    check((value & rv("IRQ_INIT_FAILED")) != 0, "INIT_FAILED cause raised");
    apb_read("ERR_LOG", value);
    check((value & rv("ERR_LOG_KIND")) == rv("ERR_KIND_INIT_WR") &&
          (value & rv("ERR_LOG_VALID")) != 0,
          $sformatf("error log holds INIT_WR, ERR_LOG %0h", value));
    rd(8'd1, line_addr(3, 3));
    repeat (2000) @(posedge clk);
    check(host.reads_out == 1, "host read stays unaccepted after a failed initialization");
    apb_write("CMD_PAGE", 0);
    apb_write("CMD_COUNT", 1);
    apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_ZERO"), 1'b1);
    assert_reset();
    dram.clear_rules();
    release_reset();
    repeat (4) @(posedge clk);
    program_regions();
    apb_write("CTRL", rv("CTRL_ENABLE"));
    wait_init();
    wr(8'd2, line_addr(3, 3), gen_line(DC_SMALL));
    rd(8'd2, line_addr(3, 3));
    wait_idle();
  endtask

  // the pool runs low, the OS agent discards pages the test has released, and writes go on
  task automatic test_capacity();
    logic [31:0] value;
    longint unsigned page;
    apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM"));
    os_agent_on = 1;
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < 40; p++) begin
        page = 400 + round * 40 + p;
        fill_pages(page, 1, '{0, 0, 0, 0, 100, 0}, 16);
        if (round > 0) begin
          free_pages.push_back(400 + (round - 1) * 40 + p);
        end
      end
      wait_idle(400000);
    end
    os_agent_on = 0;
    wait_quiet(2000);
    check(os_discards > 0, $sformatf("the OS agent discarded %0d pages", os_discards));
    foreach (free_pages[i]) begin
      touched_pages.delete(free_pages[i]);
    end
    readback_at_end = 1;
  endtask

  task automatic run_test(input string name);
    fork
      os_agent();
    join_none
    if (name == "capacity") begin
      pool_chunks = 1024;
      low_wm = 256;
      crit_wm = 16;
    end
    if (name != "first_cycle" && name != "init_fail") begin
      bring_up();
    end
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "hazards": test_hazards();
      "id_order": test_id_order();
      "appends": test_appends();
      "inflation": test_inflation();
      "append_lines": test_append_lines();
      "growth": test_growth();
      "partial_zero": test_partial_zero();
      "errors": test_errors();
      "commands": test_commands();
      "reset_mid": test_reset_mid();
      "first_cycle": test_first_cycle();
      "backpressure": test_backpressure();
      "raw_after_write": test_raw_after_write();
      "perf_random": test_perf_random();
      "perf_sweep": test_perf_sweep();
      "perf_latency": test_perf_latency();
      "soak": test_soak();
      "stats": test_stats();
      "perf_ecr": test_perf_ecr();
      "init_fail": test_init_fail();
      "capacity": test_capacity();
      default: check(0, $sformatf("unknown test %s", name));
    endcase
    if (readback_at_end || walk_at_end) begin
      wait_idle();
      readback();
    end
    if (walk_at_end) begin
      evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
      meta_walk(1);
    end
  endtask
