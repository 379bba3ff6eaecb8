task automatic test_inflation();
  int unsigned order[64];
  int unsigned swap;
  int unsigned pick;
  for (int p = 40; p < 44; p++) begin
    for (int i = 0; i < 64; i++) begin
      order[i] = i;
    end
    for (int i = 63; i > 0; i--) begin
      pick = tb_rand_range(i);
      swap = order[i];
      order[i] = order[pick];
      order[pick] = swap;
    end
    for (int i = 0; i < 64; i++) begin
      wr(8'(i), line_addr(p, order[i]), gen_line(DC_SMALL));
    end
    wait_idle();
    // growth of early lines forces raw writes out of their slots
    for (int i = 0; i < 9; i++) begin
      wr(8'(i), line_addr(p, tb_rand_range(40)), gen_line(DC_RANDOM));
      wait_idle();
    end
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
