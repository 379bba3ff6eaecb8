task automatic test_soak();
  traffic_t t;
  int unsigned delay;
  t = default_traffic();
  t.pages = 512;
  t.bad_pct = 2;
  t.oob_pct = 1;
  host.r_ready_rate = 85;
  host.b_ready_rate = 85;
  dram.ar_ready_rate = 85;
  dram.r_valid_rate = 85;
  dram.aw_ready_rate = 85;
  dram.w_ready_rate = 85;
  dram.b_valid_rate = 85;
  for (int round = 0; round < 4; round++) begin
    if (round == 1) begin
      // the reset is drawn ahead, because only one branch of the fork may draw
      delay = 1000 + tb_rand_range(20000);
      fork
        begin
          fork
            traffic(t, txns / 4);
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
    end else begin
      traffic(t, txns / 4);
    end
    wait_idle();
    readback();
  end
endtask
