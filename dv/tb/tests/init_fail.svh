task automatic test_init_fail();
  logic [31:0] value;
  assert_reset();
  release_reset();
  repeat (4) @(posedge clk);
  program_regions();
  dram.inject_region(2, REG_META, 1, 1000);
  apb_write("CTRL", rv("CTRL_ENABLE"));
  wait_init(1);
  apb_read("IRQ_STATUS", value);
  check((value & rv("IRQ_INIT_FAILED")) != 0, "INIT_FAILED cause raised");
  apb_read("ERR_LOG", value);
  check((value & rv("ERR_LOG_KIND")) == rv("ERR_KIND_INIT_WR") &&
        (value & rv("ERR_LOG_VALID")) != 0,
        $sformatf("error log holds INIT_WR, ERR_LOG %0h", value));
  rd(8'd1, line_addr(3, 3));
  repeat (2000) @(posedge clk);
  check(host.reads_out == 1, "host read stays unaccepted after a failed initialization");
  apb_write("CMD_PAGE", 0);
  apb_write("CMD_COUNT", 1);
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_ZERO"), 1'b1);
  assert_reset();
  dram.clear_rules();
  release_reset();
  repeat (4) @(posedge clk);
  program_regions();
  apb_write("CTRL", rv("CTRL_ENABLE"));
  wait_init();
  wr(8'd2, line_addr(3, 3), gen_line(DC_SMALL));
  rd(8'd2, line_addr(3, 3));
  wait_idle();
endtask
