// a repack command whose page has writes waiting for room in a full reallocation buffer when
// GO is written: the deferred writes of six pages fill the buffer while long memory latency
// keeps the deferral repacks running, then GO follows the last page's writes after a delay that
// steps from 0 to 120 cycles; the parked writes must land, and a partial write behind each one
// must merge with its data
task automatic test_repack_room_wait();
  imc_probe_pkg::op_totals_t ops_start;
  longint unsigned page;
  longint unsigned first;
  longint unsigned errors_before;
  longint unsigned noroom;
  longint unsigned noroom_total;
  int unsigned delay;
  strb_t low_half;
  repack_setting = 32'h100;
  dram.lat_min = 300;
  dram.lat_max = 400;
  bring_up();
  low_half = '0;
  low_half[STRB_W/2-1:0] = '1;
  noroom_total = 0;
  for (int step = 0; step < 16; step++) begin
    first = 600 + 8 * step;
    delay = 8 * step;
    errors_before = host.errors;

    // one-bucket pages with every inflation block in use
    for (page = first; page < first + 6; page++) begin
      touched_pages[page] = 1;
      for (int l = 0; l < 64; l++) begin
        throttle(64);
        wr(8'(l % 32), line_addr(page, l), line_of_size(1));
      end
    end
    wait_quiet(200);
    for (page = first; page < first + 6; page++) begin
      for (int l = 0; l < 7; l++) begin
        wr(8'(l), line_addr(page, 8 * l + 1), gen_line(DC_RANDOM));
      end
    end
    wait_idle();

    // growing writes that defer, six lines a page, and GO on the last page
    ops_start = imc_probe_pkg::totals;
    for (page = first; page < first + 6; page++) begin
      for (int l = 0; l < 6; l++) begin
        wr(8'(40 + l), line_addr(page, 8 * l + 2), gen_line(DC_RANDOM));
      end
    end
    for (int l = 0; l < 6; l++) begin
      wr(8'(50 + l), line_addr(first + 5, 8 * l + 2), gen_line(DC_RANDOM), low_half);
    end
    repeat (delay) @(posedge clk);
    page_command("CMD_KIND_REPACK", first + 5, 1);
    noroom = imc_probe_pkg::totals.answers[imc_pkg::ANS_NOROOM] - ops_start.answers[imc_pkg::ANS_NOROOM];
    noroom_total += noroom;
    wait_idle();

    for (page = first; page < first + 6; page++) begin
      for (int l = 0; l < 64; l++) begin
        throttle(64);
        rd(8'(l), line_addr(page, l));
      end
    end
    wait_idle();
    if (host.errors != errors_before) begin
      $display("repack_room_wait: pages %0d to %0d, GO %0d cycles after the writes, %0d writes waited for room",
               first, first + 5, delay, noroom);
    end
  end
  check(noroom_total > 0, $sformatf("%0d writes waited for room in the reallocation buffer", noroom_total));
  readback_at_end = 1;
endtask
