// a partial write is merged while a discard of its page goes through
task automatic test_partial_vs_discard();
  longint unsigned page;
  longint unsigned beats;
  int unsigned line;
  page = 950;
  for (int round = 0; round < 32; round++) begin
    for (int l = 0; l < 8; l++) begin
      wr(8'(l), line_addr(page, l), gen_line(pick_class('{0, 30, 20, 10, 40, 0})));
    end
    wait_idle();
    line = tb_rand_range(7);
    beats = host.w_beats;
    wr(8'd20, line_addr(page, line), gen_line(DC_RANDOM), gen_strb(1 + round % 3));
    if (round % 4 == 3) begin
      wr(8'd21, line_addr(page, (line + 1) % 8), gen_line(DC_SMALL), gen_strb(2));
    end
    wait (host.w_beats > beats);
    repeat ((round * 7) % 160) @(posedge clk);
    page_command((round % 2 != 0) ? "CMD_KIND_DISCARD" : "CMD_KIND_ZERO", page, 1);
    wait_idle();
    for (int l = 0; l < 8; l++) begin
      rd(8'(l), line_addr(page, l));
    end
    wait_idle();
  end
  readback_at_end = 1;
  walk_at_end = 1;
endtask
