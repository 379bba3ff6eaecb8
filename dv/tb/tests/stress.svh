// random traffic under settings taken from plusargs, for combinations that the other tests
// leave out: memory latency and ready rates, host ready rates, footprint and mix, a small pool
// with its watermarks, page commands or resets during traffic, and pool read errors under
// write-only traffic, where every pool read is a repack read

function automatic int unsigned knob(input string name, input int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) begin
    return value;
  end
  return fallback;
endfunction

function automatic bit knob_given(input string name);
  int unsigned value;
  return $value$plusargs({name, "=%d"}, value);
endfunction

// kinds 0 to 2 are zero, discard and repack; +KINDS=1 leaves out repacks and +KINDS=2 issues
// only repacks
task automatic stress_command(input int unsigned kind, input longint unsigned page,
                              input longint unsigned count);
  string names[3];
  names = '{"CMD_KIND_ZERO", "CMD_KIND_DISCARD", "CMD_KIND_REPACK"};
  $display("stress: cycle %0d %s of %0d pages from 0x%0h", cycle, names[kind], count, page);
  page_command(names[kind], page, count);
  $display("stress: cycle %0d %s of page 0x%0h ended", cycle, names[kind], page);
endtask

// lines the block stored as unreadable, found in the table in memory once it is written back
task automatic mark_unreadable(input longint unsigned first, input longint unsigned pages,
                               output int unsigned found);
  imc_entry_t entry;
  imc_ref_model_pkg::slot_t slot;
  imc_ref_codec_pkg::ref_dec_t decoded;
  line_t block;
  int unsigned errors;
  int unsigned poisons;
  int unsigned refused;
  found = 0;
  refused = 0;
  for (longint unsigned page = first; page < first + pages; page++) begin
    entry = imc_entry_t'(dram.peek(meta_block + page));
    if (mode_poisoned(entry.mode)) begin
      continue;
    end
    for (int unsigned l = 0; l < LINES_PER_PAGE; l++) begin
      slot = imc_ref_model_pkg::line_slot(entry, l);
      if (!slot.stored || slot.raw) begin
        continue;
      end
      block = dram.peek(imc_ref_model_pkg::block_addr(entry, slot.block) >> 6);
      decoded = imc_ref_codec_pkg::decode(block, slot.bucket);
      if (decoded.unreadable) begin
        found++;
        imc_ref_model_pkg::mark_uncertain(page * LINES_PER_PAGE + l);
        lone_read(page, l, errors, poisons);
        if (errors == 1 && poisons == 1) begin
          refused++;
        end
      end
    end
  end
  check(refused == found, $sformatf("%0d of %0d unreadable lines answered SLVERR with RUSER",
                                    refused, found));
endtask

task automatic test_stress();
  traffic_t t;
  traffic_t errors_traffic;
  int unsigned rounds;
  int unsigned commands;
  int unsigned command_kinds;
  int unsigned resets;
  int unsigned read_errors;
  int unsigned poisons;
  int unsigned mix;
  int unsigned delay;
  int unsigned drain;
  int unsigned found;
  int unsigned kinds[$];
  longint unsigned pages[$];
  longint unsigned counts[$];
  int unsigned delays[$];
  longint unsigned repacks_before;
  longint unsigned repacks_after;
  longint unsigned unreadable_before;
  longint unsigned unreadable_after;
  logic [31:0] status;

  // pool and watermarks
  if (knob_given("LOW_WM") || knob_given("CRIT_WM") || knob_given("REPACK")) begin
    low_wm = knob("LOW_WM", 32'(low_wm));
    crit_wm = knob("CRIT_WM", 32'(crit_wm));
    repack_setting = knob("REPACK", repack_setting);
    bring_up();
  end

  // memory side
  dram.lat_min = knob("RD_LAT_MIN", dram.lat_min);
  dram.lat_max = knob("RD_LAT_MAX", dram.lat_max);
  dram.wlat_min = knob("WR_LAT_MIN", dram.wlat_min);
  dram.wlat_max = knob("WR_LAT_MAX", dram.wlat_max);
  dram.ar_ready_rate = knob("MEM_RATE", 100);
  dram.aw_ready_rate = dram.ar_ready_rate;
  dram.w_ready_rate = dram.ar_ready_rate;
  dram.r_valid_rate = dram.ar_ready_rate;
  dram.b_valid_rate = dram.ar_ready_rate;

  // host side
  host.r_ready_rate = knob("HOST_RATE", 100);
  host.b_ready_rate = host.r_ready_rate;
  host.w_rate = knob("HOST_W_RATE", 100);
  host.bound = knob("BOUND", 20000);
  drain = knob("DRAIN", 400000);

  // traffic shape
  t = default_traffic();
  t.page_lo = knob("PAGE_LO", 0);
  t.pages = knob("PAGES", 256);
  t.rd_pct = knob("RD_PCT", 50);
  t.partial_pct = knob("PARTIAL_PCT", 20);
  t.burst_pct = knob("BURST_PCT", 25);
  t.bad_pct = knob("BAD_PCT", 0);
  t.oob_pct = knob("OOB_PCT", 0);
  t.ids = knob("IDS", 64);
  t.max_out = knob("MAX_OUT", 128);
  mix = knob("MIX", 0);
  if (mix == 1) begin
    t.weights = '{5, 10, 10, 10, 50, 15};
  end else if (mix == 2) begin
    t.weights = '{40, 40, 10, 5, 0, 5};
  end
  rounds = knob("ROUNDS", 4);
  commands = knob("COMMANDS", 0);
  command_kinds = knob("KINDS", 0);
  resets = knob("RESETS", 0);
  read_errors = knob("RD_ERR", 0);
  poisons = knob("POISON_ERR", 0);
  $display("stress: pages %0d from %0d, pool %0d low %0d crit %0d, read latency %0d-%0d, write latency %0d-%0d, memory rate %0d, host rate %0d, %0d rounds of %0d, %0d commands a round, %0d resets",
           t.pages, t.page_lo, pool_chunks, low_wm, crit_wm, dram.lat_min, dram.lat_max,
           dram.wlat_min, dram.wlat_max, dram.ar_ready_rate, host.r_ready_rate, rounds,
           txns / rounds, commands, resets);

  for (int round = 0; round < rounds; round++) begin
    if (round < resets) begin
      // the reset is drawn ahead, because only one branch of the fork may draw
      delay = 500 + tb_rand_range(20000);
      fork
        begin
          fork
            traffic(t, txns / rounds);
            begin
              repeat (delay) @(posedge clk);
              assert_reset();
            end
          join_any
          disable fork;
        end
      join
      if (rst_n) begin
        assert_reset();
      end
      host.drop_all();
      release_reset();
      repeat (4) @(posedge clk);
      program_regions();
      apb_write("CTRL", rv("CTRL_ENABLE"));
      wait_init();
      traffic(t, txns / rounds / 4);
    end else if (commands != 0) begin
      kinds.delete();
      pages.delete();
      counts.delete();
      delays.delete();
      for (int c = 0; c < commands; c++) begin
        kinds.push_back(tb_rand_range(2));
        if (command_kinds == 1 && kinds[c] == 2) begin
          kinds[c] = c % 2;
        end
        if (command_kinds == 2) begin
          kinds[c] = 2;
        end
        pages.push_back(t.page_lo + tb_rand_range(32'(t.pages - 1)));
        counts.push_back(1 + tb_rand_range(3));
        if (pages[c] + counts[c] > t.page_lo + t.pages) begin
          counts[c] = t.page_lo + t.pages - pages[c];
        end
        delays.push_back(tb_rand_range(400));
      end
      fork
        traffic(t, txns / rounds);
        begin
          for (int c = 0; c < commands; c++) begin
            repeat (delays[c]) @(posedge clk);
            stress_command(kinds[c], pages[c], counts[c]);
          end
        end
      join
    end else begin
      traffic(t, txns / rounds);
    end
    wait_idle(drain);
    readback();
  end

  // pool read errors and poison while writes grow pages and queue repacks
  if (read_errors != 0 || poisons != 0) begin
    errors_traffic = t;
    errors_traffic.rd_pct = 0;
    errors_traffic.partial_pct = 0;
    errors_traffic.bad_pct = 0;
    errors_traffic.oob_pct = 0;
    errors_traffic.weights = '{10, 10, 10, 10, 50, 10};
    read_stat("STAT_REPACKS", repacks_before);
    read_stat("STAT_UNREADABLE", unreadable_before);
    host.allow_mem_errors = 1;
    if (read_errors != 0) begin
      dram.inject_region(0, REG_POOL, -1, read_errors);
    end
    if (poisons != 0) begin
      dram.inject_region(1, REG_POOL, -1, poisons);
    end
    traffic(errors_traffic, txns);
    wait_quiet(20000);
    dram.clear_rules();
    read_stat("STAT_REPACKS", repacks_after);
    read_stat("STAT_UNREADABLE", unreadable_after);
    $display("stress: %0d repacks and %0d unreadable lines under %0d read errors and %0d poisons",
             repacks_after - repacks_before, unreadable_after - unreadable_before,
             dram.rd_err_count, dram.rd_poison_count);
    check(repacks_after > repacks_before, "repacks ran while pool reads failed");
    check(dram.rd_err_count + dram.rd_poison_count != 0, "pool reads met errors");
  end

  apb_read("STATUS", status);
  check((status & rv("STATUS_FATAL")) == 0, $sformatf("STATUS 0x%0h without FATAL", status));

  // the table in memory and the ownership of chunks, where the host size leaves room to evict
  if (host_pages >= t.page_lo + t.pages + SWEEP_PAGES) begin
    evict_sweep(host_pages - SWEEP_PAGES, SWEEP_PAGES);
    if (read_errors != 0 || poisons != 0) begin
      mark_unreadable(t.page_lo, t.pages, found);
      check(found <= unreadable_after - unreadable_before,
            $sformatf("%0d unreadable lines in the table, UNREADABLE rose by %0d", found,
                      unreadable_after - unreadable_before));
    end
    meta_walk(1);
  end else begin
    check(read_errors == 0 && poisons == 0, "errors need a host size that leaves room to evict");
  end
  readback_at_end = 1;
endtask
