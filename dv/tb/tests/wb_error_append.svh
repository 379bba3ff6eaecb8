// a page's entry changes while its writeback is in flight and that writeback gets SLVERR
task automatic test_wb_error_append();
  int unsigned weights[DATA_CLASSES];
  int unsigned failed_before;
  int unsigned next_line[longint unsigned];
  longint unsigned page;
  weights = '{0, 60, 20, 20, 0, 0};
  for (page = 330; page < 338; page++) begin
    for (int l = 0; l < 24; l++) begin
      wr(8'(l), line_addr(page, l), gen_line(pick_class(weights)));
    end
    next_line[page] = 24;
  end
  wait_quiet(1000);
  clear_errors();
  failed_before = dram.wr_err_count;

  // half the metadata writes fail while the sweep evicts the pages and appends go on
  dram.inject_region(2, REG_META, 400, 500);
  fork
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES / 2);
    begin
      for (int round = 0; round < 40; round++) begin
        repeat (100 + tb_rand_range(400)) @(posedge clk);
        page = 330 + tb_rand_range(7);
        if (next_line[page] < 64) begin
          wr(8'(next_line[page]), line_addr(page, next_line[page]),
             gen_line(pick_class(weights)));
          next_line[page]++;
        end
      end
    end
  join
  wait_quiet(2000);
  dram.clear_rules();
  check(dram.wr_err_count > failed_before,
        $sformatf("%0d metadata writebacks failed", dram.wr_err_count - failed_before));
  expect_cause("IRQ_META_WB_ERR");

  // the newest entry must be the one that lands: read after eviction and refill
  evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
  meta_walk(1);
  for (page = 330; page < 338; page++) begin
    for (int l = 0; l < 64; l++) begin
      throttle(64);
      rd(8'(l), line_addr(page, l));
    end
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
