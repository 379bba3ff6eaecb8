// one new page written line by line, one write at a time or all at once
task automatic test_append_lines();
  int unsigned serial;
  int unsigned shuffle;
  int unsigned order[64];
  int unsigned pick;
  int unsigned swap;
  if (!$value$plusargs("SERIAL=%d", serial)) begin
    serial = 0;
  end
  if (!$value$plusargs("SHUFFLE=%d", shuffle)) begin
    shuffle = 0;
  end
  for (int i = 0; i < 64; i++) begin
    order[i] = i;
  end
  for (int i = 63; i > 0 && shuffle != 0; i--) begin
    pick = tb_rand_range(i);
    swap = order[i];
    order[i] = order[pick];
    order[pick] = swap;
  end
  for (int unsigned l = 0; l < 64; l++) begin
    wr(8'(l), line_addr(30, order[l]), gen_line(DC_SMALL));
    if (serial != 0) begin
      wait_idle();
    end
  end
  wait_idle();
  readback_at_end = 1;
endtask
