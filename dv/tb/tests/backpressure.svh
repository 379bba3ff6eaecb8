task automatic test_backpressure();
  traffic_t t;
  host.r_ready_rate = 30;
  host.b_ready_rate = 30;
  host.w_rate = 50;
  dram.ar_ready_rate = 30;
  dram.aw_ready_rate = 30;
  dram.w_ready_rate = 30;
  dram.r_valid_rate = 40;
  dram.b_valid_rate = 30;
  t = default_traffic();
  t.pages = 64;
  traffic(t, txns);
  wait_idle(400000);
  readback_at_end = 1;
endtask
