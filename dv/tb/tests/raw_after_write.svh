task automatic test_raw_after_write();
  traffic_t t;
  line_t lines[$];
  fill_pages(100, 32, '{10, 30, 20, 15, 15, 10}, 16);
  wait_idle();
  t = default_traffic();
  t.page_lo = 100;
  t.pages = 32;
  t.rd_pct = 100;
  t.ids = 64;
  host.bound = 5000;

  // the writes' data is drawn ahead, because only one branch of the fork may draw
  for (int i = 0; i < txns / 20; i++) begin
    lines.push_back(gen_line(DC_MIXED));
  end
  fork
    traffic(t, txns * 2);
    for (int i = 0; i < txns / 20; i++) begin
      wr(8'd200, line_addr(140, i % 64), lines[i]);
      rd(8'd201, line_addr(140, i % 64));
      repeat (10) @(posedge clk);
    end
  join
  wait_idle();
  readback_at_end = 1;
endtask
