// stack spills fail for a while; the freed pointers are handed out again exactly once
task automatic test_spill_error();
  logic [31:0] value;
  int unsigned failed_before;
  fill_pages(0, 100, '{0, 0, 0, 0, 100, 0}, 16);
  wait_quiet(1000);
  clear_errors();
  failed_before = dram.wr_err_count;
  dram.inject_region(2, REG_STACK, 6, 1000);
  page_command("CMD_KIND_ZERO", 0, 100);
  wait_quiet(2000);
  check(dram.wr_err_count > failed_before,
        $sformatf("%0d stack spills failed", dram.wr_err_count - failed_before));
  dram.clear_rules();
  expect_cause("IRQ_STACK_ERR");
  expect_log("ERR_KIND_STACK_SPILL");
  apb_read("LOST_CHUNKS", value);
  check(value == 0, $sformatf("LOST_CHUNKS %0d after spill errors", value));
  apb_read("FREE_COUNT", value);
  check(value == pool_chunks, $sformatf("FREE_COUNT %0d with every page zero", value));
  fill_pages(100, 110, '{0, 0, 0, 0, 100, 0}, 16);
  wait_idle(200000);
  readback_at_end = 1;
  walk_at_end = 1;
endtask
