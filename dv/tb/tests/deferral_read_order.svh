// A read of a line held in the reallocation buffer, ordered between two writes of that line,
// must return the older write's data. The pool is taken to the critical watermark and both
// repack engines are held by growth repacks that ended for lack of chunks, so the deferred lines
// of the target pages stay in the buffer for every round.

localparam int unsigned ORDER_ROUNDS = 200;
localparam int unsigned ORDER_MIN_WINDOW = 100;
localparam logic [7:0] ORDER_ID_FIRST = 8'd60;
localparam logic [7:0] ORDER_ID_SECOND = 8'd61;
localparam logic [7:0] ORDER_ID_READ = 8'd62;

typedef struct {
  longint unsigned first_w;
  longint unsigned read_ar;
  longint unsigned second_w;
  longint unsigned read_answer;
  longint unsigned first_b;
  longint unsigned second_b;
} order_times_t;

// one-bucket lines 0 to 62, line 63 left zero, and raw lines in all seven inflation blocks
task automatic order_page_setup(input longint unsigned page);
  touched_pages[page] = 1;
  for (int l = 0; l < 63; l++) begin
    wr(8'(l), line_addr(page, l), line_of_size(1));
    wait_idle();
  end
  for (int k = 0; k < 7; k++) begin
    wr(8'(k), line_addr(page, 2 * k), line_of_size(8));
    wait_idle();
  end
endtask

// W1 and W2 of one line have their AW taken with the W beats held, W1's beat is let go, R of
// the line follows, then W2's beat; reads of other buffered lines of the page go ahead of R so
// that its answer queues behind theirs under R backpressure
task automatic order_round(input longint unsigned page, input int unsigned line,
                           input int unsigned hold, input int unsigned read_gap,
                           input int unsigned write_gap, input int unsigned ahead[$],
                           input bit partial, output order_times_t times, output line_t first,
                           output line_t second);
  longint unsigned host_line;
  longint unsigned aw_before;
  longint unsigned start;
  line_t previous;
  line_t data_first;
  line_t data_second;
  strb_t strb_first;
  strb_t strb_second;
  bit read_seen;
  bit b_seen;
  bit second_b_seen;
  host_line = page * 64 + line;
  previous = imc_ref_model_pkg::read_line(host_line);

  // data that changes the line at each write
  do begin
    data_first = gen_line(pick_class('{5, 20, 20, 15, 15, 25}));
    strb_first = partial ? gen_strb(1 + tb_rand_range(2)) : '1;
    first = imc_ref_model_pkg::merge(previous, data_first, strb_first);
  end while (first == previous);
  do begin
    data_second = gen_line(pick_class('{5, 20, 20, 15, 15, 25}));
    strb_second = (partial && tb_rand_range(1) == 0) ? gen_strb(1 + tb_rand_range(2)) : '1;
    second = imc_ref_model_pkg::merge(first, data_second, strb_second);
  end while (second == first);

  times = '{default: 0};
  read_seen = 0;
  b_seen = 0;
  second_b_seen = 0;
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
      check(host.aw_count >= aw_before + 1, "AW of W1 taken with its W beat held");
      repeat (hold) @(posedge clk);

      // W1's beat alone
      host.w_rate = 100;
      @(posedge clk iff s_axi_wvalid);
      host.w_rate = 0;
      while (!(s_axi_wvalid && s_axi_wready)) begin
        @(posedge clk);
      end
      times.first_w = cycle;

      repeat (read_gap) @(posedge clk);
      foreach (ahead[n]) begin
        rd(8'(63 + n), line_addr(page, ahead[n]));
      end
      rd(ORDER_ID_READ, line_addr(page, line));
      @(posedge clk iff (s_axi_arvalid && s_axi_arready && s_axi_arid == ORDER_ID_READ));
      times.read_ar = cycle;

      repeat (write_gap) @(posedge clk);
      host.w_rate = 100;
      @(posedge clk iff (s_axi_wvalid && s_axi_wready));
      times.second_w = cycle;
    end
    begin
      // first cycle that R's data and each B are presented, whatever the host's ready
      while (!(read_seen && b_seen && second_b_seen)) begin
        @(posedge clk);
        if (!read_seen && s_axi_rvalid && s_axi_rid == ORDER_ID_READ) begin
          times.read_answer = cycle;
          read_seen = 1;
        end
        if (!b_seen && s_axi_bvalid && s_axi_bid == ORDER_ID_FIRST) begin
          times.first_b = cycle;
          b_seen = 1;
        end
        if (!second_b_seen && s_axi_bvalid && s_axi_bid == ORDER_ID_SECOND) begin
          times.second_b = cycle;
          second_b_seen = 1;
        end
      end
    end
  join
  wait_idle();
endtask

task automatic test_deferral_read_order();
  logic [31:0] status;
  logic [31:0] free_count;
  longint unsigned blockers[2];
  longint unsigned targets[4];
  int unsigned lines[5];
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
  order_times_t times;
  line_t first;
  line_t second;
  longint unsigned page;
  int unsigned line;
  int unsigned hold;
  int unsigned read_gap;
  int unsigned write_gap;
  int unsigned ahead[$];
  int unsigned rate;
  bit partial;
  bit ordered;
  int unsigned ordered_rounds;
  int unsigned before_answer;
  int unsigned before_commit;
  int unsigned window_rounds;
  int unsigned committed_first;
  longint unsigned answer_lead;
  longint unsigned commit_lead;
  blockers = '{380, 381};
  targets = '{384, 385, 386, 387};
  lines = '{15, 21, 27, 33, 39};

  // pages whose growth repack needs six chunks more than it frees, because with MODE_SLACK 15
  // a page with a zero line goes uniform with B 8
  foreach (blockers[i]) begin
    order_page_setup(blockers[i]);
  end
  foreach (targets[i]) begin
    order_page_setup(targets[i]);
  end

  // one-chunk filler pages take the pool to the critical watermark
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

  // a deferring write to each blocker; both repacks end for lack of chunks and hold the engines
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
  check(aborts >= aborts_before + 2, $sformatf("blocker repacks ended for lack of chunks, REPACK_ABORTS +%0d",
                                               aborts - aborts_before));

  // every target line deferred once
  read_stat("STAT_DEFERRALS", deferrals_before);
  foreach (targets[p]) begin
    foreach (lines[l]) begin
      wr(8'(l), line_addr(targets[p], lines[l]), gen_line(DC_RANDOM));
    end
  end
  wait_idle();
  read_stat("STAT_DEFERRALS", deferrals);
  check(deferrals >= deferrals_before + 20,
        $sformatf("%0d target lines deferred, expected 20", deferrals - deferrals_before));

  // rounds
  ordered_rounds = 0;
  before_answer = 0;
  before_commit = 0;
  window_rounds = 0;
  committed_first = 0;
  answer_lead = '1;
  commit_lead = '1;
  for (int round = 0; round < ORDER_ROUNDS; round++) begin
    page = targets[(round / 5) % 4];
    line = lines[round % 5];
    hold = 2 * (round % 4);
    read_gap = (round / 4) % 4;
    write_gap = (round / 16) % 4;
    ahead.delete();
    for (int n = 0; n < (round / 3) % 5; n++) begin
      ahead.push_back(lines[(round + 1 + n) % 5]);
    end
    rate = (round % 3 == 0) ? 10 : ((round % 3 == 1) ? 30 : 60);
    partial = (round % 7 >= 4);
    host.r_ready_rate = rate;
    errors_before = host.errors;
    order_round(page, line, hold, read_gap, write_gap, ahead, partial, times, first, second);

    ordered = times.first_w < times.read_ar && times.read_ar <= times.second_w;
    if (ordered) begin
      ordered_rounds++;
      if (times.second_w < times.read_answer) begin
        before_answer++;
        if (times.read_answer - times.second_w < answer_lead) begin
          answer_lead = times.read_answer - times.second_w;
        end
      end
      if (times.second_w < times.first_b) begin
        before_commit++;
        if (times.first_b - times.second_w < commit_lead) begin
          commit_lead = times.first_b - times.second_w;
        end
      end
      if (times.second_w < times.read_answer || times.second_w < times.first_b) begin
        window_rounds++;
      end
      if (times.second_b < times.read_answer) begin
        committed_first++;
      end
    end
    if (host.errors != errors_before) begin
      $display("deferral_read_order: round %0d page %0d line %0d, W1 beat held %0d, read gap %0d, write gap %0d, %0d reads ahead, RREADY %0d%%, %s",
               round, page, line, hold, read_gap, write_gap, ahead.size(), rate,
               partial ? "partial" : "full");
      $display("deferral_read_order: W1 W at %0d, R AR at %0d, W2 W at %0d, R data at %0d, W1 B at %0d, W2 B at %0d",
               times.first_w, times.read_ar, times.second_w, times.read_answer, times.first_b,
               times.second_b);
      $display("deferral_read_order: expected W1 0x%0h\n  W2 would give 0x%0h", first, second);
    end
  end
  host.r_ready_rate = 100;
  host.w_rate = 100;

  read_stat("STAT_REPACKS", repacks);
  check(repacks == repacks_before,
        $sformatf("no repack during the rounds, REPACKS +%0d", repacks - repacks_before));
  $display("deferral_read_order: %0d of %0d rounds in order, W2 accepted before R's data in %0d, before W1's B in %0d, either in %0d",
           ordered_rounds, ORDER_ROUNDS, before_answer, before_commit, window_rounds);
  $display("deferral_read_order: W2 accepted at least %0d cycles before R's data and %0d before W1's B",
           answer_lead, commit_lead);
  $display("deferral_read_order: W2's B presented before R's data in %0d rounds", committed_first);
  check(ordered_rounds == ORDER_ROUNDS,
        $sformatf("%0d of %0d rounds accepted W1, R and W2 in that order", ordered_rounds,
                  ORDER_ROUNDS));
  check(window_rounds >= ORDER_MIN_WINDOW,
        $sformatf("%0d rounds accepted W2 before R's data or W1's B, at least %0d", window_rounds,
                  ORDER_MIN_WINDOW));
  check(committed_first != 0, "some round presented W2's B before R's data");

  // the fillers discarded, the waiting repacks drain the buffer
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
  walk_at_end = 1;
endtask
