task automatic test_id_order();
  traffic_t t;
  dram.window = 64;
  t = default_traffic();
  t.ids = 4;
  t.pages = 512;
  t.rd_pct = 70;
  t.burst_pct = 60;
  t.max_out = 200;
  traffic(t, txns);
  wait_idle();
  t.ids = 1;
  traffic(t, txns / 4);
  wait_idle();
  readback_at_end = 1;
endtask
