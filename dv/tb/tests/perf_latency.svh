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
    rd(8'd1, line_addr(300 + i % 4, tb_rand_range(63)));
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
