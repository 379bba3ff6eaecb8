// dirty entries pushed out of one set whose writebacks wait for their B, then read: the
// writeback buffer answers each lookup, which is a hit and takes no fill
task automatic test_wb_buffer_hits();
  longint unsigned dirty[$];
  longint unsigned clean[$];
  longint unsigned first_page;
  longint unsigned hold_start;
  longint unsigned hits[2];
  longint unsigned misses[2];
  longint unsigned fills[2];
  longint unsigned fill_beats[2];
  longint unsigned meta_reads[2];
  longint unsigned start;
  int unsigned pending;
  if (!$value$plusargs("PAGE=%d", first_page)) begin
    first_page = 1001;
  end

  // four pages of one bank and set, and twelve more of the same set
  for (int k = 0; k < 16; k++) begin
    if (k < 4) begin
      dirty.push_back(first_page + 512 * k);
    end else begin
      clean.push_back(first_page + 512 * k);
    end
  end
  foreach (dirty[i]) begin
    wr(8'(i), line_addr(dirty[i], 5), line_of_size(1 + i));
  end
  wait_quiet(1000);

  // the twelve reads push the dirty entries out while every B of their writebacks is held
  dram.b_hold_lo = meta_block + dirty[0];
  dram.b_hold_hi = meta_block + dirty[3] + 1;
  dram.log_writes = 1;
  dram.block_writes.delete();
  hold_start = cycle;
  foreach (clean[i]) begin
    rd(8'(i), line_addr(clean[i], 9));
  end
  wait_idle();
  start = cycle;
  do begin
    pending = 0;
    foreach (dirty[i]) begin
      if (dram.wr_out.exists(meta_block + dirty[i])) begin
        pending++;
      end
    end
    @(posedge clk);
  end while (pending < 4 && cycle - start < 2000);
  check(pending == 4, $sformatf("%0d of 4 dirty entries written back and held", pending));
  repeat (100) @(posedge clk);

  // one line of each held page, one read at a time
  read_stat("STAT_META_HITS", hits[0]);
  read_stat("STAT_META_MISSES", misses[0]);
  read_stat("STAT_META_FILLS", fills[0]);
  read_stat("STAT_XB_META_FILL", fill_beats[0]);
  meta_reads[0] = dram.rd_beats[REG_META];
  foreach (dirty[i]) begin
    rd(8'(i), line_addr(dirty[i], 5));
    wait_idle();
  end
  repeat (100) @(posedge clk);
  read_stat("STAT_META_HITS", hits[1]);
  read_stat("STAT_META_MISSES", misses[1]);
  read_stat("STAT_META_FILLS", fills[1]);
  read_stat("STAT_XB_META_FILL", fill_beats[1]);
  meta_reads[1] = dram.rd_beats[REG_META];
  $display("wb_buffer_hits: META_HITS +%0d, META_MISSES +%0d, META_FILLS +%0d, XB_META_FILL +%0d, metadata reads +%0d",
           hits[1] - hits[0], misses[1] - misses[0], fills[1] - fills[0],
           fill_beats[1] - fill_beats[0], meta_reads[1] - meta_reads[0]);
  pending = 0;
  foreach (dirty[i]) begin
    if (dram.wr_out.exists(meta_block + dirty[i])) begin
      pending++;
    end
  end
  check(pending == 4, $sformatf("%0d of 4 writebacks still held during the reads", pending));
  check(meta_reads[1] == meta_reads[0] && fill_beats[1] == fill_beats[0],
        $sformatf("%0d metadata reads and XB_META_FILL +%0d for entries held in the writeback buffer",
                  meta_reads[1] - meta_reads[0], fill_beats[1] - fill_beats[0]));
  check(fills[1] == fills[0], $sformatf("META_FILLS +%0d with no entry read from memory",
                                        fills[1] - fills[0]));
  check(misses[1] == misses[0], $sformatf("META_MISSES +%0d for entries in the writeback buffer",
                                          misses[1] - misses[0]));
  check(hits[1] - hits[0] >= 4, $sformatf("META_HITS +%0d for 4 lookups, at least 4",
                                          hits[1] - hits[0]));

  // the B responses come 3000 cycles after the hold began; then a quiet point
  while (cycle - hold_start < 3000) begin
    @(posedge clk);
  end
  dram.b_hold_lo = 0;
  dram.b_hold_hi = 0;
  dram.log_writes = 0;
  wait_quiet(2000);
  read_stat("STAT_META_FILLS", fills[1]);
  read_stat("STAT_XB_META_FILL", fill_beats[1]);
  check(fills[1] <= fill_beats[1], $sformatf("META_FILLS %0d at most XB_META_FILL %0d",
                                             fills[1], fill_beats[1]));
  check(fill_beats[1] - fill_beats[0] == dram.rd_beats[REG_META] - meta_reads[0],
        $sformatf("XB_META_FILL +%0d against %0d metadata reads", fill_beats[1] - fill_beats[0],
                  dram.rd_beats[REG_META] - meta_reads[0]));
  readback_at_end = 1;
endtask
