// lines of a page whose entry is being filled wait on that fill without a lookup of their own,
// so a cold page costs one miss and each line one hit, and a stream issues one op a line
task automatic test_pending_fill();
  logic [MAX_BEATS-1:0][DATA_W-1:0] beats;
  logic [MAX_BEATS-1:0][STRB_W-1:0] strbs;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned fills;
  longint unsigned fill_beats;
  longint unsigned stream_pages;
  wait_quiet(500);

  // one line misses and starts the fill; 32 cycles later, well inside the memory latency, the
  // other 63 lines arrive in bursts and each waits on that fill or finds the entry installed
  meta_counts(hits, misses, fills, fill_beats);
  rd(8'd0, line_addr(700, 0));
  repeat (32) @(posedge clk);
  rd(8'd1, line_addr(700, 1), 2);
  for (int l = 4; l < 64; l += 4) begin
    rd(8'(l), line_addr(700, l), 3);
  end
  wait_quiet(500);
  meta_expect("reads of one cold page", hits, misses, fills, fill_beats, 64, 1, 1);

  // the same with full writes, which may retry at the lookup while an update of the entry is
  // written, so only their misses are exact
  strbs = '1;
  meta_counts(hits, misses, fills, fill_beats);
  wr(8'd0, line_addr(720, 0), line_of_size(2));
  repeat (32) @(posedge clk);
  for (int l = 1; l < 64; l++) begin
    wr(8'(l), line_addr(720, l), line_of_size(2));
  end
  wait_quiet(500);
  meta_expect("writes of one cold page", hits, misses, fills, fill_beats, 64, 1, 0);

  // sequential streams over cold pages in 256-byte bursts with nothing between them: lines that
  // reach the block before the first miss of their page is known may miss as well, so at most
  // eight lookups a page go beyond one a line
  stream_pages = 8;
  meta_counts(hits, misses, fills, fill_beats);
  for (longint unsigned p = 1000; p < 1000 + stream_pages; p++) begin
    for (int l = 0; l < 64; l += 4) begin
      throttle(200);
      rd(8'(l), line_addr(p, l), 3);
    end
  end
  wait_quiet(1000);
  meta_bound("read stream", hits, misses, fills, fill_beats, stream_pages, 1);
  meta_counts(hits, misses, fills, fill_beats);
  for (longint unsigned p = 1100; p < 1100 + stream_pages; p++) begin
    touched_pages[p] = 1;
    for (int l = 0; l < 64; l += 4) begin
      for (int b = 0; b < MAX_BEATS; b++) begin
        beats[b] = line_of_size(1 + b);
      end
      throttle(200);
      host.push_write(8'(l), line_addr(p, l), 3, beats, strbs);
    end
  end
  wait_quiet(1000);
  meta_bound("write stream", hits, misses, fills, fill_beats, stream_pages, 0);
  readback_at_end = 1;
endtask

task automatic meta_counts(output longint unsigned hits, output longint unsigned misses,
                           output longint unsigned fills, output longint unsigned fill_beats);
  read_stat("STAT_META_HITS", hits);
  read_stat("STAT_META_MISSES", misses);
  read_stat("STAT_META_FILLS", fills);
  read_stat("STAT_XB_META_FILL", fill_beats);
endtask

// one cold page: exact misses, one demand fill, and the prefetches that its line 0 and line 32
// may start (pages P + 3 and P + 2)
task automatic meta_expect(input string what, input longint unsigned hits_before,
                           input longint unsigned misses_before,
                           input longint unsigned fills_before,
                           input longint unsigned beats_before, input longint unsigned lines,
                           input longint unsigned misses_expected, input bit hits_exact);
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned fills;
  longint unsigned fill_beats;
  meta_counts(hits, misses, fills, fill_beats);
  $display("pending_fill: %s: META_HITS %0d, META_MISSES %0d, META_FILLS %0d, XB_META_FILL %0d",
           what, hits - hits_before, misses - misses_before, fills - fills_before,
           fill_beats - beats_before);
  check(misses - misses_before == misses_expected,
        $sformatf("%s: META_MISSES %0d, expected %0d", what, misses - misses_before,
                  misses_expected));
  if (hits_exact) begin
    check(hits - hits_before == lines, $sformatf("%s: META_HITS %0d, expected %0d", what,
                                                 hits - hits_before, lines));
  end else begin
    check(hits - hits_before >= lines, $sformatf("%s: META_HITS %0d, at least %0d", what,
                                                 hits - hits_before, lines));
  end
  check(fills - fills_before >= 1 && fills - fills_before <= 3 &&
        fill_beats - beats_before >= fills - fills_before,
        $sformatf("%s: META_FILLS %0d within one demand fill and two prefetches, %0d fill beats",
                  what, fills - fills_before, fill_beats - beats_before));
endtask

// a stream over cold pages: one hit a line at least, at most eight misses a page, at most eight
// lookups a page beyond one a line for reads, and a fill for every page plus prefetches of up to
// three pages past the stream
task automatic meta_bound(input string what, input longint unsigned hits_before,
                          input longint unsigned misses_before,
                          input longint unsigned fills_before,
                          input longint unsigned beats_before, input longint unsigned pages,
                          input bit reads);
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned fills;
  longint unsigned fill_beats;
  longint unsigned lines;
  meta_counts(hits, misses, fills, fill_beats);
  lines = 64 * pages;
  hits -= hits_before;
  misses -= misses_before;
  $display("pending_fill: %s: META_HITS %0d, META_MISSES %0d, META_FILLS %0d, XB_META_FILL %0d",
           what, hits, misses, fills - fills_before, fill_beats - beats_before);
  check(hits >= lines, $sformatf("%s: META_HITS %0d, at least %0d", what, hits, lines));
  check(misses <= 8 * pages, $sformatf("%s: META_MISSES %0d over %0d cold pages, at most %0d",
                                       what, misses, pages, 8 * pages));
  if (reads) begin
    check(hits + misses <= lines + 8 * pages,
          $sformatf("%s: %0d lookups for %0d lines, at most %0d", what, hits + misses, lines,
                    lines + 8 * pages));
  end
  check(fills - fills_before >= pages && fills - fills_before <= pages + 3 &&
        fill_beats - beats_before >= fills - fills_before,
        $sformatf("%s: META_FILLS %0d for %0d pages and prefetches up to three past them, %0d %s",
                  what, fills - fills_before, pages, fill_beats - beats_before, "fill beats"));
endtask
