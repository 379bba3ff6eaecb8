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

  // metadata array errors: single-bit data and tag flips, and double-bit flips in a clean and
  // in a dirty entry
  task automatic test_ecc_inject();
    longint unsigned corrected;
    longint unsigned uncorrected;
    longint unsigned value;
    longint unsigned freed;
    logic [31:0] lost_before;
    logic [31:0] lost_after;
    imc_entry_t entry;
    int unsigned errors;
    int unsigned poisons;
    int unsigned held;
    int unsigned one_error;
    int unsigned one_poison;
    int unsigned probe_lines[4];
    probe_lines = '{0, 1, 17, 40};
    fill_pages(500, 3, '{0, 50, 0, 0, 50, 0}, 16);
    write_serial(503, 0, 16, DC_SMALL);
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    clear_errors();

    // one data flip in a chunk pointer, applied by the fill of page 500
    read_stat("STAT_ECC_CORRECTED", corrected);
    ecc_arm(0, 0, 3);
    rd(8'd1, line_addr(500, 0));
    wait_idle();
    ecc_wait_applied();
    for (int l = 0; l < 16; l++) begin
      rd(8'(l), line_addr(500, l));
    end
    wait_idle();
    read_stat("STAT_ECC_CORRECTED", value);
    check(value > corrected, $sformatf("ECC_CORRECTED %0d after a data flip, was %0d", value,
                                       corrected));

    // two flips in word 0 of a clean entry: dropped and fetched again
    read_stat("STAT_ECC_UNCORRECTED", uncorrected);
    ecc_arm(0, 1, 3, 40);
    rd(8'd1, line_addr(501, 0));
    wait_idle();
    ecc_wait_applied();
    for (int l = 0; l < 16; l++) begin
      rd(8'(l), line_addr(501, l));
    end
    wait_idle();
    read_stat("STAT_ECC_UNCORRECTED", value);
    check(value > uncorrected, $sformatf("ECC_UNCORRECTED %0d after a clean double flip, was %0d",
                                         value, uncorrected));
    expect_cause("IRQ_META_UNCORR", 0);

    // one tag flip
    read_stat("STAT_ECC_CORRECTED", corrected);
    ecc_arm(1, 0, 0);
    rd(8'd1, line_addr(502, 0));
    wait_idle();
    ecc_wait_applied();
    for (int l = 0; l < 16; l++) begin
      rd(8'(l), line_addr(502, l));
    end
    wait_idle();
    read_stat("STAT_ECC_CORRECTED", value);
    check(value > corrected, $sformatf("ECC_CORRECTED %0d after a tag flip, was %0d", value,
                                       corrected));
    expect_cause("IRQ_FATAL", 0);

    // two flips in word 7 of a dirty entry: the update of line 17 carries them
    rd(8'd1, line_addr(503, 0));
    wait_idle();
    write_serial(503, 16, 1, DC_RANDOM);
    repeat (200) @(posedge clk);
    read_stat("STAT_ECC_UNCORRECTED", uncorrected);
    clear_errors();
    ecc_arm(0, 1, 460, 470);
    write_serial(503, 17, 1, DC_RANDOM);
    ecc_wait_applied();
    for (int l = 0; l < 64; l++) begin
      imc_ref_model_pkg::mark_uncertain(503 * 64 + l);
    end
    rd(8'd1, line_addr(503, 1));
    wait_idle();
    host.poisoned_pages[503] = 1;
    errors = 0;
    poisons = 0;
    foreach (probe_lines[i]) begin
      lone_read(503, probe_lines[i], one_error, one_poison);
      errors += one_error;
      poisons += one_poison;
    end
    check(errors == 4 && poisons == 4,
          $sformatf("poisoned page: %0d of 4 reads SLVERR, %0d with RUSER", errors, poisons));
    value = host.b_slverr;
    wr(8'd2, line_addr(503, 2), gen_line(DC_SMALL));
    wait_idle();
    check(host.b_slverr == value + 1, "write to a poisoned page gets SLVERR");
    read_stat("STAT_ECC_UNCORRECTED", value);
    check(value > uncorrected, $sformatf("ECC_UNCORRECTED %0d after a dirty double flip, was %0d",
                                         value, uncorrected));
    expect_cause("IRQ_META_UNCORR");
    expect_log("ERR_KIND_META_UNCORR", 1, 503);

    // written back poisoned, filled again, still refused
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    entry = imc_entry_t'(dram.peek(meta_block + 503));
    check(entry.mode == MODE_POISON, $sformatf("entry of page 503 written back with mode %0d",
                                               entry.mode));
    held = entry_chunks(entry);
    check(held >= 2, $sformatf("poisoned entry holds %0d chunks", held));
    lone_read(503, 5, errors, poisons);
    check(errors == 1 && poisons == 1,
          $sformatf("poisoned page refused after a refill: %0d SLVERR, %0d RUSER", errors,
                    poisons));

    // zeroing frees nothing and counts the pointers as lost
    host.poisoned_pages.delete(503);
    clear_errors();
    read_stat("STAT_CHUNKS_FREED", freed);
    apb_read("LOST_CHUNKS", lost_before);
    page_command("CMD_KIND_ZERO", 503, 1);
    apb_read("LOST_CHUNKS", lost_after);
    check(lost_after == lost_before + held, $sformatf("LOST_CHUNKS %0d, was %0d, entry held %0d",
                                                      lost_after, lost_before, held));
    read_stat("STAT_CHUNKS_FREED", value);
    check(value == freed, $sformatf("zeroing a poisoned page freed %0d chunks", value - freed));
    expect_cause("IRQ_CHUNKS_LOST");
    expect_log("ERR_KIND_CHUNKS_LOST", 1, 503);
    for (int l = 0; l < 64; l += 3) begin
      rd(8'(l), line_addr(503, l));
    end
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // metadata writebacks fail for a while and are retried until they land
  task automatic test_meta_wb_error();
    logic [31:0] logged;
    longint unsigned errors_before;
    longint unsigned counted;
    int unsigned failed_before;
    fill_pages(600, 16, '{10, 30, 20, 15, 15, 10}, 16);
    wait_quiet(1000);
    clear_errors();
    read_stat("STAT_DRAM_ERRORS", errors_before);
    failed_before = dram.wr_err_count;
    dram.inject_region(2, REG_META, 40, 700);
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    check(dram.wr_err_count > failed_before,
          $sformatf("%0d metadata writebacks failed", dram.wr_err_count - failed_before));
    dram.clear_rules();
    read_stat("STAT_DRAM_ERRORS", counted);
    check(counted - errors_before == dram.wr_err_count - failed_before,
          $sformatf("DRAM_ERRORS rose by %0d for %0d failed writes", counted - errors_before,
                    dram.wr_err_count - failed_before));
    expect_cause("IRQ_META_WB_ERR");
    expect_log("ERR_KIND_META_WB");
    apb_read("ERR_ADDR_LO", logged);
    check(logged >= 600 && logged < 616, $sformatf("META_WB logged page %0h", logged));
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // stack spills fail for a while; the freed pointers are handed out again exactly once
  task automatic test_spill_error();
    logic [31:0] value;
    int unsigned failed_before;
    fill_pages(0, 100, '{0, 0, 0, 0, 100, 0}, 16);
    wait_quiet(1000);
    clear_errors();
    failed_before = dram.wr_err_count;
    dram.inject_region(2, REG_STACK, 6, 1000);
    page_command("CMD_KIND_ZERO", 0, 100);
    wait_quiet(2000);
    check(dram.wr_err_count > failed_before,
          $sformatf("%0d stack spills failed", dram.wr_err_count - failed_before));
    dram.clear_rules();
    expect_cause("IRQ_STACK_ERR");
    expect_log("ERR_KIND_STACK_SPILL");
    apb_read("LOST_CHUNKS", value);
    check(value == 0, $sformatf("LOST_CHUNKS %0d after spill errors", value));
    apb_read("FREE_COUNT", value);
    check(value == pool_chunks, $sformatf("FREE_COUNT %0d with every page zero", value));
    fill_pages(100, 110, '{0, 0, 0, 0, 100, 0}, 16);
    wait_idle(200000);
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // an initialization write in mid-table fails: every entry is still written, the port stays shut
  task automatic test_init_error();
    logic [31:0] value;
    longint unsigned failed_entry;
    int unsigned opened;
    assert_reset();
    release_reset();
    repeat (4) @(posedge clk);
    program_regions();
    failed_entry = 1000 + $urandom_range(1000);
    dram.inject(2, meta_block + failed_entry, meta_block + failed_entry + 1, 1, 1000);
    apb_write("CTRL", rv("CTRL_ENABLE"));
    wait_init(1);
    check(dram.wr_beats[REG_META] == host_pages,
          $sformatf("%0d initialization writes issued for %0d pages", dram.wr_beats[REG_META],
                    host_pages));
    expect_cause("IRQ_INIT_FAILED");
    expect_log("ERR_KIND_INIT_WR", 1, (meta_block + failed_entry) * 64);
    rd(8'd1, line_addr(3, 3));
    wr(8'd2, line_addr(3, 4), gen_line(DC_SMALL));
    opened = 0;
    repeat (3000) begin
      @(posedge clk);
      if (s_axi_arready || s_axi_awready || s_axi_wready) begin
        opened++;
      end
    end
    check(opened == 0, $sformatf("host port ready in %0d cycles after a failed initialization",
                                 opened));
    apb_read("STATUS", value);
    check((value & (rv("STATUS_HOST_OPEN") | rv("STATUS_INIT_DONE"))) == 0,
          $sformatf("STATUS %0h after a failed initialization", value));
    apb_write("CMD_PAGE", 0);
    apb_write("CMD_COUNT", 1);
    apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_DISCARD"), 1'b1);
    assert_reset();
    host.drop_all();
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

  // a write waits for a chunk at the critical watermark and a discard of its page supersedes it
  task automatic test_crit_discard();
    logic [31:0] value;
    longint unsigned page;
    longint unsigned beats;
    int unsigned line;
    page = 905;
    fill_pages(900, 5, '{0, 0, 0, 0, 100, 0}, 16);
    wait_idle();
    line = 0;
    do begin
      write_serial(page, line, 1, DC_RANDOM);
      line++;
      apb_read("FREE_COUNT", value);
    end while (value > crit_wm && line < 56);
    while (line % 8 != 0) begin
      write_serial(page, line, 1, DC_RANDOM);
      line++;
    end
    apb_read("STATUS", value);
    check((value & rv("STATUS_CRITICAL")) != 0, $sformatf("pool critical, STATUS %0h", value));

    // the append into a new chunk waits; a partial write and a read queue behind it
    beats = host.w_beats;
    wr(8'd1, line_addr(page, line), gen_line(DC_RANDOM));
    wait (host.w_beats == beats + 1);
    repeat (3000) @(posedge clk);
    check(host.writes_out == 1, "write into a new chunk waits at the critical watermark");
    wr(8'd2, line_addr(page, line), gen_line(DC_SMALL), gen_strb(1));
    rd(8'd3, line_addr(page, line));
    repeat (500) @(posedge clk);
    page_command("CMD_KIND_DISCARD", page, 1);
    wait_idle();
    check(host.b_slverr == 0, "superseded writes are answered OKAY");
    for (int l = 0; l < 64; l += 4) begin
      rd(8'(l), line_addr(page, l));
    end
    rd(8'd9, line_addr(page, line));
    wait_idle();
    apb_read("STATUS", value);
    check((value & rv("STATUS_CRITICAL")) == 0,
          $sformatf("pool no longer critical after the discard, STATUS %0h", value));
    write_serial(910, 0, 9, DC_RANDOM);
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // every refill of the stack is poisoned: beats are skipped and their pointers lost
  task automatic test_refill_error();
    logic [31:0] free_count;
    logic [31:0] lost;
    int unsigned read_errors;
    longint unsigned page;
    fill_pages(0, 120, '{0, 0, 0, 0, 100, 0}, 16);
    wait_quiet(1000);
    page_command("CMD_KIND_ZERO", 0, 100);
    wait_quiet(2000);
    clear_errors();
    read_errors = dram.rd_err_count;
    dram.inject_region(1, REG_STACK, -1, 1000);
    page = 200;
    lost = 0;
    free_count = pool_chunks;
    for (int n = 0; n < 40 && free_count > crit_wm + 40; n++) begin
      fill_pages(page, 1, '{0, 0, 0, 0, 100, 0}, 16);
      page++;
      wait_idle();
      repeat (500) @(posedge clk);
      apb_read("LOST_CHUNKS", lost);
      apb_read("FREE_COUNT", free_count);
      if (lost != 0 && n > 4) begin
        break;
      end
    end
    wait_quiet(2000);
    check(dram.rd_err_count > read_errors,
          $sformatf("%0d stack refills poisoned", dram.rd_err_count - read_errors));
    apb_read("LOST_CHUNKS", lost);
    check(lost != 0 && lost % 16 == 0, $sformatf("LOST_CHUNKS %0d after failed refills", lost));
    expect_cause("IRQ_STACK_ERR");
    expect_cause("IRQ_CHUNKS_LOST");
    expect_log("ERR_KIND_STACK_REFILL");
    dram.clear_rules();
    fill_pages(page, 2, '{0, 0, 0, 0, 100, 0}, 16);
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // one data block of a page reads poisoned while a growth repack of the page runs
  task automatic test_repack_read_error();
    imc_entry_t entry;
    imc_ref_model_pkg::slot_t slot;
    longint unsigned page;
    longint unsigned repacks;
    longint unsigned unreadable;
    longint unsigned value;
    longint unsigned block;
    int unsigned victims[$];
    int unsigned errors;
    int unsigned poisons;
    int unsigned bad;
    int unsigned rewrites;
    page = 960;
    fill_pages(page, 1, '{0, 100, 0, 0, 0, 0}, 8);
    wait_idle();
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    entry = imc_entry_t'(dram.peek(meta_block + page));
    for (int unsigned l = 0; l < 64; l++) begin
      slot = imc_ref_model_pkg::line_slot(entry, l);
      if (slot.stored && slot.block == 0 && entry.code[l] < 9) begin
        victims.push_back(l);
      end
    end
    check(victims.size() != 0, "block 0 of the page holds lines");
    block = imc_ref_model_pkg::block_addr(entry, 0) >> 6;
    clear_errors();
    read_stat("STAT_REPACKS", repacks);
    read_stat("STAT_UNREADABLE", unreadable);
    dram.inject(1, block, block + 1, -1, 1000);

    // raw rewrites of lines past block 0 use up the inflation blocks
    rewrites = 0;
    for (int unsigned l = 0; l < 64 && rewrites < 24; l++) begin
      bit victim;
      victim = 0;
      foreach (victims[v]) begin
        if (victims[v] == l) begin
          victim = 1;
        end
      end
      if (victim) begin
        continue;
      end
      write_serial(page, l, 1, DC_RANDOM);
      rewrites++;
      repeat (300) @(posedge clk);
      read_stat("STAT_REPACKS", value);
      if (value > repacks) begin
        break;
      end
    end
    wait_quiet(3000);
    dram.clear_rules();
    read_stat("STAT_REPACKS", value);
    check(value > repacks, $sformatf("growth repack ran (%0d rewrites)", rewrites));
    read_stat("STAT_UNREADABLE", value);
    check(value - unreadable == victims.size(),
          $sformatf("UNREADABLE rose by %0d for %0d lines of the failed block", value - unreadable,
                    victims.size()));
    expect_cause("IRQ_REPACK_ERR");
    expect_log("ERR_KIND_REPACK_RD", 1, page);
    bad = 0;
    foreach (victims[v]) begin
      imc_ref_model_pkg::mark_uncertain(page * 64 + victims[v]);
      lone_read(page, victims[v], errors, poisons);
      if (errors != 1 || poisons != 1) begin
        bad++;
        $display("unreadable line %0d: %0d SLVERR, %0d RUSER", victims[v], errors, poisons);
      end
    end
    check(bad == 0, $sformatf("%0d of %0d unreadable lines not refused with RUSER", bad,
                              victims.size()));
    write_serial(page, victims[0], 1, DC_POINTER);
    rd(8'd1, line_addr(page, victims[0]));
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // the first write of a repack fails: the repack aborts and the page stays as it was
  task automatic test_repack_write_error();
    logic [31:0] status;
    longint unsigned page;
    longint unsigned aborts;
    longint unsigned value;
    longint unsigned start;
    int unsigned failed_before;
    page = 970;
    write_serial(page, 0, 64, DC_SMALL);

    // three inflated lines, below the background threshold, so only the command repacks
    write_serial(page, 0, 1, DC_RANDOM);
    write_serial(page, 2, 1, DC_RANDOM);
    write_serial(page, 4, 1, DC_RANDOM);
    wait_quiet(2000);
    clear_errors();
    read_stat("STAT_REPACK_ABORTS", aborts);
    failed_before = dram.wr_err_count;
    dram.clear_counters();
    dram.inject_region(2, REG_POOL, 1, 1000);
    apb_write("CMD_PAGE", 32'(page));
    apb_write("CMD_COUNT", 1);
    apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_REPACK"));
    start = cycle;
    do begin
      repeat (8) @(posedge clk);
      apb_read("CMD_STATUS", status);
    end while ((status & rv("CMD_STATUS_DONE")) == 0 && cycle - start < 30000);
    check((status & rv("CMD_STATUS_DONE")) != 0, "repack command ends");
    check((status & rv("CMD_STATUS_ERROR")) != 0,
          $sformatf("failed repack sets CMD_STATUS.ERROR, status %0h", status));
    apb_write("CMD_STATUS", rv("CMD_STATUS_DONE") | rv("CMD_STATUS_ERROR"));
    wait_quiet(1000);
    dram.clear_rules();
    check(dram.wr_err_count == failed_before + 1, "one repack write failed");
    read_stat("STAT_REPACK_ABORTS", value);
    check(value > aborts, $sformatf("REPACK_ABORTS %0d, was %0d", value, aborts));
    read_stat("STAT_REPACKS", value);
    $display("repack command: REPACKS %0d, repack beats %0d read %0d written", value,
             dram.rd_beats[REG_POOL], dram.wr_beats[REG_POOL]);
    read_stat("STAT_INFLATIONS", value);
    $display("repack command: INFLATIONS %0d", value);
    expect_cause("IRQ_REPACK_ERR");
    expect_log("ERR_KIND_REPACK_WR", 1, page);
    for (int l = 0; l < 64; l++) begin
      rd(8'(l % 32), line_addr(page, l));
    end
    wait_idle();
    readback_at_end = 1;
    walk_at_end = 1;
  endtask

  // a partial write is merged while a discard of its page goes through
  task automatic test_partial_vs_discard();
    longint unsigned page;
    longint unsigned beats;
    int unsigned line;
    page = 950;
    for (int round = 0; round < 32; round++) begin
      for (int l = 0; l < 8; l++) begin
        wr(8'(l), line_addr(page, l), gen_line(pick_class('{0, 30, 20, 10, 40, 0})));
      end
      wait_idle();
      line = $urandom_range(7);
      beats = host.w_beats;
      wr(8'd20, line_addr(page, line), gen_line(DC_RANDOM), gen_strb(1 + round % 3));
      if (round % 4 == 3) begin
        wr(8'd21, line_addr(page, (line + 1) % 8), gen_line(DC_SMALL), gen_strb(2));
      end
      wait (host.w_beats > beats);
      repeat ((round * 7) % 160) @(posedge clk);
      page_command((round % 2 != 0) ? "CMD_KIND_DISCARD" : "CMD_KIND_ZERO", page, 1);
      wait_idle();
      for (int l = 0; l < 8; l++) begin
        rd(8'(l), line_addr(page, l));
      end
      wait_idle();
    end
    readback_at_end = 1;
    walk_at_end = 1;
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
    if (name == "spill_error" || name == "refill_error") begin
      pool_chunks = 1024;
      low_wm = 64;
      crit_wm = 16;
    end
    if (name == "crit_discard") begin
      pool_chunks = 62;
      low_wm = 24;
      crit_wm = 16;
    end
    if (name != "first_cycle" && name != "init_fail" && name != "init_error") begin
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
      "ecc_inject": test_ecc_inject();
      "meta_wb_error": test_meta_wb_error();
      "spill_error": test_spill_error();
      "init_error": test_init_error();
      "crit_discard": test_crit_discard();
      "refill_error": test_refill_error();
      "repack_read_error": test_repack_read_error();
      "repack_write_error": test_repack_write_error();
      "partial_vs_discard": test_partial_vs_discard();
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
