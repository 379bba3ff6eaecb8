task automatic test_growth();
  // packed slots
  fill_pages(50, 1, '{0, 100, 0, 0, 0, 0}, 8);
  wait_idle();
  for (int l = 0; l < 64; l += 9) begin
    cycle_line(50, l);
  end
  // inflated slots
  for (int l = 0; l < 8; l++) begin
    wr(8'(l), line_addr(50, l), gen_line(DC_RANDOM));
  end
  wait_idle();
  for (int l = 0; l < 8; l++) begin
    cycle_line(50, l);
  end
  // uniform slots after a repack of a page with zero lines
  for (int l = 0; l < 64; l += 2) begin
    wr(8'(l), line_addr(51, l), gen_line(DC_SMALL));
  end
  wait_idle();
  page_command("CMD_KIND_REPACK", 51, 1);
  for (int l = 0; l < 64; l += 5) begin
    cycle_line(51, l);
  end
  for (int l = 0; l < 64; l += 2) begin
    wr(8'(l), line_addr(52, l), gen_line(DC_RANDOM));
  end
  wait_idle();
  page_command("CMD_KIND_REPACK", 52, 1);
  for (int l = 0; l < 64; l += 7) begin
    cycle_line(52, l);
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
