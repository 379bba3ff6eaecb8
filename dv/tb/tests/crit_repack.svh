// the pool turns critical while both repack engines take chunks, and a repack that needs more
// than it frees finds the pool critical: it leaves its page unchanged and runs once it recovers
task automatic test_crit_repack();
  imc_entry_t entry;
  logic [31:0] free_count;
  logic [31:0] status;
  longint unsigned repacks;
  longint unsigned aborts;
  longint unsigned value;
  longint unsigned lowest;
  longint unsigned page;
  int unsigned inflated;
  int unsigned line;
  int unsigned unchanged;
  longint unsigned finished;
  longint unsigned fillers;
  longint unsigned aborts_before;
  longint unsigned aborts_after;
  longint unsigned repacks_before;

  // 360, 361 and 363 hold one chunk of one-bucket lines and a zero line, so with MODE_SLACK 15
  // their growth repack goes uniform with B 8 and takes six chunks more than it frees;
  // background repacks are off, so each repack follows the deferral after seven inflations
  for (page = 360; page < 364; page++) begin
    for (int l = 0; l < 64; l++) begin
      wr(8'(l), line_addr(page, l), (page == 362) ? line_of_size(4) :
                                    (l == 63) ? line_t'(0) : line_of_size(1));
    end
  end
  wait_idle();
  for (int k = 0; k < 7; k++) begin
    write_serial(360, 2 * k, 1, DC_RANDOM);
    write_serial(361, 2 * k, 1, DC_RANDOM);
    write_serial(362, 48 + 2 * k, 1, DC_RANDOM);
    write_serial(363, 2 * k, 1, DC_RANDOM);
  end

  // raw filler pages bring the pool to two chunks above the critical watermark
  page = 370;
  apb_read("FREE_COUNT", free_count);
  while (free_count > crit_wm + 10) begin
    fill_pages(page, 1, '{0, 0, 0, 0, 100, 0}, 16);
    wait_idle();
    page++;
    apb_read("FREE_COUNT", free_count);
  end
  line = 0;
  while (free_count > crit_wm + 2) begin
    write_serial(page, line, 1, DC_RANDOM);
    line++;
    apb_read("FREE_COUNT", free_count);
  end
  check(free_count == crit_wm + 2, $sformatf("pool at %0d free chunks", free_count));
  read_stat("STAT_REPACKS", repacks);
  read_stat("STAT_REPACK_ABORTS", aborts);

  // 362 frees what it takes, so it finishes although the pool turns critical on the way
  write_serial(362, 62, 1, DC_RANDOM);
  wait_quiet(6000);
  read_stat("STAT_REPACKS", value);
  check(value == repacks + 1, $sformatf("the repack that frees what it takes ran, REPACKS %0d",
                                        value - repacks));
  apb_read("FREE_COUNT", free_count);
  check(free_count >= crit_wm + 2, $sformatf("pool back at %0d free chunks", free_count));

  // both engines start on pages that need more than they free; a repack that decided to take
  // its chunks before the pool turned critical finishes, one that decided after ends for lack of
  // chunks and leaves its page unchanged
  fillers = page;
  wr(8'd1, line_addr(360, 14), gen_line(DC_RANDOM));
  wr(8'd2, line_addr(361, 14), gen_line(DC_RANDOM));
  wait_idle();
  lowest = free_count;
  for (int poll = 0; poll < 400; poll++) begin
    repeat (16) @(posedge clk);
    apb_read("FREE_COUNT", free_count);
    if (free_count < lowest) begin
      lowest = free_count;
    end
  end
  check(lowest + 16 >= crit_wm, $sformatf("FREE_COUNT fell to %0d", lowest));
  read_stat("STAT_REPACKS", value);
  finished = value - repacks - 1;
  read_stat("STAT_REPACK_ABORTS", value);
  aborts = value - aborts;
  $display("crit_repack: lowest FREE_COUNT %0d, %0d finished, REPACK_ABORTS up by %0d", lowest,
           finished, aborts);
  for (int l = 0; l < 64; l++) begin
    rd(8'(l), line_addr(360, l));
    rd(8'(l + 64), line_addr(361, l));
  end
  wait_idle();
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  unchanged = 0;
  for (longint unsigned p = 360; p < 362; p++) begin
    entry = imc_entry_t'(dram.peek(meta_block + p));
    inflated = 0;
    for (int l = 0; l < 64; l++) begin
      if (entry.code[l] >= 9) begin
        inflated++;
      end
    end
    if (entry.mode == MODE_PACKED && inflated == 7) begin
      unchanged++;
    end else begin
      check(entry.mode == MODE_U8 && inflated == 0,
            $sformatf("page %0d either unchanged or repacked: mode %0d, %0d inflated", p,
                      entry.mode, inflated));
    end
  end
  check(unchanged + finished == 2, $sformatf("%0d pages unchanged and %0d repacked", unchanged,
                                             finished));
  check(aborts >= unchanged, $sformatf("REPACK_ABORTS up by %0d for %0d pages left unchanged",
                                       aborts, unchanged));

  // the pool is critical when the repack of 363 decides, so it ends for lack of chunks and the
  // page stays as it is while the pool stays critical
  apb_read("STATUS", status);
  if ((status & rv("STATUS_CRITICAL")) != 0) begin
    read_stat("STAT_REPACK_ABORTS", aborts_before);
    read_stat("STAT_REPACKS", repacks_before);
    wr(8'd3, line_addr(363, 14), gen_line(DC_RANDOM));
    wait_idle();
    repeat (4000) @(posedge clk);
    read_stat("STAT_REPACK_ABORTS", aborts_after);
    check(aborts_after > aborts_before, $sformatf("REPACK_ABORTS up by %0d for a repack at critical",
                                                  aborts_after - aborts_before));
    repeat (4000) @(posedge clk);
    read_stat("STAT_REPACKS", value);
    check(value == repacks_before, "no repack of page 363 while critical");
    for (int l = 0; l < 64; l++) begin
      rd(8'(l), line_addr(363, l));
    end
    wait_idle();
  end else begin
    check(0, $sformatf("pool critical after the two repacks, STATUS %0h", status));
  end

  // discards free the pool and the repacks left waiting run
  for (longint unsigned p = 370; p < fillers; p++) begin
    page_command("CMD_KIND_DISCARD", p, 1);
    touched_pages.delete(p);
  end
  wait_quiet(8000);
  read_stat("STAT_REPACKS", value);
  check(value == repacks + 4, $sformatf("every repack ran after the discards, REPACKS %0d",
                                        value - repacks));
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  for (longint unsigned p = 360; p < 364; p += (p == 361) ? 2 : 1) begin
    entry = imc_entry_t'(dram.peek(meta_block + p));
    check(entry.mode == MODE_U8, $sformatf("page %0d repacked uniform with B 8, mode %0d", p,
                                           entry.mode));
  end
  apb_read("STATUS", status);
  check((status & rv("STATUS_CRITICAL")) == 0, $sformatf("pool not critical, STATUS %0h", status));
  readback_at_end = 1;
  walk_at_end = 1;
endtask
