// Writes that change one page's entry follow each other back to back, each chased by reads of
// its own line and of the line before it, so an op can read the entry in the cycle in which an
// older op of its page updates it.
task automatic test_meta_update_bypass();
  longint unsigned page;
  int unsigned line;
  for (int p = 0; p < 16; p++) begin
    page = 400 + p;
    for (int l = 0; l < 64; l++) begin
      wr(8'(l), line_addr(page, l), gen_line(pick_class('{10, 40, 20, 10, 10, 10})));
      rd(8'(64 + l), line_addr(page, l));
      if (l > 0) begin
        rd(8'(128 + l), line_addr(page, l - 1));
      end
    end
  end
  wait_idle();

  // growing and partial writes on the written pages, with the same chasing reads
  for (int p = 0; p < 16; p++) begin
    page = 400 + p;
    for (int i = 0; i < 12; i++) begin
      line = tb_rand_range(62);
      if (i % 3 == 2) begin
        wr(8'(i), line_addr(page, line), gen_line(DC_SMALL), gen_strb(3));
      end else begin
        wr(8'(i), line_addr(page, line), gen_line(DC_RANDOM));
      end
      rd(8'(64 + i), line_addr(page, line));
      rd(8'(128 + i), line_addr(page, line + 1));
    end
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
