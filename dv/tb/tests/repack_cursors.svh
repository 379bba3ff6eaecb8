// lines read through the group cursors a repack swap leaves, then through those of a fresh fill
task automatic test_repack_cursors();
  int unsigned weights[DATA_CLASSES];
  longint unsigned repacks;
  longint unsigned value;
  weights = '{0, 40, 20, 20, 10, 10};
  fill_pages(320, 4, weights, 16);
  weights = '{35, 40, 10, 10, 0, 5};
  fill_pages(324, 4, weights, 16);
  wait_idle();
  read_stat("STAT_REPACKS", repacks);

  // raw rewrites of nine early lines that are not raw use up the inflation blocks, so every
  // page is repacked
  for (longint unsigned page = 320; page < 328; page++) begin
    int unsigned rewrites;
    rewrites = 0;
    for (int l = 0; l < 64 && rewrites < 9; l += 2) begin
      if (imc_ref_model_pkg::size_of(imc_ref_model_pkg::read_line(page * 64 + l)) < 8) begin
        wr(8'(l), line_addr(page, l), gen_line(DC_RANDOM));
        wait_idle();
        rewrites++;
      end
    end
  end
  wait_quiet(5000);
  read_stat("STAT_REPACKS", value);
  check(value >= repacks + 8, $sformatf("REPACKS rose by %0d for 8 pages", value - repacks));

  // every line through the swapped cursors, then through a refill
  for (int pass = 0; pass < 2; pass++) begin
    for (longint unsigned page = 320; page < 328; page++) begin
      for (int l = 0; l < 64; l++) begin
        throttle(64);
        rd(8'(l), line_addr(page, l));
      end
    end
    wait_idle();
    if (pass == 0) begin
      evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    end
  end

  // in-place writes, growth and shrinking in every group after the refill
  for (longint unsigned page = 320; page < 328; page++) begin
    for (int l = 3; l < 64; l += 8) begin
      wr(8'(l), line_addr(page, l), gen_line(data_class_e'(tb_rand_range(5))));
      wait_idle();
      rd(8'(l), line_addr(page, l));
      rd(8'(l + 1), line_addr(page, (l + 1) % 64));
    end
  end
  wait_idle();
  readback_at_end = 1;
  walk_at_end = 1;
endtask
