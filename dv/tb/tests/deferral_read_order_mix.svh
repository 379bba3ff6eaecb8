// A read ordered between two writes of a line held in the reallocation buffer must return the
// older write. The engines are held as in deferral_read_order, so the buffered lines stay. The
// first rounds defer lines that are not yet buffered, the later ones write lines already held.
// Memory latency changes from round to round, the read follows a read of its own ID from
// memory, and reads of other pages keep memory responses flowing into the decompressor, which
// holds back local reads.

localparam int unsigned MIX_ROUNDS = 320;
localparam int unsigned MIX_FRESH_LINES = 6;
localparam logic [7:0] MIX_ID_BACKGROUND = 8'd100;

typedef struct {
  longint unsigned first_w;
  longint unsigned read_ar;
  longint unsigned second_w;
  int unsigned window;
  int unsigned flooded;
} mix_times_t;

task automatic mix_round(input longint unsigned page, input int unsigned line, input bit fresh,
                         input int unsigned hold, input int unsigned lead,
                         input int unsigned read_gap, input int unsigned write_gap,
                         input int unsigned bursts, input longint unsigned stream_pages[2],
                         input bit partial, output mix_times_t times, output line_t first,
                         output line_t second);
  line_t previous;
  line_t data_first;
  line_t data_second;
  strb_t strb_first;
  strb_t strb_second;
  longint unsigned aw_before;
  longint unsigned start;
  bit done;
  previous = imc_ref_model_pkg::read_line(page * 64 + line);

  // each write changes the line; a fresh line is written raw or merged to grow
  do begin
    data_first = fresh ? gen_line(DC_RANDOM) : gen_line(pick_class('{5, 20, 20, 15, 15, 25}));
    strb_first = partial ? gen_strb(2 + tb_rand_range(1)) : '1;
    first = imc_ref_model_pkg::merge(previous, data_first, strb_first);
  end while (first == previous);
  do begin
    data_second = gen_line(pick_class('{5, 20, 20, 15, 15, 25}));
    strb_second = (partial && tb_rand_range(1) == 0) ? gen_strb(1 + tb_rand_range(2)) : '1;
    second = imc_ref_model_pkg::merge(first, data_second, strb_second);
  end while (second == first);

  times = '{default: 0};
  done = 0;
  host.w_rate = 0;
  aw_before = host.aw_count;
  wr(ORDER_ID_FIRST, line_addr(page, line), data_first, strb_first);
  wr(ORDER_ID_SECOND, line_addr(page, line), data_second, strb_second);
  fork
    begin
      start = cycle;
      while (host.aw_count < aw_before + 1 && cycle - start < 2000) begin
        @(posedge clk);
      end
      check(host.aw_count >= aw_before + 1, "AW of the first write taken with its W beat held");

      // memory reads that answer around the time of the read
      for (int n = 0; n < int'(bursts); n++) begin
        rd(MIX_ID_BACKGROUND + 8'(n % 8), line_addr(stream_pages[n % 2], 4 * ((n / 2) % 16)), 3);
      end
      repeat (hold + lead) @(posedge clk);

      host.w_rate = 100;
      @(posedge clk iff s_axi_wvalid);
      host.w_rate = 0;
      while (!(s_axi_wvalid && s_axi_wready)) begin
        @(posedge clk);
      end
      times.first_w = cycle;

      repeat (read_gap) @(posedge clk);
      rd(ORDER_ID_READ, line_addr(stream_pages[0], 63 - (line % 8)));
      rd(ORDER_ID_READ, line_addr(page, line));
      @(posedge clk iff (s_axi_arvalid && s_axi_arready && s_axi_arid == ORDER_ID_READ &&
                         s_axi_araddr == line_addr(page, line)));
      times.read_ar = cycle;

      repeat (write_gap) @(posedge clk);
      host.w_rate = 100;
      @(posedge clk iff (s_axi_wvalid && s_axi_wready));
      times.second_w = cycle;
    end
    begin
      // memory R beats from the read's AR to 16 cycles after the second W beat
      while (!done) begin
        @(posedge clk);
        if (times.read_ar != 0 && (times.second_w == 0 || cycle <= times.second_w + 16)) begin
          times.window++;
          if (m_axi_rvalid) begin
            times.flooded++;
          end
        end
        done = times.second_w != 0 && cycle > times.second_w + 16;
      end
    end
  join
  wait_idle();
endtask

task automatic test_deferral_read_order_mix();
  logic [31:0] status;
  logic [31:0] free_count;
  longint unsigned blockers[2];
  longint unsigned targets[4];
  longint unsigned stream_pages[2];
  int unsigned fresh_lines[MIX_FRESH_LINES];
  longint unsigned buffered_page[$];
  int unsigned buffered_line[$];
  int unsigned latencies[4][2];
  int unsigned ready_rates[3];
  longint unsigned first_filler;
  longint unsigned filler;
  longint unsigned deferrals_before;
  longint unsigned deferrals;
  longint unsigned aborts_before;
  longint unsigned aborts;
  longint unsigned repacks_before;
  longint unsigned repacks;
  longint unsigned errors_before;
  longint unsigned start;
  mix_times_t times;
  line_t first;
  line_t second;
  longint unsigned page;
  int unsigned line;
  int unsigned lat;
  int unsigned lead;
  int unsigned bursts;
  bit fresh;
  bit partial;
  int unsigned ordered_rounds;
  int unsigned flooded_rounds;
  int unsigned fresh_rounds;
  int unsigned failed_rounds;
  blockers = '{380, 381};
  targets = '{384, 385, 386, 387};
  stream_pages = '{390, 391};
  fresh_lines = '{17, 19, 23, 25, 29, 31};
  latencies = '{'{20, 40}, '{60, 120}, '{200, 300}, '{500, 900}};
  ready_rates = '{30, 60, 100};

  // a pool of 128 chunks with CRIT_WM 32, and MODE_SLACK 15 without background repacks
  pool_chunks = 128;
  low_wm = 33;
  crit_wm = 32;
  repack_setting = 32'hf00;
  bring_up();

  foreach (blockers[i]) begin
    order_page_setup(blockers[i]);
  end
  foreach (targets[i]) begin
    order_page_setup(targets[i]);
  end
  foreach (stream_pages[i]) begin
    touched_pages[stream_pages[i]] = 1;
    for (int l = 0; l < 64; l += 4) begin
      throttle(64);
      host.push_write(8'(l), line_addr(stream_pages[i], l), 3, class_beats(DC_SMALL), '1);
    end
  end
  wait_idle();

  // one-chunk fillers take the pool to the critical watermark
  first_filler = 2000;
  filler = first_filler;
  apb_read("FREE_COUNT", free_count);
  for (longint unsigned n = longint'(free_count); n > crit_wm + 4; n--) begin
    throttle(64);
    wr(8'(n), line_addr(filler, 0), line_of_size(8));
    touched_pages[filler] = 1;
    filler++;
  end
  wait_idle();
  apb_read("FREE_COUNT", free_count);
  while (free_count > crit_wm) begin
    wr(8'd0, line_addr(filler, 0), line_of_size(8));
    touched_pages[filler] = 1;
    filler++;
    wait_quiet(64);
    apb_read("FREE_COUNT", free_count);
  end
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) != 0 && free_count == crit_wm,
        $sformatf("pool critical, FREE_COUNT %0d, STATUS 0x%0h", free_count, status));

  // both engines held by growth repacks that ended for lack of chunks
  read_stat("STAT_REPACK_ABORTS", aborts_before);
  read_stat("STAT_REPACKS", repacks_before);
  foreach (blockers[i]) begin
    wr(8'(i), line_addr(blockers[i], 14), line_of_size(8));
  end
  wait_idle();
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    read_stat("STAT_REPACK_ABORTS", aborts);
  end while (aborts < aborts_before + 2 && cycle - start < 20000);
  check(aborts >= aborts_before + 2,
        $sformatf("blocker repacks ended for lack of chunks, REPACK_ABORTS +%0d",
                  aborts - aborts_before));

  // rounds
  read_stat("STAT_DEFERRALS", deferrals_before);
  ordered_rounds = 0;
  flooded_rounds = 0;
  fresh_rounds = 0;
  failed_rounds = 0;
  for (int round = 0; round < int'(MIX_ROUNDS); round++) begin
    fresh = round < int'(MIX_FRESH_LINES * 4);
    if (fresh) begin
      page = targets[round % 4];
      line = fresh_lines[round / 4];
      buffered_page.push_back(page);
      buffered_line.push_back(line);
      fresh_rounds++;
    end else begin
      page = buffered_page[(7 * round) % buffered_page.size()];
      line = buffered_line[(7 * round) % buffered_line.size()];
    end
    lat = (round / 3) % 4;
    dram.lat_min = latencies[lat][0];
    dram.lat_max = latencies[lat][1];
    lead = (latencies[lat][0] * ((round / 12) % 5)) / 4;
    bursts = 8 * ((round / 2) % 6);
    partial = (round % 5 == 3);
    host.r_ready_rate = ready_rates[round % 3];
    errors_before = host.errors;
    mix_round(page, line, fresh, 2 * (round % 4), lead, (round / 4) % 4, (round / 16) % 7,
              bursts, stream_pages, partial, times, first, second);

    if (times.first_w < times.read_ar && times.read_ar <= times.second_w) begin
      ordered_rounds++;
    end
    if (times.window != 0 && 10 * times.flooded >= 9 * times.window) begin
      flooded_rounds++;
    end
    if (host.errors != errors_before) begin
      failed_rounds++;
      $display("deferral_read_order_mix: round %0d page %0d line %0d%s, latency %0d to %0d, %0d background bursts, lead %0d, %s",
               round, page, line, fresh ? " (first deferral)" : "", dram.lat_min, dram.lat_max,
               bursts, lead, partial ? "partial" : "full");
      $display("deferral_read_order_mix: W1 W at %0d, R AR at %0d, W2 W at %0d, memory R beats in %0d of %0d cycles after R's AR",
               times.first_w, times.read_ar, times.second_w, times.flooded, times.window);
      $display("deferral_read_order_mix: expected W1 0x%0h\n  W2 would give 0x%0h", first, second);
    end
  end
  host.r_ready_rate = 100;
  host.w_rate = 100;
  dram.lat_min = 60;
  dram.lat_max = 120;

  read_stat("STAT_DEFERRALS", deferrals);
  read_stat("STAT_REPACKS", repacks);
  $display("deferral_read_order_mix: %0d rounds, %0d in order, %0d first deferrals, %0d with memory R beats in 90%% of the cycles from R's AR to after W2, %0d with a wrong read",
           MIX_ROUNDS, ordered_rounds, fresh_rounds, flooded_rounds, failed_rounds);
  check(ordered_rounds == MIX_ROUNDS,
        $sformatf("%0d of %0d rounds accepted W1, R and W2 in that order", ordered_rounds,
                  MIX_ROUNDS));
  check(deferrals >= deferrals_before + fresh_rounds,
        $sformatf("DEFERRALS +%0d over %0d first deferrals", deferrals - deferrals_before,
                  fresh_rounds));
  check(flooded_rounds >= MIX_ROUNDS / 32,
        $sformatf("%0d rounds with the decompressor's memory input busy around the read",
                  flooded_rounds));
  check(repacks == repacks_before,
        $sformatf("no repack during the rounds, REPACKS +%0d", repacks - repacks_before));

  // the fillers discarded, the held repacks drain the buffer
  page_command("CMD_KIND_DISCARD", first_filler, filler - first_filler);
  for (longint unsigned p = first_filler; p < filler; p++) begin
    touched_pages.delete(p);
  end
  start = cycle;
  do begin
    repeat (256) @(posedge clk);
    read_stat("STAT_REPACKS", repacks);
  end while (repacks < repacks_before + 6 && cycle - start < 100000);
  check(repacks >= repacks_before + 6,
        $sformatf("growth repacks of the six pages ran after the discard, REPACKS +%0d",
                  repacks - repacks_before));
  wait_quiet(2000);
  readback_at_end = 1;
endtask
