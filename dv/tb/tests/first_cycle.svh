task automatic test_first_cycle();
  assert_reset();
  rd(8'd1, line_addr(5, 5));
  wr(8'd2, line_addr(5, 6), gen_line(DC_SMALL));
  release_reset();
  repeat (20) @(posedge clk);
  check(!(s_axi_arvalid && s_axi_arready), "no read accepted count_before enable");
  program_regions();
  fork
    begin
      wait (dram.meta_written + 1 >= host_pages);
      rd(8'd3, line_addr(5, 6));
      wr(8'd4, line_addr(5, 7), gen_line(DC_POINTER));
      rd(8'd5, line_addr(5, 7));
    end
    apb_write("CTRL", rv("CTRL_ENABLE"));
  join
  wait_init();
  wait_idle();
  readback_at_end = 1;
endtask
