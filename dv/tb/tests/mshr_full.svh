// Random reads and full-line writes on 192 IDs over 16384 cold pages. Memory answers reads 200
// to 300 cycles after their AR, so the misses keep every MSHR busy and most ops find none free.
localparam longint unsigned MSHR_FULL_BOUND = 20000;
localparam int unsigned MSHR_FULL_RETRY_PERCENT = 1;
localparam int unsigned MSHR_FULL_OPS_PER_LINE = 4;

longint unsigned done_rd_accept[IDS][$];
longint unsigned done_wr_accept[IDS][$];
longint unsigned done_worst;
longint unsigned done_worst_cycle;
longint unsigned done_sum;
longint unsigned done_count;
string done_worst_what;
bit done_on;

function automatic void done_record(input string kind, input logic [AXI_ID_W-1:0] id,
                                    input longint unsigned accepted);
  done_sum += cycle - accepted;
  done_count++;
  if (cycle - accepted > done_worst) begin
    done_worst = cycle - accepted;
    done_worst_cycle = cycle;
    done_worst_what = $sformatf("%s ID 0x%0h accepted at cycle %0d", kind, id, accepted);
  end
endfunction

// cycles from the AR or AW handshake to the last R beat or the B of every request
task automatic done_watch_start();
  foreach (done_rd_accept[id]) begin
    done_rd_accept[id].delete();
    done_wr_accept[id].delete();
  end
  done_worst = 0;
  done_sum = 0;
  done_count = 0;
  done_worst_what = "none";
  done_on = 1;
  fork
    while (done_on) begin
      @(posedge clk);
      if (s_axi_arvalid && s_axi_arready) done_rd_accept[s_axi_arid].push_back(cycle);
      if (s_axi_awvalid && s_axi_awready) done_wr_accept[s_axi_awid].push_back(cycle);
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast && done_rd_accept[s_axi_rid].size() != 0) begin
        done_record("read", s_axi_rid, done_rd_accept[s_axi_rid].pop_front());
      end
      if (s_axi_bvalid && s_axi_bready && done_wr_accept[s_axi_bid].size() != 0) begin
        done_record("write", s_axi_bid, done_wr_accept[s_axi_bid].pop_front());
      end
    end
  join_none
endtask

task automatic test_mshr_full();
  traffic_t t;
  counters_t at_start;
  counters_t at_end;
  imc_probe_pkg::op_totals_t ops_start;
  imc_probe_pkg::op_totals_t ops_end;
  longint unsigned lines;
  longint unsigned ops;
  longint unsigned retries;
  longint unsigned waits;
  perf_setup();
  host.bound = MSHR_FULL_BOUND;
  dram.lat_min = 200;
  dram.lat_max = 300;
  t = default_traffic();
  t.page_lo = 0;
  t.pages = 16384;
  t.rd_pct = 60;
  t.partial_pct = 0;
  t.burst_pct = 25;
  t.ids = 192;
  t.max_out = 250;
  check(host_pages >= t.page_lo + t.pages, $sformatf("%0d host pages hold the %0d pages of traffic",
                                                     host_pages, t.pages));

  take_counters(at_start);
  ops_start = imc_probe_pkg::totals;
  done_watch_start();
  traffic(t, txns);
  wait_idle();
  readback();
  wait_quiet(2000);
  done_on = 0;
  take_counters(at_end);
  ops_end = imc_probe_pkg::totals;
  print_counters("mshr_full", at_start, at_end);
  report_ops("mshr_full", ops_start, at_start, at_end);

  // the traffic must have kept every MSHR busy at once
  check(ops_end.busy_peak == IMC_CFG.mshrs && ops_end.all_busy_cycles > ops_start.all_busy_cycles,
        $sformatf("every MSHR busy at once: peak %0d of %0d, %0d cycles", ops_end.busy_peak,
                  IMC_CFG.mshrs, ops_end.all_busy_cycles - ops_start.all_busy_cycles));

  // an op that finds no free MSHR waits for one instead of spinning through the op port
  lines = counter_delta(at_start, at_end, "STAT_HOST_RD_LINES") +
          counter_delta(at_start, at_end, "STAT_HOST_WR_LINES");
  ops = ops_end.ops - ops_start.ops;
  retries = ops_end.answers[ANS_RETRY] - ops_start.answers[ANS_RETRY];
  waits = ops_end.answers[imc_probe_pkg::ANSWER_FULL] -
          ops_start.answers[imc_probe_pkg::ANSWER_FULL];
  check(waits != 0, $sformatf("%0d ops answered FULL while every MSHR was busy", waits));
  check(100 * retries <= MSHR_FULL_RETRY_PERCENT * ops,
        $sformatf("%0d RETRY answers (%0d with every MSHR busy) of %0d ops, at most %0d%%",
                  retries, ops_end.retry_all_busy - ops_start.retry_all_busy, ops,
                  MSHR_FULL_RETRY_PERCENT));
  check(ops <= MSHR_FULL_OPS_PER_LINE * lines,
        $sformatf("%0d ops for %0d host lines, at most %0d a line", ops, lines,
                  MSHR_FULL_OPS_PER_LINE));

  // completion bound
  $display("mshr_full: %0d requests, mean %0.1f cycles to complete, worst %0d (%s, done at %0d)",
           done_count, (done_count == 0) ? 0.0 : real'(done_sum) / real'(done_count), done_worst,
           done_worst_what, done_worst_cycle);
  check(done_count >= txns, $sformatf("%0d of at least %0d requests seen to complete", done_count,
                                      txns));
  check(done_worst <= MSHR_FULL_BOUND,
        $sformatf("worst completion %0d cycles (%s), bound %0d", done_worst, done_worst_what,
                  MSHR_FULL_BOUND));
  $display("simulated cycles %0d", cycle);
endtask
