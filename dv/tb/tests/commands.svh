task automatic test_commands();
  traffic_t t;
  int unsigned delay;
  bit zero;
  longint unsigned page;
  longint unsigned count;
  fill_pages(80, 8, '{10, 30, 20, 15, 15, 10}, 16);
  t = default_traffic();
  t.page_lo = 80;
  t.pages = 8;
  t.partial_pct = 40;
  for (int round = 0; round < 16; round++) begin
    // the command is drawn ahead, because only one branch of the fork may draw
    delay = tb_rand_range(200);
    zero = tb_rand_range(1) != 0;
    page = 80 + tb_rand_range(7);
    count = 1 + tb_rand_range(1);
    fork
      traffic(t, txns / 16);
      begin
        repeat (delay) @(posedge clk);
        page_command(zero ? "CMD_KIND_ZERO" : "CMD_KIND_DISCARD", page, count);
      end
    join
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
