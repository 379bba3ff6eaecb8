task automatic test_raw_after_write();
  traffic_t t;
  fill_pages(100, 32, '{10, 30, 20, 15, 15, 10}, 16);
  wait_idle();
  t = default_traffic();
  t.page_lo = 100;
  t.pages = 32;
  t.rd_pct = 100;
  t.ids = 64;
  host.bound = 5000;
  fork
    traffic(t, txns * 2);
    for (int i = 0; i < txns / 20; i++) begin
      wr(8'd200, line_addr(140, i % 64), gen_line(DC_MIXED));
      rd(8'd201, line_addr(140, i % 64));
      repeat (10) @(posedge clk);
    end
  join
  wait_idle();
  readback_at_end = 1;
endtask
