// Hit reads of four written pages of one set run continuously while fills of other pages of
// the same set are installed and evict them. An op that hit the old tag must not work on the
// entry installed after it.
task automatic test_meta_fill_race();
  longint unsigned hot[4][4];
  longint unsigned cold;
  int unsigned delay[9];
  int unsigned cold_line[9][4];
  for (int b = 0; b < 4; b++) begin
    for (int k = 0; k < 4; k++) begin
      hot[b][k] = 100 + b + 512 * k;
      fill_pages(hot[b][k], 1, '{10, 30, 20, 15, 15, 10}, 16);
    end
  end
  wait_idle();
  for (int round = 0; round < 24; round++) begin
    // the fills are drawn ahead, because only one branch of the fork may draw
    for (int k = 0; k < 9; k++) begin
      delay[k] = tb_rand_range(40);
      for (int b = 0; b < 4; b++) begin
        cold_line[k][b] = tb_rand_range(63);
      end
    end
    fork
      for (int i = 0; i < 400; i++) begin
        longint unsigned page;
        throttle(100);
        page = hot[i % 4][tb_rand_range(3)];
        rd(8'(i % 48), line_addr(page, tb_rand_range(63)));
      end
      for (int k = 0; k < 9; k++) begin
        repeat (delay[k]) @(posedge clk);
        for (int b = 0; b < 4; b++) begin
          cold = 100 + b + 512 * (4 + 9 * (round % 2) + k);
          rd(8'(64 + 4 * k + b), line_addr(cold, cold_line[k][b]));
        end
      end
    join
    wait_idle();
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
