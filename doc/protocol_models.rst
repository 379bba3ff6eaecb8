===============
Protocol models
===============

Two Murphi models check the ordering and replay protocol of the block at
the smallest sizes at which requests collide. ``model/imc_order.m`` is a
model of the messages between the units, and ``model/imc_bank.m`` is a
cycle-by-cycle model of one metadata bank pipeline. Both check data (a
read returns the last data written to its line), ownership of chunks and
entries, order, and progress. Progress is a liveness property: from every
reachable state a state in which every accepted request has completed can
still be reached.

Running
=======

The models are checked with rumur. ``make model`` runs ``model/run.sh``,
which installs rumur from the Debian packages when it is missing, builds
both verifiers under ``$(BUILD)/model`` and leaves each one's output in
``<model>.log`` there. It fails when a model reports a violation or runs
past five minutes. The generated C is built with ``-O2 -mcx16`` and never
with a host-specific ``-march``. By hand, from the repository root, with a
scratch folder ``$B``:

.. code-block:: sh

   rumur --deadlock-detection stuck model/imc_order.m -o $B/imc_order.c
   gcc -O2 -mcx16 -o $B/imc_order $B/imc_order.c -lpthread
   $B/imc_order

   rumur --deadlock-detection off model/imc_bank.m -o $B/imc_bank.c
   gcc -O2 -mcx16 -o $B/imc_bank $B/imc_bank.c -lpthread
   $B/imc_bank

A run ends with ``No error found`` or with the trace of the first
violation, and the verifier exits non-zero on a violation. The bank model
has a rule for an idle cycle that is always enabled, so it relies on the
liveness property alone instead of deadlock detection.

Message model
=============

The model holds one page with one line, two read trackers, two write
trackers and one page command, of which three requests are accepted
in a run. Each request is accepted once, and acceptance fixes the order
that the checks use. The metadata cache holds the page's entry in one way with one MSHR,
a writeback buffer and a dirty bit. Two data blocks make up the chunk
pool, and a third block holds the page entry. The reallocation buffer has
one slot, held by the line or by another line of the page, and one repack
engine moves the page between the two blocks.
Another page takes free chunks, writes them and frees them again, or keeps
them for good, so that the pool can run empty. The memory port has a
queue of six requests in age order with the block-order, urgent-write and
merge rules, and two outstanding transactions that DRAM answers in any
order.

A run starts from one of two pages. The first is a zero page with both
blocks free, and its command is a discard. The second page holds block 0,
its other line is deferred into the buffer slot and the page is queued for
a repack, so a write of the line that must be deferred waits for room
until a repack of the page swaps. Its command is a discard or a repack
command. From the second page no other page writes a chunk, though the
free chunk can be taken for good, and no background repack starts, so the
page is repacked only by its queued growth repack and by the command.

Host requests follow the order chains of the host port: forwarding from a
pending write, a write waiting for older reads to be ordered, and the
page command waiting for older requests. A discard supersedes older
writes that wait for a chunk or for room, or wait in the line's order
behind such a write, and completes the reads between them with the data
of the youngest write before each read. A repack command passes those
writes, the writes that wait behind another write of the line, and the
reads that wait for the data of a pending write. It then queues the
page's repack and completes when that repack swaps, finds nothing to do,
or ends for lack of a free chunk. Later requests order behind the
command and behind the writes it passed. Answers and wakes are separate events, so a wake can
arrive before its answer is seen. Every memory response is checked
against the state of its client, and a response that the state does not
expect is an error.

The checks are:

* every read returns the value of the last write accepted before it,
  whether from memory, the reallocation buffer or a forwarded write
* the page owns exactly the chunk that its newest entry (cache, writeback
  buffer or DRAM) names plus the one a repack holds, a stored line lies in
  that chunk, and only owned chunks are freed
* the reallocation buffer slot is held by the line, or by the page's
  other line, exactly when the entry names it
* a write sleeps on a chunk only while no chunk is free, and on room only
  while the slot is held, so no wake is lost
* writes of the line commit in acceptance order, a write accepted after
  the command commits after it, and a discard completes only after every
  older request is ordered or dropped
* no two conflicting transactions to one block are outstanding, and at
  most one writeback is in flight
* the memory port queue never overflows
* every request completes, unless it is a write that waits for a chunk
  while no chunk is free, or for room held by the page's other line while
  no chunk is free for the repack that would release it, or a request that
  waits behind such a write

Bank model
==========

The model runs one bank cycle by cycle with four stages (tag, data, layout,
update), one set with one way shared by two pages, the valid and dirty
flops, the data array behind a one-entry update buffer that drains in
cycles without a data-stage read, one MSHR, a one-entry writeback buffer
and two trackers that issue three ops each (read or write, to either
page). The entry is represented by a version number that each write
advances. Fill responses arrive in any cycle. The plan's stalls and
bypasses are the only ones modelled: an op that misses while the MSHR
serves another page is told to retry, a fill waits for a free cycle and a
free victim, and the layout stage takes the entry forwarded from older ops
of the same page.

The checks are: the op at the update stage works on the newest version
of its page, an installed fill is the newest version, the cached entry is
the newest version whenever no op is in the data, layout or update stage,
a clean cached entry equals the entry in DRAM, and every op completes.

Sizes and run times
===================

The states and times below are from ``make model`` on the present models.
Both models ended with ``No error found`` under rumur 2025.02.02. The
verifiers ran with their default of one thread per processor (eight) on a
machine with a load average of about 70 from other work, and the time is
the one each verifier reports. At that load ``imc_order`` is close to the
five-minute limit of ``model/run.sh``.

.. list-table::
   :header-rows: 1

   * - Model
     - Sizes
     - States
     - Time
   * - ``imc_order``
     - 1 page, 1 line, 3 requests, 2 blocks, queue 6, 2 outstanding,
       1 buffer slot, 2 start pages
     - 2,531,053
     - 276 s
   * - ``imc_bank``
     - 1 way, 2 pages, 2 trackers of 3 ops, 1 MSHR
     - 392,259
     - 19 s

The number of requests of the message model is set by ``MAXREQ``.

What the models leave out
=========================

Three requests cover every pair of requests on the line with a third
one between or after them (write, read, write for merging, two writes and
a discard for the command rules, a write that waits for room, a read of
its line and a repack command), but not two reads and two writes on the
line at once, or four requests around one repack. The message model has
one line, so it does not cover lines that share a block, partial writes, page layouts, uniform mode or inflation. It has
one MSHR, one way and one repack engine, and no read errors, write errors
or ECC errors. A read burst is one line, and AXI ID order is not
modelled. Zero-page commands are represented by the discard, which has the
same effect, and background repack triggers by a repack that can start at
any time. The buffer slot is never held by another page, so a wait for room
that another page's repack ends is not covered, and the page's other line
is deferred only at the start, so its requests are not ordered against the
command. The repack command is run only from the second start, so a repack
command that passes a write waiting for a chunk is not covered, and a page
whose repack command is queued stays in the metadata cache until it
completes.

Every write of the model is a full line, so a read can always take its
data from the pending write it waits on, and progress is checked as
reachability. The model therefore cannot show that a repack command must
pass the reads that wait on a write. With that rule removed from a copy of
the model (reads are then served first, as for other older requests), the
model still ended with ``No error found`` (2,525,561 states).

The bank model has one way, so victim choice among several ways and the
prefetch of the next page are not covered. It has no lock, no
reallocation buffer search, no layout decision (a write always hits and
changes the entry) and no ECC replay. The writeback buffer completes in
any cycle and never fails.

Findings
========

Each finding below became a rule of the specification (Order and hazards)
and a directed test.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Counterexample
     - Decision
     - Test
   * - A fill installed in the cycle in which an op of the other page
       passed the tag stage. The op hit the old tag and then worked on the
       new page's entry.
     - A fill is installed in a cycle in which no op enters the tag stage.
     - ``meta_fill_race``
   * - With the update-stage bypass removed, an op whose data-stage read
       fell in the cycle in which an older op of its page wrote the update
       buffer worked on the old version. The same happened without the
       layout-stage bypass.
     - The layout stage takes the entry from an older op of the same page
       in the layout or the update stage.
     - ``meta_update_bypass``
   * - With the victim read from the array instead of the update buffer, a
       later fill brought back an old entry.
     - The victim's newest version comes from the update buffer, and that
       update is dropped at the install.
     - ``meta_victim_update``
   * - With a fill installed while a miss answer for its MSHR was still in
       the pipeline, the tracker slept after the wake and never replayed.
     - A fill is installed only when no miss on its MSHR is still to be
       answered, and a wake that arrives before the answer is seen is
       kept.
     - ``meta_wake_race``
   * - The memory port queue overflowed when a writeback retry and a repack
       write, pushed while taking a memory response, found the queue taken
       by host requests.
     - Requests made in answer to a memory response have reserved room.
     - ``mem_reserved_room``
   * - A deferred line was taken to give up its chunk, and the ownership
       check failed.
     - A deferred line keeps its old slot and chunk until the repack swaps
       the entry.
     - ``deferral_discard``
   * - With the pool empty, a write waited for a chunk, a younger write of
       the same line waited behind it in the order chain, and a discard
       accepted after both waited for the younger write for good. The
       supersede rule covered only the write that waits for the chunk.
     - A zero-page or discard command also drops the older writes that
       wait in their line's order behind a write that waits for a chunk.
       Reads between them take the data of the youngest write before
       them.
     - ``crit_discard_chain``, ``crit_discard``

The rules were also checked by removing each one from a copy of a model
and running it again. Every removal below was caught. These runs were made
when the rules were added and, except where the table says so, have not
been repeated on the present models.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Model
     - Caught as
   * - A write merges only if no read of its block entered since
     - ``imc_order``
     - read returned stale data
   * - A write waits for an older read of its block
     - ``imc_order``
     - read returned stale data
   * - The writeback buffer is released at B only if the entry did not
       change
     - ``imc_order``
     - ownership check failed
   * - A wake that arrives before its answer is kept
     - ``imc_order``
     - deadlock
   * - A discard supersedes writes that wait for a chunk
     - ``imc_order``
     - liveness violated
   * - A discard supersedes, and a repack command passes, writes that
       wait for room (run on the present model)
     - ``imc_order``
     - liveness violated, with a write that waits for room while the pool
       is empty and a repack command behind it
   * - Bypass from the layout stage, and from the update stage
     - ``imc_bank``
     - op did not see the newest entry
   * - A fill waits until its miss answers are given
     - ``imc_bank``
     - liveness violated
   * - The victim is taken from the update buffer
     - ``imc_bank``
     - fill installed an old entry
   * - No op enters the tag stage in an install cycle
     - ``imc_bank``
     - cached entry is not the newest

Evicting an entry before the trackers woken by its fill have replayed is
not caught by the message model. It costs a second fill and loses no
data, and the liveness property only asks that completion stay reachable,
so it cannot show the starvation that the rule prevents.
