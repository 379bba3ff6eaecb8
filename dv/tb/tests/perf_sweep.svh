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
