=============
Design review
=============

The plan was reviewed before design work began, by working concrete cases
through it: requests that meet on one line, page or block, full queues,
errors and resets in mid-operation, and the budgets recomputed. Each fault
below has a failing case, its severity, the fix now in the design, and the
test or run that covers it. The fixes are stated as rules in the
specification.

Review of the plan
==================

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - A raw line (code 8, an inflated line, or a uniform page with
       ``B`` = 8) is overwritten by a line that compresses to one bucket.
       The 8-byte encoding fits the slot and is written with 8 strobes, the
       code stays raw, and a later read returns the encoding followed by 56
       stale bytes.
     - high
     - A raw slot always receives the whole raw line with every strobe set.
       Compressed encodings go only into slots of 1 to 7 buckets.
     - planned: ``top_raw_slot_cycle``
   * - R2
     - A write W1 to a block is queued, a read R of one of its lines is
       queued behind it, and a younger write W2 to that block merges into
       W1. R then returns data written after it was accepted.
     - high
     - A queued write takes a merge only if no read of its block has
       entered the memory port since it was queued.
     - planned: ``mem_port_merge_order``, ``top_write_read_write``
   * - R3
     - A read waits behind a queued write to its block. Reads always go
       first and writes drain only at the high watermark, so under steady
       reads the write never issues and the read, its ID and its page
       hang.
     - high
     - A read blocked by a queued write makes that write and every older
       write to the block urgent, and urgent writes go ahead of reads.
       Writes also issue whenever no read can.
     - planned: ``top_raw_under_read_load`` with the completion watchdog
   * - R4
     - In a sequential sweep each line reaches the metadata cache before
       its page's fill returns, misses and replays: two ops per line, about
       0.54 lines per cycle for reads and 0.56 for writes, against 0.85.
     - high
     - A line whose page has a pending fill waits on that fill from
       allocation and issues no op. The next page's entry is prefetched
       when a stream passes the middle of a page.
     - planned: ``perf_seq_read``, ``perf_seq_write`` (ops per line
       reported)
   * - R5
     - With 10% growing writes, a full repack every 8 growths costs about
       9 beats per growth, 31% extra traffic at a 2:1 mix, and repacks
       push the compressor to 1.35 lines per cycle. Random or descending
       first writes repack a new page every eighth line.
     - high
     - Growth into the room at the end of a block. Repack gives each
       block's last line the rest of the block, keeps pages with zero
       lines uniform unless packed saves ``MODE_SLACK`` chunks, copies
       lines that stay compressed, keeps chunks before the first moved
       block, and runs on two engines.
     - planned: ``perf_growth``, ``perf_first_write_random``,
       ``perf_first_write_descending``
   * - R6
     - A 64-line offset scan is six compositions in series, about 5.2 ns
       at the slow corner, far beyond the two cycles of the read budget.
     - medium
     - The cache keeps the start cursor of each 8-line group beside the
       entry, so a read scans at most eight lines.
     - planned: layout timing run, ``perf_hit_latency``
   * - R7
     - Metadata traffic per host transaction is 6.25% on a read sweep in
       256-byte bursts but 12.5% on a write sweep over new pages, above
       the 8% limit.
     - medium
     - Metadata traffic is defined per host AXI transaction. The limit is
       met by the read sweep and by writes over a populated image, and the
       new-page write sweep is measured and reported against it.
     - planned: ``perf_seq_read``, ``perf_seq_overwrite``,
       ``perf_seq_write``
   * - R8
     - A partial write reads old data, a discard of the page completes,
       and the merged write then stores 56 old bytes, so discarded data
       becomes visible to a later read.
     - medium
     - Page commands are ordered with host requests as a write to all 64
       lines of the page.
     - planned: ``top_partial_vs_discard``
   * - R9
     - A metadata writeback after a repack fails and is only logged, so
       the next fill brings back an entry that points at freed chunks. A
       failed stack spill moves the stack top over stale pointers. A
       failed initialization write leaves a stale entry behind an open
       host port.
     - high
     - Writebacks stay in the writeback buffer, which answers lookups,
       until they get OKAY. The stack top moves only on OKAY. A failed
       initialization leaves the host port closed with a failed status.
     - planned: ``top_wb_error``, ``top_spill_error``,
       ``top_init_error``, each with the ownership check
   * - R10
     - A double-bit error in a dirty entry is reported but the way is
       later written back as valid, or zeroing the page frees a flipped
       pointer that another page owns.
     - high
     - The entry is written back poisoned (mode 7) and its page answers
       SLVERR until zeroed. Zeroing a poisoned page frees nothing and
       counts its pointers as lost. A double-bit error in a dirty way's tag
       is fatal.
     - planned: ``top_ecc_inject`` with eviction, refill, zeroing and the
       ownership check

No finding was set aside, and no requirement was eased.

Second review
=============

A second review worked the same kinds of cases through the fixed plan.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 35 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
   * - S1
     - A discard of a page whose older write waits for a chunk at the
       critical watermark waits for that write, which waits for the
       chunks that only the discard can free: deadlock.
     - high
     - Zero-page and discard commands supersede older writes that wait for
       space, and the writes of the same line queued behind them. Older
       reads are served, and the waiting writes are answered OKAY and
       dropped. Repack commands pass such writes.
     - specified; test planned
   * - S2
     - A page entry changes while its writeback is in flight. A retry of
       the old version after an error, or a second writeback racing the
       first, lands the old entry last.
     - high
     - At most one writeback per page is in flight. The buffer releases the
       entry at B only if it has not changed since. Otherwise, and after an
       error, only the newest version is sent.
     - specified; test planned
   * - S3
     - One line that cannot be read blocks every repack of its page, and
       its page's deferred lines fill the reallocation buffer.
     - high
     - After a failed retry the repack stores the line as the unreadable
       tag 6 and continues. Reads of the line give SLVERR until it is
       written whole.
     - specified; test planned
   * - S4
     - A repack write fails after the entry has been swapped and the old
       chunks freed, so lines are lost.
     - high
     - The entry is swapped and the old chunks freed only after every
       repack write returned OKAY. Otherwise the repack aborts with the
       page unchanged and is logged.
     - specified; test planned
   * - S5
     - When growth is spread over the page rather than at its end, repack
       traffic exceeds the 25% budget.
     - medium
     - A page that keeps exhausting its inflation blocks is repacked to
       uniform ``B`` = 8 while the pool is not low. The budget is
       recomputed with random growth positions.
     - specified; test planned
   * - S6
     - A refill of the free-chunk stack gets an error response, and the
       pointers from that read would be handed out.
     - high
     - After a failed retry the beat is skipped, its pointers are taken
       off the free count and counted as lost, and the error interrupt is
       raised. Pointers from a failed read are never used.
     - specified; test planned
