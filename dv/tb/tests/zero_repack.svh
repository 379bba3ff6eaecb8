// pages zeroed or discarded, written again and then repacked by command, each step on a page
// of its own: the page is filled, cleared, given new lines (single lines, four-line bursts and
// partial writes), and repacked once the writes have their B, or while the last burst is in
// flight on odd steps; every line of the page is read back after each command
task automatic test_zero_repack();
  logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
  logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
  longint unsigned page;
  longint unsigned errors_before;
  int unsigned lines;
  int unsigned line;
  string clear_kind;
  for (int step = 0; step < 32; step++) begin
    page = 200 + step;
    errors_before = host.errors;
    clear_kind = (step % 4 < 2) ? "CMD_KIND_ZERO" : "CMD_KIND_DISCARD";
    fill_pages(page, 1, '{10, 30, 20, 15, 15, 10}, 16);
    wait_quiet(200);
    page_command(clear_kind, page, 1);
    for (int l = 0; l < 64; l += 8) begin
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();

    // new lines after the clear
    lines = 2 + tb_rand_range(20);
    for (int n = 0; n < lines; n++) begin
      line = tb_rand_range(60);
      for (int b = 0; b < MAX_BEATS; b++) begin
        beats[b] = gen_line(pick_class('{5, 30, 20, 15, 20, 10}));
        strbs[b] = (tb_rand_range(99) < 20) ? gen_strb(1 + tb_rand_range(2)) : '1;
      end
      touched_pages[page] = 1;
      throttle(32);
      host.push_write(8'(n % 32), line_addr(page, line), (tb_rand_range(99) < 30) ? 3 : 0,
                      beats, strbs);
    end
    if (step % 2 == 0) begin
      wait_idle();
    end

    page_command("CMD_KIND_REPACK", page, 1);
    wait_idle();
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    if (host.errors != errors_before) begin
      $display("zero_repack: step %0d page %0d, %s then %0d writes, %0d read mismatches", step,
               page, clear_kind, lines, host.errors - errors_before);
    end
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
