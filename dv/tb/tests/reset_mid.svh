task automatic test_reset_mid();
  traffic_t t;
  t = default_traffic();
  t.pages = 128;
  for (int round = 0; round < 3; round++) begin
    fork
      begin
        fork
          traffic(t, txns);
          begin
            repeat (200 + $urandom_range(2000)) @(posedge clk);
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
