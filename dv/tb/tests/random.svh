task automatic test_random();
  traffic_t t;
  t = default_traffic();
  t.pages = 256;
  t.bad_pct = 3;
  t.oob_pct = 2;
  host.r_ready_rate = 80;
  host.b_ready_rate = 80;
  dram.ar_ready_rate = 90;
  dram.r_valid_rate = 90;
  dram.aw_ready_rate = 90;
  dram.w_ready_rate = 90;
  traffic(t, txns);
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
