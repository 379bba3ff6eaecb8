// metadata writebacks fail for a while and are retried until they land
task automatic test_meta_wb_error();
  logic [31:0] logged;
  longint unsigned errors_before;
  longint unsigned counted;
  int unsigned failed_before;
  fill_pages(600, 16, '{10, 30, 20, 15, 15, 10}, 16);
  wait_quiet(1000);
  clear_errors();
  read_stat("STAT_DRAM_ERRORS", errors_before);
  failed_before = dram.wr_err_count;
  dram.inject_region(2, REG_META, 40, 700);
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  check(dram.wr_err_count > failed_before,
        $sformatf("%0d metadata writebacks failed", dram.wr_err_count - failed_before));
  dram.clear_rules();
  read_stat("STAT_DRAM_ERRORS", counted);
  check(counted - errors_before == dram.wr_err_count - failed_before,
        $sformatf("DRAM_ERRORS rose by %0d for %0d failed writes", counted - errors_before,
                  dram.wr_err_count - failed_before));
  expect_cause("IRQ_META_WB_ERR");
  expect_log("ERR_KIND_META_WB");
  apb_read("ERR_ADDR_LO", logged);
  check(logged >= 600 && logged < 616, $sformatf("META_WB logged page %0h", logged));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
