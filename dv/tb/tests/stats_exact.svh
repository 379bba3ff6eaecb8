// one request at a time, so every counter follows from the model
task automatic test_stats_exact();
  logic [31:0] status;
  longint unsigned pool_rd;
  longint unsigned pool_wr;
  dram.clear_counters();
  placement_begin();
  hits_expected = 0;
  misses_expected = 0;
  meta_cached.delete();
  repack_rd_seen = 0;
  repack_wr_seen = 0;

  // every size in index order, then a page written backwards so early lines inflate and defer
  for (int l = 0; l < 64; l++) begin
    serial_wr(350, l, line_of_size(l % 9));
  end
  for (int l = 63; l >= 0; l--) begin
    serial_wr(360, l, line_of_size(1 + tb_rand_range(5)));
  end

  // partial writes into slots, into zero lines, into a page never written, and with no strobe
  for (int l = 0; l < 64; l += 5) begin
    serial_wr(350, l, gen_line(DC_SMALL), gen_strb(2));
    serial_wr(370, l, gen_line(DC_POINTER), gen_strb(3));
  end
  serial_wr(350, 7, gen_line(DC_RANDOM), '0);

  // shrinking and growing in place, growth into room, and zero lines
  for (int l = 1; l < 64; l += 6) begin
    serial_wr(350, l, line_of_size(1));
    serial_wr(350, l, line_of_size(l % 8));
    serial_wr(350, l + 1, '0);
  end
  for (int p = 350; p < 380; p += 10) begin
    for (int l = 0; l < 64; l++) begin
      serial_rd(p, l);
    end
  end

  // commands: zero page, discard, and a repack of the page written backwards
  page_command("CMD_KIND_ZERO", 370, 1);
  count_ops(370, 1);
  page_command("CMD_KIND_DISCARD", 350, 1);
  count_ops(350, 1);
  pool_rd = dram.rd_beats[REG_POOL];
  pool_wr = dram.wr_beats[REG_POOL];
  run_command(rv("CMD_KIND_REPACK"), 360, 1, status);
  count_ops(360, 1);
  void'(imc_ref_model_pkg::command_repack(360));
  wait_quiet(500);
  repack_rd_seen += longint'(dram.rd_beats[REG_POOL] - pool_rd);
  repack_wr_seen += longint'(dram.wr_beats[REG_POOL] - pool_wr);
  for (int l = 0; l < 64; l++) begin
    serial_rd(360, l);
  end
  serial_rd(350, 3);
  serial_rd(370, 0);

  // every counter, then again after the sweep, whose reads each hit once and miss at most once:
  // the sweep reads consecutive pages, so a prefetch of page P + 2 or P + 3 may spare a miss
  stats_compare(0);
  expect_entries("end");
  for (longint unsigned p = host_pages - SWEEP_PAGES; p < host_pages; p++) begin
    count_ops(p, 1);
  end
  meta_walk(1);
  stats_compare(SWEEP_PAGES);
  walk_at_end = 0;
  readback_at_end = 1;
endtask

task automatic stats_compare(input longint unsigned misses_spared);
  longint unsigned fills;
  longint unsigned value;
  expect_stat("STAT_HOST_RD_TXNS", imc_ref_model_pkg::rd_txns);
  expect_stat("STAT_HOST_WR_TXNS", imc_ref_model_pkg::wr_txns);
  expect_stat("STAT_HOST_RD_LINES", imc_ref_model_pkg::lines_read);
  expect_stat("STAT_HOST_WR_LINES", imc_ref_model_pkg::lines_written);
  expect_stat("STAT_PARTIAL_WRITES", imc_ref_model_pkg::partial_lines);
  expect_stat("STAT_FWD_READS", 0);
  expect_stat("STAT_COMP_BYTES", imc_ref_model_pkg::comp_bytes);
  expect_stat("STAT_COMP_LINES", imc_ref_model_pkg::comp_lines);
  expect_placement_stats();
  read_stat("STAT_META_FILLS", fills);
  check(fills <= dram.rd_beats[REG_META] && fills > 0,
        $sformatf("META_FILLS %0d within %0d metadata reads", fills, dram.rd_beats[REG_META]));
  read_stat("STAT_META_WRITEBACKS", value);
  check(value <= dram.wr_beats[REG_META],
        $sformatf("META_WRITEBACKS %0d within %0d metadata writes", value,
                  dram.wr_beats[REG_META]));
  expect_stat("STAT_META_HITS", hits_expected);
  read_stat("STAT_META_MISSES", value);
  check(value <= misses_expected && value + misses_spared >= misses_expected,
        $sformatf("META_MISSES %0d, model %0d less at most %0d spared by prefetches", value,
                  misses_expected, misses_spared));
  expect_stat("STAT_XB_META_FILL", dram.rd_beats[REG_META]);
  expect_stat("STAT_XB_META_WB", dram.wr_beats[REG_META]);
  expect_stat("STAT_XB_RMW_READ", imc_ref_model_pkg::rmw_reads);
  expect_stat("STAT_XB_ALLOC", dram.rd_beats[REG_STACK] + dram.wr_beats[REG_STACK]);
  expect_stat("STAT_XB_REPACK_RD", longint'(repack_rd_seen));
  expect_stat("STAT_XB_REPACK_WR", longint'(repack_wr_seen));
  check(repack_wr_seen == longint'(imc_ref_model_pkg::repack_writes),
        $sformatf("repacks wrote %0d pool blocks, model %0d", repack_wr_seen,
                  imc_ref_model_pkg::repack_writes));
  expect_stat("STAT_XB_INIT", host_pages);
  expect_stat("STAT_ECC_CORRECTED", 0);
  expect_stat("STAT_ECC_UNCORRECTED", 0);
  expect_stat("STAT_DRAM_ERRORS", 0);
  expect_stat("STAT_UNREADABLE", 0);
endtask
