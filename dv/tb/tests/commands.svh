task automatic test_commands();
  traffic_t t;
  fill_pages(80, 8, '{10, 30, 20, 15, 15, 10}, 16);
  t = default_traffic();
  t.page_lo = 80;
  t.pages = 8;
  t.partial_pct = 40;
  for (int round = 0; round < 16; round++) begin
    fork
      traffic(t, txns / 16);
      begin
        repeat ($urandom_range(200)) @(posedge clk);
        page_command(($urandom_range(1) != 0) ? "CMD_KIND_ZERO" : "CMD_KIND_DISCARD",
                     80 + $urandom_range(7), 1 + $urandom_range(1));
      end
    join
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
