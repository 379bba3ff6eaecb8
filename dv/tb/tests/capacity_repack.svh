// the pool runs low while growth repacks run, the OS agent discards released pages, writes that
// waited at the critical watermark go on, and no line is lost
task automatic test_capacity_repack();
  traffic_t t;
  logic [31:0] status;
  longint unsigned repacks;
  longint unsigned value;
  longint unsigned page;
  bit stop;
  bit saw_low;
  bit saw_critical;
  bit stalled;
  bit released;
  bit written;
  logic [31:0] free_count;
  apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM"));
  os_agent_on = 1;
  read_stat("STAT_REPACKS", repacks);
  stop = 0;
  saw_low = 0;
  saw_critical = 0;
  fork
    begin
      while (!stop) begin
        repeat (200) @(posedge clk);
        apb_read("STATUS", status);
        saw_low |= (status & rv("STATUS_LOW")) != 0;
        saw_critical |= (status & rv("STATUS_CRITICAL")) != 0;
      end
    end
    begin
      for (int round = 0; round < 6; round++) begin
        page = 400 + round * 24;
        fill_pages(page, 24, '{5, 60, 10, 10, 5, 10}, 16);

        // raw rewrites and growth of random lines drive inflations, deferrals and repacks
        t = default_traffic();
        t.page_lo = page;
        t.pages = 24;
        t.rd_pct = 30;
        t.partial_pct = 10;
        t.burst_pct = 0;
        t.weights = '{5, 20, 10, 10, 45, 10};
        traffic(t, 600);
        if (round > 0) begin
          for (int p = 0; p < 24; p++) begin
            free_pages.push_back(400 + (round - 1) * 24 + p);
          end
        end
        wait_idle(400000);
      end
      stop = 1;
    end
  join
  os_agent_on = 0;
  wait_quiet(4000);

  // raw pages with nothing released run the pool critical, and writes into new chunks wait until
  // the test discards the last round's pages
  stalled = 0;
  released = 0;
  written = 0;
  fork
    begin
      for (page = 600; page < 700 && !released; page++) begin
        fill_pages(page, 1, '{0, 0, 0, 0, 100, 0}, 16);
      end
      written = 1;
    end
    begin
      do begin
        repeat (100) @(posedge clk);
        apb_read("STATUS", status);
      end while ((status & rv("STATUS_CRITICAL")) == 0 && !written);
      if ((status & rv("STATUS_CRITICAL")) != 0) begin
        saw_critical = 1;
        repeat (3000) @(posedge clk);
        apb_read("STATUS", status);
        apb_read("FREE_COUNT", free_count);
        stalled = host.writes_out != 0 && (status & rv("STATUS_CRITICAL")) != 0;
        check(free_count + 16 >= crit_wm, $sformatf("FREE_COUNT %0d while critical", free_count));
        for (int p = 0; p < 24; p++) begin
          page_command("CMD_KIND_DISCARD", 400 + 5 * 24 + p, 1);
        end
      end
      released = 1;
    end
  join
  wait_idle();
  check(saw_critical && stalled, $sformatf("writes waited at the critical watermark (%0b %0b)",
                                          saw_critical, stalled));
  read_stat("STAT_REPACKS", value);
  check(value > repacks, $sformatf("REPACKS rose by %0d", value - repacks));
  check(os_discards > 0, $sformatf("the OS agent discarded %0d pages", os_discards));
  $display("capacity_repack: %0d repacks, %0d discards, low seen %0b, critical seen %0b",
           value - repacks, os_discards, saw_low, saw_critical);
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) == 0, $sformatf("pool not critical, STATUS %0h", status));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
