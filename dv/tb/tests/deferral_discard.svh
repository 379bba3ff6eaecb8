// Growing writes use up a page's inflation blocks and are deferred, and a discard of the page
// races them while the deferred lines still hold their old slots. Every chunk must be freed
// once and owned by no page afterwards.
task automatic test_deferral_discard();
  longint unsigned page;
  longint unsigned deferrals;
  for (int p = 0; p < 8; p++) begin
    fill_pages(950 + p, 1, '{0, 100, 0, 0, 0, 0}, 16);
  end
  wait_quiet(1000);
  for (int p = 0; p < 8; p++) begin
    page = 950 + p;
    for (int i = 0; i < 12; i++) begin
      wr(8'(i), line_addr(page, 5 * i), gen_line(DC_RANDOM));
      rd(8'(32 + i), line_addr(page, 5 * i));
    end
    repeat (20 * p) @(posedge clk);
    if (p % 2 == 0) begin
      page_command("CMD_KIND_DISCARD", page, 1);
    end
    wait_idle();
  end
  wait_quiet(4000);
  read_stat("STAT_DEFERRALS", deferrals);
  check(deferrals != 0, $sformatf("%0d writes deferred", deferrals));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
