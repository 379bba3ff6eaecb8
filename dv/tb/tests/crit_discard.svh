// a write waits for a chunk at the critical watermark and a discard of its page supersedes it
task automatic test_crit_discard();
  logic [31:0] value;
  longint unsigned page;
  longint unsigned beats;
  int unsigned line;
  page = 905;
  fill_pages(900, 5, '{0, 0, 0, 0, 100, 0}, 16);
  wait_idle();
  line = 0;
  do begin
    write_serial(page, line, 1, DC_RANDOM);
    line++;
    apb_read("FREE_COUNT", value);
  end while (value > crit_wm && line < 56);
  while (line % 8 != 0) begin
    write_serial(page, line, 1, DC_RANDOM);
    line++;
  end
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) != 0, $sformatf("pool critical, STATUS %0h", value));

  // the append into a new chunk waits; a partial write and a read queue behind it
  beats = host.w_beats;
  wr(8'd1, line_addr(page, line), gen_line(DC_RANDOM));
  wait (host.w_beats == beats + 1);
  repeat (3000) @(posedge clk);
  check(host.writes_out == 1, "write into a new chunk waits at the critical watermark");
  wr(8'd2, line_addr(page, line), gen_line(DC_SMALL), gen_strb(1));
  rd(8'd3, line_addr(page, line));
  repeat (500) @(posedge clk);
  page_command("CMD_KIND_DISCARD", page, 1);
  wait_idle();
  check(host.b_slverr == 0, "superseded writes are answered OKAY");
  for (int l = 0; l < 64; l += 4) begin
    rd(8'(l), line_addr(page, l));
  end
  rd(8'd9, line_addr(page, line));
  wait_idle();
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) == 0,
        $sformatf("pool no longer critical after the discard, STATUS %0h", value));
  write_serial(910, 0, 9, DC_RANDOM);
  readback_at_end = 1;
  walk_at_end = 1;
endtask
