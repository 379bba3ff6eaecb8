// Host writes hold the memory port's write queue full against a slow write channel while
// metadata writebacks fail and are retried and growth drives repack writes. Retries and
// repack writes made in answer to a memory response must find room.
task automatic test_mem_reserved_room();
  longint unsigned counted;
  int unsigned failed_before;
  longint unsigned repacks;
  fill_pages(800, 16, '{0, 100, 0, 0, 0, 0}, 16);
  wait_quiet(1000);
  failed_before = dram.wr_err_count;
  dram.aw_ready_rate = 30;
  dram.w_ready_rate = 30;
  dram.inject_region(2, REG_META, 300, 300);
  fork
    for (int i = 0; i < 3000; i++) begin
      throttle(250);
      wr(8'(i % 64), line_addr(800 + tb_rand_range(15), tb_rand_range(63)),
         gen_line((i % 4 == 0) ? DC_SMALL : DC_RANDOM));
    end
    for (int p = 0; p < 6000; p++) begin
      throttle(250);
      rd(8'(64 + p % 64), line_addr(4096 + p, 0));
    end
  join
  wait_quiet(4000);
  dram.clear_rules();
  dram.aw_ready_rate = 100;
  dram.w_ready_rate = 100;
  check(dram.wr_err_count > failed_before,
        $sformatf("%0d metadata writebacks failed", dram.wr_err_count - failed_before));
  read_stat("STAT_REPACKS", repacks);
  check(repacks != 0, $sformatf("%0d repacks ran under the full queue", repacks));
  read_stat("STAT_DRAM_ERRORS", counted);
  check(counted == dram.wr_err_count, $sformatf("DRAM_ERRORS %0d for %0d failed writes", counted,
                                                dram.wr_err_count));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
