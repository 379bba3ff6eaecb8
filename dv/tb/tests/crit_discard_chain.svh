// A write waits for a chunk at the critical watermark, and a full write, a read and a partial
// write of the same line queue behind it before a discard of the page. The discard must drop
// the whole chain, not wait for its younger writes.
task automatic test_crit_discard_chain();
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

  beats = host.w_beats;
  wr(8'd1, line_addr(page, line), gen_line(DC_RANDOM));
  wait (host.w_beats == beats + 1);
  repeat (2000) @(posedge clk);
  check(host.writes_out == 1, "write into a new chunk waits at the critical watermark");
  rd(8'd2, line_addr(page, line));
  wr(8'd3, line_addr(page, line), gen_line(DC_POINTER));
  rd(8'd4, line_addr(page, line));
  wr(8'd5, line_addr(page, line), gen_line(DC_SMALL), gen_strb(3));
  wr(8'd6, line_addr(page, line + 1), gen_line(DC_RANDOM));
  repeat (500) @(posedge clk);
  page_command("CMD_KIND_DISCARD", page, 1);
  wait_idle();
  check(host.b_slverr == 0, "superseded writes are answered OKAY");
  for (int l = line; l < line + 2; l++) begin
    rd(8'(l), line_addr(page, l));
  end
  wait_idle();
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) == 0,
        $sformatf("pool no longer critical after the discard, STATUS %0h", value));
  write_serial(910, 0, 9, DC_RANDOM);
  readback_at_end = 1;
  walk_at_end = 1;
endtask
