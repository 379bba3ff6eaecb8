// Random reads over a footprint far larger than the host space that the metadata cache covers
// (4096 entries, 16 MiB). Every page holds one 256-byte burst of the image mix at a line group
// drawn for the page, and the reads go to those lines, so each read fetches a stored line.
task automatic test_perf_random_large();
  longint unsigned pages;
  int unsigned value;
  int unsigned group[];
  logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
  logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
  longint unsigned page;
  counters_t at_start;
  counters_t at_end;
  imc_probe_pkg::op_totals_t ops_start;
  int unsigned weights[DATA_CLASSES];
  weights = '{10, 30, 20, 15, 15, 10};
  pages = 32768;
  if ($value$plusargs("FOOTPRINT=%d", value)) begin
    pages = value;
  end
  check(pages <= host_pages, $sformatf("%0d host pages hold a footprint of %0d pages", host_pages,
                                       pages));
  perf_setup();

  // image
  group = new[pages];
  strbs = '1;
  for (longint unsigned p = 0; p < pages; p++) begin
    group[p] = tb_rand_range(15);
    for (int b = 0; b < MAX_BEATS; b++) begin
      beats[b] = gen_line(pick_class(weights));
    end
    touched_pages[p] = 1;
    throttle(96);
    host.push_write(8'(p % 64), line_addr(p, 4 * group[p]), 3, beats, strbs);
  end
  wait_quiet(4000);

  // single-line reads on 128 IDs
  dram.clear_counters();
  take_counters(at_start);
  ops_start = imc_probe_pkg::totals;
  host.clear_stats();
  for (int unsigned n = 0; n < txns; n++) begin
    page = tb_rand_range(32'(pages - 1));
    value = 4 * group[page] + tb_rand_range(3);
    throttle(250);
    host.push_read(8'(tb_rand_range(127)), line_addr(page, value), 0);
  end
  wait_quiet(2000);
  take_counters(at_end);
  print_counters("random_large", at_start, at_end);
  print_model_beats("random_large");
  report_ops("random_large", ops_start, at_start, at_end);
  report_share("random_large_lines_per_cycle", host.r_beats,
               host.last_r_cycle - host.first_r_cycle + 1);
  check(counter_delta(at_start, at_end, "STAT_XB_META_FILL") == dram.rd_beats[REG_META] &&
        counter_delta(at_start, at_end, "STAT_XB_META_WB") == dram.wr_beats[REG_META],
        "metadata beats of the counters equal the memory model's");
  $display("simulated cycles %0d", cycle);
endtask
