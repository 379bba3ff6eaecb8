// the one host read that met an injected error gets it, and nothing else does
task automatic test_errors();
  logic [31:0] value;
  traffic_t t;
  longint unsigned count_before;
  host.allow_mem_errors = 1;
  fill_pages(70, 4, '{10, 30, 20, 15, 15, 10}, 16);
  wr(8'd1, line_addr(70, 3), gen_line(DC_RANDOM));
  wr(8'd2, line_addr(71, 10), gen_line(DC_SMALL));
  wait_quiet(500);
  rd(8'd1, line_addr(70, 3));
  rd(8'd2, line_addr(71, 10));
  wait_quiet(500);
  // data read error
  dram.inject_region(0, REG_POOL, 1, 1000);
  count_before = host.slverr_beats;
  rd(8'd1, line_addr(70, 3));
  wait_idle();
  check(host.slverr_beats == count_before + 1, "data read SLVERR reaches the host read");
  dram.clear_rules();
  rd(8'd1, line_addr(70, 3));
  rd(8'd2, line_addr(70, 4));
  wait_idle();
  check(host.slverr_beats == count_before + 1, "later reads are not affected");
  // poison
  dram.inject_region(1, REG_POOL, 1, 1000);
  rd(8'd1, line_addr(71, 10));
  wait_idle();
  check(host.poison_beats == 1, "poison reaches the host read as RUSER");
  dram.clear_rules();
  apb_read("ERR_LOG", value);
  check((value & rv("ERR_LOG_VALID")) != 0, "read errors are logged");
  apb_write("ERR_LOG", rv("ERR_LOG_VALID"));
  // metadata fill error on a page whose entry is not cached
  host.allow_mem_errors = 1;
  dram.inject_region(0, REG_META, 1, 1000);
  count_before = host.slverr_beats;
  for (int i = 0; i < 4; i++) begin
    rd(8'(i), line_addr(200, i));
  end
  wait_idle();
  check(host.slverr_beats >= count_before + 1 && host.slverr_beats <= count_before + 4,
        "metadata fill error reaches the waiting reads");
  dram.clear_rules();
  count_before = host.slverr_beats;
  rd(8'd1, line_addr(200, 0));
  wait_idle();
  check(host.slverr_beats == count_before, "a later read of that page retries the fill");
  // write error on host data: B is already sent and the line is lost
  dram.inject_region(2, REG_POOL, 1, 1000);
  wr(8'd1, line_addr(72, 1), gen_line(DC_RANDOM));
  wait_quiet(500);
  for (int i = 0; i < 64; i++) begin
    imc_ref_model_pkg::mark_uncertain(72 * 64 + i);
  end
  apb_read("IRQ_STATUS", value);
  check((value & rv("IRQ_HOST_WR_ERR")) != 0, "host write error raises its cause");
  apb_write("IRQ_STATUS", value);
  dram.clear_rules();
  // random read errors under read traffic, so that no write can fail unseen
  t = default_traffic();
  t.page_lo = 70;
  t.pages = 4;
  t.rd_pct = 100;
  dram.inject_region(0, REG_POOL, -1, 20);
  dram.inject_region(1, REG_POOL, -1, 5);
  dram.inject_region(0, REG_META, -1, 50);
  traffic(t, txns);
  wait_idle();
  dram.clear_rules();
  readback_at_end = 1;
endtask
