// Full writes wait at the critical watermark, for a chunk or (with +ROOM) for room in a full
// reallocation buffer, and reads of their lines wait with them. The reads take every read tracker
// and back up AR with more single lines and 256-byte bursts. A discard from the OS agent, or a
// zero-page command written by the test, must still get in, drop the writes and release the
// reads, which return the dropped writes' data. +READ_LINES=N sets how many read lines are
// asked for, fewer than the read trackers in the runs that leave AR free.

localparam int unsigned READ_WAIT_LINES = 480;
localparam longint unsigned READ_WAIT_LIMIT = 60000;

int unsigned read_wait_lines = READ_WAIT_LINES;

longint unsigned read_wait_go;
longint unsigned read_wait_go_cycle;
longint unsigned read_wait_filler;

// page commands taken at a GO write, as the host model sees them
task automatic read_wait_watch();
  forever begin
    @(posedge clk);
    if (cmd_fire) begin
      read_wait_go++;
      read_wait_go_cycle = cycle;
    end
  end
endtask

// one-chunk filler pages from page 2000 take FREE_COUNT to CRIT_WM exactly
task automatic read_wait_fill();
  logic [31:0] free_count;
  logic [31:0] status;
  read_wait_filler = 2000;
  apb_read("FREE_COUNT", free_count);
  for (longint unsigned n = longint'(free_count); n > crit_wm + 4; n--) begin
    throttle(64);
    wr(8'(n), line_addr(read_wait_filler, 0), line_of_size(8));
    read_wait_filler++;
  end
  wait_idle();
  apb_read("FREE_COUNT", free_count);
  while (free_count > crit_wm) begin
    wr(8'd0, line_addr(read_wait_filler, 0), line_of_size(8));
    read_wait_filler++;
    wait_quiet(64);
    apb_read("FREE_COUNT", free_count);
  end
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) != 0 && free_count == crit_wm,
        $sformatf("pool critical, FREE_COUNT %0d, STATUS 0x%0h", free_count, status));
endtask

// read lines still owed to the host
function automatic int unsigned read_wait_held();
  int unsigned lines;
  lines = 0;
  for (int id = 0; id < IDS; id++) begin
    for (int k = 0; k < host.rd_exp[id].size(); k++) begin
      lines += host.rd_exp[id][k].beats - host.rd_exp[id][k].next;
    end
  end
  return lines;
endfunction

// single-line reads of every line and a 256-byte burst at each run of four, on IDs 64 to 191,
// until at least count lines are asked for
task automatic read_wait_flood(input longint unsigned lines[$], input int unsigned count,
                               output int unsigned asked);
  int unsigned n;
  asked = 0;
  n = 0;
  while (asked < count) begin
    foreach (lines[i]) begin
      rd(8'(64 + n % 128), HOST_ADDR_W'(lines[i] * 64));
      n++;
      asked++;
      if (lines[i] % 4 == 0 && i + 3 < lines.size() && lines[i+3] == lines[i] + 3) begin
        rd(8'(64 + n % 128), HOST_ADDR_W'(lines[i] * 64), 3);
        n++;
        asked += 4;
      end
    end
  end
endtask

// AR taken nothing for 2000 cycles
task automatic read_wait_stall();
  longint unsigned count;
  longint unsigned start;
  longint unsigned still;
  start = cycle;
  still = cycle;
  count = host.ar_count;
  while (cycle - still < 2000 && cycle - start < 30000) begin
    @(posedge clk);
    if (host.ar_count != count) begin
      count = host.ar_count;
      still = cycle;
    end
  end
endtask

// where the block stands when requests are left: the command, the host port and memory
task automatic read_wait_report(input string when);
  logic [31:0] value;
  int unsigned per_line[longint unsigned];
  int unsigned shown;
  longint unsigned rd_before[4];
  longint unsigned wr_before[4];
  string stats[5];
  longint unsigned stat_before[5];
  longint unsigned stat_after;
  stats = '{"STAT_XB_REPACK_RD", "STAT_REPACKS", "STAT_REPACK_ABORTS", "STAT_RECLAIMS",
            "STAT_DEFERRALS"};
  $display("crit_read_wait: %s", when);
  apb_read("CMD_STATUS", value);
  $display("crit_read_wait: CMD_STATUS 0x%0h, %0d GO writes taken, the last at cycle %0d", value,
           read_wait_go, read_wait_go_cycle);
  apb_read("STATUS", value);
  $display("crit_read_wait: STATUS 0x%0h", value);
  apb_read("FREE_COUNT", value);
  $display("crit_read_wait: FREE_COUNT %0d", value);
  $display("crit_read_wait: ARVALID %0b ARREADY %0b, %0d reads queued in the host, %0d read lines and %0d writes owed",
           s_axi_arvalid, s_axi_arready, host.rd_q.size(), read_wait_held(), host.writes_out);
  for (int id = 0; id < IDS; id++) begin
    for (int k = 0; k < host.rd_exp[id].size(); k++) begin
      for (int b = host.rd_exp[id][k].next; b < host.rd_exp[id][k].beats; b++) begin
        per_line[host.rd_exp[id][k].line[b]]++;
      end
    end
  end
  shown = 0;
  foreach (per_line[line]) begin
    if (shown < 64) begin
      $display("crit_read_wait: page %0d line %0d, %0d reads owed", line / 64, line % 64,
               per_line[line]);
    end
    shown++;
  end
  for (int id = 0; id < IDS; id++) begin
    for (int k = 0; k < host.wr_exp[id].size(); k++) begin
      $display("crit_read_wait: write ID %0d page %0d line %0d owed, accepted at cycle %0d", id,
               host.wr_exp[id][k].line[0] / 64, host.wr_exp[id][k].line[0] % 64,
               host.wr_exp[id][k].t_accept);
    end
  end
  $display("crit_read_wait: memory %0d reads and %0d writes pending", dram.rd_pend.size(),
           dram.b_pend.size());

  // memory beats of each region over 4096 cycles tell a stop from a spin
  foreach (stats[i]) begin
    read_stat(stats[i], stat_before[i]);
  end
  for (int r = 0; r < 4; r++) begin
    rd_before[r] = dram.rd_beats[r];
    wr_before[r] = dram.wr_beats[r];
  end
  repeat (4096) @(posedge clk);
  foreach (stats[i]) begin
    read_stat(stats[i], stat_after);
    $display("crit_read_wait: %s %0d, +%0d in 4096 cycles", stats[i], stat_after,
             stat_after - stat_before[i]);
  end
  $display("crit_read_wait: memory beats in 4096 cycles, metadata %0d read %0d written, stack %0d read %0d written, pool %0d read %0d written",
           dram.rd_beats[REG_META] - rd_before[REG_META], dram.wr_beats[REG_META] - wr_before[REG_META],
           dram.rd_beats[REG_STACK] - rd_before[REG_STACK],
           dram.wr_beats[REG_STACK] - wr_before[REG_STACK],
           dram.rd_beats[REG_POOL] - rd_before[REG_POOL], dram.wr_beats[REG_POOL] - wr_before[REG_POOL]);
endtask

// the flood on the lines whose writes wait, checked to hold the read trackers
task automatic read_wait_flood_in(input longint unsigned lines[$]);
  longint unsigned r_before;
  longint unsigned ar_before;
  int unsigned asked;
  r_before = host.r_beats;
  ar_before = host.ar_count;
  read_wait_flood(lines, read_wait_lines, asked);
  read_wait_stall();
  $display("crit_read_wait: %0d reads taken holding %0d lines, %0d reads left at AR",
           host.ar_count - ar_before, read_wait_held(), host.rd_q.size() + (s_axi_arvalid ? 1 : 0));
  if (read_wait_lines > IMC_CFG.read_trackers) begin
    check(s_axi_arvalid && !s_axi_arready && host.rd_q.size() != 0,
          $sformatf("AR backed up behind the held read trackers, %0d lines held",
                    read_wait_held()));
  end else begin
    check(host.rd_q.size() == 0 && read_wait_held() == asked,
          $sformatf("all %0d read lines taken, %0d held", asked, read_wait_held()));
  end
  check(host.r_beats == r_before,
        $sformatf("%0d read beats of the waiting writes' lines answered before the command",
                  host.r_beats - r_before));
endtask

// everything owed drains within the limit, or the state is printed
task automatic read_wait_drain(input string when);
  longint unsigned start;
  start = cycle;
  while (!host.idle() && cycle - start < READ_WAIT_LIMIT) begin
    @(posedge clk);
  end
  if (!host.idle()) begin
    read_wait_report(when);
    diagnose();
  end
  check(host.idle(), $sformatf("%s: every request answered within %0d cycles (%0d reads, %0d writes left)",
                               when, READ_WAIT_LIMIT, host.reads_out, host.writes_out));
  if (!host.idle()) begin
    finish_test();
  end
endtask

// raw appends to lines 8 to 31 of two pages whose chunk 0 is full, discarded by the OS agent
task automatic read_wait_chunk();
  longint unsigned pages[2];
  longint unsigned lines[$];
  longint unsigned beats;
  longint unsigned start;
  longint unsigned discards;
  longint unsigned alloc_before;
  longint unsigned alloc;
  logic [31:0] value;
  logic [31:0] status;
  pages = '{905, 906};
  apb_write("IRQ_ENABLE", rv("IRQ_LOW_WM"));

  // chunk 0 of each page full of raw lines
  foreach (pages[i]) begin
    for (int l = 0; l < 8; l++) begin
      wr(8'(l), line_addr(pages[i], l), line_of_size(8));
    end
    wait_idle();
  end
  read_wait_fill();

  // the appends wait, each holding its own ID
  beats = host.w_beats;
  foreach (pages[i]) begin
    for (int l = 8; l < 32; l++) begin
      wr(8'(24 * i + l - 8), line_addr(pages[i], l), line_of_size(8));
      lines.push_back(pages[i] * 64 + l);
    end
  end
  start = cycle;
  while (host.w_beats < beats + 48 && cycle - start < 20000) begin
    @(posedge clk);
  end
  repeat (3000) @(posedge clk);
  check(host.w_beats == beats + 48 && host.writes_out == 48,
        $sformatf("48 appends into a new chunk wait, %0d W beats taken, %0d writes owed",
                  host.w_beats - beats, host.writes_out));

  read_wait_flood_in(lines);

  // the LOW_WM cause is still pending from the fill; the OS agent discards both pages
  apb_read("IRQ_STATUS", value);
  check((value & rv("IRQ_LOW_WM")) != 0 && irq, $sformatf("LOW_WM pending, IRQ_STATUS 0x%0h", value));
  discards = os_discards;
  foreach (pages[i]) begin
    free_pages.push_back(pages[i]);
  end
  os_agent_on = 1;
  read_wait_drain("after the OS agent's discards");
  start = cycle;
  while (os_discards < discards + 2 && cycle - start < READ_WAIT_LIMIT) begin
    @(posedge clk);
  end
  os_agent_on = 0;
  check(os_discards == discards + 2, $sformatf("the OS agent discarded %0d pages, 2 expected",
                                              os_discards - discards));
  check(host.b_slverr == 0, "dropped writes answered OKAY");

  // each page gave back its one chunk, and a dropped write takes none
  apb_read("FREE_COUNT", value);
  check(value == crit_wm + 2, $sformatf("FREE_COUNT %0d after the discards, %0d expected", value,
                                        crit_wm + 2));

  // the pages read zero
  foreach (lines[i]) begin
    rd(8'(i % 64), HOST_ADDR_W'(lines[i] * 64));
  end
  wait_idle();
  if (value != crit_wm + 2) begin
    return;
  end

  // raw lines 0 to 7 fill a new chunk 0 on each page, which takes the pool back to CRIT_WM
  read_stat("STAT_CHUNKS_ALLOC", alloc_before);
  foreach (pages[i]) begin
    for (int l = 0; l < 8; l++) begin
      wr(8'(l), line_addr(pages[i], l), line_of_size(8));
      wait_idle();
    end
  end
  read_stat("STAT_CHUNKS_ALLOC", alloc);
  apb_read("FREE_COUNT", value);
  apb_read("STATUS", status);
  check(alloc == alloc_before + 2 && value == crit_wm && (status & rv("STATUS_CRITICAL")) != 0,
        $sformatf("new writes took %0d chunks, 2 expected, FREE_COUNT %0d, STATUS 0x%0h",
                  alloc - alloc_before, value, status));

  // line 8 needs chunk 1 of its page, so it waits until the fillers are discarded
  wr(8'd8, line_addr(pages[0], 8), line_of_size(8));
  repeat (3000) @(posedge clk);
  check(host.writes_out == 1, $sformatf("write of line 8 waits at CRIT_WM, %0d writes owed",
                                        host.writes_out));
  page_command("CMD_KIND_DISCARD", 2000, read_wait_filler - 2000);
  for (longint unsigned p = 2000; p < read_wait_filler; p++) begin
    touched_pages.delete(p);
  end
  wait_idle();
  apb_read("FREE_COUNT", value);
  check(value == pool_chunks - 3, $sformatf("FREE_COUNT %0d with three chunks held, %0d expected",
                                            value, pool_chunks - 3));
endtask

// one-bucket lines 0 to 62 and raw lines in all seven inflation blocks, so a raw write to a line
// from 16 on is deferred and the page's growth repack needs six chunks more than it frees
task automatic read_wait_page(input longint unsigned page);
  touched_pages[page] = 1;
  for (int l = 0; l < 63; l++) begin
    wr(8'(l), line_addr(page, l), line_of_size(1));
  end
  wait_idle();
  for (int k = 0; k < 7; k++) begin
    wr(8'(k), line_addr(page, 2 * k), line_of_size(8));
    wait_idle();
  end
endtask

// deferrals that find the reallocation buffer full, dropped by a zero-page command from the test
task automatic read_wait_room();
  longint unsigned blockers[2];
  longint unsigned targets[6];
  longint unsigned lines[$];
  longint unsigned first_page;
  longint unsigned last_page;
  longint unsigned beats;
  longint unsigned start;
  longint unsigned aborts_before;
  longint unsigned aborts;
  longint unsigned repacks_before;
  longint unsigned repacks;
  longint unsigned deferrals_before;
  longint unsigned deferrals;
  logic [31:0] status;
  blockers = '{380, 381};
  targets = '{384, 385, 386, 387, 388, 389};
  foreach (blockers[i]) begin
    read_wait_page(blockers[i]);
  end
  foreach (targets[i]) begin
    read_wait_page(targets[i]);
  end
  read_wait_fill();

  // both growth repacks of the blockers end for lack of chunks and hold the engines
  read_stat("STAT_REPACK_ABORTS", aborts_before);
  read_stat("STAT_REPACKS", repacks_before);
  foreach (blockers[i]) begin
    wr(8'(i), line_addr(blockers[i], 14), line_of_size(8));
  end
  wait_idle();
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    read_stat("STAT_REPACK_ABORTS", aborts);
  end while (aborts < aborts_before + 2 && cycle - start < 20000);
  check(aborts >= aborts_before + 2,
        $sformatf("blocker repacks ended for lack of chunks, REPACK_ABORTS +%0d",
                  aborts - aborts_before));

  // 48 deferring writes on their own IDs; the buffer takes lines up to its size, the blockers'
  // two included, and the rest wait for room
  read_stat("STAT_DEFERRALS", deferrals_before);
  beats = host.w_beats;
  foreach (targets[p]) begin
    for (int l = 16; l < 24; l++) begin
      wr(8'(8 * p + l - 16), line_addr(targets[p], l), line_of_size(8));
    end
  end
  start = cycle;
  while (host.w_beats < beats + 48 && cycle - start < 20000) begin
    @(posedge clk);
  end
  repeat (3000) @(posedge clk);
  read_stat("STAT_DEFERRALS", deferrals);
  first_page = 0;
  last_page = 0;
  for (int id = 0; id < 48; id++) begin
    if (host.wr_exp[id].size() != 0) begin
      lines.push_back(host.wr_exp[id][0].line[0]);
      if (first_page == 0) begin
        first_page = host.wr_exp[id][0].line[0] / 64;
      end
      last_page = host.wr_exp[id][0].line[0] / 64;
    end
  end
  $display("crit_read_wait: DEFERRALS +%0d, %0d writes wait for room", deferrals - deferrals_before,
           lines.size());
  check(host.w_beats == beats + 48 && lines.size() == 48 - (IMC_CFG.realloc_entries - 2),
        $sformatf("%0d of 48 deferring writes wait for room, %0d W beats taken, %0d writes owed",
                  48 - (IMC_CFG.realloc_entries - 2), host.w_beats - beats, lines.size()));
  if (lines.size() == 0) begin
    return;
  end

  read_wait_flood_in(lines);

  // one zero-page command over the pages of the waiting writes
  apb_write("CMD_PAGE", 32'(first_page));
  apb_write("CMD_COUNT", 32'(last_page - first_page + 1));
  apb_write("CMD", rv("CMD_GO") | rv("CMD_KIND_ZERO"));
  start = cycle;
  do begin
    repeat (8) @(posedge clk);
    apb_read("CMD_STATUS", status);
  end while ((status & rv("CMD_STATUS_DONE")) == 0 && cycle - start < READ_WAIT_LIMIT);
  if ((status & rv("CMD_STATUS_DONE")) == 0) begin
    read_wait_report("zero-page command not done");
  end
  check((status & rv("CMD_STATUS_DONE")) != 0 &&
        (status & (rv("CMD_STATUS_ERROR") | rv("CMD_STATUS_REJECTED"))) == 0,
        $sformatf("zero-page command on pages %0d to %0d ends, CMD_STATUS 0x%0h", first_page,
                  last_page, status));
  for (longint unsigned p = first_page; p <= last_page; p++) begin
    imc_ref_model_pkg::command_end(p);
  end
  apb_write("CMD_STATUS", rv("CMD_STATUS_DONE"));
  read_wait_drain("after the zero-page command");
  check(host.b_slverr == 0, "dropped writes answered OKAY");
  foreach (lines[i]) begin
    rd(8'(i % 64), HOST_ADDR_W'(lines[i] * 64));
  end
  wait_idle();

  // the fillers go, and the held repacks finish
  page_command("CMD_KIND_DISCARD", 2000, read_wait_filler - 2000);
  for (longint unsigned p = 2000; p < read_wait_filler; p++) begin
    touched_pages.delete(p);
  end
  start = cycle;
  do begin
    repeat (256) @(posedge clk);
    read_stat("STAT_REPACKS", repacks);
  end while (repacks < repacks_before + 2 && cycle - start < 100000);
  check(repacks >= repacks_before + 2,
        $sformatf("blocker repacks ran after the discard, REPACKS +%0d", repacks - repacks_before));
  wait_quiet(4000);
endtask

task automatic test_crit_read_wait();
  // the reads wait until the command, so the host's own bound is lifted and the drain limit
  // stands in for it
  host.bound = 200000;
  void'($value$plusargs("READ_LINES=%d", read_wait_lines));
  fork
    read_wait_watch();
  join_none
  if ($test$plusargs("ROOM")) begin
    read_wait_room();
  end else begin
    read_wait_chunk();
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
