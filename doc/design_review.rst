=============
Design review
=============

The plan was reviewed before design work began, by working concrete cases
through it: requests that meet on one line, page or block, full queues,
errors and resets in mid-operation, and the budgets recomputed. Each fault
below has a failing case, its severity, the fix now in the design, and the
test or run that covers it. The fixes are stated as rules in the
specification. Figures in a failing case were measured on the plan or on
the RTL before its fix, and record the fault only.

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
     - ``growth`` (raw slots rewritten with one-bucket lines and read
       back)
   * - R2
     - A write W1 to a block is queued, a read R of one of its lines is
       queued behind it, and a younger write W2 to that block merges into
       W1. R then returns data written after it was accepted.
     - high
     - A queued write takes a merge only if no read of its block has
       entered the memory port since it was queued.
     - ``mem_port_s1``, ``mem_port_s2`` (no merge past a read)
   * - R3
     - A read waits behind a queued write to its block. Reads always go
       first and writes drain only at the high watermark, so under steady
       reads the write never issues and the read, its ID and its page
       hang.
     - high
     - A read blocked by a queued write makes that write and every older
       write to the block urgent, and urgent writes go ahead of reads.
       Writes also issue whenever no read can.
     - ``raw_after_write`` with a completion bound of 5000 cycles
   * - R4
     - In a sequential sweep each line reaches the metadata cache before
       its page's fill returns, misses and replays: two ops per line, about
       0.54 lines per cycle for reads and 0.56 for writes, against 0.85.
     - high
     - A line whose page has a pending fill waits on that fill from
       allocation and issues no op. The next page's entry is prefetched
       when a stream passes the middle of a page.
     - ``pending_fill`` checks the rule from the counters: one miss and
       64 hits for a cold page whose lines arrive during its fill, and at
       most eight misses a page in read and write streams. ``perf_sweep``
       checks the lines per cycle of the read and new-page write sweeps
       against 0.85 and prints their ops per line, which have no target.
   * - R5
     - With 10% growing writes, a full repack every 8 growths costs about
       9 beats per growth, 31% extra traffic at a 2:1 mix, and repacks
       push the compressor to 1.35 lines per cycle. Random or descending
       first writes repack a new page every eighth line.
     - high
     - Growth into the room at the end of a block. Repack gives each
       block's last line the rest of the block, keeps pages with zero
       lines uniform unless packed saves ``MODE_SLACK`` chunks, copies
       lines that stay compressed, keeps every chunk whose lines all keep
       their place, and runs on two engines.
     - ``perf_growth`` and ``perf_growth_steady`` (``make test``) and
       ``perf_growth_long`` (``make perf``): 10% of writes grow at random
       positions across every page, with throughput and extra traffic
       checked against their targets. ``perf_growth_steady`` also
       requires at least one repack a page in its window.
   * - R6
     - A 64-line offset scan is six compositions in series, about 5.2 ns
       at the slow corner, far beyond the two cycles of the read budget.
     - medium
     - The cache keeps the start cursor of each 8-line group beside the
       entry, so a read scans at most eight lines.
     - ``perf_latency``. The timing at layout is not a test.
   * - R7
     - Metadata traffic per host transaction is 6.25% on a read sweep in
       256-byte bursts but 12.5% on a write sweep over new pages, above
       the 8% limit.
     - medium
     - Metadata traffic is defined per host AXI transaction. The new-page
       write sweep is measured and reported against the limit.
     - ``perf_sweep`` checks the metadata traffic of its read, new-page
       and overwrite sweeps against 0.08, and ``perf_sweep_fit`` that of
       an overwrite whose lines fit their slots. ``perf_sweep`` is listed
       in ``dv/known_failures.list`` because the new-page and overwrite
       sweeps exceed the limit and the overwrite sweep misses its rate.
   * - R8
     - A partial write reads old data, a discard of the page completes,
       and the merged write then stores 56 old bytes, so discarded data
       becomes visible to a later read.
     - medium
     - Page commands are ordered with host requests as a write to all 64
       lines of the page.
     - ``partial_vs_discard``; ``commands`` at random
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
     - ``meta_wb_error``, ``spill_error`` (each with the metadata walk
       and the ownership check), ``init_error``, ``init_fail``
   * - R10
     - A double-bit error in a dirty entry is reported but the way is
       later written back as valid, or zeroing the page frees a flipped
       pointer that another page owns.
     - high
     - The entry is written back poisoned (mode 7) and its page answers
       SLVERR until zeroed. Zeroing a poisoned page frees nothing and
       counts its pointers as lost. A double-bit error in a dirty way's tag
       is fatal.
     - ``ecc_inject``. ``tag_flip_refill`` and ``tag_flip_refill_hold_b``
       aim two flips at the tag of a dirty way brought back from the
       writeback buffer and check ``FATAL_TAG`` when ``STATUS.FATAL`` is
       raised. They also pass when the way was clean and no fatal error
       is raised, so the fatal case is not required to occur.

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
     - built; ``crit_discard``
   * - S2
     - A page entry changes while its writeback is in flight. A retry of
       the old version after an error, or a second writeback racing the
       first, lands the old entry last.
     - high
     - At most one writeback per page is in flight. The buffer releases the
       entry at B only if it has not changed since. Otherwise, and after an
       error, only the newest version is sent.
     - built; ``wb_error_append``
   * - S3
     - One line that cannot be read blocks every repack of its page, and
       its page's deferred lines fill the reallocation buffer.
     - high
     - After a failed retry the repack stores the line as the unreadable
       tag 6 and continues. Reads of the line give SLVERR until it is
       written whole.
     - built; ``repack_read_error``
   * - S4
     - A repack write fails after the entry has been swapped and the old
       chunks freed, so lines are lost.
     - high
     - The entry is swapped and the old chunks freed only after every
       repack write returned OKAY. Otherwise the repack aborts with the
       page unchanged and is logged.
     - built; ``repack_write_error``
   * - S5
     - When growth is spread over the page rather than at its end, repack
       traffic exceeds the 25% budget.
     - medium
     - A page that keeps exhausting its inflation blocks is repacked to
       uniform ``B`` = 8 while the pool is not low. The budget is
       recomputed with random growth positions.
     - ``perf_growth``, ``perf_growth_steady`` and ``perf_growth_long``
       (growth at random positions in every page)
   * - S6
     - A refill of the free-chunk stack gets an error response, and the
       pointers from that read would be handed out.
     - high
     - After a failed retry the beat is skipped, its pointers are taken
       off the free count and counted as lost, and the error interrupt is
       raised. Pointers from a failed read are never used.
     - built; ``refill_error``

Memory-port order
=================

The memory port's order mechanism was replaced (exact conflicts through a
table of outstanding IDs, queues that issue out of order, write chains). The
new scheme was reviewed in the same way before its RTL was fixed. The direct
read path (M7 to M9) was added later and worked through the same kind of
cases.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - M1
     - A read pushed in the cycle in which the queued write it depends on
       issues keeps a dependency that nothing clears, and its host read
       hangs. A write chained behind a write that issues in the cycle it is
       placed hangs in the same way.
     - high
     - A dependency on a slot that issues in the same cycle is not taken.
       The younger request then finds the issued write in the outstanding
       table.
     - ``mem_port_s1``, ``mem_port_s2``, ``sva_mem_order_s1``,
       ``sva_mem_order_s2`` at random. No directed case aims at the cycle.
   * - M2
     - Host writes fill the write queue while the metadata writeback retry
       or a repack write, made in answer to a memory response, waits for
       room behind them.
     - high
     - Two of the 64 slots are kept for metadata and repack writes. Other
       clients are not granted once the queue is within two of them, so
       their writes wait at the client and never hold the entry stage, and
       a drain starts.
     - ``mem_port_s1``, ``mem_port_s2`` (host writes fill the queue while
       AW is held, and a metadata write is still taken)
   * - M3
     - A read pushed while the write in the entry stage merges, or waits
       for room, has no defined dependency, and can pass that write.
     - high
     - The read depends on the slot that the write lands in (the merge
       target or the slot it takes later), and that slot is made urgent
       when it is written.
     - ``mem_port_s1`` and ``mem_port_s2`` (no merge past a read, and at
       random), ``sva_mem_order_s1`` and ``sva_mem_order_s2``
       (``a_no_merge_past_read``)
   * - M4
     - An ID whose entry is cleared in one cycle is issued again at the same
       edge, and the clear drops the new transaction from the table.
     - medium
     - None needed. A freed ID is offered again two cycles after its clear
       at the earliest, and a set wins over a clear in the table.
     - ``imc_mem_otab`` assertions in every simulation that holds the
       memory port
   * - M5
     - The pick and check stages add a cycle to every read, and the added
       read latency on a metadata hit is already over its limit.
     - medium
     - A host read with no dependency that finds no other read offered goes
       into the check stage in the cycle it is pushed.
     - ``perf_latency``
   * - M6
     - A non-urgent write held by the read-first rule sits in the only write
       check stage while an urgent write waits to be picked.
     - low
     - The write check stage turns over every cycle, and non-urgent writes
       are picked only when they may go.
     - ``mem_port_s1``, ``mem_port_s2`` (urgency case)
   * - M7
     - With the check-stage bypass an idle port still takes two cycles from
       a host read request to AR, where the latency budget has one.
     - medium
     - A host read whose hash bucket of queued and outstanding writes is
       empty, that meets no write in the entry stage and finds the read
       check stage empty, is loaded into the AR register in its arrival
       cycle and takes no queue entry.
     - ``perf_latency``, ``mem_port_s1``, ``mem_port_s2`` (idle reads reach
       AR one cycle after the request)
   * - M8
     - A write placed in the cycle in which a read of its block arrives is
       not yet counted, and a write that issues in that cycle has left the
       queue, so a direct read could pass either.
     - high
     - The write in the entry stage is compared exactly with the read. A
       write is counted from its slot allocation to its B, so it is counted
       while it issues and while it is outstanding.
     - ``mem_port_s1``, ``mem_port_s2`` (a write and a read of one block in
       one cycle, and at random), ``mem_order bmc``, ``mem_order prove``
       (the filter count, for every depth), ``sva_mem_order_s1``,
       ``sva_mem_order_s2``
   * - M9
     - A read whose bucket holds only a write to another block would wait
       for that write's B if the bucket decided it.
     - medium
     - A busy bucket only sends the read the queued way, where the exact
       compares decide.
     - ``mem_port_s1``, ``mem_port_s2`` (a read of another block of the
       bucket passes an unanswered write)

Stream prefetch
===============

The prefetch distance of the plan was changed after the sweeps were
measured on the RTL. The case below was worked through the bank pipeline
and the MSHRs with the memory latencies of the requirements, and the fix
was measured with ``perf_sweep``.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - P1
     - A sequential stream at one line per cycle. The hit of line 32
       prefetches the next page, whose first line comes 32 cycles later,
       while a fill takes up to 120 cycles in the memory and about 30 in
       the block. Every page's lines therefore find no entry, the lines
       already allocated issue and miss, and the sweeps reach 0.540
       (reads from a cold cache) and 0.424 (writes to new pages) lines per
       cycle, with 52 and 27 misses per fill.
     - high
     - A hit of line 0 prefetches the page three ahead, which the stream
       reaches 192 cycles later, and a hit of line 32 the page two ahead,
       which covers the start of a stream. W4 later limited both to
       streams and added page P + 3 to the hit of line 32.
     - ``perf_sweep`` (lines per cycle of both sweeps against 0.85, with
       their misses and lookups per line printed); ``pending_fill`` (at
       most eight misses a page in streams over cold pages)

Reclaim
=======

Reclaim was added to the specification after the second review and was
reviewed from the requirements and the specification alone, before its
RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - RC1
     - The pool is low and every placed write re-adds its page to the
       candidates. Page G uses up its inflation blocks and defers, but
       each idle engine takes a reclaim instead of G's growth repack. The
       reallocation buffer fills and every write that must be deferred
       waits without bound.
     - high
     - An engine takes a reclaim only when no repack command waits, the
       deferral and background queues are empty and no page with deferred
       lines waits for an engine.
     - ``reclaim_deferral`` (a page defers while eight reclaims are due;
       at most four reclaims end before its growth repack)
   * - RC2
     - A page that a reclaim cannot improve (chunk 0 full and one inflated
       line in chunk 7, which the tight layout also needs two chunks for) is
       re-added at every write and repacked again each time, with its reads
       and a lock in front of the page's requests.
     - medium
     - A page whose reclaim gave back no chunk is not a candidate again
       until its entry is replaced by another repack or zeroed by a command
       (eight such pages are remembered).
     - ``reclaim_no_gain`` (a remembered page is not read again, the ninth
       pushes out the first, and a repack command and a zero-page command
       make pages candidates again)
   * - RC3
     - A page is poisoned while it waits in the table, and its reclaim reads
       and frees chunks through untrusted pointers, so a chunk of another
       page is handed out again.
     - high
     - A reclaim of a poisoned page ends at its first read with nothing
       written or freed and counts in ``REPACK_ABORTS``. A failed fill ends
       the reclaim in the same way (RC7).
     - ``reclaim_poisoned`` (the poisoned entry is neither written nor
       freed, and its pointers are counted lost when it is zeroed)
   * - RC4
     - Reclaim stops as soon as the pool is no longer low, so under steady
       allocation the pool crosses ``LOW_WM`` for every chunk taken, and an
       OS agent that discards on each ``LOW_WM`` cause discards far more
       than it would without reclaim.
     - low
     - Reclaim goes on until ``FREE_COUNT`` is at least ``LOW_WM + 16``.
     - ``reclaim`` (six reclaims from ``LOW_WM - 1`` to ``LOW_WM + 17``
       with two candidates left, and none above the margin)
   * - RC5
     - Found by ``crit_repack``. The tight layout aligns raw lines to
       blocks, so the reclaim of a page with inflated lines can need more
       chunks than the page holds. Reclaims at 34 and 33 free chunks each
       took one chunk net and left the pool at ``CRIT_WM``, where the
       test's writes waited.
     - high
     - A reclaim whose layout needs at least as many chunks as the page
       holds is skipped before it takes a chunk. It writes and swaps
       nothing, counts in none of ``REPACKS``, ``RECLAIMS`` and
       ``REPACK_ABORTS``, and its page joins the pages that gave back no
       chunk.
     - ``crit_repack``
   * - RC6
     - A repack command on a page it cannot improve keeps every chunk,
       writes nothing, swaps in an equal entry and counts in ``REPACKS``,
       so software cannot tell it from a repack that changed the page.
     - low
     - A tight repack that would take no new chunk and free no old one is
       skipped, and the command sets ``CMD_STATUS.SKIPPED``.
     - ``repack_command``
   * - RC7
     - The metadata fill of a repack read fails on every try. The engine
       sleeps on the fill, reissues its read and misses again without
       bound, holding the page lock and its engine, and a repack command
       never ends.
     - high
     - A failed fill ends the repack with the page unchanged. It counts in
       ``REPACK_ABORTS``, is not restarted by its engine, and a command
       reports the page with ``CMD_STATUS.ERROR``.
     - ``reclaim_poisoned`` (every fill of a candidate's entry fails; its
       reclaim ends with ``REPACK_ABORTS`` and the others go on, and a
       repack command on the page ends with ``CMD_STATUS.ERROR``, its own
       lookup meeting the failed fill); ``repack_fill_error`` (the
       command's lookup hits, the entry is pushed out while both engines
       run growth repacks, and the repack's reads meet the failed fill)
   * - RC8
     - Found by reasoning from the specification. Both engines hold growth
       repacks that ended for lack of chunks and wait for the pool to leave
       critical. A repack command waits for an engine without bound, and
       while it is busy software's discards and zero-page commands are
       refused, so nothing can free a chunk.
     - high
     - An engine that waits at critical gives its repack up when a repack
       command or a reclaim waits for an engine. The page keeps its
       deferred lines and is found again from the reallocation buffer.
     - ``crit_command`` (both engines' growth repacks end for lack of
       chunks, a repack command then ends DONE, the discard of the filler
       pages is accepted and both growth repacks finish)

MSHR waits and stream prefetch
==============================

The answer to a miss that finds every MSHR busy, and the prefetch trigger,
were reviewed again after the performance runs showed their cost at
footprints larger than the cache. The cases below were worked through the
bank pipeline, the MSHRs and the host port's issue before the RTL was
changed.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - W1
     - Every MSHR is busy and a host read misses. It is answered
       ``ANS_RETRY``, replays at once and misses again until an MSHR
       frees. In ``perf_sweep`` two phases answer 17,967 and 18,067
       retries for 41,984 and 48,973 read lines (1.65 and 1.76 read ops a
       line), and the replays take op-port slots from hits.
     - medium
     - Such an op is answered ``ANS_FULL`` and sleeps until a wake names
       it. It issues no op while it waits.
     - ``meta_cache_full_s8``; ``mshr_full`` (some ops answered
       ``ANS_FULL`` while every MSHR is busy, RETRY answers at most 1% of
       ops, at most four ops a line)
   * - W2
     - A woken op needs several cycles to reach its bank. A younger op
       that misses in the meantime, or a prefetch, takes the free MSHR,
       and the woken op is refused again. Nothing bounds how often this
       repeats, so a host read can wait without end.
     - high
     - Refused ops are queued in the order of their refusal. The oldest
       is woken once more MSHRs are free than are kept, and one is kept
       for it alone. While an op is queued, no other miss and no prefetch
       allocates, and none takes a kept MSHR.
     - ``meta_cache_full_s8`` (refusal order, wake order and a completion
       bound with every MSHR busy)
   * - W3
     - The refusal is known at the tag compare, but the answer
       ``ANS_FULL`` leaves the layout three cycles later. A wake of the
       oldest queued op sent from the queue at once reaches the tracker
       before its answer, so the tracker then sleeps without end and its
       MSHR is kept for nothing.
     - high
     - The wake is delayed so that it never comes before the answer, and
       a tracker that sees its wake with its answer does not sleep. A
       kept MSHR is released if its op has not arrived 64 cycles after it
       was kept, and the op is queued again when it is next refused.
     - ``meta_cache_full_s8``
   * - W4
     - Random reads over a footprint larger than the cache. Every hit of
       line 0 or line 32 prefetches a page two or three ahead that no
       request will read, and each such fill evicts a live entry.
     - medium
     - A prefetch starts only for a stream: a hit of line 0 of page P
       when the upper half of page P - 1 was looked up recently, or a hit
       of line 32 when the lower half of page P was. The hit of line 32
       also asks for page P + 3, which covers the first page of a stream.
     - ``prefetch_random`` (128 hits of line 0 and line 32 outside a
       stream start no fill); ``perf_sweep`` (lines a cycle and metadata
       beats a transaction of the read sweep). ``perf_random_large``
       (``make perf``) prints the fills a transaction of random reads over
       128 MiB, with no target.
   * - W5
     - The oldest waiter is woken once a free MSHR is not kept for
       another, but that MSHR is often the candidate of a different
       bank. The woken op finds no candidate in its own bank, is answered
       ``ANS_RETRY`` and replays until one arrives. In ``mshr_full``
       2,823 of 2,845 retry answers are of woken ops (the other 22 are
       open misses in a bank without a candidate), for 21,655 ops over
       8,975 lines.
     - medium
     - Each bank has one keep slot, and the oldest waiter is woken only
       when its bank has a candidate and that slot is empty. The
       candidate is kept for it, and no other op or prefetch allocates in
       that bank until the slot is freed.
     - ``meta_cache_full_s8`` (the first answer to a woken op is never
       ``ANS_FULL`` or ``ANS_RETRY``); ``mshr_full`` (RETRY answers at
       most 1% of ops, every request done within 20,000 cycles)

Repack commands under host writes
=================================

A loss of lines in the stress runs with repack commands under host traffic,
and a repack command that never ended at the critical watermark in a
directed test, were traced to the page command's order step and fixed in
the host port.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - PC1
     - A write of a page is answered ``ANS_NOROOM`` because the
       reallocation buffer is full, and sleeps. A repack command of that
       page is taken before the buffer has room. The order step treated
       the command like a zero-page command and dropped the sleeping
       write with OKAY, and older writes stopped being the youngest of
       their line, so later reads of the line went to memory. The line
       read its old data or zero, and a later partial write merged into
       that.
     - high
     - Only zero-page and discard commands drop waiting writes. A repack
       command passes writes that wait for room or a chunk, and writes
       behind them in line order, without dropping them, and older writes
       stay the youngest of their line, so later requests order behind
       them. The command's kind is registered with its page before it is
       taken.
     - ``repack_room_wait``; ``stress_tiny_host_repack``,
       ``stress_tiny_host_commands``, ``stress_crit_pool_latency`` and
       their further seeds. ``stress_crit_pool_latency`` fails, reading
       zero for two written lines, and is listed in
       ``dv/known_failures.list``.
   * - PC2
     - At the critical watermark a full write and a partial write of one
       line wait for a chunk, and a read of the line waits for the partial
       write's data. A repack command of the page, whose repack would free
       chunks, is taken. The order step passed the two writes but waited
       for the older read, which waited for the writes, which waited for
       the repack, so the command never ended.
     - high
     - A repack command also passes older reads that wait for the data of
       a write of their line. They are served once that write commits,
       before or after the repack.
     - ``crit_repack_wait``

Reads during a command of several pages
=======================================

A reported loss of two lines in ``stress_crit_pool_latency`` was traced
to the reference model, not to the design. The design orders the reads
and writes of that run as the specification allows, and no RTL was
changed.
The test had passed on the RTL of the PC1 fix only under the earlier DRAM
model, which drove the port on the rising edge. The same RTL fails in the
same way under the present DRAM model.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - PC3
     - A zero command of pages 3 to 6 is started, and lines 0x1a0 and
       0x1a1 of page 6 are written while the command works on the earlier
       pages. A read of both lines is accepted before the command takes
       page 6, is ordered ahead of the zero, and returns the written data
       after ``DONE``, as memory reads take 300 to 900 cycles. The zero of
       page 6 follows the read, so the lines read zero afterwards, which
       the specification allows. The reference model settled the lines on
       the first read's data, because it settled on every read whose data
       came after the command's end, and it then flagged the zero reads as
       lost data.
     - low (testbench)
     - A read settles a line only when no command of its page was pending
       at its acceptance. Reads accepted while the command is pending are
       still checked against every value the line may hold.
     - ``command_read_window``; ``stress_crit_pool_latency``

Metadata array errors
=====================

Two faults in the handling of metadata array errors were found with
``ECC_INJECT`` at the top level and traced to the injection's bit mapping
and to the bank's error events.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - E1
     - Two flips at positions 64 and 75 of a dirty entry were counted as
       one corrected error, and the page was not poisoned. The flips were
       applied to the stored code, eight 72-bit words with the check bits
       at the powers of two, so position 64 was a check bit of the first
       word and position 75 was entry bit 64 in the second. Every pair of
       one entry word that fell in two code words was corrected, and a
       single flip changed another bit than the one named. The decoder
       itself never took a double error for a single one.
     - medium
     - ``imc_meta_flip`` maps each code bit to its injected position, the
       entry or tag bits first and the check bits after them, in the data
       and the tag array. The specification gives the check bit positions
       and states that one flip at any position is correctable.
     - ``ecc_double_positions``. Before the fix it failed for every pair
       of an entry word that crossed a code word, in clean and dirty
       entries.
   * - E2
     - A tag error found in c1 and an entry error acted on in c3 of the
       same bank in one cycle set one event bit, so ``ECC_CORRECTED`` or
       ``ECC_UNCORRECTED`` rose by one for two errors.
     - low
     - The bank reports the tag check and the entry check on two event
       bits, and the event counters take both as sources.
     - ``ecc_double_positions``, last part. Before the fix
       ``ECC_CORRECTED`` rose by 1 in the pass with the reads two cycles
       apart.

Reads of buffered lines
=======================

A read of a line in the reallocation buffer was found to return a younger
write's data when memory responses held the decompressor's local input.
The fault lay between the read tracker's order check and the buffer's
local read queue.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - RB1
     - Writes W1 and W2 and a read R of one line are accepted in the order
       W1, R, W2, and both writes are deferred into the reallocation
       buffer. R's answer comes as its local read is queued, and it
       released W2, which claimed the same slot and wrote its data while
       R's local read still waited in the queue behind memory responses.
       R then read W2's data (6 of 320 rounds of
       ``deferral_read_order_mix``, W2 claiming the slot 9 cycles after
       R's local read was queued and 17 cycles before it left the queue).
     - high
     - The answer to a read served from a buffer slot carries
       ``WR_REALLOC``, and the read tracker holds the first younger write
       of its line until the read's data is in the read buffer. The buffer
       asserts that no slot is claimed while a read of it is queued.
     - ``deferral_read_order_mix``, ``deferral_read_order``

Per-bank MSHR waits
===================

The single queue of refused ops was replaced by one queue per metadata
bank, in the order of refusal in that bank, with a pool of up to
four free MSHRs and four keep slots for each bank. A bank without waiters
allocates from its own pool, and a woken op allocates from the MSHRs kept
for its bank. The scheme was reviewed from its description and the
specification, and the tests were then run on its RTL. The fix of BW3 is
in the design. The fixes given for BW1 and BW2 are not built, and both
stand as weaknesses in the README. BW2 is bounded by the specification,
which states the wait of a refused op as 4(j + 1) MSHRs set aside for its
bank. The cases that held are listed with their tests in the test plan
(MSHR waits per bank).

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - BW1
     - A read of repack engine E on page P (bank 0) is refused and E is
       queued. The fill that E's other reads of P wait on fails, and the
       repack ends before E is woken. E then repacks page Q of bank 2. Its
       refused lookup of Q is not queued, because an engine is queued at
       most once over all banks, so E waits for bank 0 to reach its old
       entry. The wake keeps a slot and an MSHR of bank 0 for E, and E's
       lookup of Q is refused again and queued behind the ops of bank 2
       refused after it. When E gets no further repack, the slot, its MSHR
       and a pool of four stay with bank 0, and 32 misses at once need a
       second fill round.
     - low
     - The end of a repack frees the engine's keep slot and clears its
       queued flag. A queued engine entry carries the engine's repack
       count, and a pop that finds an older count drops the entry.
     - ``bank_wait_engine`` (repack reads that meet failed fills after
       their entry is pushed out, under refusals, with every MSHR usable
       after each round). The cycles in which a read must reach the lookup
       cannot be aimed from the ports, so the rounds vary the timing.
   * - BW2
     - 150 reads of bank 0 wait beside 42 reads kept in flight in banks 1
       to 3, which also refuse ops. Round robin gives bank 0 one of every
       four MSHRs set aside, so its last read is woken after about 600 of
       them, where service in the order of refusal across banks needs
       about 192. With reads of 700 to 800 cycles, bank 0's last read
       completed after 12,474 cycles on the RTL of the scheme, against
       4,636 with the single queue and the 11,500 that age order allows.
       In the worst case an op waits for 4 x 256 = 1,024 MSHRs instead of
       256, which the 20,000-cycle bound of ``mshr_full`` does not cover.
     - medium
     - Free MSHRs are set aside first for the bank whose oldest waiter was
       refused first (a refusal number at each queue head), and for banks
       without waiters only when no bank waits. A bank without waiters whose
       pool is empty refuses its miss and so joins the age order. An op
       then waits behind at most 255 older waiters, as before.
     - ``bank_wait_share`` (every read within the 31,000 cycles of the
       specification's bound, and bank 0's worst completion printed beside
       the 11,500 cycles of age order); ``mshr_full``
   * - BW3
     - Found by ``bank_wait_fill_error`` on the RTL of the scheme. Every
       read of page P's entry fails. A write of P is refused, 80 reads of
       bank 0 are refused behind it, and a second write of P is refused
       last. The first write is woken, starts P's fill, and the fill fails
       while the second still waits in bank 0's queue. The host port ends
       the second write with SLVERR, but its name stays queued, and when
       bank 0 reaches it a keep slot and an MSHR are kept for a tracker
       that no longer waits. They stay kept until that tracker next looks
       up in bank 0, and 32 reads of uncached pages, eight a bank, then
       take 871 cycles instead of 445. A bank with four such names can
       wake no op until one of the trackers returns.
     - medium
     - In the RTL the second request was named before the fill failed.
       The announcement of P's fill then put its tracker to sleep on that
       fill before the tracker looked up again, and the failure ended it
       with the slot and MSHR still kept. A queued request is never ended
       by a fill, because only trackers asleep on a fill are. A read or
       write tracker answered ``ANS_FULL`` now ignores fill announcements
       until an answer other than ``ANS_RETRY``, so it always looks up
       again. That lookup frees the slot, and the request meets a failed
       fill only through the fill that the lookup starts or joins.
     - ``bank_wait_fill_error`` (the MSHR capacity check after each round)

Forwarding from settled writes
==============================

A read now takes its data from a pending write of its line only once that
write is committed or dropped by a zero-page or discard command, where it
took it from any pending full write before. The change was not reviewed
from its description before its RTL was written. A test written from the
specification alone, to probe reads that wait on writes stalled at the
critical watermark, found FW1 on its RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - FW1
     - 48 full writes wait for a chunk at the critical watermark (or 18 for
       room in the full reallocation buffer). Reads of their lines, single
       lines and 256-byte bursts for 480 lines, take all 192 read trackers,
       and one burst waits in the AR stage to be split. The OS agent's
       discard is written, but a command is taken only when the AR stage
       is empty. The stage waits for a tracker, the trackers wait for the
       writes, and the writes wait for the command, so ``CMD_STATUS``
       stays ``BUSY`` and nothing is answered again.
     - high
     - The AR stage takes a burst only while the read trackers that are
       neither held nor claimed can take four lines, the largest burst
       that passes its checks, and the burst claims its lines when it is
       taken. A burst therefore never waits for a tracker, and the stage
       empties for a command. A refused burst claims its last four lines
       and splits its earlier ones into free trackers one at a time, and
       a command may pass it because its lines read nothing.
     - ``crit_read_wait``, ``crit_read_wait_room`` (and their ``_few``
       runs with fewer reads than trackers)
