=========
Test plan
=========

The top-level tests drive ``imc_top`` from behavioral models of the host,
the DRAM controller and the system software, and check every host response
against a transaction-level reference model. The model and the tests follow
the specification only. Where the two disagree with the design, the
specification decides.

Testbench
=========

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Part
     - File
     - Job
   * - Top
     - ``dv/tb/tb_top.sv``
     - Clock, reset, the block, the models, test selection by
       ``+TEST=<name>``, cycle watchdog, closing line
   * - Tests
     - ``dv/tb/tb_tests.svh``, ``dv/tb/tb_tasks.svh``
     - Stimulus and end-of-test checks, included in ``tb_top``
   * - Host model
     - ``dv/tb/imc_tb_host.sv``
     - AXI4 master on ``s_axi``, response checks, the order point of
       every host request
   * - DRAM model
     - ``dv/tb/imc_tb_dram.sv``
     - AXI4 slave on ``m_axi`` with a sparse memory, latency, reordering,
       backpressure, error injection and beat counts per region
   * - APB driver
     - ``dv/tb/imc_tb_apb.sv``, ``dv/tb/imc_tb_regs.c``
     - APB4 transfers; register addresses and fields come from
       ``sw/imc_regs.h`` by name through DPI-C, so every test ties the
       header to the design
   * - OS agent
     - ``dv/tb/tb_tasks.svh``
     - Answers ``irq``: reads ``IRQ_STATUS``, discards the pages the test
       has released on a ``LOW_WM`` cause, clears the causes
   * - Reference model
     - ``dv/model/imc_ref_model_pkg.sv``
     - Golden memory of host lines, statistics sums, page-entry layout
       and the structural rules of an entry
   * - Codec model
     - ``dv/model/imc_ref_codec_pkg.sv``
     - Bit-exact encoding, size and decoding of a line

The files are listed in ``dv/tb/tb.f`` relative to the repository root. A
test line in ``dv/tests.list`` gives its name, seed and plusargs.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plusarg
     - Meaning
   * - ``+TEST=<name>``
     - Test to run (default ``smoke``)
   * - ``+TXNS=<n>``
     - Host transactions of the random phases (default 2000)
   * - ``+CYCLES=<n>``
     - Watchdog budget in clock cycles (default 400,000); the test ends
       with ``$fatal`` when it is exceeded
   * - ``+HOST_PAGES=<n>``, ``+POOL_CHUNKS=<n>``
     - Configured host size and pool (defaults 12288 pages and 65536
       chunks)
   * - ``+GARBAGE=1``
     - Blocks never written read as a fixed pattern of their address
       instead of zero

Host model
----------

The host model issues single lines and INCR bursts of up to four beats with
any ``WSTRB``, on up to 256 IDs, and refused bursts: ``AxSIZE`` other than
6, ``AxBURST`` 3, ``AxLEN`` above 3, WRAP, FIXED with more than one beat,
and bursts crossing 4 KiB. Addresses at or above ``HOST_PAGES`` are drawn
apart from refused shapes. W beats are presented only for a burst whose AW
has been accepted. ``RREADY`` and ``BREADY`` are driven low at random with
a set probability.

For every response the model checks the ID against the oldest outstanding
request of that ID (R beats in AR order, B in AW order), the beat count and
``RLAST``, ``RRESP`` and ``BRESP`` as the Errors section gives them, the
data against the reference model, and that ``RUSER`` is set only with
SLVERR. It also checks that R and B are held stable while not accepted,
that no host port accepts before initialization has ended, that
``s_axi_wready`` is high only while an accepted burst still owes W beats
(the cycle of its AW handshake included), and that a B never precedes the
last W beat of its burst. Every 512 cycles every outstanding request is
checked against the completion bound.

A test can mark pages as poisoned. A read of such a page must get SLVERR
with ``RUSER`` set, and a write gets SLVERR and is not applied to the
reference model.

DRAM model
----------

The memory is an associative array of 64-byte blocks. A block never
written reads as zero, or as a pattern of its address under ``+GARBAGE=1``,
which checks that the block never reads what it has not written. Each read
is answered 60 to 120 cycles after its AR handshake, chosen at random among
the due responses of the 32 oldest reads (so responses return out of order
across IDs, never within one). Writes are applied under their strobes when
AW and W have both been taken, and B follows 20 to 60 cycles later. Every
channel has its own ready or valid probability.

The model checks that every transaction is one 64-byte INCR beat, that no
ID is reused while outstanding, and the block order of the specification: a
read is not issued while a write to its block awaits B, and a write is not
issued while a read of its block awaits R or a write to it awaits B. Read
data is taken at the AR handshake, which this rule makes equivalent to any
later point.

Injection rules select SLVERR or poison on reads, or SLVERR on writes, by
block range (one address, or the metadata, stack or pool region programmed
in the registers), with a count and a rate. A write that gets SLVERR is not
applied. Read and write beats are counted per region, and the metadata
entries acknowledged with OKAY are counted for the initialization checks.

Reference model
===============

Order
-----

The model applies every request at its order point, in the host model's
clock process: first the reads whose AR handshake is in this cycle, then
the write lines whose W handshake is in this cycle, then page commands
accepted in this cycle. A read snapshots the expected data of every line of
its burst at that point, and a write line is merged under its strobes into
the golden line at that point. Reads and writes that the Errors section
refuses (refused shapes, DECERR) change nothing.

A zero-page or discard command takes effect at some cycle between its
``GO`` write and its end. The model therefore keeps, for each line of the
page, the set of values the line may hold: at ``GO`` the present value and
zero, and at each write the merge of every value with the write, plus the
write merged into zero. When the test sees ``CMD_STATUS.DONE``, the values
that assume the command has not yet taken effect are dropped. A read of a
line with several values passes if it returns any of them, and if no write
to the line came between its acceptance and its data, the line settles on
that value.

Data checks
-----------

Every OKAY read beat of a line in range is compared with its snapshot.
Error injection is checked as follows, and this is all that is claimed:

* A host read may get SLVERR only if the DRAM model delivered a read error
  between its AR handshake and its R beat, and ``RUSER`` only if it
  delivered poison in that window. The directed part of ``errors`` issues
  one read at a time to a page whose entry is cached, so the injected
  error is the data read of that line, and checks that this read and no
  other gets SLVERR, and that the next read of the line is correct.
* A metadata fill error is checked on a page whose entry was never
  fetched: at least one and at most all of the reads waiting on the fill
  get SLVERR, and a later read of the page succeeds.
* A write whose B is SLVERR within such a window, and a line whose
  machine block took a write error, become unknown. Reads of an unknown
  line are not compared (SLVERR is also accepted there) until a full write
  makes it known again.

Memory state
------------

At quiescent points the tests read every line of the golden memory and a
sample of zero lines. The metadata cache holds dirty entries on chip, and
the specification offers no flush, so a test that inspects DRAM first reads
one line of each of 8192 other pages, which pushes every dirty entry of the
footprint out to DRAM (the footprint and the sweep region do not overlap).
The metadata walk then checks, for every page the test has written:

* the entry's structural rules: codes of a uniform page equal ``B``, no
  inflation block is used twice or overlaps the data blocks, every block in
  use has its chunk;
* every line, located by the layout rules and decoded with the codec
  model, equals the golden memory;
* every chunk pointer lies in the pool and is held by one page only;
* the owned chunks plus ``FREE_COUNT`` plus ``LOST_CHUNKS`` equal
  ``POOL_CHUNKS``.

The pointer cache, the free-chunk stack top and the reallocation buffer are
on chip and are not read. They are covered by the accounting identity,
which holds only when no repack or command is in flight, hence the
quiescent point. Lines still in the reallocation buffer would appear as
mismatches, so the walk follows an idle period in which queued repacks
finish.

Statistics
----------

The model keeps the sums of the counters that do not depend on timing:
``HOST_RD_TXNS``, ``HOST_WR_TXNS``, ``HOST_RD_LINES``, ``HOST_WR_LINES``,
``PARTIAL_WRITES``, ``COMP_BYTES`` and ``COMP_LINES`` (from the codec
model's size and bit count of the merged line). From the DRAM model's beat
counts it checks ``XB_INIT``, ``XB_META_FILL``, ``XB_META_WB`` (metadata
writes less initialization), ``XB_ALLOC`` and ``DRAM_ERRORS``. After a
metadata walk it checks ``MAPPED_PAGES``, ``CHUNKS_ALLOC - CHUNKS_FREED``
against the owned chunks, and ``FREE_COUNT``.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Test
     - Stimulus
     - Checks beyond the data checks
   * - ``smoke``
     - Bring-up, a few lines of each data class, a burst, partial writes,
       a read above the host size
     - ``ID`` and reset values, DECERR, locked register write gets
       PSLVERR
   * - ``random``
     - Reads and writes on 64 IDs over 256 pages, bursts, partial strobes,
       all data classes, refused and out-of-range bursts, backpressure on
       both sides
     - Readback, metadata walk and accounting
   * - ``random_garbage``
     - As ``random`` with unwritten DRAM reading as a pattern
     - As ``random``
   * - ``hazards``
     - Write then read, read then write, both in one cycle, partial writes
       between full writes, on one line; then 90% of traffic on six lines
     - Order of the specification
   * - ``id_order``
     - Four IDs, then one, with bursts and a reorder window of 64
     - R and B order per ID
   * - ``appends``
     - Eight new pages written in 256-byte bursts, one page line by line
     - Metadata walk
   * - ``append_lines``
     - One new page written line by line in index order, all writes
       issued at once
     -
   * - ``first_writes_shuffled``
     - One new page written line by line in a random order, one write at
       a time, so early lines that arrive late need inflation
     - Each write completes before the next is issued
   * - ``inflation``
     - Random first-write order over four pages, then nine growing raw
       writes per page, one at a time
     - Metadata walk
   * - ``growth``
     - Lines cycling zero, compressible, incompressible and back in packed,
       inflated and uniform slots (uniform after a repack command)
     - Every step read back; metadata walk
   * - ``partial_zero``
     - Partial writes into a never-written page, a zero-strobe write, a
       zero-page command between partial writes
     -
   * - ``errors``
     - Directed data read error, poison, metadata fill error and host data
       write error, then random read errors under traffic
     - See Data checks; ``ERR_LOG``, ``HOST_WR_ERR`` cause
   * - ``commands``
     - Zero-page and discard commands of one or two pages racing traffic
       with 40% partial writes on the same pages
     - Value sets of Order; metadata walk
   * - ``reset_mid``
     - Reset asserted at a random cycle of traffic, three times, each
       followed by bring-up and traffic
     - All pending requests of the models dropped, memory reads zero
   * - ``first_cycle``
     - A read and a write presented from the first cycle after reset, and
       a read and write presented as the last initialization entry is
       acknowledged
     - No host port accepts before initialization ends; outputs low during
       the internal reset; ``m_axi`` idle before ``CTRL.ENABLE``
   * - ``init_fail``
     - An initialization write gets SLVERR
     - ``INIT_FAILED`` status and cause, ``ERR_LOG`` kind ``INIT_WR``, the
       host port stays closed, ``CMD.GO`` gets PSLVERR, recovery after
       reset
   * - ``backpressure``
     - Every channel of both AXI ports stalled 50 to 70% of the time
     - Handshake stability
   * - ``raw_after_write``
     - A write and a read of one line every 10 cycles under continuous
       random reads of 32 other pages
     - Completion bound of 5000 cycles
   * - ``capacity``
     - A pool of 1024 chunks with ``LOW_WM`` 256, 240 pages of random
       data; the test releases each earlier batch of 40 pages to the OS
       agent
     - The interrupt is answered and discards happen, writes that waited
       complete, no data lost
   * - ``stats``
     - Random traffic with refused and out-of-range bursts
     - The counters of Statistics, before and after a metadata walk
   * - ``ecc_inject``
     - ``ECC_INJECT`` flips applied by fills and by an entry update: one
       data bit, two data bits of a clean entry, one tag bit, two data bits
       of a dirty entry; then eviction, refill and a zero-page command on
       the poisoned page
     - Correct data and ``ECC_CORRECTED`` or ``ECC_UNCORRECTED``; SLVERR
       with ``RUSER`` on every read and B SLVERR on a write of the
       poisoned page, mode 7 in DRAM after eviction, ``META_UNCORR``
       cause and log; after zeroing, lines read zero, ``CHUNKS_FREED``
       unchanged, ``LOST_CHUNKS`` up by the entry's pointers; metadata walk
   * - ``meta_wb_error``
     - 40 metadata writes fail during the eviction sweep
     - ``DRAM_ERRORS``, ``META_WB_ERR`` cause, log ``META_WB`` with a
       written page; readback and metadata walk
   * - ``spill_error``
     - A pool of 1024 chunks, 100 pages of raw lines zeroed while six
       stack writes fail, then 110 pages written
     - ``STACK_ERR`` cause, log ``STACK_SPILL``, ``LOST_CHUNKS`` 0,
       ``FREE_COUNT`` equal to the pool; metadata walk and accounting
   * - ``init_error``
     - One initialization write in mid-table gets SLVERR
     - Every entry still written once, ``INIT_FAILED``, log ``INIT_WR``
       with the machine address, no ready on the host port for 3000
       cycles with a read and a write presented, ``CMD.GO`` refused
   * - ``crit_discard``
     - A pool of 62 chunks filled to the critical watermark; a write into
       a new chunk waits, a partial write and a read of its line queue
       behind it, then the page is discarded
     - The discard ends, the writes get OKAY and the line reads zero, the
       pool is no longer critical and later writes complete
   * - ``refill_error``
     - A pool of 1024 chunks, 800 chunks freed into the stack, then every
       stack read poisoned while pages are written
     - ``LOST_CHUNKS`` nonzero and a multiple of 16, ``STACK_ERR`` and
       ``CHUNKS_LOST`` causes, log ``STACK_REFILL``, no hang; metadata
       walk (no pointer outside the pool or owned twice) and accounting
   * - ``repack_read_error``
     - Every read of data block 0 of a packed page is poisoned while raw
       rewrites of its other lines drive a growth repack
     - The repack runs, ``UNREADABLE`` up by the lines of that block,
       ``REPACK_ERR`` cause, log ``REPACK_RD`` with the page; those lines
       read SLVERR with ``RUSER`` until written whole, other lines intact
   * - ``repack_write_error``
     - A repack command on a page with three inflated lines while one pool
       write fails
     - ``CMD_STATUS.ERROR``, ``REPACK_ABORTS``, ``REPACK_ERR`` cause, log
       ``REPACK_WR`` with the page; every line reads back unchanged;
       metadata walk and accounting
   * - ``partial_vs_discard``
     - 32 rounds of a partial write followed, 0 to 160 cycles after its W
       beat, by a zero-page or discard command on its page
     - Value sets of Order: the line reads zero after the command
   * - ``perf_*``
     - See Performance
     - Data checks; figures reported

Unless a test brings the block up itself (``first_cycle``,
``init_fail``), it starts from reset and the bring-up sequence of the
specification, and tests that leave data behind end with the readback and,
where marked, the metadata walk.

When a host request makes no progress for 60,000 cycles, the test prints
the status registers, every statistics counter and the outstanding
requests, and fails.

Every test ends with ``N passed, N failed``, where the passed count is the
number of data checks and directed checks that held, and the failed count
includes every model error. Any failure also raises ``$error``, so the
simulator exits non-zero.

The soak (``dv/soak.list``) runs ten seeds of 50,000 host transactions
(500,000 in all) over 512 pages with all data classes, partial strobes,
lines that grow and shrink, refused bursts, backpressure on every channel
and one reset under traffic per seed, half of the seeds with unwritten DRAM
reading as a pattern.

Performance
===========

Performance tests run with no backpressure and memory latency drawn from 60
to 120 cycles. They print ``PERF <name> <figure> target <target>
MET|MISSED`` and fail only on a data check or model error.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Figure
     - Measurement
     - Target
   * - ``random_read_lines_per_cycle``
     - R beats over the cycles from the first to the last R beat, random
       single-line reads on 128 IDs within an 8 MiB footprint written
       beforehand
     - at least 0.90
   * - ``mix_2to1_lines_per_cycle``
     - R and W beats over the cycles from the first AR to the last beat,
       two reads per write
     - at least 0.85
   * - ``read_sweep_lines_per_cycle``
     - R beats per cycle of a sequential read sweep in 256-byte bursts
     - at least 0.85
   * - ``read_sweep_meta_per_txn``, ``write_sweep_new_pages_meta_per_txn``
     - Metadata-region beats on ``m_axi`` per host transaction
     - at most 0.08
   * - ``added_read_latency_cycles``
     - Worst of 64 single reads to pages whose entries are cached: cycles
       from AR handshake to the first R beat, less the DRAM model's cycles
       from its AR handshake to its R handshake; samples that caused any
       other memory read are dropped
     - at most 14
   * - ``ecr_integer_image``
     - ``512 * (CHUNKS_ALLOC - CHUNKS_FREED) / (64 * HOST_WR_LINES)`` over
       the integer-heavy image
     - at most 0.55

The sweep in ``dv/tests.list`` covers 8 MiB. The integer-heavy image is
1024 pages written once in 256-byte bursts into zeroed pages, each line
drawn independently: 50% small integers (sixteen 32-bit words, half of
them in -8 to 7, the rest mostly 8-bit and 16-bit values), 20% zero lines,
15% pointers (64-bit words near one random base in the 0x7fxx_xxxx_xxxx
range, 15% zero), 10% lines mixing those classes per 64-bit word, and 5%
random bytes.

Cover points
============

Every test prints ``COVER`` lines: written lines by compressed size 0 to 8,
single lines and bursts of each length, partial writes, refused bursts, a
read and a write of one line accepted in the same cycle, reads accepted
while a command on their page was in flight, host R and B stalls, DRAM
responses returned out of order, stalls on each DRAM channel, and injected
read errors, poison and write errors. The list expects each to be nonzero
in at least one test.

Limits
======

The tests do not predict the placement of each write (which rule placed
it), so ``INFLATIONS``, ``DEFERRALS``, ``REPACKS``, hit and miss counts are
read but not compared. A double-bit error in the tag of a dirty way is not
driven by any test. The metadata walk relies on the eviction sweep having written back every dirty entry of
the footprint.

The other simulator's front end accepts the whole testbench, but takes
about five minutes on it, because every test task is inlined into
``tb_top``. With only ``smoke`` left in the dispatch, the testbench builds
with ``--binary --timing`` and the test passes.
