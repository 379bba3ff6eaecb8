// the pool reaches the critical watermark while growth repacks run: a repack that decided to take
// its chunks finishes, one that finds the pool critical when it decides ends with its page
// unchanged and starts again once the pool recovers, and no line is lost; reclaim runs below
// LOW_WM but never ends with more chunks than a page held
task automatic test_crit_repack();
  imc_entry_t entry;
  logic [31:0] free_count;
  logic [31:0] status;
  longint unsigned growth_before;
  longint unsigned growth;
  longint unsigned aborts_before;
  longint unsigned aborts;
  longint unsigned reclaims;
  longint unsigned repacks;
  longint unsigned lowest;
  longint unsigned page;
  longint unsigned fillers;
  longint unsigned finished;
  int unsigned inflated;
  int unsigned line;
  int unsigned unchanged;

  // 360, 361 and 363 hold one chunk of one-bucket lines and a zero line, so with MODE_SLACK 15
  // their growth repack goes uniform with B 8 and takes six chunks more than it frees, while their
  // tight layout needs three chunks where they hold two, so a reclaim skips them; background
  // repacks are off, so each repack follows the deferral after seven inflations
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

  // raw filler pages bring the pool to two chunks above the critical watermark, one above LOW_WM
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
  fillers = page;
  check(free_count == crit_wm + 2, $sformatf("pool at %0d free chunks", free_count));
  growth_repacks(growth_before);
  read_stat("STAT_REPACK_ABORTS", aborts_before);

  // 362 frees what it takes, so it finishes although its dip makes the pool critical; the dip also
  // turns reclaim on, and any reclaim gives back more than it takes or is skipped
  write_serial(362, 62, 1, DC_RANDOM);
  wait_quiet(6000);
  growth_repacks(growth);
  check(growth == growth_before + 1,
        $sformatf("the repack that frees what it takes ran, %0d growth repacks",
                  growth - growth_before));
  apb_read("FREE_COUNT", free_count);
  check(free_count >= crit_wm + 2, $sformatf("pool back at %0d free chunks", free_count));
  read_stat("STAT_REPACK_ABORTS", aborts);
  check(aborts == aborts_before, $sformatf("no repack ended for lack of chunks, REPACK_ABORTS %0d",
                                           aborts - aborts_before));

  // both engines start on pages that need more than they free; a repack that decided to take
  // its chunks before the pool turned critical finishes, one that decided after ends for lack of
  // chunks with its page unchanged and waits on its engine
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
  growth_repacks(growth);
  finished = growth - growth_before - 1;
  read_stat("STAT_REPACK_ABORTS", aborts);
  aborts = aborts - aborts_before;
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
    if (entry.mode == MODE_PACKED && inflated == 7 && entry_chunks(entry) == 2) begin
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
  check((status & rv("STATUS_CRITICAL")) != 0,
        $sformatf("pool critical after the two repacks, STATUS %0h", status));
  read_stat("STAT_REPACK_ABORTS", aborts_before);
  growth_repacks(growth_before);
  wr(8'd3, line_addr(363, 14), gen_line(DC_RANDOM));
  wait_idle();
  repeat (4000) @(posedge clk);
  read_stat("STAT_REPACK_ABORTS", aborts);
  check(aborts > aborts_before,
        $sformatf("REPACK_ABORTS up by %0d for a repack at critical", aborts - aborts_before));
  repeat (4000) @(posedge clk);
  growth_repacks(growth);
  check(growth == growth_before, "no repack of page 363 while critical");
  for (int l = 0; l < 64; l++) begin
    rd(8'(l), line_addr(363, l));
  end
  wait_idle();

  // discards free the pool and the repacks left waiting run once it is no longer critical
  for (longint unsigned p = 370; p < fillers; p++) begin
    page_command("CMD_KIND_DISCARD", p, 1);
    touched_pages.delete(p);
  end
  wait_quiet(8000);
  growth_repacks(growth);
  read_stat("STAT_RECLAIMS", reclaims);
  read_stat("STAT_REPACKS", repacks);
  check(growth - growth_before + (1 - unchanged) == 2,
        $sformatf("every growth repack ran after the discards, %0d since 363 deferred",
                  growth - growth_before));
  $display("crit_repack: REPACKS %0d, RECLAIMS %0d", repacks, reclaims);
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

// repacks that are not reclaims: growth repacks here, where no command runs
task automatic growth_repacks(output longint unsigned count);
  longint unsigned repacks;
  longint unsigned reclaims;
  read_stat("STAT_REPACKS", repacks);
  read_stat("STAT_RECLAIMS", reclaims);
  count = repacks - reclaims;
endtask
