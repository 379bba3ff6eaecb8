task automatic test_perf_random();
  perf_setup();
  fill_pages(0, 2048, '{10, 30, 20, 15, 15, 10}, 64);
  wait_idle();
  perf_reads("random_read_lines_per_cycle", 2048, 100, 0.90);
  perf_reads("mix_2to1_lines_per_cycle", 2048, 67, 0.85);
endtask
