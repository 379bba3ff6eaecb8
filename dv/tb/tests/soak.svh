task automatic test_soak();
  traffic_t t;
  int unsigned delay;
  int unsigned share;
  longint unsigned start_count;
  longint unsigned completed;
  int unsigned full_rounds;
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
  completed = 0;
  full_rounds = 0;

  // four full rounds, with a reset round after the first
  for (int round = 0; round < 5; round++) begin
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
      wait_idle();
    end else begin
      // the last full round takes what the quarters leave
      share = (full_rounds == 3) ? txns - 3 * (txns / 4) : txns / 4;
      start_count = host.rd_done + host.wr_done;
      traffic(t, share);
      wait_idle();
      completed += host.rd_done + host.wr_done - start_count;
      full_rounds++;
    end
    readback();
  end

  $display("soak: %0d host transactions completed and checked in %0d full rounds, %0d required",
           completed, full_rounds, txns);
  check(completed >= txns, $sformatf("%0d of %0d host transactions completed in full rounds",
                                     completed, txns));
endtask
