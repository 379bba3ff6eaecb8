// a repack command on a page whose write burst is still in flight: the burst is pushed, and
// GO follows after a delay that steps from 0 to 296 cycles; a new page and a page that already
// holds lines take turns, and the burst's lines are read back once the command has ended
task automatic test_repack_race();
  logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
  logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
  longint unsigned page;
  longint unsigned errors_before;
  int unsigned delay;
  int unsigned first_line;
  strbs = '1;
  for (int step = 0; step < 76; step++) begin
    page = 40 + step;
    delay = 8 * (step / 2);
    first_line = 0;
    if (step % 2 == 1) begin
      fill_pages(page, 1, '{10, 30, 20, 15, 15, 10}, 16);
      wait_quiet(300);
      first_line = 4 * (step % 16);
    end
    for (int b = 0; b < MAX_BEATS; b++) begin
      beats[b] = gen_line(pick_class('{0, 30, 20, 15, 20, 15}));
    end
    errors_before = host.errors;
    touched_pages[page] = 1;
    host.push_write(8'(step % 64), line_addr(page, first_line), 3, beats, strbs);
    repeat (delay) @(posedge clk);
    page_command("CMD_KIND_REPACK", page, 1);
    wait_idle();
    rd(8'd1, line_addr(page, first_line), 3);
    wait_idle();
    if (host.errors != errors_before) begin
      $display("repack_race: page %0d, GO %0d cycles after the burst, lines %0d to %0d", page,
               delay, first_line, first_line + 3);
    end
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
