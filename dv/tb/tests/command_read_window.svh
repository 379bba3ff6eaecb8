// A zero command of 16 pages. While it works on the first pages, a line of the last page is
// written and then read, and the read's data returns after DONE. Both are ordered ahead of the
// zero of their page, so the read returns the written line and the line reads zero afterwards.
// The read must not settle the line on the written value.
task automatic test_command_read_window();
  longint unsigned page;
  longint unsigned last;
  longint unsigned done_cycle;
  longint unsigned r_cycle;
  line_t data;
  line_t first;
  line_t after;
  page = 970;
  last = page + 15;

  // every entry cached, so each page of the command is taken and zeroed at once
  for (longint unsigned p = page; p <= last; p++) begin
    wr(8'(p % 8), line_addr(p, 0), gen_line(DC_RANDOM));
  end
  wait_idle();

  dram.lat_min = 1000;
  dram.lat_max = 1000;
  data = gen_line(DC_RANDOM);
  fork
    begin
      page_command("CMD_KIND_ZERO", page, 16);
      done_cycle = cycle;
    end
    begin
      @(posedge clk iff cmd_fire);
      wr(8'd1, line_addr(last, 1), data);
      wait (host.writes_out == 0);
      rd(8'd2, line_addr(last, 1));
      @(posedge clk iff (s_axi_rvalid && s_axi_rready && s_axi_rid == 8'd2));
      first = s_axi_rdata;
      r_cycle = cycle;
    end
  join
  check(first == data, "read in the command's window returns the written line");
  check(r_cycle > done_cycle, $sformatf("read data at cycle %0d, after DONE at cycle %0d", r_cycle,
                                        done_cycle));
  wait_idle();

  dram.lat_min = 60;
  dram.lat_max = 120;
  fork
    rd(8'd3, line_addr(last, 1));
    begin
      @(posedge clk iff (s_axi_rvalid && s_axi_rready && s_axi_rid == 8'd3));
      after = s_axi_rdata;
    end
  join
  check(after == '0, "the zero of the last page follows the read, so the line reads zero");
  wait_idle();
  readback_at_end = 1;
endtask
