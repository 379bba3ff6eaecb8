task automatic test_appends();
  fill_pages(16, 8, '{10, 30, 20, 15, 15, 10}, 32);
  wait_idle();
  for (int unsigned l = 0; l < 64; l++) begin
    wr(8'(l), line_addr(30, l), gen_line(DC_SMALL));
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
