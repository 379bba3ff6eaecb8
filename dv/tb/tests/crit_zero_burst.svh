// A four-line burst and a partial write to a zero line wait for a chunk at the critical watermark,
// partial writes queue behind them, and reads accepted before the zero-page command must return
// the merged data of the writes that the command then drops.
task automatic test_crit_zero_burst();
  logic [MAX_BEATS-1:0][DATA_W-1:0] burst_data;
  logic [MAX_BEATS-1:0][STRB_W-1:0] burst_strb;
  logic [31:0] value;
  longint unsigned page;
  longint unsigned beats;
  longint unsigned reads;
  int unsigned line;
  page = 905;
  fill_pages(900, 5, '{0, 0, 0, 0, 100, 0}, 16);
  wait_idle();
  line = 0;
  do begin
    write_serial(page, line, 1, DC_RANDOM);
    line++;
    apb_read("FREE_COUNT", value);
  end while (value > crit_wm && line < 52);
  while (line % 8 != 0) begin
    write_serial(page, line, 1, DC_RANDOM);
    line++;
  end
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) != 0, $sformatf("pool critical, STATUS %0h", value));

  // every line of the burst appends into the next chunk, and so does the partial write after it
  burst_data[0] = gen_line(DC_RANDOM);
  burst_data[1] = gen_line(DC_SMALL);
  burst_data[2] = gen_line(DC_POINTER);
  burst_data[3] = gen_line(DC_RANDOM);
  burst_strb = '1;
  beats = host.w_beats;
  host.push_write(8'd1, line_addr(page, line), 3, burst_data, burst_strb);
  wr(8'd2, line_addr(page, line + 4), gen_line(DC_SMALL), gen_strb(2));
  wait (host.w_beats == beats + 5);
  repeat (2000) @(posedge clk);
  check(host.writes_out == 2, $sformatf("%0d of two writes into a new chunk wait",
                                        host.writes_out));

  // partial writes behind the waiting ones, then reads of every line involved
  wr(8'd3, line_addr(page, line + 4), gen_line(DC_RANDOM), gen_strb(1));
  wr(8'd4, line_addr(page, line + 1), gen_line(DC_POINTER), gen_strb(3));
  wr(8'd5, line_addr(page, line + 3), gen_line(DC_ZERO), gen_strb(2));
  wait (host.w_beats == beats + 8);
  reads = host.ar_count;
  rd(8'd6, line_addr(page, line), 3);
  rd(8'd7, line_addr(page, line + 4));
  rd(8'd8, line_addr(page, line - 2), 1);
  wait (host.ar_count == reads + 3);
  repeat (500) @(posedge clk);
  check(host.writes_out == 5, $sformatf("%0d writes wait before the command, 5 expected",
                                        host.writes_out));

  // the zero-page command drops every waiting write of the page
  page_command("CMD_KIND_ZERO", page, 1);
  wait_idle();
  check(host.b_slverr == 0, "dropped writes are answered OKAY");
  apb_read("STATUS", value);
  check((value & rv("STATUS_CRITICAL")) == 0,
        $sformatf("pool no longer critical after the zero-page command, STATUS %0h", value));
  rd(8'd9, line_addr(page, line - 4), 3);
  rd(8'd10, line_addr(page, line), 3);
  rd(8'd11, line_addr(page, line + 4));
  wait_idle();

  // the zeroed page takes new writes
  write_serial(page, line, 5, DC_SMALL);
  write_serial(910, 0, 9, DC_RANDOM);
  readback_at_end = 1;
  walk_at_end = 1;
endtask
