// The recent-page table of a bank holds the last four pages looked up. Pages A to E of bank 0 are
// looked up in the lower half in the order A, B, C, D, A, E, so A stays recent and B is the one
// dropped. A lone hit of line 32 of a page prefetches the pages two and three ahead only when
// the page is recent, which the fills show.

// one read alone, then the fills it started
task automatic lru_probe(input string name, input longint unsigned page,
                         input longint unsigned fills_expected);
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned fills;
  longint unsigned fill_beats;
  longint unsigned hits_after;
  longint unsigned misses_after;
  longint unsigned fills_after;
  longint unsigned beats_after;
  meta_counts(hits, misses, fills, fill_beats);
  rd(8'd3, line_addr(page, 32));
  wait_quiet(1500);
  meta_counts(hits_after, misses_after, fills_after, beats_after);
  $display("prefetch_recent_lru: line 32 of %s (page %0d): META_HITS +%0d, META_MISSES +%0d, META_FILLS +%0d, XB_META_FILL +%0d",
           name, page, hits_after - hits, misses_after - misses, fills_after - fills,
           beats_after - fill_beats);
  check(misses_after == misses && hits_after == hits + 1,
        $sformatf("line 32 of %s hits its cached entry: META_HITS +%0d, META_MISSES +%0d", name,
                  hits_after - hits, misses_after - misses));
  check(fills_after == fills + fills_expected && beats_after == fill_beats + fills_expected,
        $sformatf("line 32 of %s prefetches %0d pages: META_FILLS +%0d, XB_META_FILL +%0d", name,
                  fills_expected, fills_after - fills, beats_after - fill_beats));
endtask

task automatic test_prefetch_recent_lru();
  longint unsigned pages[9];
  longint unsigned order[6];
  for (int k = 0; k < 9; k++) begin
    pages[k] = 3000 + 16 * k;
  end

  // A to E cached, then F to I fill the table
  foreach (pages[k]) begin
    rd(8'(k), line_addr(pages[k], 5));
    wait_quiet(300);
  end

  // A, B, C, D, A, E, each a hit of line 5
  order = '{0, 1, 2, 3, 0, 4};
  foreach (order[n]) begin
    rd(8'(n), line_addr(pages[order[n]], 5));
    wait_quiet(100);
  end

  // C is recent whatever the policy; B is not, A is
  lru_probe("C", pages[2], 2);
  lru_probe("B", pages[1], 0);
  lru_probe("A", pages[0], 2);
endtask
