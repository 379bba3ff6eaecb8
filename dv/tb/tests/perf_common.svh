  // statistics counters read in one pass, indexed as in the register header
  typedef longint unsigned counters_t[30];

  task automatic take_counters(output counters_t value);
    logic [31:0] lo;
    logic [31:0] hi;
    logic slverr;
    for (int n = 0; n < 30; n++) begin
      apb.read(12'(rv("STAT_BASE") + rv("STAT_STRIDE") * n), lo, slverr);
      apb.read(12'(rv("STAT_BASE") + rv("STAT_STRIDE") * n + 4), hi, slverr);
      value[n] = {16'h0, hi[15:0], lo};
    end
  endtask

  function automatic longint unsigned counter_delta(input counters_t at_start, input counters_t at_end,
                                                    input string name);
    return at_end[rv(name)] - at_start[rv(name)];
  endfunction

  // metadata beats per host AXI transaction, as the specification forms it
  function automatic real meta_per_txn(input counters_t at_start, input counters_t at_end);
    longint unsigned beats;
    longint unsigned txns;
    beats = counter_delta(at_start, at_end, "STAT_XB_META_FILL") +
            counter_delta(at_start, at_end, "STAT_XB_META_WB");
    txns = counter_delta(at_start, at_end, "STAT_HOST_RD_TXNS") +
           counter_delta(at_start, at_end, "STAT_HOST_WR_TXNS");
    return (txns == 0) ? 0.0 : real'(beats) / real'(txns);
  endfunction

  // memory beats beyond one per host line, as the specification forms it
  function automatic real extra_traffic(input counters_t at_start, input counters_t at_end);
    longint unsigned beats;
    longint unsigned lines;
    beats = counter_delta(at_start, at_end, "STAT_XB_META_FILL") +
            counter_delta(at_start, at_end, "STAT_XB_META_WB") +
            counter_delta(at_start, at_end, "STAT_XB_RMW_READ") +
            counter_delta(at_start, at_end, "STAT_XB_ALLOC") +
            counter_delta(at_start, at_end, "STAT_XB_REPACK_RD") +
            counter_delta(at_start, at_end, "STAT_XB_REPACK_WR");
    lines = counter_delta(at_start, at_end, "STAT_HOST_RD_LINES") +
            counter_delta(at_start, at_end, "STAT_HOST_WR_LINES");
    return (lines == 0) ? 0.0 : real'(beats) / real'(lines);
  endfunction

  // counters that explain a missed figure
  task automatic print_counters(input string window, input counters_t at_start,
                                input counters_t at_end);
    string names[$];
    longint unsigned lookups;
    longint unsigned lines;
    names = '{"STAT_HOST_RD_TXNS", "STAT_HOST_WR_TXNS", "STAT_HOST_RD_LINES",
              "STAT_HOST_WR_LINES", "STAT_FWD_READS", "STAT_META_HITS", "STAT_META_MISSES",
              "STAT_META_FILLS", "STAT_META_WRITEBACKS", "STAT_XB_META_FILL", "STAT_XB_META_WB",
              "STAT_XB_RMW_READ", "STAT_XB_ALLOC", "STAT_XB_REPACK_RD", "STAT_XB_REPACK_WR",
              "STAT_INFLATIONS", "STAT_DEFERRALS", "STAT_REPACKS", "STAT_REPACK_ABORTS",
              "STAT_CHUNKS_ALLOC", "STAT_CHUNKS_FREED"};
    foreach (names[i]) begin
      $display("COUNT %s %s %0d", window, names[i].substr(5, names[i].len() - 1),
               counter_delta(at_start, at_end, names[i]));
    end
    lookups = counter_delta(at_start, at_end, "STAT_META_HITS") +
              counter_delta(at_start, at_end, "STAT_META_MISSES");
    lines = counter_delta(at_start, at_end, "STAT_HOST_RD_LINES") +
            counter_delta(at_start, at_end, "STAT_HOST_WR_LINES");
    $display("COUNT %s lookups_per_line %0.3f", window,
             (lines == 0) ? 0.0 : real'(lookups) / real'(lines));

    // every full line in range that is not forwarded finds its entry at least once
    check(counter_delta(at_start, at_end, "STAT_META_HITS") +
          counter_delta(at_start, at_end, "STAT_FWD_READS") >= lines,
          $sformatf("%s: META_HITS %0d + FWD_READS %0d cover the %0d host lines", window,
                    counter_delta(at_start, at_end, "STAT_META_HITS"),
                    counter_delta(at_start, at_end, "STAT_FWD_READS"), lines));
  endtask

  // beats by region as the memory model saw them since its counters were cleared
  function automatic void print_model_beats(input string window);
    string names[4];
    names[REG_META] = "meta";
    names[REG_STACK] = "stack";
    names[REG_POOL] = "pool";
    names[REG_OTHER] = "other";
    foreach (names[r]) begin
      $display("COUNT %s model_rd_beats_%s %0d", window, names[r], dram.rd_beats[r]);
      $display("COUNT %s model_wr_beats_%s %0d", window, names[r], dram.wr_beats[r]);
    end
  endfunction

  // a sweep from a cold cache fills the entries of most of its pages, so its metadata figure
  // is not formed over a window that fetched nothing
  task automatic check_sweep_fills(input string window, input longint unsigned pages,
                                   input counters_t at_start, input counters_t at_end);
    longint unsigned fills;
    fills = counter_delta(at_start, at_end, "STAT_XB_META_FILL");
    $display("COUNT %s fills_per_page %0.3f", window,
             (pages == 0) ? 0.0 : real'(fills) / real'(pages));
    check(pages != 0 && 2 * fills >= pages,
          $sformatf("%s: %0d metadata fill beats for a sweep of %0d pages", window, fills, pages));
  endtask

  // one written line in each page of a range, so that the cache holds their entries dirty
  task automatic dirty_entries(input longint unsigned first, input longint unsigned pages,
                               input int unsigned line);
    for (longint unsigned p = first; p < first + pages; p++) begin
      throttle(48);
      wr(8'(p % 32), line_addr(p, line), gen_line(DC_SMALL));
    end
    wait_quiet(4000);
  endtask

  // one read in each page of a range never written, so that the cache holds clean entries
  task automatic clean_entries(input longint unsigned first, input longint unsigned pages);
    for (longint unsigned p = first; p < first + pages; p++) begin
      throttle(160);
      host.push_read(8'(p % 64), line_addr(p, 0), 0);
    end
    wait_quiet(4000);
  endtask

  // reads of whole pages in 256-byte bursts
  task automatic read_pages(input longint unsigned first, input longint unsigned pages);
    for (longint unsigned p = first; p < first + pages; p++) begin
      for (int l = 0; l < 64; l += 4) begin
        throttle(240);
        host.push_read(8'((p * 16 + l / 4) % 64), line_addr(p, l), 3);
      end
    end
    wait_idle();
  endtask

  // whole pages rewritten in 256-byte bursts, counting the lines whose new data is larger in
  // buckets (by the codec model) than the line it replaces
  task automatic rewrite_pages(input longint unsigned first, input longint unsigned pages,
                               input int unsigned weights[DATA_CLASSES], input int unsigned ids,
                               output longint unsigned grown);
    logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
    logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
    u64_t line;
    int unsigned n;
    n = 0;
    grown = 0;
    strbs = '1;
    for (longint unsigned p = first; p < first + pages; p++) begin
      touched_pages[p] = 1;
      for (int unsigned l = 0; l < 64; l += 4) begin
        for (int b = 0; b < MAX_BEATS; b++) begin
          beats[b] = gen_line(pick_class(weights));
          line = p * 64 + l + b;
          if (imc_ref_model_pkg::size_of(beats[b]) >
              imc_ref_model_pkg::size_of(imc_ref_model_pkg::read_line(line))) begin
            grown++;
          end
        end
        throttle(96);
        host.push_write(8'(n % ids), line_addr(p, l), 3, beats, strbs);
        n++;
      end
    end
  endtask

  // whole pages written in 256-byte bursts, with the data class of every line kept; with fit
  // set, each line gets new data of its own class no larger in buckets than the line it
  // replaces, or its present data again when 16 draws of that class do not fit
  data_class_e line_class[u64_t];

  task automatic write_classed(input longint unsigned first, input longint unsigned pages,
                               input int unsigned weights[DATA_CLASSES], input int unsigned ids,
                               input bit fit, output longint unsigned grown,
                               output longint unsigned repeated);
    logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
    logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
    u64_t line;
    line_t old_data;
    data_class_e cls;
    int unsigned n;
    n = 0;
    grown = 0;
    repeated = 0;
    strbs = '1;
    for (longint unsigned p = first; p < first + pages; p++) begin
      touched_pages[p] = 1;
      for (int unsigned l = 0; l < 64; l += 4) begin
        for (int b = 0; b < MAX_BEATS; b++) begin
          line = p * 64 + l + b;
          old_data = imc_ref_model_pkg::read_line(line);
          if (fit && line_class.exists(line)) begin
            cls = line_class[line];
            beats[b] = gen_line(cls);
            for (int tries = 1; tries < 16 && imc_ref_model_pkg::size_of(beats[b]) >
                                imc_ref_model_pkg::size_of(old_data); tries++) begin
              beats[b] = gen_line(cls);
            end
            if (imc_ref_model_pkg::size_of(beats[b]) > imc_ref_model_pkg::size_of(old_data)) begin
              beats[b] = old_data;
              repeated++;
            end
          end else begin
            cls = pick_class(weights);
            beats[b] = gen_line(cls);
            line_class[line] = cls;
          end
          if (imc_ref_model_pkg::size_of(beats[b]) > imc_ref_model_pkg::size_of(old_data)) begin
            grown++;
          end
        end
        throttle(96);
        host.push_write(8'(n % ids), line_addr(p, l), 3, beats, strbs);
        n++;
      end
    end
  endtask

  // host channel stalls over a window, and B responses that left while an older burst of
  // another AWID was still open, which shows whether bursts retire out of AW order
  longint unsigned hs_ar_refused;
  longint unsigned hs_aw_refused;
  longint unsigned hs_w_refused;
  longint unsigned hs_b;
  longint unsigned hs_b_passed;
  bit hs_on;
  logic [AXI_ID_W-1:0] hs_open[$];

  task automatic host_stalls_start();
    hs_ar_refused = 0;
    hs_aw_refused = 0;
    hs_w_refused = 0;
    hs_b = 0;
    hs_b_passed = 0;
    hs_open.delete();
    hs_on = 1;
    fork
      while (hs_on) begin
        @(posedge clk);
        if (s_axi_arvalid && !s_axi_arready) hs_ar_refused++;
        if (s_axi_awvalid && !s_axi_awready) hs_aw_refused++;
        if (s_axi_wvalid && !s_axi_wready) hs_w_refused++;
        if (s_axi_bvalid && s_axi_bready) begin
          foreach (hs_open[i]) begin
            if (hs_open[i] == s_axi_bid) begin
              hs_b++;
              if (i != 0) hs_b_passed++;
              hs_open.delete(i);
              break;
            end
          end
        end
        if (s_axi_awvalid && s_axi_awready) hs_open.push_back(s_axi_awid);
      end
    join_none
  endtask

  task automatic host_stalls_print(input string window);
    hs_on = 0;
    $display("COUNT %s host_ar_refused_cycles %0d", window, hs_ar_refused);
    $display("COUNT %s host_aw_refused_cycles %0d", window, hs_aw_refused);
    $display("COUNT %s host_w_refused_cycles %0d", window, hs_w_refused);
    $display("COUNT %s host_b_past_older_bursts %0d of %0d", window, hs_b_passed, hs_b);
  endtask

  // a figure that has no target of its own, printed beside the one it explains
  function automatic void report_share(input string name, input longint unsigned part,
                                       input longint unsigned whole);
    $display("PERF %s %0.3f (%0d of %0d)", name, (whole == 0) ? 0.0 : real'(part) / real'(whole),
             part, whole);
  endfunction

  function automatic real window_rate(input longint unsigned beats, input longint unsigned first,
                                      input longint unsigned last);
    return (last < first) ? 0.0 : real'(beats) / real'(last - first + 1);
  endfunction

  // single-line traffic on 128 IDs, with the share of writes that grow their line either drawn
  // from the data mix (grow_pct below 0) or set
  longint unsigned mix_writes;
  longint unsigned mix_grown;

  function automatic line_t sized_line(input int unsigned old_size, input bit grow,
                                       input int unsigned weights[DATA_CLASSES]);
    line_t data;
    for (int tries = 0; tries < 16; tries++) begin
      data = gen_line(pick_class(weights));
      if ((imc_ref_model_pkg::size_of(data) > old_size) == grow) begin
        return data;
      end
    end
    return grow ? gen_line(DC_RANDOM) : '0;
  endfunction

  task automatic mix_traffic(input longint unsigned first, input longint unsigned pages,
                             input int unsigned count, input int unsigned rd_pct,
                             input int grow_pct);
    int unsigned weights[DATA_CLASSES];
    longint unsigned line;
    int unsigned old_size;
    bit grow;
    line_t data;
    weights = '{10, 30, 20, 15, 15, 10};
    for (int unsigned n = 0; n < count; n++) begin
      line = first * 64 + tb_rand_range(32'(pages * 64 - 1));
      throttle(250);
      if (tb_rand_range(99) < rd_pct) begin
        host.push_read(8'(tb_rand_range(127)), HOST_ADDR_W'(line * 64), 0);
        continue;
      end
      if (grow_pct < 0) begin
        data = gen_line(pick_class(weights));
      end else begin
        grow = ((mix_writes * grow_pct) % 100 < grow_pct);
        // a growing write needs a line that is not raw yet
        for (int tries = 0; tries < 8 && grow; tries++) begin
          if (imc_ref_model_pkg::size_of(imc_ref_model_pkg::read_line(line)) < 8) begin
            break;
          end
          line = first * 64 + tb_rand_range(32'(pages * 64 - 1));
        end
        data = sized_line(imc_ref_model_pkg::size_of(imc_ref_model_pkg::read_line(line)), grow,
                          weights);
      end
      mix_writes++;
      if (imc_ref_model_pkg::size_of(data) >
          imc_ref_model_pkg::size_of(imc_ref_model_pkg::read_line(line))) begin
        mix_grown++;
      end
      wr(8'(128 + tb_rand_range(127)), HOST_ADDR_W'(line * 64), data);
    end
    wait_idle();
  endtask

  // host lines per cycle from the first AR or W beat to the last R or W beat
  function automatic real mix_rate();
    longint unsigned first;
    longint unsigned last;
    first = host.first_ar_cycle;
    if (first == 0 || (host.first_w_cycle != 0 && host.first_w_cycle < first)) begin
      first = host.first_w_cycle;
    end
    last = (host.last_r_cycle > host.last_w_cycle) ? host.last_r_cycle : host.last_w_cycle;
    return window_rate(host.r_beats + host.w_beats, first, last);
  endfunction

  // memory beats per host line seen by the memory model, for comparison with the counters
  function automatic real model_beats_per_line(input longint unsigned lines);
    longint unsigned beats;
    beats = 0;
    for (int r = 0; r < 4; r++) begin
      beats += dram.rd_beats[r] + dram.wr_beats[r];
    end
    return (lines == 0) ? 0.0 : real'(beats) / real'(lines);
  endfunction
