// Pages 512 apart share a bank and, with the set taken from the low page bits, a set. Reading
// eleven of them evicts the target page's entry while a growing write and reads of the same
// page wait on it. The data checks hold whatever the set mapping is.
task automatic test_grow_evict();
  longint unsigned target;
  longint unsigned conflict;
  int unsigned group;
  int unsigned line;
  int unsigned delay;
  for (int b = 0; b < 4; b++) begin
    fill_pages(200 + b, 1, '{0, 100, 0, 0, 0, 0}, 8);
  end
  wait_idle();
  for (int round = 0; round < 48; round++) begin
    target = 200 + round % 4;
    group = 1 + 11 * ((round / 4) % 2);
    rd(8'd0, line_addr(target, 0));
    wait_idle();

    // fills of the conflicting pages start, then the growing write and its page's reads
    delay = tb_rand_range(160);
    for (int k = 0; k < 11; k++) begin
      conflict = target + 512 * (group + k);
      rd(8'(16 + k), line_addr(conflict, tb_rand_range(63)));
    end
    repeat (delay) @(posedge clk);
    line = tb_rand_range(63);
    rd(8'd1, line_addr(target, line));
    wr(8'd2, line_addr(target, line), gen_line(DC_RANDOM));
    for (int r = 0; r < 6; r++) begin
      rd(8'(3 + r), line_addr(target, (line + r) % 64));
    end
    wait_idle();
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
