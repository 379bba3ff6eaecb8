// The near stream rule of one bank with a page looked up again before it would leave the table
// of the last four. The repeated lookup keeps the page, so its line 32 prefetches the pages two
// and three ahead. Without the repeat the page has left the table and nothing is prefetched.
task automatic prefetch_near_round(input longint unsigned page, input bit refresh,
                                   input longint unsigned expected);
  longint unsigned others[8];
  longint unsigned hits;
  longint unsigned misses;
  longint unsigned fills;
  longint unsigned fill_beats;
  longint unsigned hits_after;
  longint unsigned misses_after;
  longint unsigned fills_after;
  longint unsigned beats_after;

  // pages of the same bank in other sets, all cached through line 1
  for (int k = 0; k < 8; k++) begin
    others[k] = page + 8 * (k + 1);
  end
  rd(8'd0, line_addr(page, 1));
  wait_quiet(500);
  foreach (others[k]) begin
    rd(8'd0, line_addr(others[k], 1));
    wait_quiet(500);
  end

  // the last four lookups of the bank are others[4] to others[7]
  for (int k = 4; k < 8; k++) begin
    rd(8'd0, line_addr(others[k], 1));
    wait_quiet(200);
  end

  // page, then three others; the page again if asked, then a fourth other
  meta_counts(hits, misses, fills, fill_beats);
  rd(8'd0, line_addr(page, 2));
  wait_quiet(200);
  for (int k = 0; k < 3; k++) begin
    rd(8'd0, line_addr(others[k], 2));
    wait_quiet(200);
  end
  if (refresh) begin
    rd(8'd0, line_addr(page, 3));
    wait_quiet(200);
  end
  rd(8'd0, line_addr(others[3], 2));
  wait_quiet(200);
  rd(8'd0, line_addr(page, 32));
  wait_quiet(1000);
  meta_counts(hits_after, misses_after, fills_after, beats_after);
  $display("prefetch_refresh: page %0d, repeat %0d: META_MISSES %0d, META_FILLS %0d, XB_META_FILL %0d",
           page, refresh, misses_after - misses, fills_after - fills, beats_after - fill_beats);
  check(misses_after == misses, $sformatf("page %0d: every lookup hits, META_MISSES %0d", page,
                                          misses_after - misses));
  check(fills_after - fills == expected && beats_after - fill_beats == expected,
        $sformatf("page %0d, repeat %0d: META_FILLS %0d and XB_META_FILL %0d, expected %0d",
                  page, refresh, fills_after - fills, beats_after - fill_beats, expected));

  // the prefetched entries are then hits
  if (expected != 0) begin
    meta_counts(hits, misses, fills, fill_beats);
    rd(8'd0, line_addr(page + 2, 5));
    rd(8'd1, line_addr(page + 3, 5));
    wait_quiet(500);
    meta_counts(hits_after, misses_after, fills_after, beats_after);
    check(misses_after == misses && fills_after == fills,
          $sformatf("pages %0d and %0d found cached: META_MISSES %0d, META_FILLS %0d", page + 2,
                    page + 3, misses_after - misses, fills_after - fills));
  end
endtask

task automatic test_prefetch_refresh();
  // banks 0 and 1, repeated lookup first, then the same pattern without it
  prefetch_near_round(3000, 1, 2);
  prefetch_near_round(4001, 1, 2);
  prefetch_near_round(5000, 0, 0);
  prefetch_near_round(6001, 0, 0);
endtask
