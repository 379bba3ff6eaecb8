// Writes wait for a chunk at the critical watermark when a repack command is given on their page.
// The command must pass them rather than wait, keep them, and order later requests of their line
// behind them. On the first page the repack frees nothing, so it ends while the writes still
// wait; on the second it frees three chunks, which only a command that passed its waiting write
// can reach.
task automatic test_crit_repack_wait();
  logic [31:0] value;
  longint unsigned skip_page;
  longint unsigned free_page;
  longint unsigned beats;
  longint unsigned start;
  int unsigned line;
  skip_page = 905;
  free_page = 906;

  // four chunks of one-bucket lines in seven-bucket slots, one to a block, so a tight repack
  // needs one chunk
  for (int l = 0; l < 32; l++) begin
    wr(8'(l), line_addr(free_page, l), line_of_size(7));
    wait_idle();
  end
  for (int l = 0; l < 32; l++) begin
    wr(8'(l), line_addr(free_page, l), line_of_size(1));
    wait_idle();
  end

  // raw pages, then raw lines of the first page to the critical watermark
  fill_pages(900, 5, '{0, 0, 0, 0, 100, 0}, 16);
  wait_idle();
  line = 0;
  do begin
    write_serial(skip_page, line, 1, DC_RANDOM);
    line++;
    apb_read("FREE_COUNT", value);
  end while (value > crit_wm && line < 56);
  while (line % 8 != 0) begin
    write_serial(skip_page, line, 1, DC_RANDOM);
    line++;
  end
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) != 0, $sformatf("pool critical, STATUS %0h", value));

  // an append into a new chunk waits, with a read and a partial write behind it
  beats = host.w_beats;
  wr(8'd1, line_addr(skip_page, line), gen_line(DC_RANDOM));
  wait (host.w_beats == beats + 1);
  repeat (2000) @(posedge clk);
  check(host.writes_out == 1, "write into a new chunk waits at the critical watermark");
  rd(8'd2, line_addr(skip_page, line));
  wr(8'd3, line_addr(skip_page, line), gen_line(DC_SMALL), gen_strb(1));
  rd(8'd4, line_addr(skip_page, line));
  wait (host.w_beats == beats + 2);
  repeat (500) @(posedge clk);

  // the raw page cannot be improved, so its repack frees nothing and the writes go on waiting
  page_command("CMD_KIND_REPACK", skip_page, 1);
  check(host.writes_out == 2,
        $sformatf("repack command ends with both writes of page %0d waiting, %0d writes out",
                  skip_page, host.writes_out));
  rd(8'd5, line_addr(skip_page, line));
  wr(8'd6, line_addr(skip_page, line), gen_line(DC_POINTER), gen_strb(3));
  rd(8'd7, line_addr(skip_page, line));
  repeat (1000) @(posedge clk);
  check(host.writes_out == 3, $sformatf("%0d writes out after the command, 3 expected",
                                        host.writes_out));

  // a raw line after the last one-bucket line needs chunk 4 and waits as well
  beats = host.w_beats;
  wr(8'd8, line_addr(free_page, 32), gen_line(DC_RANDOM));
  wait (host.w_beats == beats + 1);
  repeat (2000) @(posedge clk);
  check(host.writes_out == 4, "second page's append waits at the critical watermark");
  rd(8'd9, line_addr(free_page, 32));
  wr(8'd10, line_addr(free_page, 32), gen_line(DC_SMALL), gen_strb(2));
  rd(8'd11, line_addr(free_page, 32));
  wait (host.w_beats == beats + 2);
  repeat (500) @(posedge clk);

  // the second repack takes one chunk and frees four; requests after GO order behind the writes
  page_command("CMD_KIND_REPACK", free_page, 1, 0);
  rd(8'd12, line_addr(free_page, 32));
  wr(8'd13, line_addr(free_page, 32), gen_line(DC_DOUBLE), gen_strb(3));
  rd(8'd14, line_addr(free_page, 32));
  start = cycle;
  do begin
    repeat (8) @(posedge clk);
    apb_read("CMD_STATUS", value);
  end while ((value & rv("CMD_STATUS_DONE")) == 0 && cycle - start < 30000);
  check((value & rv("CMD_STATUS_DONE")) != 0 &&
        (value & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
        $sformatf("repack of page %0d with a write waiting for a chunk ends, status %0h",
                  free_page, value));
  apb_write("CMD_STATUS", rv("CMD_STATUS_DONE") | rv("CMD_STATUS_SKIPPED"));

  // the waiting writes land once chunks are free
  wait_idle();
  check(host.b_slverr == 0, "kept writes are answered OKAY");
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) == 0,
        $sformatf("pool no longer critical after the repack, STATUS %0h", value));
  for (int l = 0; l < 34; l++) begin
    rd(8'(l), line_addr(free_page, l));
  end
  for (int l = line - 2; l < line + 2; l++) begin
    rd(8'(l), line_addr(skip_page, l));
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
