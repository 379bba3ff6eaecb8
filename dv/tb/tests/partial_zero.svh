task automatic test_partial_zero();
  for (int i = 0; i < 64; i++) begin
    wr(8'(i), line_addr(60, i), gen_line(pick_class('{0, 30, 20, 10, 40, 0})),
       gen_strb(1 + i % 3));
    if (i % 4 == 0) begin
      rd(8'(i), line_addr(60, i));
    end
  end
  wait_idle();
  wr(8'd1, line_addr(61, 5), gen_line(DC_ZERO), gen_strb(2));
  wr(8'd2, line_addr(61, 6), gen_line(DC_RANDOM), 64'h1);
  page_command("CMD_KIND_ZERO", 60, 1);
  wr(8'd3, line_addr(60, 9), gen_line(DC_SMALL), gen_strb(3));
  wait_idle();
  readback_at_end = 1;
endtask
