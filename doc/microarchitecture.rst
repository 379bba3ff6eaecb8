=================
Microarchitecture
=================

The block is a set of units joined by valid/ready or valid-only streams
whose payloads are the structs of ``imc_pkg``. A valid-only stream has no
ready: its producer sends only when the consumer has reserved room, and
the consumer takes every beat. Every unit has ``clk`` and ``rst_n`` and a
``parameter imc_cfg_t CFG = IMC_CFG``, and takes the structs it passes as
type parameters whose defaults are the package types. Small shared modules
(the arrays, ``imc_fifo``, the picks and selects, ``imc_codec_delay``,
``imc_decomp_high_half``, the SECDED coders, ``imc_meta_victim``,
``imc_meta_flip`` and ``imc_meta_event``) take plain size parameters
instead.

Request flow
============

A host read line gets a read tracker in ``imc_host_port``. Once its order
chain allows, the tracker issues a ``meta_op_t`` (``OP_READ``) on the read
op port. The op goes to the bank pipeline of ``imc_meta_cache`` picked by
page bits [1:0]. On a hit the pipeline's layout stage (``imc_layout``)
turns the entry into a block address and a bucket offset, and the pipeline
sends either a ``mem_rd_req_t`` on the memory port's host read client (tag
``hrd_tag_t``) or a ``local_rd_t`` to ``imc_realloc`` for a zero line or a
buffered line. The answer ``ANS_DONE`` tells the tracker that the read is
ordered. The line itself comes back as a ``dec_out_t`` from
``imc_decomp`` with the tracker in its tag, and is written into the read
buffer.

A full write line is compressed as its W beat arrives (``imc_comp``, tag =
write tracker). The tracker then issues ``OP_WRITE`` with the size on the
write op port. The answer carries the placement (``wr_action_e``): the host
port then reads its compressed or raw buffer, shifts the encoding to the
bucket offset and sends a ``mem_wr_req_t`` on the host write client, or
sends the raw line to the reallocation buffer (``rb_write_t``). The write is
committed at the answer.

A partial write line issues ``OP_RMW_READ``. Its old line returns through
the decompressor with ``rmw`` set in the tag and goes to ``imc_rmw``, which
reads the new bytes and strobes from the host port's write buffer, merges
them and hands the merged line back (``rmw_done_t``). The host port stores
it as the line's full data, compresses it and issues ``OP_WRITE``.

Interfaces
==========

Host port and metadata cache
----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (from host port)
     - Type
     - Protocol
   * - ``rd_op_valid``, ``rd_op``, ``rd_op_ready``
     - out
     - ``meta_op_t``
     - valid/ready; ``OP_READ`` and ``OP_RMW_READ``
   * - ``wr_op_valid``, ``wr_op``, ``wr_op_ready``
     - out
     - ``meta_op_t``
     - valid/ready; ``OP_WRITE``, ``OP_ZERO``, ``OP_DISCARD``, ``OP_REPACK``
   * - ``rd_ans_valid``, ``rd_ans``
     - in
     - ``meta_ans_t``
     - valid-only, one answer per read-port op, in issue order per bank
   * - ``wr_ans_valid``, ``wr_ans``
     - in
     - ``meta_ans_t``
     - valid-only, one answer per write-port op
   * - ``wake``
     - in
     - ``meta_wake_t``
     - pulses: a fill done (MSHR, error), a page unlocked, buffer room, a
       chunk, an MSHR kept for a waiting op (``mshr_free``, ``free_kind``,
       ``free_trk``)
   * - ``mshr_busy``, ``mshr_page``
     - in
     - ``[MSHRS]``, ``[MSHRS][PAGE_W]``
     - pages with a pending fill, for sleeping at allocation and as a fill
       opens

The two op ports may each pass one op per cycle when they go to different
banks. A tracker, the page command and a repack engine act on an answer as
below.

.. list-table::
   :header-rows: 1

   * - Answer
     - Sleep state
     - Ended by
   * - ``ANS_MISS``
     - ``SL_FILL``
     - ``wake.fill`` with the MSHR of the answer (with ``fill_err``, the op
       ends with an error)
   * - ``ANS_LOCKED``
     - ``SL_LOCK``
     - ``wake.unlock``
   * - ``ANS_NOROOM``
     - ``SL_ROOM``
     - ``wake.room``
   * - ``ANS_NOCHUNK``
     - ``SL_CHUNK``
     - ``wake.chunk``
   * - ``ANS_FULL``
     - ``SL_FULL``
     - ``wake.mshr_free`` naming the op by ``free_kind`` and ``free_trk``
   * - ``ANS_RETRY``
     - none
     - the op replays at once

``ANS_FULL`` names no MSHR. A read tracker is named by ``OP_READ`` and its
index, a write tracker by ``OP_WRITE`` or ``OP_RMW_READ`` and its index,
the page command by its kind, and a repack engine by any repack kind with
the engine number in the bits of ``free_trk`` above the line (bit 6 with
two engines). A wake that fires in the cycle of the
answer is not lost, and a tracker that sees it with its answer does not
sleep. The metadata cache reports a fill done in the same cycle as a miss
answer for that MSHR only after the answer, and it names a refused op no
earlier than the cycle after its ``ANS_FULL`` answer.

Host port and memory port
-------------------------

The host port is the host write client (``WRC_HOST``) of the memory port.
Its read ops reach the memory port's host read client through the bank
pipelines, which have no ready, so the host port issues a read op only while
``hostrd_credit`` from the memory port is high (and while the reallocation
buffer's ``local_credit`` is high). ``rd_ops_in_flight(CFG)`` in
``imc_pkg`` counts the read ops that can still arrive after a credit has
fallen: the op issued in that cycle, bank stages c1 to c3 and the
``CFG.layout_stages`` layout stages, which makes 6. The memory port
(``HOST_INFLIGHT``) and the reallocation buffer (``LOCAL_INFLIGHT``) take
the count as their default, and ``imc_top`` passes it to both. ``hostrd_credit`` is high while the host read queue
holds at most ``CFG.mem_read_queue`` - 6 entries, so the queue must have
more than 6 entries, and ``imc_mem_rd_entry`` refuses a smaller one at
elaboration. Host writes use the
ordinary valid/ready handshake. A write that the memory port merges into a
queued write of the same block is acknowledged at once on
``wr_merged_valid`` with its tag, because only the surviving request gets a
B response.

Decompressor
------------

``imc_decomp`` takes ``dec_in_t`` on two inputs: ``mem_in`` (valid-only,
host read client responses of the memory port, tag in the low bits of the
memory tag) and ``local_in`` (valid/ready from ``imc_realloc``, accepted in
cycles with no ``mem_in``). Its output ``dec_out_t`` (valid-only, after
``CFG.decomp_stages`` cycles) goes to both the host port (``tag.rmw`` clear)
and ``imc_rmw`` (``tag.rmw`` set). An error or poison on the input, and
``DEC_ERR``, are passed through in ``err`` and ``poison``.

A compressed slot is shifted to bucket 0 as it enters. In stages 2 and 3
the word-pattern decoder forms the payload offsets by a prefix sum of the
code widths and extracts every word, and the base-delta decoders sign
extend the deltas and add the base, the low half of each word in stage 2
and the high half with the low half's carry in stage 3. The
shared-high-half decoder (tag 3) has no adder, so it takes the slot one
stage later and needs one register stage. Stage 4 picks the result by the
tag. Stages beyond four are a plain delay (``imc_codec_delay``).

Compressor
----------

``imc_comp`` takes ``comp_in_t`` valid-only from the host port and gives
``comp_out_t`` valid-only after ``CFG.comp_stages`` cycles. The host port
arbitrates W beats and merged lines onto it.

The word-pattern encoder classifies the sixteen words in stage 1 and
merges the payloads by a tree of shifts in stages 2 and 3. Each base-delta
encoder (``imc_comp_bdelta``) marks the words that do not fit zero in stage
1 and selects the base in stage 2. In stage 3 it forms the low differences
and checks that the high part of every marked word minus the base repeats
the sign of its low difference. That high part is the word's high part plus
the complement of the base's, plus one unless the low difference borrows,
and whether such a sum is all zeros or all ones is checked bit by bit from
the carries that it would need, so stage 3 holds no carry chain wider than a
delta. Tag 3 is the same module with 4-byte deltas and ``SHARED_HIGH`` set.
From the same first two stages it compares the high halves of the marked
words with the base's in stage 2, and stores the low half of every word.
Stage 4 keeps the encoding with the fewest buckets. Stages 2 and 3 load in
every cycle, as their contents are read only through a valid stage. Stages
beyond four are a plain delay (``imc_codec_delay``).

Partial writes
--------------

``imc_rmw`` takes ``dec_out_t`` with ``tag.rmw`` set, reads the host port's
write buffer (``wbuf_rd_valid``, ``wbuf_rd_trk``; data and strobes return
as ``wbuf_rd_data``, ``wbuf_rd_strb`` two cycles later) and sends
``rmw_done_t`` valid-only to the host port.

Reallocation buffer
-------------------

``imc_realloc`` exports ``rb_valid``, ``rb_key`` (``rb_key_t`` per slot),
``rb_free_valid``, ``rb_free_slot``, ``lock_valid`` and ``lock_page`` (per
repack engine). The bank pipelines compare against them. A deferral claims
the free slot (``rb_claim``, ``rb_claim_key``, at most one a cycle), and the
data follows from the host port (``rb_wr_valid``, ``rb_write_t``). Local
reads (``local_rd_valid``, ``local_rd_t``, at most one a cycle, with
``local_credit`` from the buffer) are answered on the decompressor's
``local_in``, for buffered lines once their data has arrived. A read of a
zero line is a local read with ``tag.enc = DEC_ZERO``. A deferral also
queues its page for repack (``repack_req_valid``, ``repack_req_page``).

A read of a buffered line is ordered by its answer but reads the slot only
when its local read leaves the queue, which can be many cycles later while
memory responses hold the decompressor's ``local_in``. A younger write of
the line claims the same slot and would replace the data under the read.
The answer to a read served from a slot therefore carries ``action`` =
``WR_REALLOC``, and the read tracker holds the first younger write of its
line until the read's data is in the read buffer, rather than only until
the answer. Later writes of the line wait on that write in line order. A
slot is never claimed while a read of it is in the local queue
(``a_claim_unread``).

The local read queue (``CFG.local_read_queue`` entries) must hold more than
the six local reads that the bank pipelines can still deliver after
``local_credit`` falls, so it has at least 7 entries, and ``imc_realloc``
refuses a smaller queue at elaboration. The head of the queue sits in a
register of its own with its slot decoded to one bit per slot, so the slot
counts and the check for data still to come read flops rather than the
queue's read multiplexer. A read that finds the queue and the head register
empty goes straight to the head, which keeps the queue's latency of two
cycles to ``local_out_valid``. The head register is not counted in
``local_credit``.

The free slots are kept in a register formed from the next slot state, and
the offer is picked from that register. A slot whose last local read leaves
the queue is offered a cycle later than its state allows, which keeps the
decompressor's ready off the register's input.

Allocator
---------

``imc_alloc`` offers ``alloc_valid`` and ``alloc_ptr``, and the metadata
cache takes the pointer with ``alloc_pop`` (one a cycle). ``free_valid``,
``free_ptr`` and ``free_ready`` return a chunk. ``free_count``,
``low_wm_hit`` and ``crit_wm_hit`` follow the registers. For the metadata
cache, ``alloc_valid_next``, ``alloc_ptr_next`` and ``crit_wm_next`` give
the values that ``alloc_valid``, ``alloc_ptr`` and ``crit_wm_hit`` will have
in the next cycle. The
critical flag of every count that the free count can take next is compared
from the registers, and the events of the cycle only select one.
``alloc_start`` resets the stack to empty and the never-used range to the
whole pool, and ``alloc_ready`` is high once that is done. The allocator is
the ``RDC_ALLOC`` and ``WRC_ALLOC`` client of the memory port.

The allocator copies ``POOL_BASE``, ``POOL_CHUNKS`` and ``STACK_BASE`` into
registers every cycle and starts the pool and the stack from those copies,
so the registers must be written at least a cycle before ``alloc_start``. The initialization command
orders this, because it follows the register writes on the APB port and
starts the allocator cycles later. The handshakes and the free count's
select read flags that are kept beside the row counts (any row out, any row
in, the row in full, any never-used chunk left), and the block of the stack
top is kept beside the beat count, so neither a count compare nor an add
lies between a handshake and a register. The single steps of the counts are
written as carry masks of the register, because synthesis folds a select
among adds of one register into a single adder behind the select.

The row count of the stack cache is kept three ways. The binary count
``row_cnt`` feeds only the cache level, which is compared a cycle ahead.
The thermometer ``row_level_q`` (bit ``j`` is set when at least ``j`` rows
are held) gives the room check of a flush and the empty check of the next
offer. The RAM takes its addresses from ``row_top_q`` and ``row_free_q``
(the top row and the row above it), and its read address from
``row_read_q``, a copy of ``row_top_q`` that loads only the macros. All of
them step together on a write or a read of a row. The offer of the next
cycle is formed for each pair of ``alloc_pop`` and ``free_valid`` from the
registers, and the handshakes and a refill answer select one of them. The
refill decision does not read the spill decision, because the level flags
that start a refill and a spill are never set in the same cycle.

A spill starts when more than ``ptr_cache - 2 * ptr_burst`` pointers are
cached. A refill starts when fewer than ``2 * ptr_burst`` pointers are cached
or on their way from the stack, or fewer than ``ptr_burst`` when
``ptr_cache`` is below five beats. The two levels lie at least a beat apart,
so a spill never leaves the cache below the refill level and a refill never
lifts it above the spill level. A configuration with ``ptr_cache`` below four
beats has no such levels and is rejected at elaboration.

Memory port
-----------

``imc_mem_port`` has ``RD_CLIENTS`` read request ports and ``WR_CLIENTS``
write request ports (valid/ready, ``mem_rd_req_t``, ``mem_wr_req_t``) and
gives responses on one valid-only stream for each client
(``rd_resp_valid[c]``, ``mem_rd_resp_t``; ``wr_resp_valid[c]``,
``mem_wr_resp_t``). Every client reserves room for its responses before it
requests, so responses are never refused.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``imc_mem_port``
     - Urgency of a placed write, drain watermarks and the AXI request
       signals
   * - ``imc_mem_rd_entry``
     - Read entry and its order against queued writes, the read queues and
       the host read credit
   * - ``imc_mem_rd_issue``
     - Read pick, read check stage, direct read path and AR register
   * - ``imc_mem_wr_entry``
     - Write client arbitration, the write entry stage, room and merge
       decisions, merge acknowledgements
   * - ``imc_mem_wq``
     - Write queue slots, chains, urgency, write offer and the byte-lane
       data RAMs
   * - ``imc_mem_wr_issue``
     - Write fetch, probe, check and issue stages and the AW and W registers
   * - ``imc_mem_rdq``
     - One read queue with its dependencies
   * - ``imc_mem_otab``
     - Block, read flag and write flag of every outstanding ID
   * - ``imc_mem_filter``
     - Count of queued and outstanding writes per hash bucket
   * - ``imc_mem_ids``
     - Next free read ID and write ID
   * - ``imc_mem_resp``
     - Owner of each ID, R and B capture and routing to clients

Reads wait in one queue per client (``imc_mem_rdq``), of
``CFG.mem_read_queue`` (32) entries for the host and ``CFG.local_queue`` (8)
for the other clients. Writes wait in one write queue of
``CFG.mem_write_queue`` (64) slots (``imc_mem_wq``) with one byte-lane RAM
per strobe. Neither is a FIFO. A
request takes any free entry and can leave as soon as it is eligible, so a
request held by a conflict holds nothing else. Order is kept by three kinds
of dependency, each taken when the younger request enters and pointing at an
older one:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Dependency
     - Held until
   * - read on a queued write
     - the cycle after the youngest queued write of its block (or the
       write in the entry stage) issues. The read makes that write urgent,
       and urgency moves one slot per cycle to the older writes of the
       block.
   * - write on a queued read
     - the read issues. The read holds back the first younger write of its
       block that takes a slot.
   * - write on a queued write
     - the older write issues. A write that cannot merge into the youngest
       queued write of its block takes a new slot chained behind it, so the
       entry stage stalls only when the queue has no room.
   * - any request on an outstanding transaction
     - the R or B of the ID that the check stage found.

Conflicts with issued transactions are found by ``imc_mem_otab``, which
holds the block of each ID with a read and a write flag. An ID issued in a
cycle waits one cycle in a register beside the table, where it is compared
like an entry, and enters the table at the end of that cycle, so the issue
decision reaches that register only. An entry is cleared in the cycle its
response is taken, which never falls in that first cycle, because the
response follows the AR or AW register. One read and one write candidate
are picked each cycle from the eligible entries (round robin inside each
queue and over the read clients, urgent writes first) and compared in the
next cycle with every outstanding transaction, leaving out the one whose
response is taken in that cycle. A read with no conflict issues in that
cycle. A write's result is registered, and the write issues in the cycle
after, unless the ID it met answers in that cycle, in which case it is
compared again. A candidate with a conflict goes back to its queue with a
matching ID (the lowest in the table, else the one waiting beside it) and
is eligible again once a response with that ID is taken. A dependency on a
queued entry is cleared when that entry issues (a read's dependency on a
queued write in the cycle after, from a register of the issue), and the
entry is compared from the end of its issue cycle, so the younger request,
which is compared two cycles later at the earliest, finds it. A read's
dependency taken in the issue cycle of its write is cleared with the
others, as the slot is not allocated again before the cycle after. Two
conflicting requests are therefore never between pick and issue together.
The picks search their candidate sets (for writes urgent or all, each after
the last slot taken or from the first) side by side, and the sets that are
not empty choose among the results, which are one-hot, so that the request
fields are read without an encoded index.

A host read goes to AR in the cycle it arrives when its block can have no
earlier write in the port, the write entry stage holds no write to its
block, the read check stage is empty, an ID is ready and the AR register is
free. It then takes no queue entry. Whether the port can hold a write to
the block is read from ``imc_mem_filter``, which counts writes per bucket
of a hash of the block (``mem_outstanding`` buckets, indexed by the two low
fields of the block folded together) from the cycle their slot is allocated
until their B is taken. A merge adds no count. The counts change a cycle
after the allocation or the B, from registers, so that the placement
decision reaches no count. A probe in that cycle also compares with the
registered allocation, and a bucket stays busy one cycle longer after its
last B. A write that issues leaves the queue and enters the outstanding
table in one edge, so the count covers it without a gap, and the write in
the entry stage is compared exactly because its count is added only as it
is placed. A read that finds its bucket busy, because of a write to its own
block or only to another block of the bucket, takes the queued path. Reads
of one block need no order among themselves, so a direct read needs no
check against outstanding reads. A host read that cannot go directly, has
no dependency and finds no other read offered enters the check stage in the
cycle it is pushed, and reaches AR a cycle later. A write in the entry
stage merges into the youngest queued write of its block when it comes from
a merging client (the host), the slot is not urgent, and no read of the
block has entered since the slot was written. A merge into the slot in the
write check stage holds that slot's issue for the cycle. The slot for the
next allocation is picked a cycle ahead from the free slots, leaving out
the one taken in that cycle, so a slot freed by an issue can be taken from
the second cycle after it. Write clients are granted round robin, and the
grant is registered a cycle ahead so that ready depends on no input. An
idle grant rests on the host client, so a host write that follows a gap is
taken at once.

The port issues IDs 0 to ``mem_outstanding`` - 1. The read and the write
side each keep two IDs ready, picked from opposite ends of the free set,
and refill while they hold fewer than two. The refill depends on the side's
own registers only, so an ID taken in every cycle is replaced in time while
the late issue decision reaches the two ID registers and not the busy set.
``mem_outstanding`` may be from 4 up to the number of IDs that ``axi_id_w``
bits can name (256 in the reference configuration). The ID search and the
table's lowest-match search work in groups of IDs, and IDs past
``mem_outstanding`` in the last group count as busy.

Both check stages turn over every cycle: a read that finds AR or the IDs
busy, and a write that the read-first rule holds, is put back and picked
again. Non-urgent writes are picked only after a cycle in which no read was
offered, while the queue is draining, or once the 255-cycle bound has
passed, so that they stay open to merges meanwhile.

The outcome of a check comes late in its cycle, after the table compare, so
the logic behind it is kept short. Because the checked entry leaves the
stage in every cycle, the queues clear its pick by the stage alone. The
ID that a read goes back to wait for is written into its entry a cycle
later, and a response in that cycle is compared with the registered ID. The
read queues keep their fill level as a thermometer, and the write queue
keeps its count beside the values one above and one below it, so that the
outcome only selects among registers. The IDs of the responses taken reach
the table decoded from the cycle before.

Capacity and commands
---------------------

``imc_capacity`` writes the zero entries on enable as the ``WRC_INIT``
client, starts the allocator, and raises ``host_open`` when both are done.
It sends page commands to the host port (``cmd_valid``, ``page_cmd_t``,
``cmd_ready``; ``cmd_done``, ``cmd_err``), which orders them as a write to
all 64 lines of the page and issues them on the write op port. The metadata
cache reports each zeroed entry's old chunks as ``page_freed_t`` (valid-only,
at most one page in flight), and ``imc_capacity`` returns them to the
allocator. For a repack command the host port's answer only orders the page.
``imc_capacity`` then hands the page to the repack engines on the tight port
(``tight_valid``, ``tight_page``, ``tight_ready``) and waits for
``tight_done`` with ``tight_short`` (no chunks) and ``tight_fail`` (memory
error or poisoned page) before the next page.

A repack command's page whose entry is poisoned is found in one of two
places. The order itself is answered ``ANS_ERROR``, because only a
poisoned entry answers a page op with an error, and the host port raises
``cmd_poisoned`` beside ``cmd_err``. An entry poisoned after the order is
met by the engine's first read, and ``imc_repack`` reports it with
``tight_poisoned`` beside ``tight_fail``. Either one makes ``imc_capacity``
pulse ``ev_poisoned`` with the command's page, which the error log records
as ``POISONED``. A failed fill also ends the page with ``cmd_err`` or
``tight_fail``, but it is logged by the metadata cache as ``META_FILL``.

The same port carries reclaim repacks, marked ``tight_low`` so that the
engines take them only when no growth repack waits. ``imc_capacity`` keeps
the candidate table, filled from the bank pipelines' ``reclaim_valid`` and
``reclaim_page``, and the list of pages whose last reclaim gave no chunk
back (``tight_gain`` clear), which forgets a page when a swap of it
(``swap_drop_valid``) or a page command zeroes it. ``ev_reclaim`` is the
``RECLAIMS`` event. A candidate from the bank pipelines is registered before
it is compared with the table, so it joins the table two cycles after
``reclaim_valid``.

The list of pages that gave no gain has eight slots, each with a valid bit
and a page, and an 8 by 8 age matrix in which bit (i, j) is set when slot i
was written before slot j. A page is placed in the lowest free slot, and
when every slot is valid it replaces the slot that is older than all
others. Slots cleared by a swap or a page command in the same cycle count
as free. A page that is already listed keeps its slot and becomes the
youngest. A write makes its slot younger than all others. The matrix
resets to zero, which is safe because every slot is written before the list
first fills.
Assertions check that no page is listed twice and that a full list has
exactly one oldest slot.

The initialization counts (entry block and page) form their carries and the
last-page compare from their own registers, so the memory port's
``mem_wr_ready`` only selects the next value.

Repack engines
--------------

``imc_repack`` holds ``CFG.repack_engines`` (2) engines. An engine takes a
page from the tight port, the reallocation buffer's repack queue, the
buffered lines or the background queue of four pages (``bg_valid``,
``bg_page``), takes the page lock, and
reads every line through the bank pipeline with ``OP_RP_READ``, which
passes the lock. The bank pipelines send the block reads of these ops on
the memory port's ``RDC_REPACK`` client (the top level steers them by
``tag.repack``). ``imc_repack`` issues a read only while ``local_credit``
is high and fewer than ``CFG.local_queue`` - 2 of them are in the bank
pipelines or queued at that client, whose queue is ``CFG.local_queue``
deep. The margin covers the cycles an op takes from the op port into that
count. The lines come back
through the decompressor with ``tag.repack`` set. The engines' own
compressor gives each line's present size. The answer of each read also
gives the block and bucket the line was read from, which the engine turns
into a page cursor by matching the block's chunk against the entry's
pointers (``rp_freed``), so it can tell which chunks keep their pointer.

The pages left with buffered lines (orphans) are found from page compares
of each buffer entry against each engine's page, registered a cycle
before the start. A registered compare is exact for an entry that was
valid in both cycles, because an entry keeps its key while it is valid,
and for an engine that did not start at the last edge. An entry that only
became valid, or that a just started engine may hold, is unsure for a
cycle. While any entry is unsure and no orphan is found, the background
queue and a reclaim wait, so the order of the sources is kept.

The background queue is served only while every engine is idle. No
buffered page is held by an engine then, so the take of a background page
checks the reallocation buffer's valid bits alone, without the page
compares that find the pages left with buffered lines.

The engine lays the page out in one pass over the lines (``S_PLAN``, one
line a cycle, with the line's size fetched a cycle ahead of its placement),
chooses the mode (``S_DECIDE``), marks the kept chunks in a second pass
(``S_KEEP``), takes the other chunks from the allocator in cycles the bank
pipelines leave free, and writes one full beat per block of a new chunk on
the ``WRC_REPACK`` client. It waits for every response, swaps the entry
with ``OP_RP_SWAP`` (the buffered lines of the page are dropped in the same
step), releases the lock and frees the old chunks that were not kept
through ``imc_capacity``. A failed write or a lack of chunks frees the new
chunks and leaves the page as it was.

The uniform ``B`` = 8 layout of a repeated growth repack is decided from a
history of the pages of the last 15 growth repacks, held in
``imc_repack``. The repack being decided is the sixteenth, so a hit on its
page (``repeat_hit``) means that it is the second within the last 16. Each
engine reports a swapped growth repack (deferral, buffered lines or
background) on ``ev_growth``. Tight repacks and skipped, aborted or
poisoned repacks do not enter the history. The pages are staged for one
cycle and then shifted in, two at once when both engines swap in the same
cycle (engine 0 first), so the shift is fed from registers. A staged page
cannot be decided again before it reaches the history, because its next
repack must first take the lock and read the page.

A tight repack is skipped in ``S_DECIDE`` when it is a reclaim and the
chosen layout needs at least as many chunks as the read answers' held
count (``slot`` of ``OP_RP_READ``), and in the first cycle of ``S_ALLOC``
when the trimmed kept mask covers both the chunks the layout needs and the
old entry's pointers (``chunks_same``). Either way the engine releases the
lock and returns to idle with ``tight_skip`` set beside ``tight_done``.
An engine whose growth or background repack ended for lack of chunks
waits for the pool to leave critical, unless a tight request waits on the
port (``tight_valid`` without a tight repack running): it then drops the
restart and is free for the request. A growth page keeps its deferred
lines and is found again from the reallocation buffer.
A read answered ``ANS_MISS`` sleeps on its MSHR, and a fill wake with
``fill_err`` on that MSHR (also in the cycle of the answer) stops further
reads and ends the repack as for a poisoned entry once the reads in flight
are answered.

The unit is divided into the modules below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``imc_repack``
     - Host writes not yet handed to the memory port, buffered lines of each
       engine's page, read credit, the op, chunk and block write ports
       shared by the engines, and the compressor of the present sizes
   * - ``imc_repack_start``
     - Source and page of the next repack, the orphan search and the takes
       from the tight port, the repack queue and the background queue
   * - ``imc_repack_background``
     - Background queue of four pages
   * - ``imc_repack_tight``
     - Engine and outcome of the running tight repack
   * - ``imc_repack_history``
     - Pages of the last 15 growth repacks and the ``repeat_hit`` compare
   * - ``imc_repack_engine``
     - Sequencer of one engine
   * - ``imc_repack_lines``
     - Per-line state of the reads (lines still needed, present sizes,
       unreadable lines and where each line stood)
   * - ``imc_repack_plan``
     - Packed walk over the present sizes and the new codes
   * - ``imc_repack_decide``
     - Mode choice
   * - ``imc_repack_chunks``
     - Kept, taken and freed chunks
   * - ``imc_repack_emit``
     - Keep walk and emit walk over the lines
   * - ``imc_repack_store``
     - Line data and encodings with the slot placement

``imc_repack_emit`` runs the two walks over the lines: the keep walk, one
line a cycle, and the emit walk, which reads each placed line from
``imc_repack_store``, gathers a block and sends it when the next line falls
in another block.
Both walks rotate a copy of the codes and line state by one line per step,
so the current line is always at index 0 and no step selects among 64
lines. A walk is exactly 64 steps, which leaves the copies in order for the
next walk.

Registers
---------

``imc_csr`` drives ``imc_regs_t`` to every unit and takes status and event
pulses from them (``imc_events_t``). It decodes the APB port and holds the
control registers and the interrupt. ``imc_csr_cmd`` holds the page command
registers and their status, ``imc_csr_errlog`` maps error events to log
kinds and keeps the log, and ``imc_csr_stats`` keeps the counters. The
poisoned pages of repack commands reach the log on their own inputs
(``poisoned``, ``poisoned_page``) beside ``imc_events_t``.

The address is decoded in the setup phase into ``reg_id_q``, with the
counter number and the direction, and the access phase reads the register
from flops alone. Every field that can change without a transfer (status,
``FREE_COUNT``, ``LOST_CHUNKS``, ``CMD_STATUS``, ``IRQ_STATUS``, the error
log and ``ECC_INJECT.ARM``) is read through ``view_q``, a copy taken each
cycle, and the counters read one cycle late as well. A read therefore
returns the values of its setup cycle, as a read taken in the setup phase
would. The other fields change only by a write, which ends before the
setup phase of the next transfer.

The decode registers are reset, so a transfer whose access phase waits
through reset finds no decode in the first cycle after it. In that cycle
alone (``decoded_q`` low) the address and direction are decoded from the
port, which APB holds through the access phase. ``apb_prdata`` and
``apb_pslverr`` therefore have a path from ``apb_paddr`` and ``apb_pwrite``,
which static timing sees in every cycle. It runs between the port's input
and output delays.

A write of ``ECC_INJECT`` in the cycle in which the metadata cache reports
the injection done (``ecc_inject_done``) keeps its new value, so that a new
``ARM`` arms the next array write. ``ARM`` is then held low towards the
cache for one cycle while the register still reads 1, because the cache
frees its used flag only once it has seen ``ARM`` low after the done.

The statistics block registers each cycle's steps before the 48-bit adds.
Each counter adds its step to the low 16 bits and registers the carry,
which steps the upper 32 bits in the next cycle. The count that is read is
the upper part with the low part of the cycle before (``low_last_q``),
which is the count of the cycle before.
For ``COMP_BYTES`` and ``COMP_LINES`` it keeps the compressed size of each
write tracker's line from the compressor output (``comp_trk``) and adds it
when the metadata cache answers that tracker's write as placed
(``line_placed``, ``placed_trk``). ``REPACKS`` and ``REPACK_ABORTS`` take a
count, because both repack engines can finish in one cycle.

Metadata cache
==============

``imc_meta_cache`` holds the page entries in ``CFG.meta_banks`` (4) banks
(``imc_meta_bank``), each of ``CFG.meta_sets`` (128) sets of
``CFG.meta_ways`` (8) ways, 4096 entries in all. The bank is picked by page
bits [1:0]. A bank keeps the tags of a set in one row of its tag array and
the entries with their group cursors in its data array, both behind
``imc_ram_1p``. Each tag and each 64-bit word of an entry carries a SECDED
code, and the cursors are stored without one. ``imc_meta_route`` takes at
most one op a cycle into each bank, and ``imc_meta_merge`` gathers the
banks' answers and requests onto the unit's outputs. The MSHRs and the
writeback buffer are shared by the four banks, and each bank has a wait
queue and a pool of free MSHRs of its own.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Work
   * - ``imc_meta_route``
     - Op offered to each bank from the read, write and repack op ports
   * - ``imc_meta_merge``
     - Answers, memory and local reads, buffer claims and freed pages of the
       banks onto the unit's outputs, and one reclaim and one background
       candidate a cycle (``imc_meta_pick``)
   * - ``imc_meta_mshr``
     - ``CFG.mshrs`` (32) MSHRs, the pool of free MSHRs of each bank,
       metadata reads, cursor scan (``imc_layout_scan``) and install pick
   * - ``imc_meta_wb``
     - ``CFG.writeback_buffer`` (8) victims waiting for their write to memory
   * - ``imc_meta_wait``
     - Ops refused for lack of an MSHR, in a queue for each bank, and the
       keep slots of each bank
   * - ``imc_meta_bank``
     - Slots of the bank pipeline, the op and the events of each bank, and
       the four stage modules below
   * - ``imc_meta_owner``
     - c0 of each bank: ``imc_meta_slot``, ``imc_meta_prefetch`` and the
       compares of the owner's page with the ops ahead
   * - ``imc_meta_compare``
     - c1 of each bank: ``imc_meta_tags``, ``imc_meta_lookup``,
       ``imc_meta_busy`` and ``imc_meta_ways``
   * - ``imc_meta_entry``
     - c2 to c4 of each bank: ``imc_meta_store``, ``imc_meta_check``, the
       error action and the install with its victim
   * - ``imc_meta_layout``
     - Layout stage of each bank (``imc_layout``), its results on the
       bank's outputs and ``imc_meta_reclaim``
   * - ``imc_meta_slot``
     - Owner of c0 and the pacing of installs, in each bank
   * - ``imc_meta_tags``
     - Tag array, its check and the repair of a corrected row
   * - ``imc_meta_lookup``
     - Answer of the compare stage
   * - ``imc_meta_ways``
     - Valid, dirty and recent state of the ways and the victim choice
       (``imc_meta_victim``)
   * - ``imc_meta_busy``
     - Ways that the victim choice passes over (locked pages and hits ahead)
   * - ``imc_meta_prefetch``
     - Prefetches of the pages ahead of a stream
   * - ``imc_meta_check``
     - Pick and check of the entry in c2 and c3, and the victim for the
       writeback buffer
   * - ``imc_meta_store``
     - Use of the data array's port, the update buffer of
       ``CFG.update_buffer`` (4) changed entries (``imc_meta_upd``) and the
       data array itself (``imc_meta_data``)
   * - ``imc_meta_reclaim``
     - Reclaim and background repack candidates of a write
   * - ``imc_meta_secded_enc``, ``imc_meta_secded_dec``, ``imc_meta_flip``
     - SECDED code, check and the flips of an error injection
   * - ``imc_meta_event``
     - Events of the four banks spread over later cycles, one a cycle
   * - ``imc_meta_event_record``
     - Fatal tag events of the four banks, one a cycle, each with its bank,
       set and way

Boundary registers
------------------

The allocator's state, the error injection settings and the fill
responses are registered where they enter the cache, so no path runs from
those inputs to an output of the unit, into the registers of the layout
stages or to the wide write data of the arrays.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Use
   * - ``alloc_valid_next``, ``alloc_crit_next``
     - in
     - Registered into the offer and the critical flag that the layout
       stages of the banks and ``wake.chunk`` read
   * - ``alloc_ptr_next``
     - in
     - Registered into the pointer that the layout stages write and pop
   * - ``alloc_valid``, ``alloc_crit``, ``alloc_ptr``
     - in
     - Read only by the assertions that the registered values equal them
   * - ``swap_entry``, ``swap_cursors``
     - in
     - Registered before the layout stages that write them in a swap
   * - ``ecc_inject``
     - in
     - Registered before the banks and the injection grant
   * - ``mem_rd_resp_valid``, ``mem_rd_resp``
     - in
     - Registered with no select or enable before the MSHRs take them

The registered offer and critical flag equal ``alloc_valid`` and
``crit_wm_hit`` in every cycle, so a host write waits exactly while the
pool is critical, and a pop is never made without an offer. ``wake.chunk``
is the rising edge of the registered offer without the critical flag,
which is the first cycle in which a layout stage can take the chunk.
``CRIT_WM`` is locked while the block runs, so the flag never lags a
register write.

The allocator's pointer changes when the allocator loads a row from its
RAM, moves its free row to the allocation side or is started, and after
every pop, whether a layout stage or a repack engine made it (a repack
engine pops only in cycles in which no layout stage does). A copy of
``alloc_ptr`` registered in the cache would hold the old pointer in the
cycle after each of these changes, and a layout stage that popped in that
cycle would write a chunk already in use into its entry. The allocator
therefore gives ``alloc_ptr_next``, the pointer after the changes of the
cycle, in the same way as ``alloc_valid_next``. The candidates after a
pop, after a row load or move and after a start are formed from its
registers and the row RAM's read data, and the pop only selects one. The
registered pointer equals ``alloc_ptr`` in every cycle with an offer, which
an assertion checks, so a layout stage may pop in consecutive cycles as
before, and the repack engines, which read ``alloc_ptr`` directly, see the
same pointer as the cache.

A repack engine holds its new entry and cursors while its swap op is in
flight, from the offer to the answer, and the op passes the route
and at least four stages of its bank before the layout stage reads them,
so the copies registered a cycle late are the ones that the engine
presents. An assertion checks that every swap writes the entry and cursors
that one of the engines still presents.

The offer and the critical flag (``chunk_valid_q``, ``chunk_crit_q``) are
reset synchronously by a local stage (``chunk_rst_n``), which is asserted
with ``rst_n`` and released one cycle after it. They are the only control
state of the cache without an asynchronous reset, for two reasons. They
drive the layout stages of all four banks, and on the unit's reset tree
they missed recovery at the slow corner (``doc/layout.rst``). Reset
asynchronously from the stage, they had a register as their reset, which
the equivalence check's rule for clocks and resets does not accept. The
stage feeds only their data inputs. The internal reset is held for at
least one rising edge of ``clk`` and the stage for one more, so both flops
are reset before any layout stage leaves reset. While the stage holds
them, the offer is low and the flag is high, so no layout stage pops and
the allocator's port takes no transfer. The allocator offers nothing until
the initialization command starts it in any case, many cycles after
reset. An injection armed by ``ECC_INJECT`` can reach a write one
cycle later than it would without the register, which software cannot
observe.

``imc_meta_route`` picks the op offered to each bank from the op valids,
the bank bits of the pages and its own preference registers, without the
bank's ready, which arrives late and gates only the handshake. The cache
compares the page of each op port with every busy MSHR before the routing,
and the route passes those matches along with the op. The slot of each
bank selects the page of c0 by the offer as well. The repack engines' op
port is routed beside the two host ports. A repack op that lost its bank
is preferred over the host ops in the next cycle, and a repack read never
enters in the same
cycle as a host read, because their answers would meet at the single host
read and local read outputs. The offer differs from
the handshake only in cycles in which a fill's bubble or a tag repair
leaves c0 empty.

Bank pipeline
-------------

An op is accepted in stage c0 and its answer leaves the layout's output
register five cycles later, which is the whole added latency of the
metadata cache on a hit.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - c0
     - Slot owner (a fill, then a host or repack op, then a prefetch), tag
       array read, page compares for forwarding and MSHR joins (each
       candidate compared on its own, the owner's results picked), data
       port for the next cycle
   * - c1
     - Tag compare beside the tag check (``imc_meta_tags``,
       ``imc_meta_lookup``), way state and victim choice (``imc_meta_ways``),
       update buffer and writeback buffer lookups, MSHR join or allocation,
       data array read of the set in every way pair
   * - c2
     - Way select of the data read, check; a fill reads its victim and
       writes its tag
   * - c3
     - ECC action, layout input; a fill writes its entry
   * - layout 1, 2
     - Group scan and line summaries, then the placement decision
       (``imc_layout``); the entry change goes to the update buffer

The page of the op in c1 is also held in a copy that loads only with a
valid op. The copy feeds the way state and the compares of c0 with the op
ahead, so the c1 page register drives fewer loads. Synthesis keeps the two
apart because they load under different conditions.

Data array
----------

The data array of a bank is split by way pairs. Ways 2k and 2k+1 of every
set share two ``imc_ram_1p`` of 256 lines, one for the coded entry and one
for the cursors, addressed by the set and the way's low bit. A bank
therefore has four pairs, each of nine 256x64 macros for the coded entry
and three 256x32 macros for the cursors, as many as a single array of 1024
lines would take.

``imc_meta_store`` owns the array's single port and chooses its use one
cycle ahead. ``imc_meta_data`` registers that choice, with a copy of the
set for each pair, and drives the macros from those registers, with the
SECDED encoders between the write data register and the macros. The entry
of a write-through has a register of its own and is selected after the
registers, because the layout gives it late in its last stage. An error
injection is granted in the cycle of the array write, to the
lowest-numbered bank that writes, and its flips are applied after the
encoder. The encoder places the check bits of a word at the powers of two
between its data bits, while the injection counts the data bits of all
words first, so ``imc_meta_flip`` compares the injected positions with a
constant position for each code bit. The tag array uses the same mapping
with its one word a way. There an injection is granted only to the tag
write of an install, and the repair of a corrected row is written without
flips. In priority order the port serves:

#. a write-through of a changed entry when the update buffer is full,
   written in the cycle after the layout gives it,
#. the victim read of an install, in the fill's c2,
#. the install write, in the fill's c3,
#. the read of a host op, in its c1,
#. a drain of the update buffer.

A host op takes the port as it enters c0, before its tags are compared,
and in c1 reads its set in all four pairs at once. The only pin that waits
for the compare is each pair's way bit, which is the hit of the pair's odd
way, so one tag compare and no wider logic lies between the tag array and
the data array. The pair of the hit way is registered and picks the read
data after the macros, ahead of the check. A miss therefore reads too, and
a drain waits for a cycle in which no host op enters c0 and no fill is in
c1.

A host op whose read loses the port to a write-through is answered
``ANS_RETRY``, as is one with a tag error, whose data read is ignored. A
fill reads its victim whenever the victim is dirty, before the update
buffer is searched for a newer copy. An install whose victim read or
install write loses the port to a write-through is aborted, and its MSHR
tries again after the backoff. Fills reach a bank at least three cycles
apart and keep host ops out of c0 for two cycles, so they never compete
with each other or with a host op's read.

``imc_meta_mshr`` starts at most one install a cycle. It finds the lowest
ready MSHR of each bank a cycle ahead and registers it, with its page, its
error flag and a one-hot select, beside the flag that the bank has one. The
pick then chooses only the bank: the lowest one that has a ready MSHR,
accepts a fill, had no install in the last two cycles, and while the
writeback buffer has room for every install in flight. The room check is
registered. It counts the installs picked in its cycle but not the entries
released, so it can hold an install back for a cycle but never passes one
without an entry kept for it. A registered choice is stale only for a bank
whose ready MSHR was picked in the cycle before, and the spacing keeps that
bank out until the choice is renewed. Whether a bank is offered (a ready
MSHR and no install in the last two cycles) is registered too, so the pick
reads one flag a bank beside the bank's own ready input. A fill therefore
becomes ready for its install one cycle after its cursor scan ends.

An MSHR reads its entry at block ``META_BASE + page``. The carry out of
the low 16 bits of that sum is formed when the MSHR is allocated and kept
beside its page, so the read request adds the two halves side by side.

A lookup that misses in the arrays but finds its page in the writeback
buffer allocates an MSHR that copies the entry out of the buffer instead
of reading memory. The MSHR pins the buffer entry until the copy is read,
and the copy then takes the path of a fill response through the cursor
scan and the install. Ops that look the page up meanwhile join that MSHR,
and every op that joined sleeps on it and replays after the install. The
MSHR keeps a copy flag from its allocation, which is picked with it for the
install and carried with the install through the bank pipeline.

Registering every address pin after the compare would add a cycle to the
hit latency. Reading all eight ways from the set register would take eight
arrays of 128 lines, 88 macros a bank where the pairs take 48, and read
twice the bits of the pairs. The pairs read four times the bits of a
single-way read.

Hits and misses are reported to the statistics as counts per cycle, up to
one a bank, so that no event is lost when both op ports pass ops. A host or
command op counts a hit when its tags match in c1 and a miss when it is
answered ``ANS_MISS`` while its page is not in the writeback buffer. An op
that finds its page only in the writeback buffer therefore counts nothing
at that lookup, and its replay after the copy is installed counts its one
hit. A fill counts in ``META_FILLS`` at its install, unless it failed or
its MSHR holds a copy, so prefetches that find their page in the
writeback buffer count nothing either. A fill
response enters through a register with no select or enable, so that each
input bit reaches one flop and the hold repair of the layout pads a short
path. This adds a cycle to every fill and none to a hit. The response is
registered once more before the MSHRs scan it for the group cursors, and
the entry that lands next (a response, or an entry copied from the
writeback buffer) is selected ahead of that register, so the scan starts
from a flop.

A read, read-modify-write or write that hits line 0 of its page starts a
prefetch of the entry three pages ahead, and one that hits line 32
prefetches of the pages two and three ahead, a cycle apart, when the hit
belongs to a stream. Each bank
keeps the last four pages that host reads and writes passed c2 with, with
a flag for each half of the page that they touched, in order of use. A
page that passes c2 again moves to the newest place with its flags
merged, and a new page replaces the one that passed longest ago, so the
table takes one op a cycle. A hit of line 0 of page P belongs to a
stream when page P - 1 is in the table of the bank below (bank
``(b - 1) mod 4``, which holds P - 1) with its upper half touched. A hit of
line 32 belongs to a stream when page P is in its own bank's table with
its lower half touched. The check reads the tables in c2, before the hit
itself is entered, and its result is registered beside the page ahead.
Random reads over a large footprint thus start no prefetch, and their
fills evict no live entry for pages that nobody reads.

The first page of a stream has no stream before it, so its line 0 starts
nothing, and its line 32 asks for the page three ahead as well. A stream at one line per cycle reaches the
page three ahead 192 cycles after its line 0. At the longest memory
latency of 120 cycles the fill is installed about 150 cycles after the hit:
5 cycles to reach the bank and allocate an MSHR, about 10 through the MSHRs
and the memory port each way, and 10 for the cursor scan and the install.
The entry is therefore in place before the stream gets there, unless the
fill waits for an MSHR, the memory or the bank, and lines that come early
sleep on the open MSHR. In a running stream the page two ahead is already
cached or being filled, so its prefetches cost free slots in those banks.
They cover the start of a stream, whose first pages would otherwise miss
one after another.

The page ahead is formed in c2 and checked against ``HOST_PAGES`` a cycle
later, and the request reaches its bank three cycles after the hit. There
it waits for a cycle in which no fill or op enters, and a request that
arrives while another waits is dropped. A prefetch allocates an MSHR only
while more than a quarter of the MSHRs are free, or when its entry is in
the writeback buffer, and never while an op waits for an MSHR or one is
kept in its bank.

Array errors
------------

The check in c2 corrects a single-bit error in the entry read by a host
op and marks a double-bit one, and the op is answered ``ANS_RETRY``. In c3
the bank acts on the error as the table gives.

.. list-table::
   :header-rows: 1

   * - Entry
     - Single-bit error
     - Double-bit error
   * - Clean
     - Corrected entry pushed into the update buffer, or the way dropped
       when the push is not taken
     - Way dropped
   * - Dirty
     - Corrected entry pushed into the update buffer
     - Entry pushed with mode 7 and its page reported to the error log

A push is not taken when the update buffer has no room or a layout update
takes the buffer's input in that cycle. The error is counted in
``ECC_CORRECTED`` or ``ECC_UNCORRECTED`` only when its action is taken.
A dirty entry whose push is not taken stays as it is, and the op's retry
reads the same word and tries again, so each error is counted and logged
once. Under a steady stream of updates in its bank such an op keeps
retrying until the stream pauses. An op of the same page that reaches c3
within two cycles after a taken action leaves the error alone. The bank
reports the errors of the tag check in c1 and of the entry check in c3 on
event bits of their own, which ``imc_meta_event`` counts as separate
sources, so a tag error and an entry error found in one cycle count twice.

The tag check in c1 covers every way of the row. A tag error in a valid
way answers the op ``ANS_RETRY`` and aborts a fill's install. A way with a
double-bit error is dropped at once, and the corrected row is written back
to the tag array from a repair register. The slot keeps ops and prefetches
out of c0 in the cycle after the error, and the repair is written in that
cycle unless a fill's lookup takes the port. It is then written one cycle
later, while the fill's bubble keeps c0 empty. A single-bit tag error of
another set found while a repair waits is neither repaired nor counted,
and the op's retry finds it again. A corrected tag error is counted when
its repair is taken, and an uncorrected one when its way is dropped. An op
that read the row before the repair was written finds the same error and
counts nothing.

A double-bit error in the tag of a valid dirty way raises the bank's fatal
event in c1 (``imc_meta_compare``), with the set and the lowest such way of
the row, and every way of the row with a double-bit error is dropped. The
cache registers the event with its bank, set and way and passes it through
``imc_meta_event_record``, a queue of eight records that gives one pulse a
cycle, lowest bank first within a cycle, each with its own record. The
error log therefore takes the ``FATAL_TAG`` way from the pulse that it
counts. An assertion checks that no record finds the queue full, which
would need more than eight such errors within a few cycles.

Poisoned pages reach the error log one a cycle from a slot of one page a
bank, lowest bank first. The cache registers each bank's victim page, op
page and victim double-error flag, and selects the poisoned page after
those registers, so the victim's check ends at a single flop. A bank holds
its next poisoned page while the previous one is in the slot or in the
register before it. The dirty
double-bit push is then not taken, as above, and an install whose victim
is dirty is aborted and tried again by its MSHR, because the victim's
check could poison it. No poisoned page is lost when several banks find
them in the same cycles.

MSHR waits
----------

Each bank orders the ops that it refuses for want of an MSHR on its own,
and keeps up to ``MSHR_KEEP`` (4) free MSHRs for the ops that it has woken.
A bank's waiters hold back only the misses of that bank.

``imc_meta_mshr`` sets free MSHRs aside for each bank in a pool of up to
four. The first MSHR of a pool is the bank's candidate, which an allocation
takes, and the next one is the candidate in the following cycle. Each cycle
the lowest free MSHR outside the pools is added to one bank whose pool is
below its target, round robin from the bank after the last one served. The
target is four while the bank has an op queued, a refusal registered or an
MSHR kept, and one otherwise. A bank above its target gives its first MSHR
back, one a cycle, so a bank none of whose ops waits holds at most one
free MSHR.

A miss may allocate in these cases (``may_alloc``):

* its op is named in a keep slot of its bank,
* no op of its bank is queued or registered as refused, and the bank's
  pool holds more MSHRs than the bank keeps (``open``).

Any other miss that cannot join a pending fill is answered ``ANS_FULL``. A
prefetch allocates only under ``open`` of its bank, and only while it hits
the writeback buffer or more than a quarter of the MSHRs are free. The
pool of a bank always holds at least as many MSHRs as the bank keeps, so
an op that may allocate always finds a candidate.

``imc_meta_wait`` registers the refusals of c1 and then pushes each onto
the queue of its bank. A registered refusal already counts as a waiter of
its bank, so no miss of that bank in the next cycle passes it. A queue has
a place for each read tracker, each write tracker, the page command and
each repack engine (``CFG.read_trackers`` + ``CFG.write_trackers`` + 1 +
``CFG.repack_engines``, 259 in all), because each of them has at most one
op waiting and all of them can wait in one bank.

At most one bank is woken a cycle. It is chosen round robin, from the bank
after the last one woken, among the banks whose oldest op is old enough
and whose pool holds more MSHRs than they keep, counting an MSHR added to
the pool in that cycle. The oldest op leaves the queue for a free keep
slot, and the wake that names it leaves in the next cycle. A refusal
enters the queue two cycles after c1 and its answer leaves the layout
``layout_stages + 2`` cycles after c1, so an op is not popped in the
``layout_stages`` cycles after its push, and its wake comes at least a
cycle after its answer. A bank can have four woken ops on their way, and
the banks are woken in consecutive cycles, so the round trip of a wake
does not limit how fast freed MSHRs are taken up.

A repack engine is queued once. A later refusal of the engine while it is
queued is dropped, and the bank that holds the engine then pops nothing
for ``layout_stages + 1`` cycles, so that the engine's wake does not come
before that answer either. An engine refused in the cycle of its own pop
is queued again and keeps its slot when it is popped again.

The named op allocates, joins a fill or hits at its first lookup. It can
still be answered ``ANS_RETRY`` for a tag error, a lost data read, a fill
that is closing or an entry that is being evicted, and then replays with
its slot kept. Any other answer frees the slot at the end of the cycle, so
a second read of the same repack engine in the next cycle is refused rather
than taking an MSHR that has gone.

A kept MSHR is not released after a time, so the order of refusal holds for
every op. A named tracker or page command always looks up again, because
it reissues its op on the wake and the wake never comes before its answer.
Nor does a tracker answered ``ANS_FULL`` sleep on the announcement of a
fill of its page before that lookup (see Fills under Host port).
A repack engine whose repack ends after its wake, for example because a
fill of another of its reads failed, need not return to that bank. Its
slot is freed when an op of the same engine reaches c1 of another bank, or
taken by its next lookup in the same bank, and until then the slot and one
MSHR of the pool stay kept.

An op with j ops of its bank ahead of it in the queue is woken once j + 1
MSHRs have been kept for that bank. While the bank has waiters it gets at
least one of every four MSHRs added to the pools, except while all four of
its slots are full, which lasts only until one of its woken ops looks up
again. The op is therefore woken after at most 4(j + 1) MSHRs, 1,036 with
the reference sizes, have been added to the pools after its refusal.

Fills bound the rate of misses. With the reference 32 MSHRs, and the DRAM
latency of 60 to 120 cycles (90 on average) of the performance runs, each
fill keeps its MSHR for more than 90 cycles on average, so at most
32 / 90 = 0.356 fills a cycle can end. Random reads over 128 MiB
(``perf_random_large``) need 0.870 fills a read, which caps them near
0.41 lines a cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - ``look_valid``, ``look_op``, ``look_status``
     - bank, c1
     - the host or repack op at the compare and its answer
   * - ``may_alloc``
     - ``imc_meta_wait``
     - per bank: the op at c1 may take an MSHR
   * - ``open``
     - ``imc_meta_wait``
     - per bank: no op of the bank waits and its pool holds an MSHR beyond
       those kept (prefetches allocate only then)
   * - ``pool_deep``
     - ``imc_meta_wait``
     - per bank: the bank has waiters or kept MSHRs, so its pool target is
       four
   * - ``pool_count``
     - ``imc_meta_mshr``
     - per bank: free MSHRs in the pool
   * - ``cand_valid``, ``cand``
     - ``imc_meta_mshr``
     - per bank: the first MSHR of the pool

Layout stage
------------

``imc_layout`` has two stages. In stage 1, ``imc_layout_lines`` finds the
masks of the earlier and later lines that hold a slot, the line's code and
size, the size of the first later line with a slot, and the inflation
blocks in use. A line holds a slot when its code is nonzero, or, for an
inflation code, when the dead entry it points to is nonzero. The size of
every line is looked up beside the masks, and the tree of first-of-two
picks that finds the first later line carries sizes, so no lookup follows
the pick. ``imc_layout_group`` places the lines of the op's group that
come before the op's line, starting from the group's start cursor, and
gives the cursor before the line. It selects the group's codes first. The
per-line placement tables give, for each start bucket, the blocks passed
and the bucket reached as a one-hot vector. Each table is one and-or of the
line's decoded code over fixed tables for codes 0 to 8 and over the tables
of the seven dead sizes, which are formed from the dead field beside the
decode. The tables are composed in a tree of two levels, and the start's
row of the first half is carried through the second half. Stage 1
registers the start cursor with the top blocks kept as they are and plus
one, and the blocks passed by each half. Stage 2, where the cursor has
time to spare, adds both to the four low blocks of the start, and the carry
picks the top blocks. The two halves pass at most 14 blocks, so the sum
carries at most once. The bank gives the line of the op that enters in the
next cycle on ``next_line``, and the layout registers it decoded: the
group as a one-hot select, the line itself and the lines before it as
masks, and the lines of the group that come before it. The group select,
the line masks and the group scan therefore start from flops of their own.
A register that held the line as it is would be merged by synthesis with
the bank's op register, which drives the compares of the same stage.
The reallocation buffer's keys and the repack locks are compared in the
same stage. In stage 2, ``imc_layout_room`` finds the room
for the line (its present slot, growth in place, an append after the last
line, or an inflation block), and ``imc_layout_decide`` decides the
placement, the new entry and the answer.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``imc_layout``
     - Group select, stage 1 register, cursor before the line, output
       register and page events
   * - ``imc_layout_decode``
     - Line of the next op, registered decoded
   * - ``imc_layout_lines``
     - Masks of the earlier and later lines with a slot, the line's code
       and size, and the inflation blocks in use
   * - ``imc_layout_group``
     - Placement of the group's lines before the op's line
   * - ``imc_layout_ahead``
     - Relation of the line to the line of the op one stage ahead
   * - ``imc_layout_buffer``
     - Reallocation buffer and lock compares, and the buffered line after a
       drop or claim of the op ahead
   * - ``imc_layout_forward``
     - Fields and forwarding selects of the op behind, registered from the
       decision of the op ahead
   * - ``imc_layout_room``
     - Room for the line
   * - ``imc_layout_decide``
     - Placement, new entry, answer and requests, and the inflation blocks
       and size left for the op behind

An op on the same page as the op one stage ahead uses the entry that op
leaves. The selects of that forward, and the small fields that the
decision reads first (code, size, chunks held, inflation blocks in use,
mode and tail), are decided in stage 1 from the decision of the op ahead,
so stage 2 starts from registers. Whether the line ahead is the last
earlier line with a slot, or lies at or before the next later one, is read
from the masks, with no priority encoder of the 64 lines. The new entry
and cursors are also given on ``next_entry`` and ``next_cursors``, the
inputs of the output register, valid with ``next_entry_we``.

The page events ``mapped`` and ``unmapped`` of an op are asserted in the
cycle after its output. They are registered from the chunks held before
and after the write (``fwd_held``), which stage 2 already registers for
the op behind. Formed from the new entry's pointers in stage 2, they were
the slowest paths of the metadata cache. The bank passes them to
``imc_meta_event`` without gating them by the output's valid, and
``MAPPED_PAGES`` changes one cycle after the entry is written.

Reclaim candidates
------------------

A bank reports a page as a reclaim candidate when an ``OP_WRITE`` answered
``ANS_DONE`` leaves the layout with an entry in packed or uniform mode that
holds an inflation code (9 to 15), a nonzero ``dead`` field, or a nonzero
chunk pointer none of whose eight blocks holds a line with a slot. In a
packed page such a chunk lies wholly at or above the page's tail cursor. In
a uniform page every line of such a chunk has code 0. Poisoned entries are
never reported.

Each bank registers its candidate, and ``imc_meta_merge`` takes one of the
four in the next cycle, round robin from the bank after the last one
taken, and registers it onto the outputs. The other candidates of that
cycle are dropped, because the reclaim table is a hint.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Timing
   * - ``reclaim_valid``
     - out
     - 1
     - One cycle, two cycles after the write's answer on ``wr_ans_valid``
   * - ``reclaim_page``
     - out
     - ``PAGE_W``
     - The page, valid with ``reclaim_valid``
   * - ``bg_repack_valid``
     - out
     - 1
     - One cycle, two cycles after the answer of a write placed by inflation
       that leaves exactly ``REPACK.INFL_THRESHOLD`` (when nonzero)
       inflation blocks in use
   * - ``bg_repack_page``
     - out
     - ``PAGE_W``
     - The page, valid with ``bg_repack_valid``

Checks
------

The entry written by each ``OP_RP_SWAP`` is scanned as a fill would be
(``imc_layout_scan``), and an assertion checks that the group cursors of
the swap equal the scanned ones. Repack ops enter the cache one a cycle, so
at most one bank swaps in a cycle and one checker (``imc_meta_swap_check``)
serves all four. The scan feeds only that assertion, so it is not
synthesized.

Host port
=========

``imc_host_port`` joins the modules below. Every one takes ``CFG`` and the
structs it passes as type parameters.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Work
   * - ``imc_host_rd``
     - Read side: the AR front end (``imc_host_ar``), which checks bursts and
       splits them into lines, the read trackers (``imc_host_rd_trk``) and
       the read buffer with the R channel (``imc_host_rbuf``)
   * - ``imc_host_rd_entry``
     - Free read tracker and the order of a new read line: the write it
       waits on or blocks, the open fill and page command of its page, and
       the issue in its allocation cycle
   * - ``imc_host_rd_chain``
     - Order of the read trackers of each AXI ID: tails, heads and R picks
   * - ``imc_host_rd_grant``
     - Registered read tracker requests and the oldest-first grant
   * - ``imc_host_rd_fwd``
     - Forwards to read trackers from the raw write buffer, picked from
       registered requests
   * - ``imc_host_aw``
     - AW and W handshakes, burst table and B responses
   * - ``imc_host_wr_trk``
     - Write trackers, per-line order, partial-write reads and local merges
   * - ``imc_host_wbuf``
     - Raw, strobe and compressed write buffers, compressor input, memory
       and reallocation buffer writes
   * - ``imc_host_cmd``
     - Page commands, ordered as writes to the whole page
   * - ``imc_host_issue``
     - The read and write op registers toward the metadata cache
   * - ``imc_host_fill``
     - Announces each metadata fill as it opens, for the trackers of its
       page
   * - ``imc_host_wake``
     - Which sleeping trackers, answers and commands a wake ends, and which
       of them a failed fill ends with an error
   * - ``imc_host_page_check``
     - The open fill and the page command that a new line's page meets
   * - ``imc_host_age``, ``imc_host_pick``, ``imc_host_next``,
       ``imc_host_select``
     - Oldest-first grant, lowest-index pick, a registered pick offered a
       cycle ahead (free trackers, forwards, local merges) and the read of a
       word by a one-hot grant, shared by both tracker arrays, the burst
       table and the read buffer

A burst takes a free entry of the burst table at its AW handshake. It may
send B once its last W beat is in, none of its lines is still open, and the
burst before it with the same AWID has sent its B, so a write that waits
(for a page lock, say) holds back only later bursts of its own AWID. The
burst before it is found from the last burst of each AWID, looked up at the
AW handshake and joined a cycle later, off the AWID input, and it releases
the new burst a cycle after its own B is loaded. Ready bursts send B in
round-robin order, one a cycle into the B register. The two picks of the
round robin carry their bursts' AWID and response up their trees beside
the found bits, so no read by the picked index lies before the B
register.

The commit queue of the write buffers keeps its head in a register, which
an answer enters straight when the queue is empty, so the commit decision
and the buffer reads behind it start from flops without adding a cycle.
A local merge reads its source line and strobes on every registered offer
that finds the raw buffer's read port free, taken or not, because the
check of the offer comes late. The read of an offer that is not taken is
dropped.

A write line whose W beat has no strobe set is counted but takes no
tracker, so it makes no op and no memory access, and its burst's B waits
only for the other lines. A page command is accepted no earlier than the
cycle after ``cmd_valid`` rises, so that its page and kind reach the
trackers from registers. From that rise the AR front end takes no burst,
and the command is accepted once the bursts it holds have been split into
read trackers, so every read accepted before the command is ordered before
it. A failed burst alone in the front end does not hold the command,
because its lines read nothing.

A page command waits until every older read and write of its page has
finished, and the lines of the page allocated after it wait until it has
finished. An older write that sleeps on room in the reallocation buffer or
on a chunk may be waiting for the command itself. A zero or discard command
therefore supersedes such a write, which is completed without an op, as the
command overwrites its line. A repack command overwrites nothing, so it
does not wait for such writes, nor for the writes queued behind another
write of their line, and leaves them in place. They stay the youngest
writes of their lines, and a later read or write of the line orders
behind them as well as behind the command.

Read path
---------

A single-line read that needs no wait is issued in its allocation cycle,
so its op reaches the metadata cache two cycles after the AR handshake.
Trackers that wait (for an older write, a command, a fill or a replay)
present registered requests to the age matrix, and the oldest one is
issued. A request is therefore seen one cycle after the tracker becomes
ready. The granted tracker is masked from the next cycle's requests,
because only an issue or a fill that opens for its page (below) withdraws
a request. The write trackers register their partial-write read and write
requests in the same way. A line with any write to its line in the write
trackers, or one that follows a write accepted with its AR, is not issued
in its allocation cycle, even when that write is being released, so the
write trackers' release stays off the issue path.

Answers and wakes from the metadata cache are registered at the host
port's inputs, so the trackers see an answer and a wake of the same cycle
together, a cycle after they arrive.

A line that is not the first of its AXI ID in the read trackers waits
until the line before it is picked for R. Each ID has a tail, the last
tracker given to it, and a bit that is set while the tail waits for R. Both
are looked up a cycle ahead, for both IDs that the AR front end may present
next, by two lookups side by side, because the ID can come straight from
``s_axi_arid``. The bit is cleared two cycles after the tail's pick or
bypass, from the registered pick, so the allocation compares the tail with
the picks and bypasses of the two cycles before it. A line allocated in the
previous cycle with the same ID is taken as the tail instead. A tail picked
or bypassed in the allocation cycle still takes the new line, and the
registered pick or bypass then makes the new line the head.

The AR front end holds two bursts, the one being split into lines and the
next. It checks the page of a burst against ``host_pages`` as the burst is
accepted, and keeps a copy of the head line for the conflict check that W
ready waits for, because the read trackers load the head line heavily. A
burst that passed its checks stays in one page, so the line count steps
only the low six bits.

The front end counts the read trackers that are neither held nor claimed.
It accepts a burst only while that count is at least four, the most lines
a burst that passes its checks can have, and the burst claims its last
four lines (all of them for a shorter burst) at once. A claimed line
therefore takes a tracker as soon as the free tracker pick offers one, and
the front end drains even while reads that wait hold every other tracker.
This matters for page commands, which are taken only when the front end is
empty. Without the claim, reads that wait for writes dropped by a command
could hold every tracker, keep a burst in the front end and so keep the
command out. The earlier lines of a longer burst, which fails its check,
are claimed one at a time as they are split, and no burst is accepted
while such a line waits at the head. The count grows when a tracker is
freed after its R beat.

A line that follows a pending write of its line waits for that write and
takes its data from the raw write buffer by a forward. The write trackers
export two bits per write for this. ``trk_data_ok`` is set once the
tracker holds a full line (at allocation of a full write, or at the merge of
a partial write), and also lets the write issue its op. ``trk_settled`` is
set when the write is committed or superseded by a zero or discard
command. A forward is requested only when both are set, because a write
whose op then fails (a failed fill, or a poisoned page) leaves its line
unchanged. A write that fails is released without a forward, and the
waiting line then issues its own op. A failed fill that the waiting line
sleeps on ends it with SLVERR, unless its write is settled by then, in which
case the forward answers it. Every taken forward counts in ``FWD_READS``.

Forwards are picked from registered requests, at most one every second
cycle, because a taken request leaves the registered requests only in the
cycle after the take.

A decompressed line that heads its AXI ID, while the R register and the R
queue are empty and no other line waits for R, is loaded into the R
register in the cycle it arrives, so it is on ``s_axi_r`` one cycle after
``imc_decomp``. Every other line is written to the read buffer and picked
for R in round-robin order among the heads of their IDs. The read buffer
is read a cycle after the pick, so that the pick does not drive the
buffer's address in the same cycle, and the line's tracker fields are
taken a cycle after that, as its tracker is freed. The line reaches
``s_axi_r`` four cycles after it was written.

Read ops are held while ``hostrd_credit`` or the reallocation buffer's
``local_credit`` is low. The read op register chooses its next op from the
requests alone and loads it in every cycle it is free to, so the credit,
which arrives late, drives only the load. A read of a zero line is served
from the reallocation buffer's local queue, which feeds the decompressor
only in cycles with no memory response, so under heavy read traffic the
local queue's credit can stop every host read.

Fills
-----

``mshr_busy`` and ``mshr_page`` arrive late in the cycle, so the host port
registers them before use. A line whose page has a pending fill in the
registered copy sleeps on that MSHR at allocation and issues nothing until
the fill's wake. This is safe a cycle late, because an MSHR closes for its
install at least a cycle before its wake. In a stream the lines of a page
are allocated long before the first of them issues, so at allocation no
fill is open yet. ``imc_host_fill`` therefore announces every MSHR in the
cycle after the registered copy shows it busy, one a cycle, lowest index
first. In the cycle of the announcement every read and write tracker of
that page that is awake and has no op in flight goes to sleep on the MSHR,
and the request it had registered is withdrawn. A tracker granted in that
cycle issues. The announcement is dropped if ``mshr_busy`` no longer shows
the MSHR in that cycle, because a fill that has closed for its install may
already be waking its sleepers, and an MSHR that reopens after an aborted
install is announced again.

The MSHR shows as busy two cycles after the op that allocated it entered
the bank, and the announcement comes two cycles later. The ops of a page
that enter the bank in the five cycles after the first one therefore join
the fill in the bank and are answered ``ANS_MISS``, and they replay after
the wake like the sleepers. Every other line of the page issues one op,
after the wake.

A tracker whose last answer other than ``ANS_RETRY`` was ``ANS_FULL``
(``refused_q``) does not sleep on an announcement, whether it still waits
for its wake or has been woken. Only its next lookup frees the keep slot
and MSHR that the wake names, and a failed fill would end a tracker asleep
on it with both still kept, so that the bank could wake no op once four
were held. The woken tracker issues, and its lookup joins the fill, hits
the installed entry or, after a failure, starts a new fill, whose failure
ends the request with SLVERR.

Memory macros
=============

Arrays are written as ``imc_ram_1p`` (one port) or ``imc_ram_1r1w`` (one
read and one write port). An array of up to 4,096 bits
(``RAM_FLOP_BITS``) is kept in flops. A larger one is tiled from the ASAP7
platform's macros by ``ram_pick`` in ``imc_pkg``, which takes the kind of
the port type whose tiles have the smallest total footprint, halo included.
A tie goes to the macro listed first below. Depth tiles are selected by the high
address bits, and the read data of the row is picked a cycle later from a
register of those bits.

.. list-table::
   :header-rows: 1

   * - Port type
     - Macros considered
   * - One port
     - ``fakeram7_256x256``, ``fakeram_256x128``, ``fakeram_256x64``,
       ``fakeram7_128x64``, ``fakeram7_256x32``, ``fakeram_512x8``,
       ``fakeram7_2048x39``, ``fakeram_32x46``
   * - One read, one write
     - ``fakeregfile_64x64``, ``fakeregfile_32x46``

``fakeregfile_128x64`` is not used. Its M4 supply stripes begin 48 nm from
the pin column, and the router could not reach the pins that lie beside a
stripe without breaking spacing to it (590 violations in ``imc_mem_port``
and 735 in ``imc_host_port``, ``make pnr-unit``). The two smaller register files keep their
stripes 96 nm from the pins and route clean. Every ``fakeram`` macro has the
48 nm offset as well.

``imc_ram_1p`` holds its read data after the read cycle until the next
read, unless ``HOLD`` is cleared. The metadata cache's arrays clear it,
because they use a row only in the cycle after its read. The one-port
arrays of the reference configuration are these.

.. list-table::
   :header-rows: 1

   * - Array
     - Lines x bits
     - Macros
   * - ``imc_meta_tags`` tag array, in each bank
     - 128 x 192
     - 3 ``fakeram7_128x64``
   * - ``imc_meta_data`` coded entries, in each way pair of a bank
     - 256 x 576
     - 9 ``fakeram_256x64``
   * - ``imc_meta_data`` cursors, in each way pair of a bank
     - 256 x 80
     - 3 ``fakeram7_256x32``

The register files give no defined data on a read of the row being
written. ``imc_ram_1r1w`` therefore writes the macro a cycle after the
write port, and a read of the address still in flight takes the held write
data. The read data is held after the read cycle until the next read.
The register-file arrays of the reference configuration are these.

.. list-table::
   :header-rows: 1

   * - Array
     - Lines x bits
     - Macros
   * - ``imc_host_rbuf`` read buffer
     - 192 x 512
     - 24 ``fakeregfile_64x64``
   * - ``imc_host_wbuf`` raw and compressed buffers
     - 64 x 512 each
     - 8 ``fakeregfile_64x64`` each
   * - ``imc_host_wbuf`` tag blocks
     - 256 x 32
     - 4 ``fakeregfile_64x64``
   * - ``imc_mem_resp`` read and write owners
     - 256 x 51 each
     - 4 ``fakeregfile_64x64`` each
   * - ``imc_repack_store`` line data and encodings, in each engine
     - 64 x 512 each
     - 8 ``fakeregfile_64x64`` each
   * - ``imc_realloc`` slot data
     - 32 x 512
     - 12 ``fakeregfile_32x46``
   * - ``imc_meta_mshr`` fill entries
     - 32 x 512
     - 12 ``fakeregfile_32x46``
   * - ``imc_alloc`` rows
     - 16 x 464
     - 11 ``fakeregfile_32x46``

Smaller arrays stay in flops. In the reference configuration these are the
strobe buffer of ``imc_host_wbuf`` (64 x 64), the fill cursors of
``imc_meta_mshr`` (32 x 80), the writeback buffer (8 x 512) and the byte
lanes of the memory port's write queue (64 x 9 each).

Reset
=====

Every register that steers control is reset by ``rst_n``, the internal
reset. Besides valids, states, counters and pointers, this covers the
selects and enables that a register carries into the next cycle: the row
select, read hold and delayed write of the RAM wrappers, the decode of the
register block, the pair select of the metadata data array and the check
hit of the memory port's write issue.

A register that carries only data is not reset. Its value is either loaded
by a step whose valid or state is reset before anything reads it, or
loaded on every clock edge, reset included, from registers that are reset.
The internal reset lasts at least two clock edges, so the second kind is
known when reset ends. The runs from random initial state
(``doc/test_plan.rst``) check that no port sees the start value of such a
register.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Registers
     - Module
     - Why no reset
   * - Array contents, read data of the flop arrays, ``hold_q``,
       ``write_addr_q``, ``write_data_q``
     - ``imc_ram_1p``, ``imc_ram_1r1w``
     - Read only after a read or forward whose control is reset
   * - ``mem``
     - ``imc_fifo``
     - Entries are read only while the count, which is reset, covers them
   * - ``view_q``
     - ``imc_csr``
     - Loaded on every edge from reset registers
   * - ``addr_q``
     - ``imc_csr_errlog``
     - Taken into the log only with ``hit_q``
   * - Stage registers of the codec (``line_q*``, ``mask_q*``, ``enc``,
       ``offset_q2``, ``data``, and the fit flag ``valid`` of each
       base-delta encoder)
     - ``imc_comp*``, ``imc_decomp*``, ``imc_codec_delay``
     - Move only with their stage's valid, which is reset, and the fit flag
       is a property of the line read with that valid
   * - ``base_q``, ``chunks_q``, ``stack_base_q``, and the flags
       ``base_zero_q`` and ``chunks_zero_q``
     - ``imc_alloc``
     - Copies of the configuration, loaded on every edge and read only by
       initialization. The unit's proof holds the configuration through
       reset and starts initialization in the first cycle after it, where
       a reset value would differ from the configuration.
   * - ``set_q``, ``way_q``, ``entry_q``, ``cursors_q``
     - ``imc_meta_data``
     - Address and write data of the arrays, loaded on every edge and used
       only with the reset enables
   * - Slot, block, ID and client fields of a stage (for example
       ``fetch_slot``, ``check_slot``, ``send_id``, ``rc_client``)
     - Memory port units
     - Payload of a stage whose valid is reset
   * - Stage payloads of the layout stage (``s1_*``, ``fwd_*``) and of the
       bank pipeline (``op1_q`` to ``op3_q``)
     - ``imc_layout``, ``imc_meta_bank``
     - Loaded with, and read only under, the stage's valid
   * - ``page_match_q``
     - ``imc_repack``
     - A compare loaded on every edge, read only for a busy engine

