task automatic test_reset_mid();
  traffic_t t;
  int unsigned delay;
  t = default_traffic();
  t.pages = 128;
  for (int round = 0; round < 3; round++) begin
    // the reset is drawn ahead, because only one branch of the fork may draw
    delay = 200 + tb_rand_range(2000);
    fork
      begin
        fork
          traffic(t, txns);
          begin
            repeat (delay) @(posedge clk);
            assert_reset();
          end
        join_any
        disable fork;
      end
    join
    if (rst_n) begin
      assert_reset();
    end
    host.drop_all();
    release_reset();
    repeat (4) @(posedge clk);
    program_regions();
    apb_write("CTRL", rv("CTRL_ENABLE"));
    wait_init();
    traffic(t, txns / 4);
    wait_idle();
    readback();
  end
endtask
