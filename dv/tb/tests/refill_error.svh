// every refill of the stack is poisoned: beats are skipped and their pointers lost
task automatic test_refill_error();
  logic [31:0] free_count;
  logic [31:0] lost;
  int unsigned read_errors;
  longint unsigned page;
  fill_pages(0, 120, '{0, 0, 0, 0, 100, 0}, 16);
  wait_quiet(1000);
  page_command("CMD_KIND_ZERO", 0, 100);
  wait_quiet(2000);
  clear_errors();
  read_errors = dram.rd_err_count;
  dram.inject_region(1, REG_STACK, -1, 1000);
  page = 200;
  lost = 0;
  free_count = pool_chunks;
  for (int n = 0; n < 40 && free_count > crit_wm + 40; n++) begin
    fill_pages(page, 1, '{0, 0, 0, 0, 100, 0}, 16);
    page++;
    wait_idle();
    repeat (500) @(posedge clk);
    apb_read("LOST_CHUNKS", lost);
    apb_read("FREE_COUNT", free_count);
    if (lost != 0 && n > 4) begin
      break;
    end
  end
  wait_quiet(2000);
  check(dram.rd_err_count > read_errors,
        $sformatf("%0d stack refills poisoned", dram.rd_err_count - read_errors));
  apb_read("LOST_CHUNKS", lost);
  check(lost != 0 && lost % 16 == 0, $sformatf("LOST_CHUNKS %0d after failed refills", lost));
  expect_cause("IRQ_STACK_ERR");
  expect_cause("IRQ_CHUNKS_LOST");
  expect_log("ERR_KIND_STACK_REFILL");
  dram.clear_rules();
  fill_pages(page, 2, '{0, 0, 0, 0, 100, 0}, 16);
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
