// a repack command over three pages whose first repack write fails: that page keeps its layout and
// its new chunks are freed, the command goes on and repacks the other two, and it ends with ERROR
task automatic test_repack_range_error();
  logic [31:0] status;
  logic [31:0] pending;
  longint unsigned group[$];
  longint unsigned errors_before;
  longint unsigned aborts_before;
  int unsigned failed_before;
  imc_entry_t stored;
  group = '{450, 451, 452};
  placement_begin();

  // lines of one to seven buckets and three raw rewrites into inflation blocks on each page
  foreach (group[i]) begin
    for (int l = 0; l < 48; l++) begin
      serial_wr(group[i], l, line_of_size(1 + tb_rand_range(6)));
    end
    for (int l = 0; l < 3; l++) begin
      serial_wr(group[i], 9 * l + 4, line_of_size(8));
    end
  end
  expect_entries("written");
  stored = imc_entry_t'(dram.peek(meta_block + group[0]));

  // the first pool write of the command fails, and it is the first page's
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", errors_before);
  read_stat("STAT_REPACK_ABORTS", aborts_before);
  failed_before = dram.wr_err_count;
  dram.inject_region(2, REG_POOL, 1, 1000);
  run_command(rv("CMD_KIND_REPACK"), group[0], group.size(), status);
  dram.clear_rules();
  check(imc_ref_model_pkg::tight_repack_write_failed(group[0]) != 0,
        "model: the first page's repack writes blocks");
  void'(imc_ref_model_pkg::command_repack(group[1]));
  void'(imc_ref_model_pkg::command_repack(group[2]));
  check((status & rv("CMD_STATUS_ERROR")) != 0 &&
        (status & (rv("CMD_STATUS_REJECTED") | rv("CMD_STATUS_SKIPPED"))) == 0,
        $sformatf("repack of three pages with a failed write ends with ERROR, status %0h",
                  status));
  check(dram.wr_err_count == failed_before + 1, "one repack write failed");
  expect_stat("STAT_DRAM_ERRORS", errors_before + 1);
  expect_stat("STAT_REPACK_ABORTS", aborts_before + 1);
  apb_read("IRQ_STATUS", pending);
  check(pending == (rv("IRQ_CMD_DONE") | rv("IRQ_REPACK_ERR")),
        $sformatf("CMD_DONE and REPACK_ERR alone, IRQ_STATUS %0h", pending));
  expect_log("ERR_KIND_REPACK_WR", 1, group[0]);
  wait_quiet(500);
  expect_placement_stats();

  // the first page reads and is stored as before, the others are repacked
  read_lines_of(group, 48);
  expect_entries("after the command");
  check(imc_entry_t'(dram.peek(meta_block + group[0])) == stored,
        "the first page's entry is unchanged in memory");
  readback_at_end = 1;
  walk_at_end = 1;
endtask
