// the pool runs low while growth repacks run, the OS agent discards released pages, writes that
// waited at the critical watermark go on, and no line is lost
task automatic test_capacity_repack();
  traffic_t t;
  logic [31:0] status;
  longint unsigned repacks;
  longint unsigned value;
  longint unsigned reclaims;
  longint unsigned repack_reads;
  longint unsigned reads_seen[$];
  bit repack_while_low;
  bit saw_irq;
  int unsigned discards;
  longint unsigned start;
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
  saw_irq = 0;
  repack_while_low = 0;
  reads_seen.delete();

  // repack reads within the 400 cycles before a sample that finds the pool low show a repack
  // running across the crossing; the OS agent reads the cause only while irq is high
  fork
    begin
      while (!stop) begin
        repeat (50) @(posedge clk);
        apb_read("STATUS", status);
        read_stat("STAT_XB_REPACK_RD", repack_reads);
        saw_low |= (status & rv("STATUS_LOW")) != 0;
        saw_critical |= (status & rv("STATUS_CRITICAL")) != 0;
        reads_seen.push_back(repack_reads);
        if (reads_seen.size() > 8) begin
          void'(reads_seen.pop_front());
        end
        if ((status & rv("STATUS_LOW")) != 0 && repack_reads > reads_seen[0]) begin
          repack_while_low = 1;
        end
      end
    end
    begin
      while (!stop && !saw_irq) begin
        @(posedge clk);
        saw_irq = irq;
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

  // pages still released are discarded, so the pool starts the second phase above LOW_WM with no
  // cause pending
  while (free_pages.size() != 0) begin
    page_command("CMD_KIND_DISCARD", free_pages.pop_front(), 1);
  end
  wait_quiet(2000);
  apb_read("FREE_COUNT", free_count);
  check(free_count >= low_wm, $sformatf("FREE_COUNT %0d at or above LOW_WM", free_count));
  apb_write("IRQ_STATUS", rv("IRQ_ALL"));

  // raw pages with nothing released run the pool low and then critical, and writes into new
  // chunks wait; the LOW_WM cause stays pending until the last round's pages are released and the
  // OS agent, turned on, answers it with discards, which release the writes
  stalled = 0;
  released = 0;
  written = 0;
  discards = os_discards;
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
        apb_read("IRQ_STATUS", status);
        check(irq && (status & rv("IRQ_LOW_WM")) != 0,
              $sformatf("irq %0b with the LOW_WM cause pending, IRQ_STATUS %0h", irq, status));
        for (int p = 0; p < 24; p++) begin
          free_pages.push_back(400 + 5 * 24 + p);
        end
        os_agent_on = 1;
        start = cycle;
        while (free_pages.size() != 0 && cycle - start < 200000) begin
          @(posedge clk);
        end
      end
      released = 1;
    end
  join
  os_agent_on = 0;
  wait_idle();
  check(saw_critical && stalled, $sformatf("writes waited at the critical watermark (%0b %0b)",
                                          saw_critical, stalled));
  read_stat("STAT_REPACKS", value);
  read_stat("STAT_RECLAIMS", reclaims);
  check(value > repacks, $sformatf("REPACKS rose by %0d", value - repacks));
  check(reclaims <= value - repacks, $sformatf("RECLAIMS %0d among %0d repacks", reclaims,
                                               value - repacks));
  check(saw_irq, "irq asserted for the LOW_WM cause");
  check(os_discards > 0, $sformatf("the OS agent discarded %0d pages", os_discards));
  check(os_discards - discards == 24,
        $sformatf("the OS agent discarded %0d pages at the critical watermark",
                  os_discards - discards));
  check(repack_while_low, "repacks read pages while the pool was low");
  $display("capacity_repack: %0d repacks, %0d reclaims, %0d discards, low seen %0b, %s %0b",
           value - repacks, reclaims, os_discards, saw_low, "critical seen", saw_critical);
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) == 0, $sformatf("pool not critical, STATUS %0h", status));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
