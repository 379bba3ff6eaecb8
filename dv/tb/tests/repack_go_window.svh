// a repack command whose GO falls among the W beats of a four-line burst to its page: CMD_PAGE
// and CMD_COUNT are written first, four single-line writes to other lines of the page go
// ahead of the burst, and GO is written from 4 cycles before the burst is pushed to 11 cycles
// after it; a new page and a filled page take turns, and the page is read back after each step
task automatic test_repack_go_window();
  logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
  logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
  logic [31:0] status;
  longint unsigned page;
  longint unsigned errors_before;
  longint unsigned start;
  int offset;
  int unsigned first_line;
  strbs = '1;
  for (int step = 0; step < 32; step++) begin
    page = 120 + step;
    offset = step / 2 - 4;
    first_line = 8 * (step % 8);
    errors_before = host.errors;
    if (step % 2 == 1) begin
      fill_pages(page, 1, '{10, 30, 20, 15, 15, 10}, 16);
      wait_quiet(300);
    end
    for (int b = 0; b < MAX_BEATS; b++) begin
      beats[b] = gen_line(pick_class('{0, 30, 20, 15, 20, 15}));
    end
    apb_write("CMD_PAGE", 32'(page));
    apb_write("CMD_COUNT", 32'd1);
    for (int i = 0; i < 4; i++) begin
      wr(8'(32 + i), line_addr(page, first_line + 4 + i), gen_line(DC_SMALL));
    end
    touched_pages[page] = 1;
    fork
      begin
        if (offset > 0) begin
          repeat (offset) @(posedge clk);
        end
        apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_REPACK"));
      end
      begin
        if (offset < 0) begin
          repeat (-offset) @(posedge clk);
        end
        host.push_write(8'(step % 32), line_addr(page, first_line), 3, beats, strbs);
      end
    join

    // the command's end, then every line of the page
    start = cycle;
    do begin
      repeat (8) @(posedge clk);
      apb_read("CMD_STATUS", status);
    end while ((status & rv("CMD_STATUS_DONE")) == 0 && cycle - start < 30000);
    check((status & rv("CMD_STATUS_DONE")) != 0 &&
          (status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
          $sformatf("repack of page %0d ends without error, CMD_STATUS 0x%0h", page, status));
    apb_write("CMD_STATUS", rv("CMD_STATUS_DONE"));
    wait_idle();
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    if (host.errors != errors_before) begin
      $display("repack_go_window: step %0d page %0d, GO %0d cycles after the burst was pushed",
               step, page, offset);
    end
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
