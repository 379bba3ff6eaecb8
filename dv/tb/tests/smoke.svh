task automatic test_smoke();
  line_t data;
  for (int i = 0; i < 8; i++) begin
    wr(8'(i), line_addr(1, i), gen_line(data_class_e'(i % DATA_CLASSES)));
  end
  wait_idle();
  for (int i = 0; i < 8; i++) begin
    rd(8'(i), line_addr(1, i));
  end
  rd(8'd9, line_addr(2, 5));
  rd(8'd10, line_addr(1, 0), 3);
  wait_idle();
  data = gen_line(DC_RANDOM);
  wr(8'd3, line_addr(1, 2), data, 64'h0000_0000_ffff_0000);
  wr(8'd4, line_addr(2, 7), data, 64'h00ff_0000_0000_0000);
  rd(8'd3, line_addr(1, 2));
  rd(8'd4, line_addr(2, 7));
  rd(8'd5, line_addr(host_pages, 0));
  wait_idle();
  check(host.decerr_beats == 1, "read above the host size gets DECERR");
  readback_at_end = 1;
endtask
