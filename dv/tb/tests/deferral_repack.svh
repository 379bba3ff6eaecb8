// repack commands on pages with deferred lines and writes on both sides of GO: background
// repacks are off, each page is filled with one-bucket lines, seven lines grow raw into the
// inflation blocks, then four more grow (deferred) shortly before GO and four while the
// command runs; every line of the page is read back after each command
task automatic test_deferral_repack();
  line_t early[4];
  line_t late[4];
  longint unsigned page;
  longint unsigned deferrals_before;
  longint unsigned deferrals;
  longint unsigned errors_before;
  int unsigned delay;
  int unsigned lead;
  repack_setting = 32'h100;
  bring_up();
  read_stat("STAT_DEFERRALS", deferrals_before);
  for (int step = 0; step < 16; step++) begin
    page = 300 + step;
    errors_before = host.errors;
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      wr(8'(l % 32), line_addr(page, l), line_of_size(1));
    end
    wait_quiet(200);
    for (int l = 0; l < 7; l++) begin
      wr(8'(l), line_addr(page, 8 * l + 1), gen_line(DC_RANDOM));
      wait_idle();
    end

    // writes that defer, the command, and writes while it runs
    for (int i = 0; i < 4; i++) begin
      early[i] = gen_line(DC_RANDOM);
      late[i] = gen_line(DC_RANDOM);
    end
    lead = 4 * (step % 8);
    delay = 8 * (step / 2);
    for (int i = 0; i < 4; i++) begin
      wr(8'(40 + i), line_addr(page, 8 * i + 2), early[i]);
    end
    repeat (lead) @(posedge clk);
    fork
      page_command("CMD_KIND_REPACK", page, 1);
      begin
        repeat (delay) @(posedge clk);
        for (int i = 0; i < 4; i++) begin
          wr(8'(48 + i), line_addr(page, 8 * i + 3), late[i]);
        end
      end
    join
    wait_idle();
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
    if (host.errors != errors_before) begin
      $display("deferral_repack: step %0d page %0d, GO %0d cycles after the deferred writes, writes %0d cycles after GO",
               step, page, lead, delay);
    end
  end
  read_stat("STAT_DEFERRALS", deferrals);
  check(deferrals > deferrals_before, $sformatf("%0d deferrals", deferrals - deferrals_before));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
