// A write changes a page's entry and fills of eleven other pages of its set evict it within a
// few cycles, so the victim is taken while its newest version is still an update. The line is
// then read back through a new fill.
task automatic test_meta_victim_update();
  longint unsigned target;
  int unsigned group;
  for (int round = 0; round < 64; round++) begin
    target = 500 + round % 4;
    group = 1 + 11 * ((round / 4) % 2);
    wr(8'd0, line_addr(target, round / 4), gen_line(DC_SMALL));
    if (round % 8 >= 4) begin
      wr(8'd1, line_addr(target, tb_rand_range(round / 4)), gen_line(DC_RANDOM));
    end
    repeat (tb_rand_range(40)) @(posedge clk);
    for (int k = 0; k < 11; k++) begin
      rd(8'(16 + k), line_addr(target + 512 * (group + k), 0));
    end
    wait_idle();
    rd(8'd2, line_addr(target, round / 4));
    wait_idle();
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
