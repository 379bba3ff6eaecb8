// Hits of line 0 and line 32 of pages that belong to no stream. Each entry is brought in through
// another line of the same half, and no page next to these is touched, so no hit may prefetch.
task automatic test_prefetch_random();
  longint unsigned base;
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned fills;
  longint unsigned fill_beats;
  longint unsigned hits_after;
  longint unsigned misses_after;
  longint unsigned fills_after;
  longint unsigned beats_after;
  base = 2000;

  // entries cached through lines that start no prefetch
  for (int k = 0; k < 64; k++) begin
    throttle(64);
    rd(8'(k), line_addr(base + 8 * k, 5));
    rd(8'(64 + k), line_addr(base + 8 * k + 4, 40));
  end
  wait_quiet(1000);

  // lone hits of line 0 and line 32
  meta_counts(hits, misses, fills, fill_beats);
  for (int k = 0; k < 64; k++) begin
    throttle(64);
    rd(8'(k), line_addr(base + 8 * k, 0));
    rd(8'(64 + k), line_addr(base + 8 * k + 4, 32));
  end
  wait_quiet(2000);
  meta_counts(hits_after, misses_after, fills_after, beats_after);
  $display("prefetch_random: META_HITS %0d, META_MISSES %0d, META_FILLS %0d, XB_META_FILL %0d",
           hits_after - hits, misses_after - misses, fills_after - fills, beats_after - fill_beats);
  check(misses_after == misses && hits_after - hits >= 128,
        $sformatf("128 reads hit their cached entries: META_HITS %0d, META_MISSES %0d",
                  hits_after - hits, misses_after - misses));
  check(fills_after == fills && beats_after == fill_beats,
        $sformatf("no prefetch from hits outside a stream: META_FILLS %0d, XB_META_FILL %0d",
                  fills_after - fills, beats_after - fill_beats));
endtask
