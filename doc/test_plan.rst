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
     - ``dv/tb/tests/<name>.svh``, ``dv/tb/tb_tests.svh``,
       ``dv/tb/tb_tasks.svh``
     - Stimulus and end-of-test checks, one test a file, registered and
       dispatched in ``tb_tests.svh``, included in ``tb_top``
   * - Host model
     - ``dv/tb/imc_tb_host.sv``
     - AXI4 master on ``s_axi``, response checks, the order point of
       every host request
   * - DRAM model
     - ``dv/tb/imc_tb_dram.sv``
     - AXI4 slave on ``m_axi`` with a sparse memory, latency (fixed for
       chosen blocks), reordering, backpressure, error injection and beat
       counts per region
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
     - Golden memory of host lines, statistics sums, page-entry layout,
       the structural rules of an entry, and the placement of serialized
       writes
   * - Codec model
     - ``dv/model/imc_ref_codec_pkg.sv``
     - Bit-exact encoding, size and decoding of a line
   * - Op probe
     - ``dv/tb/imc_host_probe.sv``, ``dv/tb/imc_probe_pkg.sv``
     - Bound into the host port: counts the metadata ops of both op
       paths, their answers by status, the busy MSHRs, tracker occupancy
       and ops answered FULL again after their wake, prints
       ``PERF_PROBE`` totals at the end of a run and keeps running totals
       in a package for the tests
   * - Bound checkers
     - ``rtl/sva/<module>_sva.sv``
     - Concurrent assertions bound into the metadata cache's lookup,
       victim choice, way state, check, prefetcher and candidate pick, and
       into the repack store, kept apart from the RTL so that synthesis
       does not read them

The files are listed in ``dv/tb/tb.f`` relative to the repository root. A
test line in ``dv/tests.list`` gives its name, seed and plusargs.

``tb_top`` builds ``imc_top`` in the reference configuration
(``imc_pkg::IMC_CFG``). A test line that carries ``+define+IMC_SMALL``
builds it in the small configuration instead, ``SMALL_CFG`` of
``dv/config/imc_small_pkg.sv``, which ``make lint`` also reads through
``dv/lint/imc_small_top.sv``. It has 48 read and 16 write trackers, 8
MSHRs, an update buffer of 2 and a writeback buffer of 4 entries, 8
reallocation buffer slots, one repack engine, a pointer cache of 64
pointers and memory port queues of 8 reads and 16 writes. The metadata
geometry, the memory IDs and every port width are those of the reference
configuration. The configuration built is ``DUT_CFG`` in ``tb_top``, and
the op probe takes its sizes from the host port it is bound into. The
models and the reference model depend on no configuration size.
``mshr_full`` and ``ecc_double_positions`` take sizes from
``imc_pkg::IMC_CFG`` and run in the reference configuration only. Under
Verilator the define goes to the build, so the small configuration has a
build of its own.

A test is a file ``dv/tb/tests/<name>.svh`` that defines the task
``test_<name>``. It is registered in ``dv/tb/tb_tests.svh`` by
``TB_TEST_FILE(<name>)`` among the includes and ``TB_TEST_CASE(<name>)`` in
the dispatch, and listed in ``dv/tests.list``. Helper files that hold no
test keep a plain include and are always compiled. Every build holds every
test, and ``TB_TEST_FILE(<name>)`` also declares the class
``tb_run_<name>``, whose static task starts ``test_<name>``.

Simulators
----------

The tests run under the main simulator through ``tools/sim.sh``, which
compiles the testbench with every test for each run. They also run under
Verilator through ``dv/verilator/sim.py``, which takes the same arguments,
so ``dv/run_tests.py --sim dv/verilator/sim.py`` runs any list. One
Verilator build of a top and its file lists holds every test, which is
chosen at run time by ``+TEST=``, and is kept under ``build/verilator``
(``VERILATOR_BUILD``) for every later run while its sources are unchanged.
A ``+define+`` plusarg of a unit test goes to the build instead of the run.

Verilator copies a task or function into every place that calls it, except
a class method. The testbench therefore keeps its shared steps
(``tb_tasks.svh``), the register lookups, the check count and the data
generators (``tb_draw`` in ``imc_tb_pkg.sv``) as static methods of classes,
with tasks and functions of the old names that only forward to them, and
starts each test through its own ``tb_run_<name>`` class, so each test is
one C++ function and no test is copied into another. The reference model's
package functions are still copied into every test that calls them.

A build takes the lock file named by ``VERILATOR_LOCK`` (by default
``build/verilator.lock`` of the checkout), so one build runs at a time among
the runs that name the same file. Several checkouts on one machine are held
to one build at a time only when they all name one file outside the
checkouts. ``make coverage`` (``dv/coverage/run.py``) runs the top-level
list and its unit lanes (two by default, ``--unit-lanes``) at the same
time, and gives each a lock of its own in its build folder unless
``VERILATOR_LOCK`` is set, so up to three of its builds can run at once. A
run whose build is current does not wait for the lock, because the build
records a digest of its command and of every source it read.

Each build runs four compile jobs (``VERILATOR_JOBS``) at ``-Og``
(``VERILATOR_OPT``), with every process limited to 6 GB. ``-O2`` makes a
build several times longer and is used only by ``make perf-fast``, whose
long runs repay it. Generated files are not joined into larger units,
because a joined unit outgrew the memory limit. The DFG peephole pass and
the gate pass's merge of duplicate logic are turned off, because the first
spends minutes on the wide datapaths and the second on the testbench that
holds every test. ``VERILATOR_OPTIONS`` adds options to a build. With ``VERILATOR_COVERAGE=1`` the build counts coverage, in a
folder of its own. ``make compare`` builds with coverage, so ``make
coverage`` reuses its builds. Each build records its time and largest
process in its ``build.log``, and each run its time at the end of its log.

Under the main simulator the design starts from four-state unknowns,
except in the runs of ``dv/tests.list`` that carry ``+RANDOM_INIT=N``
(``smoke``, ``first_cycle``, ``reset_mid`` and ``random``, with the suffix
``_random_init``), which start ``imc_top`` from random two-state values
drawn with seed ``N``. The unit testbenches and the simulation twins of the
proofs always start from unknowns there. Under Verilator every run starts
from random values, the design and the testbench alike (``--x-initial
unique``, seeded by the run's seed). This holds for the top-level tests of
``make compare``, ``make coverage`` and ``make perf-fast``, and for every
run of ``dv/unit.list``, the twins included, under ``make compare-unit``
and ``make coverage``. The unit list therefore runs from a random initial
state under Verilator only. ``$error`` and failed assertions are counted
while a Verilator run goes on, as in the main simulator, and the run exits
non-zero if any was seen or ``$fatal`` ended it.

``make compare`` thus sets each top-level test, started from unknowns or
from the main simulator's random state, beside the same test started from
Verilator's random state, and ``make compare-unit`` does the same for the
unit list. Both compare the closing line of each run, and for a top-level
test its cycle count as well (Agreement). A difference can come from logic
or a testbench that relies on an initial value as well as from processes
of one time step that the simulators order differently.

``tb_top`` holds ``rst_n`` high at time 0 and asserts it at time 1, before
the first rising clock edge at time 2, so a design started from random
state is reset at once. A simulation clears a flop with an asynchronous
reset only at an edge of that reset, which such a start may not give before
the first clock edge (the synchronized reset may start low and never
fall). The check that outputs are low in reset therefore begins at the
second clock edge of reset, the check that ``m_axi`` stays idle until
``CTRL.ENABLE`` begins once reset is released, and in these runs the
design's own assertions are turned off until the first clock edge has
passed. The codec unit testbench also raises ``rst_n`` at time 0 and lowers
it at time 1, because it checks its outputs from the first clock edge of
reset. Verilator can start ``rst_n`` at 0, and with no falling edge the
valid flops would keep their random values until that first clock edge.

The simulators run the processes of one time step in different orders. The
test thread acts on rising clock edges, where it pushes requests into the
host model and reads its counts of outstanding requests. The host model
therefore takes handshakes on the rising edge, but picks the next requests,
settles its counts and drives the port on the falling edge. A pick on the
rising edge would see a request pushed on the same edge under one simulator
and miss it under the other, so the request would be issued a cycle apart.
The DRAM model works in the same way, because the test thread changes its
latencies, rates, injection rules and memory and reads its counters on
rising edges. It samples the handshakes of its port on the rising edge, and
on the falling edge applies them, draws the next read and write responses
and the readies, and drives the port. The count of metadata entries written
(``meta_written``) is updated there with a nonblocking assignment, so a test
that waits on it wakes after the host model has drawn on that edge. Reset
restarts the random stream of each model, because a reset asserted on a
falling edge can come before or after that edge's draws, and the DRAM model
applies any handshakes still pending before it drops its state. ``+TRACE``
prints every handshake of the host, memory and register ports with its
cycle, and the first line where two runs differ points to the cause.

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
   * - ``+SEED=<n>``
     - Seed of the testbench's random numbers; ``dv/run_tests.py`` passes
       the seed column of the list (default 1)
   * - ``+X_CHECK``
     - Fails the run when a control output of ``imc_top`` is unknown, for
       the gate-level run
   * - ``+TRACE``
     - Prints a line for every handshake of the host, memory and register
       ports

Gate-level run
--------------

``make gate-sim`` runs ``smoke`` (``dv/gate.list``) on the full-size
netlist of ``imc_top`` that ``make synth`` writes, and synthesizes it again
when a source is newer. The netlist runs on the kit's regular threshold
cell models without their specify blocks, and on the macros' models in
``rtl/macros/``. ``dv/tb/tb_gate.f`` defines ``IMC_GATE_NETLIST``, so
``tb_top`` instantiates ``imc_top`` without parameters, and it leaves out
``imc_host_probe``, whose bind needs ``imc_host_port`` as a module. Every
flop of the netlist starts unknown. Because the reset checks read an
unknown output as low, ``+X_CHECK`` adds a check with ``$isunknown`` on the
twelve control outputs (every valid and ready of both AXI ports,
``apb_pready`` and ``irq``). A control output that is unknown at any clock
edge from the second edge of reset on fails the run, and known outputs at
the first edge after the release of reset count as one passed check. The
check failed, as it must, on an RTL run in which ``irq`` was forced
unknown for one cycle after reset. The result of the last gate-level run is
given in the README (Measured results).

Agreement
---------

``make compare`` runs every test of ``dv/tests.list`` under both simulators
with the same seed and plusargs, and ``make compare-unit`` does the same for
every run of ``dv/unit.list`` (``dv/verilator/compare.py``). ``ONLY=regex``
selects runs by name, and ``COMPARE_JOBS`` (2 by default) sets how many
simulations run at once. Both targets use the Verilator builds that count
coverage, so ``make coverage`` reuses them. The main simulator's runs are
queued ahead of the Verilator runs, because a Verilator build may wait for
the lock.

A run is printed as soon as both of its simulations have ended. The line
gives the run's name, PASS or FAIL and the closing line under each
simulator, both run times and the verdict. For a top-level test the closing
line carries the cycle count. The unit testbenches print no cycle count, so
only their check counts are compared. The verdict is ``same`` when both
simulators give the same outcome and the same closing line, and
``DIFFERENT`` otherwise, with the note of each runner (a time-out, a missing
closing line or an exit code). The last line counts the runs that agree as
passed and those that differ as failed. The target fails when any run
differs or when ``ONLY`` selects none.

Note that ``same`` means agreement, not a pass. A test that fails in the
same way under both simulators, a known failure for example, is counted as
agreeing, so the PASS and FAIL columns must be read as well. A difference in
the cycle count alone points to processes of one time step that the two
simulators order differently, which ``+TRACE`` on both runs locates.

Every unit testbench and every simulation twin of a proof
(``dv/unit/formal_sva``) holds ``rst_n`` high at time 0 and lowers it at
time 1, before the first rising clock edge. Except in the codec testbench,
the clock and reset take their first values in their declarations, which
neither simulator treats as an edge, so no process wakes on a clock or
reset edge at time 0. Where the clock period is 2, the clock starts
toggling at time 1, and its first rising edge comes at time 2. Every twin
draws its stimulus from the testbench generator and starts its counters at
zero.

Which runs were compared, on which design, and with what result is recorded
in the README (Simulators and coverage).

Random numbers
--------------

Every random value of the testbench is drawn from a generator of its own
(splitmix64 in ``dv/tb/imc_tb_pkg.sv``), seeded by ``+SEED``, because each
simulator draws ``$urandom`` from a generator of its own. Both simulators
therefore run the same stimulus for a seed, and a test prints the seed
with its name. The test thread draws through ``tb_rand()`` and
``tb_rand_range(max_value, min_value = 0)``, which behave as ``$urandom``
and ``$urandom_range``. The host and DRAM models each draw from a stream of
their own, so the order in which a simulator runs the processes of one
time step changes no draw. For the same reason two branches of a fork that
run at the same time must not both draw from the test thread's stream, and
such values are drawn before the fork. The language leaves open the order
of the calls in one expression, so a statement draws at most once where
that is easy. Tests use no ``$urandom`` or ``$urandom_range``. Before its
closing line a test prints the number of clock cycles it ran.

The test thread's stream is kept in static members of the class
``tb_draw``, never in package variables. Verilator 5.052 makes a package
variable whose first reference in a process is an assignment into a local
variable of that process, reset at every evaluation, even where the
assignment is conditional. A generator whose state lived in package
variables therefore returned one value again and again to every clocked
process that drew from it, while its draws in an ``initial`` block were
correct. The same generator built with ``-fno-localize`` draws what the
main simulator draws, and so does the class version in both.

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
later point. It also fails the test when an R or B beat it presents is not
taken in that cycle, because the block keeps ``m_axi_rready`` and
``m_axi_bready`` high from the second cycle after reset.

Injection rules select SLVERR or poison on reads, or SLVERR on writes, by
block range (one address, or the metadata, stack or pool region programmed
in the registers), with a count and a rate. A write that gets SLVERR is not
applied. A test can also hold back the B of writes to a block range until it
empties the range. Read and write beats are counted per region, and the metadata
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
line with several values passes if it returns any of them. The line
settles on that value if no write to the line came between the read's
acceptance and its data, and no command of its page was pending at its
acceptance. A read accepted while the command is pending may be ordered
ahead of the command on its page, so its value may be replaced by zero
when the command ends, and it leaves the set of values as it is.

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

The counters that depend on timing are checked in random traffic
(``stats`` and ``random``) against bounds that hold whatever the timing.
``META_MISSES`` has no such bound and is only printed.

.. list-table::
   :header-rows: 1

   * - Counter
     - Bound
   * - ``FWD_READS``
     - at most ``HOST_RD_LINES``
   * - ``INFLATIONS + DEFERRALS``
     - at most ``HOST_WR_LINES``
   * - ``REPACKS``
     - at most ``DEFERRALS + INFLATIONS / INFL_THRESHOLD`` when no command
       runs, and ``REPACK_ABORTS`` 0 while the pool is not critical
   * - ``META_FILLS``, ``META_WRITEBACKS``
     - at most the metadata read and write beats
   * - ``META_HITS``
     - at least ``HOST_RD_LINES - FWD_READS + HOST_WR_LINES`` (one hit for
       each completed op)
   * - ``XB_RMW_READ``
     - at most ``PARTIAL_WRITES``
   * - ``XB_RMW_READ + XB_REPACK_RD``
     - at most the pool read beats, and at least those less
       ``HOST_RD_LINES``
   * - ``XB_REPACK_WR``
     - at most the pool write beats, and at least those less
       ``HOST_WR_LINES``
   * - ``ECC_CORRECTED``, ``ECC_UNCORRECTED``, ``UNREADABLE``,
       ``RECLAIMS``
     - 0, because no error is injected and the pool is never low

Placement model
---------------

When a test issues one request at a time and waits for its response, and
for any repack it queues, placement no longer depends on timing. For such
tests the model keeps the entry of every page as the specification's
placement rules make it: codes, ``dead``, mode and which chunks are held,
with chunks named by the model's own numbers. It places each write by rules
1 to 6, counts inflations, deferrals and allocations, queues a page at a
deferral or when its inflated lines reach ``REPACK.INFL_THRESHOLD``, and
repacks queued pages (growth) or a commanded page (tight) by the Repack
section, keeping a chunk when every line placed in its blocks keeps its
place, and predicting one write beat for each data block of a new chunk.
A repack command that would take and free no chunk is skipped. The model
also keeps the reclaim candidates (eight, taken oldest first), the eight
pages whose reclaim gave nothing back, and whether reclaim is on, which it
turns on when a write or the dip of a repack takes the pool below
``LOW_WM``. Once the growth repacks have run it reclaims candidates by a
tight repack until ``FREE_COUNT`` reaches ``LOW_WM + 16``, and skips one
whose layout needs as many chunks as the page holds. The entry comparison
reads the table after the eviction sweep and maps each model chunk to the pointer first seen for it,
so a kept chunk must keep its pointer. With it, ``stats_exact`` compares
every counter: the sums above, ``CHUNKS_ALLOC``, ``CHUNKS_FREED``,
``MAPPED_PAGES``, ``FREE_COUNT``, ``INFLATIONS``, ``DEFERRALS``,
``REPACKS``, ``REPACK_ABORTS`` (0), ``RECLAIMS`` (0), ``FWD_READS`` (0),
``XB_RMW_READ``
(partial writes to a line with a nonzero code), ``XB_REPACK_RD`` and
``XB_REPACK_WR`` (pool beats around each repack beyond the host line's
own), ``META_HITS`` and ``META_MISSES`` (an op on a page already looked up
hits, the first op on a page misses and hits on its replay, a partial
write is two ops, its read and its write, and a line without strobes is no
op), and the error and ECC counters (0).
``META_FILLS`` and ``META_WRITEBACKS`` keep their bounds, because a host op
on line 0 or line 32 of page ``P`` may prefetch the entry of page ``P + 3``
or ``P + 2``. The test's pages are ten apart, so a prefetch never turns one
of its own lookups into a hit. The eviction sweep reads consecutive pages,
so after it ``META_MISSES`` may fall short of the model's count by up to
one for each page of the sweep.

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
     - The counters of Statistics before and after the readback and the
       metadata walk, and accounting
   * - ``random_garbage``
     - As ``random`` with unwritten DRAM reading as a pattern
     - As ``random``
   * - ``smoke_random_init``, ``first_cycle_random_init``,
       ``reset_mid_random_init``, ``random_random_init``
     - As ``smoke``, ``first_cycle``, ``reset_mid`` and ``random``, with
       ``imc_top`` started from random two-state values (``+RANDOM_INIT``,
       Simulators)
     - As the test each repeats
   * - ``smoke_small``
     - As ``smoke``, in the small configuration
     - As ``smoke``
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
     - Partial writes into a never-written page, writes with one byte or
       a byte range strobed, a zero-page command between partial writes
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
   * - ``ecc_inject_rearm``
     - A tag flip armed for the fill of an unread page, and ``ECC_INJECT``
       written again every three cycles from the read until the flip is
       applied. Each trial starts the writes one cycle later, until one
       write falls in the cycle of the injection (at most six trials).
       Memory latency is fixed at 80 cycles. The cycle of the injection is
       taken from the register block's done input, so the test fails on a
       netlist.
     - ``ECC_CORRECTED`` rises after the first fill, and ARM reads 1 after
       the writes and after the repair of that fill's tag row, which takes
       no flips. The fill of a page in another bank then takes the
       second flip (``ECC_CORRECTED`` rises) and ARM clears. One write fell
       in the cycle of the injection.
   * - ``ecc_count_busy``
     - One flip in a clean entry installed by a prefetch that no op reads,
       one flip and two flips in two dirty entries carried by the drains of
       their updates, then reads of the three pages while 384 full-line
       writes round robin over eight other pages of their bank keep its
       update buffer full. Memory latency is fixed at 80 cycles.
     - No count before the reads. ``ECC_CORRECTED`` up by exactly 2 and
       ``ECC_UNCORRECTED`` by exactly 1, ``ERR_LOG`` with ``COUNT`` 1, no
       ``OVERFLOW`` and kind ``META_UNCORR`` at the page, ``META_UNCORR``
       cause
   * - ``poison_report_hold``
     - Eight trials, each with two flips in word 7 of the dirty entries of
       four pages of bank 0 and four of bank 1, then writes to the bank 0
       pages and, 0 to 14 cycles later, reads of the bank 1 pages, so
       that in some trials both banks find poisoned pages in the same
       cycles
     - In every trial ``ECC_UNCORRECTED`` and ``ERR_LOG.COUNT`` both up by
       exactly 8, kind ``META_UNCORR``, ``META_UNCORR`` cause, and every
       access to the poisoned pages answered SLVERR
   * - ``ecc_double_positions``
     - ``ECC_INJECT`` flips, each in an entry of its own: two flips in every
       word ``w`` of the entry at ``64w`` and ``64w+11``, ``64w`` and
       ``64w+63`` and two more pairs, in clean entries taken by their fill
       and in dirty entries taken by the drain of their update; one flip at
       19 positions of a clean entry and 7 of a dirty one, check bits
       included; one and two flips in the tag of a clean way. Last, in eight
       passes, a tag flip left by a prefetch and one flip in a dirty entry
       of the same bank, read 0 to 7 cycles apart, with memory latency
       fixed at 80 cycles.
     - For every flip or pair ``ECC_CORRECTED`` up by exactly 1 for one flip
       and ``ECC_UNCORRECTED`` by exactly 1 for two, the other unchanged;
       no ``FATAL``. Two flips in a dirty entry: ``ERR_LOG`` ``COUNT`` 1,
       kind ``META_UNCORR`` at the page, ``META_UNCORR`` cause, a read gets
       SLVERR with ``RUSER`` and a write B SLVERR. Otherwise nothing logged,
       no ``META_UNCORR`` cause and correct data. ``ECC_CORRECTED`` up by
       exactly 2 in every pass of the last part.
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
   * - ``grow_evict``
     - A growing write to a cached page, a read of its line before it and
       reads of six lines of the page after it, while reads of eleven pages
       512 apart (same bank, and same set when the set comes from the low
       page bits) evict the page's entry; 48 rounds over four pages with the
       write placed 0 to 160 cycles after the evicting reads
     - Metadata walk
   * - ``meta_fill_race``
     - Continuous hit reads of four written pages per bank while reads of
       nine other pages of the same set fill and evict, 24 rounds
     - Metadata walk
   * - ``meta_update_bypass``
     - Sixteen new pages written line by line with every write followed at
       once by reads of its line and the line before it, then growing and
       partial writes chased the same way
     - Metadata walk
   * - ``meta_victim_update``
     - A write that changes a page's entry, then within 0 to 40 cycles reads
       of eleven pages of its set, then a read of the written line through a
       new fill
     -
   * - ``meta_wake_race``
     - A read of a cold page, then a second read or a write of the page 30
       to 157 cycles later, across the memory latency
     - Completion bound of 3000 cycles
   * - ``mem_reserved_room``
     - Growing writes over 16 pages that drive repacks, with the DRAM write
       channels ready 30% of the time and 30% of metadata writes failing,
       while reads of 6000 other pages evict dirty entries
     - Writebacks failed and repacks ran; ``DRAM_ERRORS``; metadata walk
   * - ``deferral_discard``
     - Twelve growing writes per page that use up its inflation blocks and
       are deferred, and a discard of every other page racing them
     - ``DEFERRALS`` nonzero; metadata walk and accounting
   * - ``crit_discard_chain``
     - As ``crit_discard``, with a read, a full write, a read and a partial
       write of the waiting write's line queued behind it
     - As ``crit_discard``
   * - ``crit_zero_burst``
     - As ``crit_discard``, with a four-line burst into the new chunk and a
       partial write to the zero line after it waiting, partial writes
       behind both, reads of those lines and of two stored lines, then a
       zero-page command
     - The reads return the merged data of the waiting writes; every write
       gets OKAY, the page reads zero and takes new writes, the pool is no
       longer critical
   * - ``crit_repack_wait``
     - A pool of 62 chunks filled to the critical watermark. On a page of
       raw lines an append waits, with a read and a partial write behind
       it, and a repack command is given; a read and a partial write
       follow. On a page of 32 one-bucket lines in seven-bucket slots an
       append waits in the same way, and a repack command is given with a
       read, a partial write and a read of the line right after ``GO``
     - The first command ends while its page's writes still wait. The
       second ends, because its repack frees three chunks; every write is
       kept, gets OKAY and merges with the writes before it; the pool is no
       longer critical; metadata walk and accounting
   * - ``crit_read_wait``, ``crit_read_wait_room``,
       ``crit_read_wait_few``, ``crit_read_wait_room_few``
     - A pool of 128 chunks at ``CRIT_WM`` 32 and ``MODE_SLACK`` 15. Full
       writes wait, raw appends to lines 8 to 31 of two pages whose chunk
       0 is full, or (``+ROOM``)
       the 18 of 48 raw writes to one-bucket pages with every inflation
       block in use that find the reallocation buffer full while both
       repack engines hold growth repacks ended for lack of chunks. Reads
       of those lines, single lines and 256-byte bursts on 128 IDs, are
       issued for 480 lines, so they hold all but the last few read
       trackers and AR backs up. Then the OS agent discards the two pages on the pending
       ``LOW_WM`` cause, or the test gives a zero-page command on the pages
       of the waiting writes. The ``_few`` runs ask for 96 and 24 read
       lines (``+READ_LINES``), fewer than the read trackers
     - AR stalls with no read answered before the command, or in the
       ``_few`` runs every read is taken and none answered. The command
       ends, every request is answered within 60,000 cycles, the reads
       return the dropped writes' data (value sets of Order), the writes
       get OKAY and the lines then read zero. After the discards
       ``FREE_COUNT`` is ``CRIT_WM`` + 2. Raw lines 0 to 7 of each page
       then take one new chunk a page and bring the pool back to
       ``CRIT_WM``, and a raw line 8 waits for chunk 1 until the filler
       pages are discarded, which leaves three chunks held. Metadata walk
       and accounting
   * - ``repack_reuse``
     - A page of four-bucket lines, then four raw rewrites in its last
       chunk reach the inflation threshold, one write at a time
     - Entries against the placement model, three chunks kept with their
       pointers, no write into a kept chunk, pool writes within the new
       chunks' blocks; chunk counters and ``FREE_COUNT``; metadata walk
   * - ``background_repack``
     - ``INFL_THRESHOLD`` 3: two pages stay below it, one packed page and
       one with zero lines reach it; lines then shrink and grow in their
       new slots
     - No repack below the threshold; entries and placement counters
       against the model at each step; metadata walk
   * - ``repack_command``
     - Rejected commands, a command on four pages (inflated, tight, zero,
       and one whose fill fails), then on the skipped page; a command after
       inflating writes on two pages; six commands racing traffic with
       growth and partial writes on those pages
     - ``REJECTED``; ``ERROR`` with the ``META_FILL`` log of the skipped
       page; entries and counters against the model; no inflated line or
       dead slot after a command that follows the writes; metadata walk
   * - ``repack_cursors``
     - Eight pages, four with zero lines, repacked after nine raw rewrites
       of early lines; every line read, then evicted, refilled and read;
       writes in every group of eight lines
     - ``REPACKS`` up by eight; metadata walk
   * - ``wb_error_append``
     - Appends to eight pages while the eviction sweep runs and half the
       metadata writes fail
     - ``META_WB_ERR`` cause; after a second sweep, the metadata walk and
       every line read back
   * - ``stats_exact``
     - One request at a time: every size in index order, a page written
       backwards (inflation, deferral, repack), partial writes into slots,
       zero lines and a new page, a zero-strobe write, shrinking and
       growing lines, reads of every line, zero-page, discard and repack
       commands
     - Every counter of Placement model, before and after the metadata walk
   * - ``crit_repack``
     - A pool of 128 chunks, ``CRIT_WM`` 32, ``LOW_WM`` 33, ``MODE_SLACK``
       15, background
       repacks off; the pool two chunks above critical; a deferral starts a
       repack that frees what it takes, then two deferrals start repacks
       that each need six more chunks than they free, then a third once
       the pool is critical
     - The first finishes with no abort, although its dip turns reclaim
       on. Each of the other two either finishes or leaves its page
       unchanged with ``REPACK_ABORTS`` counted, as the pool was critical or
       not when it decided; ``FREE_COUNT`` never falls below
       ``CRIT_WM - 16``. The third ends for lack of chunks, counts in
       ``REPACK_ABORTS`` and leaves its page unchanged while the pool stays
       critical. After discards the waiting repacks run and every page ends
       uniform with ``B`` = 8. Growth repacks are counted as ``REPACKS``
       less ``RECLAIMS``; reclaims of the test's pages are skipped because
       their tight layout needs more chunks than they hold; metadata walk
   * - ``capacity_repack``
     - A pool of 640 chunks, ``LOW_WM`` 96: six rounds of 24 pages with
       raw rewrites and growth, each round releasing the previous one to
       the OS agent; then, from above ``LOW_WM`` with no cause pending, raw
       pages with nothing released until the pool is critical, and the
       last round's pages released to the OS agent at that point
     - ``irq`` asserted and the ``LOW_WM`` cause answered with discards,
       repack reads while ``STATUS.LOW`` is set, ``REPACKS`` up and
       ``RECLAIMS`` among them; writes wait while the pool is critical,
       ``FREE_COUNT`` at least ``CRIT_WM - 16``, ``irq`` high with the
       ``LOW_WM`` cause pending, the agent's 24 discards, and the writes
       complete after them; readback and metadata walk
   * - ``reclaim``
     - A pool of 256 chunks, ``LOW_WM`` 64, ``INFL_THRESHOLD`` 2 and
       ``MODE_SLACK`` 15: eight pages whose tight layout gives back three
       of four chunks (an inflated line, its dead slot and zeroed lines),
       the pool taken one chunk below ``LOW_WM``; then a uniform page with
       two chunks that hold only zero lines, and the pool taken low again
     - Six reclaims, oldest first, up to ``LOW_WM + 17`` with two
       candidates left, ``LOW_WM`` cause; no reclaim above the margin;
       then the rest; ``RECLAIMS``, ``REPACKS``, the chunk counters,
       ``MAPPED_PAGES`` and ``FREE_COUNT`` against the model at each step;
       entries against the model, metadata walk
   * - ``reclaim_no_gain``
     - The pool below ``LOW_WM`` with no candidate, then nine pages whose
       tight layout needs the two chunks they hold, each made a candidate
       in turn; writes to a remembered page, to the forgotten first page,
       and to pages after a repack command and a zero-page command
     - Each reclaim reads its page and is skipped (``RECLAIMS`` 0); a
       remembered page is not read again (``XB_REPACK_RD``), the forgotten
       one is; after the commands both pages are reclaimed; counters and
       entries against the model, metadata walk
   * - ``reclaim_poisoned``
     - Four candidates, whose entries are evicted before the pool is taken
       low: the second is marked poisoned (mode 7) in memory and every
       read of the fourth's entry gets SLVERR; the poisoned page is then
       zeroed
     - Two reclaims and two ``REPACK_ABORTS``, nothing freed, the poisoned
       entry unwritten and the other page unchanged; ``DRAM_ERRORS`` equal
       to the errors given, log ``META_FILL`` with the page; reads of the
       poisoned page get SLVERR with ``RUSER``; a repack command on the
       other page ends with ``ERROR``, skipping the page at its own lookup
       with no abort; zeroing adds its four
       pointers to ``LOST_CHUNKS`` with the ``CHUNKS_LOST`` cause; counters
       against the model, metadata walk
   * - ``reclaim_deferral``
     - A page with its inflation blocks used up, eight candidates after
       it, the pool taken below ``LOW_WM``, then a write of the page that
       defers
     - At most four reclaims end between the deferral and its growth
       repack; then every reclaim; counters and entries against the
       model, metadata walk
   * - ``reclaim_list_age``
     - The pool below ``LOW_WM``; eight pages whose reclaim gives nothing
       back fill the list, a repack command swaps the entry of the first,
       then two more such pages; writes that inflate a line of the second
       page and of the ninth
     - The second page, the oldest left in the list, is read again
       (``XB_REPACK_RD``) and the ninth is not; counters and entries
       against the model, metadata walk
   * - ``pending_fill``
     - A read of line 0 of a cold page, then 32 cycles later reads of its
       other 63 lines in bursts; the same with full writes; read and
       write streams over eight cold pages in 256-byte bursts
     - One page: ``META_MISSES`` 1, ``META_HITS`` 64 for the reads (at
       least 64 for the writes), one to three fills. Streams: at least one
       hit a line, at most eight misses a page, for reads at most eight
       lookups a page beyond one a line, and a fill for every page with at
       most three more
   * - ``repack_fill_error``
     - A repack command on a page whose entry is cached and dirty, given
       while both engines run growth repacks of full pages under slow
       memory; 23 pages of the page's bank and set are then read, which
       pushes its entry out, and every read of that entry in memory gets
       SLVERR; the command repeated once the entry reads again
     - The entry written back while the command waits; ``DONE`` and
       ``ERROR`` without ``SKIPPED``, ``CMD_DONE`` cause, log
       ``META_FILL`` with the page, ``REPACK_ABORTS`` up by one and not
       again, ``REPACKS`` and ``XB_REPACK_WR`` those of the growth
       repacks, ``DRAM_ERRORS`` equal to the errors given; the page reads
       back and is stored unchanged; the repeated command repacks it;
       counters and entries against the model, metadata walk
   * - ``client_errors``
     - One error at a time on a quiet block: a data read with SLVERR, one
       with poison, one failing line of a four-line burst, the merge read
       of a partial write, a data write, and a metadata fill that a read
       and a write wait on
     - Read beats SLVERR with ``RUSER`` only for poison, and only the
       failing line of the burst; B SLVERR and the line unchanged for the
       failed merge read and the failed fill; B OKAY and the
       ``HOST_WR_ERR`` cause for the data write, whose block's lines are
       written again; no other cause; ``DRAM_ERRORS`` and
       ``XB_RMW_READ`` per error; the log's kind, machine address or page,
       count and overflow; a write of ``VALID`` clears the log; counters
       and entries against the model, metadata walk
   * - ``watermarks``
     - A pool of 36 chunks with ``LOW_WM`` 40 and ``CRIT_WM`` 20, polled
       through initialization with ``CTRL`` written 0 at every poll;
       chunks taken one at a time down to ``CRIT_WM`` and given back by
       discards; after a reset a pool of 48 taken below ``LOW_WM``, back
       to it and below again
     - ``ENABLE`` kept, ``STATUS.LOW``, ``STATUS.CRITICAL`` and the causes
       clear until the host port opens, then ``LOW_WM`` raised; each
       cause raised once per crossing and not while the pool stays past
       it, kept until written 1 (not by a write of 0); ``irq`` only for
       enabled causes; ``FREE_COUNT`` against the model at every step
   * - ``command_edges``
     - Field widths of ``CMD_PAGE`` and ``CMD_COUNT``; kind 3, a count of
       0, ranges one page past ``HOST_PAGES``, a first page at
       ``HOST_PAGES`` and ranges whose sum overflows the 28-bit count;
       reads of the last line and of the line past it; a repack of the
       last two pages; ``GO`` while a discard of 1024 pages runs; a zero
       of page 0
     - Rejected commands set ``REJECTED`` and ``CMD_DONE`` alone, free
       nothing and fill no entry; the refused ``GO`` gets ``PSLVERR`` and
       its parameters are not taken; ``DONE`` kept by a write of 0;
       DECERR past the host size; data, counters and entries against the
       model, metadata walk
   * - ``alloc_order``
     - A pool of 1024 chunks: 600 pages written with one raw line each,
       one page at a time; one discard of all 600; the pages written again
     - The pages hold ``POOL_BASE`` upward in page order with no stack
       traffic; after the discard the stack beats written lie at the
       bottom of the stack and hold freed pointers, each once, with bits
       31 to 29 zero; ``XB_ALLOC`` equal to the stack beats; counters,
       ``FREE_COUNT`` and entries against the model, metadata walk
   * - ``small_read_flood``
     - Small configuration. Eight pages of lines of 1 to 7 buckets, then
       3,000 single-line reads of them on 256 IDs, all queued at once,
       while the memory takes AR, AW and W in 30% of cycles and answers
       reads and writes after 1 to 20 cycles
     - Every read answered with the model's data within the completion
       bound, no assertion of the block fires; readback
   * - ``read_flood_slow_mem``, ``read_flood_slow_mem_2``
     - Reference configuration. Eight pages of lines of 1 to 7 buckets,
       then 3,000 single-line reads of them on 256 IDs, all queued at once
       so that a read is presented in every cycle in which
       ``s_axi_arready`` is high, while the memory takes AR, AW and W in
       30% of cycles and answers reads and writes after 1 to 20 cycles
       (seeds 1 and 2)
     - Every read answered OKAY with the model's data within the
       completion bound, no cycle in which the port was ready and a
       queued read was not presented, no assertion of the block fires;
       readback
   * - ``mixed_slow_mem``, ``mixed_slow_mem_2``
     - Reference configuration. The eight pages of
       ``read_flood_slow_mem``, then 4,000 random requests on them on 256
       IDs with up to 250 in flight, 60% of them reads, a quarter drawn
       as bursts of up to four lines and a fifth of the write lines
       partial, under the same memory (seeds 1 and 2)
     - Every request answered OKAY and every read beat compared with the
       model; the counters of Statistics, readback, metadata walk and
       accounting
   * - ``read_flood_stall``, ``read_flood_stall_2``
     - The flood of ``read_flood_slow_mem``, with the memory taking
       nothing on AR, AW and W for 2,500 to 4,000 cycles at a time, from
       the start of the flood and three more times after 500 to 2,000
       cycles of the slow memory (seeds 1 and 2)
     - 2,000 cycles into each stall, more reads owed than the 192 read
       trackers, and AR held back with at most 192 accepted lines
       unanswered; then as ``read_flood_slow_mem``
   * - ``small_stack_settle``
     - Small configuration, a pool of 768 chunks. One line on each of 300
       to 700 pages, one discard of all of them, 30,000 quiet cycles, then
       one line on each page again
     - ``FREE_COUNT`` after each step; ``XB_ALLOC`` and the stack beats
       on ``m_axi`` unchanged over the quiet cycles, ``XB_ALLOC`` equal to
       the stack beats; readback
   * - ``command_errors``
     - A discard of four pages while every fill of the third page's entry
       fails; a repack command on a page marked poisoned (mode 7) in
       memory, which is then zeroed
     - ``ERROR`` with the ``META_FILL`` log of the page and ``CMD_DONE``
       alone; the other three pages zeroed and their chunks freed, the
       third page's data kept; the poisoned page: ``ERROR``, log
       ``POISONED`` with the page and a count of one, ``CMD_DONE`` alone,
       nothing freed or repacked, its entry unwritten, reads SLVERR with
       ``RUSER``; zeroing it adds its pointers to ``LOST_CHUNKS``
   * - ``command_read_window``
     - One line written on each of 16 pages, then a zero command of all
       16 with DRAM reads taking 1000 cycles. Right after ``GO`` a line
       of the last page is written, and once its B is in, the line is
       read. Then the line is read again at the usual latency
     - The first read returns the written line after the test has seen
       ``DONE``, and the second returns zero, so both requests were
       ordered ahead of the zero of their page. Both reads pass the
       model, and the first does not settle the line on the written
       value. Readback
   * - ``registers``
     - From reset: every register and counter read; all ones and zeros
       written to every read-write field; partial byte strobes; writes to
       read-only registers, a counter and unused addresses; ``GO`` before
       initialization; after bring-up, writes to every locked register
       and a write of 0 to ``CTRL``
     - Reset values and the bits each field keeps as the register table
       gives; only strobed lanes change; read-only and unused addresses
       keep 0 or their value and answer without ``PSLVERR``; ``GO``
       refused with ``PSLVERR``; locked registers refuse with
       ``PSLVERR`` and keep their values; ``ENABLE`` stays set; writes
       afterwards counted
   * - ``crit_wait``
     - A pool of 62 chunks taken to ``CRIT_WM`` by one-chunk pages; an
       append into a new chunk (AWID 5) and an inflation into a new
       chunk 7 (AWID 6) wait; then writes in place with AWID 5 and 7 and
       reads of the waiting line and of the second written line; two
       filler pages discarded, then the rest
     - While critical only the AWID 7 write is answered and both
       placements wait in the model; ``FREE_COUNT`` unchanged; after the
       discard every write answered OKAY and placed, reads return the
       written data; counters and entries against the model, metadata
       walk
   * - ``one_page``
     - ``HOST_PAGES`` 1: page 0 written line by line; reads and writes of
       page 1 and of the last page of the 512 GiB space (a four-line
       burst among them); hits on lines 0 and 32 of page 0; repack
       commands on pages 0 to 1 and on page 0 after three raw rewrites, a
       zero of page 1, a discard of page 0
     - ``XB_INIT`` 1; DECERR on the five read beats and both B responses
       past the host size, with no memory access and no counted line; no
       prefetch fill; the ranges past page 0 rejected; page 0 repacked and
       discarded as the model gives; exact counters, data checks
   * - ``invalid_modes``
     - Two written pages whose entries in memory are given modes 5 and 6
       (pointers kept); a read, a four-line burst, a full and a partial
       write of each; the entries evicted; a discard of both; new writes
     - SLVERR with ``RUSER`` on every read beat, B SLVERR for both
       writes, nothing freed, the entries written back unchanged; the
       discard adds every pointer to ``LOST_CHUNKS`` with the
       ``CHUNKS_LOST`` cause and the log's page; the pages read zero and
       take writes; counters and entries against the model, metadata walk
   * - ``crit_command``
     - ``REPACK`` 0xf00, a pool of 128 chunks: two growth pages whose
       growth repack needs six chunks more than it frees, and a page whose
       tight repack needs one chunk of the four it holds; one-chunk pages
       take the pool to ``CRIT_WM``; a deferring write to each growth
       page; a repack command on the third page; a discard of the filler
       pages
     - ``REPACK_ABORTS`` up by two and no repack while both engines wait;
       the command ends ``DONE`` without ``ERROR`` or ``SKIPPED``; the
       discard is accepted, both growth repacks finish; ``REPACK_ABORTS``
       at least the two, other counters and entries against the model,
       metadata walk
   * - ``repack_range_error``
     - A repack command over three pages with inflated lines while the
       first pool write fails
     - ``ERROR`` alone, ``CMD_DONE`` and ``REPACK_ERR`` causes, log
       ``REPACK_WR`` with the first page, one ``DRAM_ERRORS`` and one
       ``REPACK_ABORTS``; the first page's entry unchanged and the chunks
       its repack took freed again; the other two repacked as the model
       gives; counters and entries against the model, metadata walk
   * - ``victim_fill_error``
     - Three pages, each written, then pushed out of the cache dirty by
       reads of 22 pages of its bank and set while every fill of its entry
       gets SLVERR: the first with the B of its writeback held back, the
       second with its writebacks refused, the third once its writeback
       has landed. Each page is then read (single lines and a burst) and
       written (full and partial lines, a new line) while two other pages
       are read and written, and memory answers again. Then 16 rounds on a
       fourth page whose reads and writes follow the start of the push-out
       by 0 to 400 cycles
     - Held or refused: every request answered from the writeback buffer,
       the held B still pending, no fill of the entry, the ``META_WB``
       log and cause for the refused one. Landed: the written-back entry
       holds every line; every read beat of the page SLVERR without
       ``RUSER``, every write B SLVERR and unapplied, the other pages
       served; log ``META_FILL`` with the page and one count a failed
       fill, no cause; afterwards the entry in memory unchanged. All:
       ``DRAM_ERRORS`` equal to the errors given; the page then read and
       written normally, and its entry written back again holds every
       line. Rounds: a read served or SLVERR without ``RUSER``, a write
       applied or B SLVERR with its line unchanged, failures only in
       rounds that met a failed fill, some rounds of each kind. Metadata
       walk
   * - ``victim_fill_poison``
     - As ``victim_fill_error`` with every fill of the entry poisoned
     - As ``victim_fill_error``
   * - ``mshr_full``
     - Reads (60%) and full-line writes on 192 IDs over 16,384 cold
       pages, a quarter of them bursts, 250 requests in flight, with
       memory reads answered 200 to 300 cycles after AR; then the
       readback
     - Every MSHR busy at once (a condition of the test); ops that found
       no free MSHR answered FULL; RETRY answers at most 1% of ops; at
       most four ops a host line; every request completes within 20,000
       cycles of its AR or AW handshake (below)
   * - ``prefetch_random``
     - Entries of 128 pages, eight apart, cached through line 5 or line
       40; then one read of line 0 or line 32 of each
     - The second reads hit (``META_MISSES`` unchanged) and start no
       prefetch, because no neighbouring page was touched
       (``META_FILLS`` and ``XB_META_FILL`` unchanged)
   * - ``prefetch_refresh``
     - In banks 0 and 1, a page and three other pages of its bank read
       through line 1 or 2, the page read again, a fourth page read, and
       then line 32 of the page. The same in two more pages without the
       repeated read.
     - With the repeat the page is still among its bank's last four
       pages, so line 32 prefetches the pages two and three ahead
       (``META_FILLS`` and ``XB_META_FILL`` up by exactly 2) and reads of
       both then hit. Without it the page has left the table and nothing
       is prefetched. No lookup misses.
   * - ``bank_wait_mix``
     - Reads (65%) and writes, a fifth of them partial, over 3,000 uncached
       pages of bank 0 (70% of requests), 16 cached pages of bank 1 (20%)
       and uncached pages of bank 2 (10%), with bank 3 idle and memory
       reads answered 200 to 300 cycles after AR. In the second half 2% of
       metadata fills fail. Then the readback
     - Ops refused at the lookup (a condition of the test); every request
       of every bank completes within 66,000 cycles; no op answered FULL
       after its wake; some fills failed; the MSHR capacity check
       (MSHR waits per bank)
   * - ``bank_wait_ecc``
     - Reads only, two thirds of them over uncached pages of bank 0, a
       quarter over 64 written pages of bank 0 whose entries were pushed
       out, the rest over banks 1 and 2, memory reads 200 to 300 cycles.
       ``ECC_INJECT`` is armed again after each injection, first with one
       or two flips in a tag, then with one or two flips in one 64-bit word
       of an entry. Then the readback
     - In each phase at least 20 injections, both ``ECC_CORRECTED`` and
       ``ECC_UNCORRECTED`` rise, ops refused, the completion bound; in the
       tag phase no op answered FULL after its wake; ``STATUS.FATAL``
       clear and no ``META_UNCORR`` cause, as every way is clean; the MSHR
       capacity check
   * - ``ecc_count_flood``
     - As ``bank_wait_ecc``
     - Also ``ECC_CORRECTED`` plus ``ECC_UNCORRECTED`` rise by at most the
       number of injections in each phase
   * - ``bank_wait_repack``
     - Sixteen pages of bank 0 packed with small lines and sixteen written
       raw and then rewritten small. Under a flood of bank 0 (reads 70%,
       memory reads 200 to 300 cycles), 384 raw writes at random lines of
       the first sixteen make both engines run growth repacks, and a repack
       command on each of the other sixteen runs beside them. Then the
       readback and the metadata walk
     - Ops refused; every command ends ``DONE`` without ``ERROR`` or
       ``REJECTED``; more than 16 repacks and no abort; the completion
       bound; no op FULL after its wake; ownership; the MSHR capacity check
   * - ``bank_wait_reset``
     - Three rounds of a flood that puts two thirds of its requests on
       bank 0 (reads 60%, a fifth of writes partial, memory reads 200 to
       300 cycles). Once 200 ops were refused a zero-page, repack or
       discard command of a written bank 0 page is started, and the reset
       comes 100 to 500 cycles later. 48 requests of bank 0 are queued
       before the port opens again. Then a page is written, its entry
       pushed out by reads of 23 pages of its bank and set, and the flood
       runs again with a repack command of that page. Readback after each
       round
     - The reset came after 200 refusals; ops refused after the reset;
       the repack command ends ``DONE`` without ``ERROR`` or
       ``REJECTED``; the completion bound and no op FULL after its wake
       after each reset; the MSHR capacity check after each round
   * - ``bank_wait_quiet``
     - 96 rounds, memory reads of exactly 300 cycles: a read or write of
       an uncached page of bank 1, 0 to 60 cycles later 32 to 42 reads of
       uncached pages of bank 0, 240 to 460 cycles later one to three more
       requests of bank 0, then nothing until every request is done
     - Each round drains within 66,000 cycles (a waiter that needs a later
       free MSHR to be woken is never served); at least one refusal a
       round; no op FULL after its wake. Readback at the end
   * - ``bank_wait_prefetch``
     - 48 rounds: line 1 of page P - 3 (bank 1) read, 36 to 56 reads of
       uncached pages of bank 0, a read of written page P (bank 0), 0 to
       400 cycles later a read of line 32 of page P - 3, which may start
       prefetches of pages P - 1 and P, then more reads and a write of P.
       Then a stream of 256-byte reads over 64 written pages beside a
       flood of bank 0, memory reads 200 to 300 cycles. Then the readback
     - Ops refused in the rounds and beside the stream; the completion
       bound; no op FULL after its wake; the MSHR capacity check
   * - ``bank_wait_command``
     - 24 zero-page, discard and repack commands, every fourth of four
       pages, on 32 written bank 0 pages whose entries were pushed out,
       each with a write and two reads of its page before it and a read and
       a write after it, while bank 0 floods (memory reads 200 to 300
       cycles). Then the readback and the metadata walk
     - Commands start after 100 refusals and end ``DONE`` without
       ``ERROR`` or ``REJECTED`` within 30,000 cycles; the completion bound;
       no op FULL after its wake; ownership
   * - ``bank_wait_share``
     - 150 reads of uncached pages of bank 0 at once, beside 42 reads kept
       in flight over uncached pages of banks 1 to 3 until bank 0's reads
       are done, memory reads 700 to 800 cycles
     - Ops refused; every request within 31,000 cycles (below); no op
       FULL after its wake. Bank 0's worst completion is printed beside
       the 11,500 cycles of service in the order of refusal across banks
   * - ``bank_wait_engine``
     - Eight rounds on pages P of bank 0 holding 64 raw lines rewritten
       small: P's entry cached clean, a raw line deferred in each of two
       full pages of banks 1 and 2 so that both engines run growth
       repacks, a repack command of P, whose lookup hits and which waits
       for an engine, 23 reads of pages of P's bank and set that push the
       entry out, every memory read of P's entry failing, and four bursts
       of 40 reads of uncached pages of bank 0, starting 0 to 3,000 cycles
       after the command. Memory reads 40 to 300 cycles. Then the readback
     - Both raw lines deferred; every command ends ``DONE``; some end with
       ``ERROR`` after their engine met the failed fills; ops refused; the
       completion bound; no op FULL after its wake; the MSHR capacity
       check after every round, with both engines idle
   * - ``bank_wait_fill_error``
     - Eight rounds, memory reads 200 to 300 cycles, every read of the
       entry of page P (bank 0) failing: 40 reads of uncached pages of
       bank 0, a write or read of P, 80 more reads of bank 0, and a second
       write or read of P. In the read rounds P's fill fails while the
       second read still waits in its bank's queue. The two writes reach
       the metadata cache ahead of the reads, so in most write rounds the
       second write is woken just after the first, as P's fill opens, and
       must look up again rather than sleep on that fill
     - Both requests of P fail; the completion bound; no op FULL after its
       wake; the MSHR capacity check after every round
   * - ``stress_*`` (table below)
     - Random traffic as in ``random``, shaped by plusargs: memory read and
       write latency ranges (``+RD_LAT_MIN``, ``+RD_LAT_MAX``,
       ``+WR_LAT_MIN``, ``+WR_LAT_MAX``), one ready and valid rate for
       every memory channel (``+MEM_RATE``) and for the host's R and B
       (``+HOST_RATE``), footprint and mix (``+PAGES``, ``+MIX=1`` for
       mostly random lines), host IDs and requests in flight (``+IDS``,
       ``+MAX_OUT``), shares of refused, out-of-range and burst requests
       (``+BAD_PCT``, ``+OOB_PCT``, ``+BURST_PCT``), the rate of W beats
       (``+HOST_W_RATE``), rounds (``+ROUNDS``), the completion bound
       (``+BOUND``), a small pool with its watermarks and repack
       threshold (``+POOL_CHUNKS``, ``+LOW_WM``, ``+CRIT_WM``,
       ``+REPACK``), page commands during traffic (``+COMMANDS`` a round,
       ``+KINDS=1`` without repacks, ``+KINDS=2`` repacks only), resets
       during traffic (``+RESETS``), and pool read errors and poison at a
       rate in 1/1000 (``+RD_ERR``, ``+POISON_ERR``) under write-only
       traffic, in which every pool read is a repack read
     - Readback after every round, no ``STATUS.FATAL``, and where the host
       size leaves room for the eviction sweep the metadata walk and
       accounting. With errors, repacks ran and met errors, and every
       line stored as unreadable (found in the table) answers SLVERR with
       ``RUSER`` and is no more than ``UNREADABLE`` counted
   * - ``repack_race``
     - A four-line write burst pushed to a new page or over lines of a
       filled page, and a repack command of that page 0 to 296 cycles
       later (76 steps), then the burst's lines read back
     - The repack changes no data. Metadata walk
   * - ``repack_go_window``
     - 32 pages, new and filled in turn. ``CMD_PAGE`` and ``CMD_COUNT``
       written, four single-line writes to the page, then a four-line
       burst pushed and the ``GO`` of a repack command written from 4
       cycles before to 11 cycles after it, so ``GO`` falls among the
       burst's W beats; all 64 lines read back after each command
     - The command ends without error, the repack changes no data.
       Metadata walk
   * - ``repack_room_wait``
     - Background repacks off (``REPACK`` 0x100), memory latency 300 to
       400 cycles. 16 steps of six pages, each filled with one-bucket
       lines and seven lines grown raw, then six growing writes a page
       (deferred until the reallocation buffer is full, then waiting for
       room), six partial writes over the last page's lines, and a repack
       command of the last page 0 to 120 cycles later; all lines of the
       six pages read back after each command
     - Some writes waited for room (``ANS_NOROOM`` answers counted by the
       op probe), the repack changes no data, and every partial write
       merges with the write before it
   * - ``zero_repack``
     - 32 pages, each filled, zeroed or discarded, given 2 to 21 new
       writes (single lines and four-line bursts, 20% partial), then
       repacked by command, on odd steps while the last writes are in
       flight; all 64 lines read back after each step
     - The repack changes no data. Metadata walk
   * - ``deferral_repack``
     - Background repacks off (``REPACK`` 0x100). 16 pages, each filled
       with one-bucket lines, seven lines grown raw into the inflation
       blocks, four more grown 0 to 28 cycles before a repack command
       (deferred), and four written 0 to 56 cycles after its ``GO``; all
       64 lines read back after each command
     - Deferrals counted, the repack changes no data. Metadata walk
   * - ``deferral_read_order``
     - ``REPACK`` 0xf00, a pool of 128 chunks with ``CRIT_WM`` 32. Six
       pages of one-bucket lines with line 63 zero and all seven inflation
       blocks in use; filler pages take the pool to ``CRIT_WM``, a raw
       write to each of two pages leaves both engines holding growth
       repacks that ended for lack of chunks, and five lines of each of
       the other four are deferred. Then 200 rounds on those 20 lines:
       the AWs of two writes are taken with their W beats held, the first
       beat is let go 0 to 6 cycles later, a read of the line follows it
       by 0 to 3 cycles behind 0 to 4 reads of other buffered lines, and
       the second beat follows the read's AR by 0 to 3 cycles, with
       ``RREADY`` 10%, 30% or 60% and partial writes in some rounds
     - The read returns the first write's data. Every round accepted in
       that order, at least 100 of them with the second write accepted
       before the read's data or the first write's B was presented, and
       some with the second write's B presented before the read's data;
       no repack during the rounds; the growth repacks run after the
       fillers are discarded. Readback and metadata walk
   * - ``growth_history``
     - Background repacks off (``REPACK`` 0x100), the pool never low. Two
       pages of two-bucket lines. One has line 0 grown raw and a repack
       command, then eight lines grown raw one at a time (seven inflate,
       the eighth is deferred), which gives it one growth repack. The
       other gets the same eight raw writes twice, so it has two growth
       repacks in a row
     - The entries in memory after the eviction sweep. The commanded page
       and the first growth repack of the other page are packed, because
       packed mode needs three chunks where uniform mode needs eight. The
       second growth repack is uniform with ``B`` = 8. Entries and
       placement counters against the model; metadata walk
   * - ``tag_flip_refill``, ``tag_flip_refill_hold_b``
     - A page's dirty entry pushed out of its set while the memory takes
       no write address (or, for ``_hold_b``, while the B of its writeback
       is held), then two flips in tag bits 0 and 1 armed and a read that
       brings the entry back from the writeback buffer
     - The flips applied and ``ECC_UNCORRECTED`` raised. Either
       ``STATUS.FATAL`` with log ``FATAL_TAG`` at the page's bank and set,
       kept through clears until reset, or no ``FATAL`` cause and every
       other written line of the page read back. The specification does
       not say whether an entry brought back from the writeback buffer is
       installed dirty, so both outcomes pass. The present design raises
       no ``FATAL`` in either variant (``STATUS`` 0xa).
   * - ``err_log_saturation``
     - Sixteen raw lines written, then every pool read answered SLVERR
       while reads of those lines, mostly in four-line bursts, give
       66,536 errors, one a line; then one failed metadata fill, a clear
       of the log and one more read error
     - ``ERR_LOG`` after 1, 2, 1,000, 65,534, 65,535, 65,536 and 66,536
       errors: ``VALID``, kind ``HOST_RD`` and the first error's address
       throughout, ``OVERFLOW`` from the second error, ``COUNT`` equal to
       the errors given by the memory model up to 65,535 and held there.
       The failed fill past the limit changes neither kind nor count.
       ``DRAM_ERRORS`` counts every error, no interrupt cause is raised,
       and after the clear the log reads 0 and then holds the new error
       with a count of 1
   * - ``burst_shapes``
     - One burst at a time on written lines: FIXED of one beat, INCR of
       two to four beats, four-line writes with all, sparse, no and
       one-word strobes on their lines, a four-line burst ending at the
       host's last line; then a write and a read of each refused shape
       (``AxSIZE`` 0 to 5 and 7, ``AxBURST`` 3, ``AxLEN`` 4, 7 and 255,
       FIXED and WRAP of two and four beats, bursts across 4 KiB inside
       the host and from its last page into ``HOST_PAGES``), and of
       lines at and above ``HOST_PAGES`` up to the last line of the
       512 GiB space
     - Each read has ``AxLEN + 1`` beats, all OKAY, all SLVERR or all
       DECERR as the shape gives; each write has every W beat taken and
       one B of that kind; a refused or out-of-range burst makes no
       memory access within 200 cycles; ``HOST_RD_TXNS`` and
       ``HOST_WR_TXNS`` count it and the line counters do not; line
       counters against the model; refused writes and lines without
       strobes leave the data unchanged
   * - ``same_cycle``
     - 96 rounds on eight pages: a line written, then a write to it whose
       W beat and a read of it are presented in one cycle; the write is
       full, partial, zero, or a one-word write read by a four-line burst
       around the line; then a read of the line
     - The read returns the data from before the write and the next read
       the written data; at least eight of the 24 rounds of each kind
       take the AR and the W beat in one cycle
   * - ``perf_*``
     - See Performance
     - Data checks; figures reported
   * - ``ecc_repair_count``
     - Eight rounds on bank 0, each on a page of its own: a flip (six
       rounds) or two flips in one word of a dirty entry (two rounds),
       carried by the array write of the page's next entry change, then
       the first read of the page 4 to 90 cycles into a flood of bank 0
       by 64 appends to 16 cached pages and 64 four-line hits, so the
       update buffer is full when the repair is due; then a read of the
       page alone
     - Each round adds exactly one to ``ECC_CORRECTED`` or to
       ``ECC_UNCORRECTED`` and nothing to the other. A corrected error
       logs nothing, a poisoned entry is logged once as ``META_UNCORR``
       with its page and ``COUNT`` 1, its reads get SLVERR with RUSER,
       and the read after the repair finds the entry clean; the totals
       equal the injected errors
   * - ``poison_report_pair``
     - Dirty entries with two flips in word 7. Four rounds of two pages
       of bank 1 read 0 to 3 cycles apart; then eight rounds of eight
       pages, two in each bank, met by four writes and four reads, the
       reads let go 0 to 14 cycles after the writes so that the write
       and the read of the same bank come a step apart while other banks
       report in the same cycles
     - ``ECC_UNCORRECTED`` rises by the number of poisoned entries, and
       ``ERR_LOG`` holds ``META_UNCORR`` of the first page (of one of the
       eight pages in the later rounds) with ``OVERFLOW`` and ``COUNT``
       equal to that number. Every read gets SLVERR with RUSER and every
       write B SLVERR, and both pages of a pair stay poisoned
   * - ``prefetch_recent_lru``
     - Nine pages of bank 0 cached one at a time through line 5, the
       last four filling the recent-page table; then hits of line 5 of
       pages A, B, C, D, A and E; then lone hits of line 32 of C, B and
       A, with the pages two and three ahead of each never touched
     - Each hit counts one ``META_HITS`` and no miss. ``META_FILLS`` and
       ``XB_META_FILL`` rise by two for C and for A, which are among the
       last four pages looked up, and not at all for B, which A's second
       lookup pushed out
   * - ``deferral_read_order_mix``
     - The setup of ``deferral_read_order`` (both engines held, pool at
       ``CRIT_WM``) with two pages of small lines that are read from
       memory. 320 rounds of a write, a read and a second write of one
       line, in that order, as in ``deferral_read_order``: the first 24
       defer a line that is not yet buffered, the rest write buffered
       lines. Read latency changes every three rounds (20 to 40, 60 to
       120, 200 to 300 and 500 to 900 cycles), the read follows a read
       of its own ID from memory, 0 to 40 four-line reads of the memory
       pages are let go up to one latency before the first write's beat,
       and ``RREADY`` is 30%, 60% or 100%, with partial writes in some
       rounds
     - The read returns the first write's data. Every round accepted in
       that order, ``DEFERRALS`` rises by at least the 24 first
       deferrals, at least 10 rounds have memory R beats in nine of ten
       cycles from the read's AR to 16 cycles after the second write's
       beat, no repack runs during the rounds and the six pages are
       repacked after the fillers are discarded. Readback
   * - ``fwd_fill_error``
     - Twelve rounds, each on a page never touched: a full write of one
       line (not line 0 or 32) whose entry fill is answered SLVERR 300
       cycles after its AR, and a read of that line 2 to 5 cycles after
       the write. Then a read of the line once the fill succeeds
     - The read returns zero or SLVERR without ``RUSER``, never the
       write's data. The write gets B SLVERR, the log ``META_FILL`` with
       the page and ``COUNT`` 1, ``DRAM_ERRORS`` one up, and the later
       read returns zero. Readback
   * - ``fwd_poisoned``
     - Twelve rounds, each on a page never touched whose entry in memory
       holds mode 5, 6 or 7: a read of another line, then a full write of
       a line and a read of it 0 to 3 cycles later, then a read of the
       line alone
     - Every read SLVERR with ``RUSER``, the write B SLVERR. Readback
   * - ``wb_buffer_hits``
     - Four pages of one bank and set written, then pushed out by reads
       of twelve other pages of that set while memory holds the B of
       every metadata write to them for 3,000 cycles. Meanwhile line 5 of
       each of the four pages is read, one read at a time
     - The four writebacks were issued and wait for their B during the
       reads. The reads add no metadata read, nothing to ``META_FILLS``,
       ``XB_META_FILL`` or ``META_MISSES``, and at least four to
       ``META_HITS``. After the B responses, ``META_FILLS`` is at most
       ``XB_META_FILL`` and ``XB_META_FILL`` rose by the metadata reads
       that memory saw. Readback
   * - ``refill_error_retry``
     - A pool of 1024 chunks. One raw line on each of 700 pages, then a
       discard of the 700 pages while the first two spill beats each get
       SLVERR once, then the 700 pages written again, so that the stack
       is refilled. The first refill read of the top beat gets SLVERR
       once and its retry OKAY
     - Spills from the bottom of the stack. After the discard ``ERR_LOG``
       holds ``STACK_SPILL`` at the first beat with ``COUNT`` 2, the
       ``STACK_ERR`` cause is raised and ``FREE_COUNT`` is the pool. At
       the end ``DRAM_ERRORS`` is 3 up and ``COUNT`` is 3, ``STACK_ERR``
       is raised again after a clear of the causes before the refill,
       ``LOST_CHUNKS`` is 0 with no ``CHUNKS_LOST`` cause, ``FREE_COUNT``
       is 324 and ``XB_ALLOC`` equals the stack beats. Metadata walk and
       accounting
   * - ``refill_error_retry_first``
     - As ``refill_error_retry``, with the log cleared before the refill
     - As ``refill_error_retry``, except that ``ERR_LOG`` holds
       ``STACK_REFILL`` at the top beat with ``COUNT`` 1
   * - ``refill_error_retry_twice``
     - As ``refill_error_retry_first``, with both reads of the top beat
       answered SLVERR, so the beat is skipped
     - ``DRAM_ERRORS`` 4 up, ``ERR_LOG`` ``STACK_REFILL`` at the top beat
       with ``COUNT`` 2, ``STACK_ERR`` and ``CHUNKS_LOST`` causes,
       ``LOST_CHUNKS`` 16 and ``FREE_COUNT`` 308

The runs of ``stress`` differ only in their plusargs. Memory rates apply
to the ready of AR, AW and W and the valid of R and B, host rates to
``RREADY`` and ``BREADY``, and latencies are in cycles. A run whose host
size leaves no room for the eviction sweep (a host of one or four pages)
ends with the readback alone.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Settings
   * - ``stress_long_latency``
     - Reads answered after 400 to 1,000 and writes after 200 to 600, memory
       rate 25%, host rate 30%, W beats at 50%, completion bound 200,000
   * - ``stress_hot_lines``
     - Two pages on four IDs with up to 250 requests in flight, reads after
       200 to 700, memory rate 40%, host rate 50%, bound 200,000
   * - ``stress_garbage_refused``
     - Unwritten DRAM reads as a pattern, 5% refused and 3% out-of-range
       requests, 60% bursts, memory rate 50%, host rate 20%
   * - ``stress_reset_heavy``
     - A reset during traffic in three of four rounds, reads after 300 to
       800, memory rate 30%, host rate 40%, bound 200,000
   * - ``stress_crit_pool_commands``
     - A pool of 96 chunks, ``LOW_WM`` 48, ``CRIT_WM`` 16,
       ``INFL_THRESHOLD`` 2, eight pages of mostly random lines, six commands a round
   * - ``stress_crit_pool_latency``
     - The same pool with ``INFL_THRESHOLD`` 1, four commands a round, reads
       after 300 to 900, memory and host rates 30%, bound 200,000
   * - ``stress_crit_pool_resets``
     - The pool of ``stress_crit_pool_commands`` with a reset during
       traffic in two of three rounds instead of commands
   * - ``stress_repack_errors``
     - 32 pages of mostly random lines, ``INFL_THRESHOLD`` 2, then write-only
       traffic with pool reads answered SLVERR at 30 and poison at 10 in
       1,000
   * - ``stress_tiny_host_commands``, ``stress_tiny_host_commands_33``
     - A host of four pages, twelve commands of every kind a round, 3%
       refused and 5% out-of-range requests (seeds 31 and 33)
   * - ``stress_tiny_host_commands_37``
     - As ``stress_tiny_host_commands`` without refused or out-of-range
       requests (seed 37)
   * - ``stress_tiny_host_clears``
     - As ``stress_tiny_host_commands`` with zero-page and discard commands
       only
   * - ``stress_tiny_host_repack``, ``stress_tiny_host_repack_38``,
       ``stress_tiny_host_repack_41``
     - A host of four pages, twelve repack commands a round (seeds 37, 38
       and 41)
   * - ``stress_one_page_commands``
     - A host of one page, sixteen commands a round, reads after 200 to
       500, memory rate 40%, bound 200,000

Unless a test brings the block up itself (``first_cycle``,
``init_fail``), it starts from reset and the bring-up sequence of the
specification, and tests that leave data behind end with the readback and,
where marked, the metadata walk.

The completion bound of ``mshr_full`` is formed from the memory model's
latencies in that test. A read's response is due at most 300 cycles after
its AR, and it may wait behind the other outstanding transactions of the
memory port (at most 256, one beat a cycle), so with 64 cycles for the
memory port's queues and the metadata pipeline a read takes at most 620
cycles, and a write (B at most 60 cycles after W) at most 380. A fill
round is one read and the writeback of its dirty victim, 1,000 cycles.
An op refused for want of an MSHR waits behind the older refused ops of
its own bank only, and while it waits its bank is given at least one of
every four MSHRs set aside. The test's pages are drawn at random, so the
255 other trackers (192 read and 64 write trackers) wait about evenly in
the four banks, about 64 of them ahead of the op in its bank, and its
entry is installed once 4 x 65 = 260 MSHRs have been set aside, within
nine rounds. The worst case that the design allows, 255 ops ahead in the
op's bank while the other banks keep refusing new ops, takes
4 x 256 = 1,024 MSHRs, or 32 rounds, which the limit below does not
cover. A write that waits for a chunk reissues and may need its entry a second time, and one more round
covers its data read or the chunk refill, which gives 19 rounds. The
remaining 1,000 cycles cover the op port and the R beats ahead of the
request, for a bound of 20,000 cycles. The test measures every request
from its AR or AW handshake to its last R beat or its B, and the host
model checks the same bound every 512 cycles.

A line issues at most three ops when it waits for an MSHR: the op that
is answered FULL, the op after the wake that misses or joins a fill, and
the op after the fill. The bound of four ops a host line leaves one for
the rare replays (a locked page, a retried lookup). RETRY answers stay
for tag errors and lookups that meet an update of their entry, which are
rare in this traffic, so more than 1% of ops answered RETRY shows ops
spinning through the op port.

When a host request makes no progress for 60,000 cycles, the test prints
the status registers, every statistics counter and the outstanding
requests, and fails.

Every test ends with ``N passed, N failed``, where the passed count is the
number of data checks and directed checks that held, and the failed count
includes every model error. Any failure also raises ``$error``, so the
simulator exits non-zero.

The soak (``dv/soak.list``, ``soak_1`` to ``soak_10``, test ``soak``)
runs ten seeds with ``+TXNS=50000`` over 512 pages, with all data classes,
partial strobes, lines that grow and shrink, 2% refused and 1%
out-of-range requests, and the host's R and B and every channel of the
DRAM model ready or valid 85% of the time. Each seed runs four full rounds
of a quarter of its transactions, the last taking the remainder, and each
round is ended by the readback. A reset round is placed after the first
full round. It runs the same traffic and is cut short by a reset 1,000 to
21,000 cycles into it, and its transactions are not counted. The test
counts the host transactions that complete (R or B received and checked)
in the full rounds, prints the count, and fails when it is below
``+TXNS``, so the ten logs add up to the 500,000 transactions of the
requirement. The even-numbered runs read unwritten DRAM as a pattern.

MSHR waits per bank
-------------------

Refused ops wait per metadata bank, and each bank keeps MSHRs for the ops
it wakes. The cases below were worked through that scheme and hold. Each
has its test.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - A bank refuses ops while another has no waiter and allocates from
       its own pool, and the idle bank's free MSHR is not used by the full
       bank
     - ``bank_wait_mix``, ``bank_wait_share``
   * - A woken op meets a tag error at the tag compare, is answered RETRY
       and replays with its MSHR still kept
     - ``bank_wait_ecc`` (tag phase)
   * - A repack engine whose reads are refused is queued once, and its
       reads after the wake allocate or join one fill
     - ``bank_wait_repack``
   * - Reset while ops of every bank wait and a page command is pending
     - ``bank_wait_reset``
   * - An op of a bank whose waiters all hold kept MSHRs misses when a fill
       of another bank frees one. It is refused, and woken once a woken op
       of its bank returns, without a later free MSHR
     - ``bank_wait_quiet``
   * - A prefetch into a bank with waiters, or with kept MSHRs only, does
       not allocate
     - ``bank_wait_prefetch``
   * - The page command waits with the host ops of its bank, and host ops
       of a page under a repack command wait on its lock
     - ``bank_wait_command``, ``bank_wait_repack``

An op answered FULL sleeps until it is woken, and the lookup after its
wake takes the MSHR kept for it, so it is never answered FULL again. The
op probe names each op by its port, kind and tracker and counts the ops
answered FULL after an earlier FULL of the same request with only RETRY
answers between. A tracker taken for a new request starts afresh. The
tests require the count to stay at 0, except in the entry phase of
``bank_wait_ecc``. There a woken op may hit an entry that is then dropped
for an uncorrectable error in the data stage, and its next lookup is a new
miss, which the specification lets wait again.

The MSHR capacity check ends most of these tests. With the block quiet
and memory reads of exactly 400 cycles, 32 reads of pages that were never
written, eight of each bank, are sent together. Such a page needs a fill
and no data read, so with every MSHR free all 32 complete in one round,
and the check requires each within 600 cycles. An MSHR left kept, or a
free MSHR held back for a bank, makes the last read wait for a second
round of 400 cycles.

The completion bound of these tests follows the derivation of
``mshr_full``, with the worst case of the specification's bound on a
refused op. The tests keep memory reads at or below 300 cycles, so a fill
round takes 1,000 cycles. Most of their ops wait in bank 0, so an op may
have 255 older ops of its bank ahead of it and is woken once 4 x 256 =
1,024 MSHRs have been set aside, 32 rounds at 32 a round. The pool stays
far above its watermarks, so no write waits for a chunk, but a partial
write makes two lookups that can each wait. With one more round for the
data read and 1,000 cycles for the op port and the R beats, the bound is
65 rounds and 1,000 cycles, 66,000 cycles.

In ``bank_wait_share`` memory reads take up to 800 cycles, so a round is a
read of 1,120 cycles and a writeback of 380, 1,500 cycles. The test reads
only, so no op waits for a chunk. The last of bank 0's 150 reads has 149
ops of its bank ahead of it and is woken once 4 x 150 = 600 MSHRs have
been set aside, within 19 rounds, and one more round and 1,000 cycles give
31,000 cycles. Service in the order of refusal across all banks would
leave at most 191 ops ahead of it, six rounds, or 11,500 cycles with the
last round and the 1,000 cycles, and the test prints bank 0's worst
completion beside that figure.

Unit tests
==========

Each unit testbench drives one unit from models of its neighbours and
checks every output against a reference of its own. The runs are listed in
``dv/unit.list`` (name, top, seed, file lists and plusargs) and end with the
same closing line as the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 20 16 32 32

   * - Runs
     - Testbench
     - Stimulus
     - Checks
   * - ``layout_s1``, ``layout_s2``
     - ``dv/unit/layout``, ``imc_layout``
     - 30,000 cycles of ops of every kind on six pages of packed, uniform,
       poisoned and zero entries, with answers of every status, lines in
       streams and at random, and reallocation-buffer slots and repack
       locks driven around them
     - Status, new entry, cursors, chunk pops, memory and local reads and
       buffer claims of every op against placement written from the rules.
       The fill-time scan of random entries against their cursors.
   * - ``codec_s1``, ``codec_s2``, ``codec_deep_s3``
     - ``dv/unit/codec``, ``imc_comp`` and ``imc_decomp``
     - Lines at every bucket edge and base-delta limit, lines of each data
       class and mixed lines, at full rate and with gaps. Decompression of
       memory and local reads at every slot offset with input errors and
       poison, a round trip, and a reset with lines in flight.
       ``+define+CODEC_DEEP`` builds 6 compressor and 5 decompressor stages.
     - Encodings bit for bit against the codec model, decoded lines, error
       and poison, the latency of the configured stages, the local input's
       ready rule and the coverage of the stimulus
   * - ``meta_cache_s1``, ``meta_cache_s3``, ``meta_cache_ecc_s4``,
       ``meta_cache_wbfull_s5``, ``meta_cache_busy_s7``,
       ``meta_cache_full_s8``, ``meta_cache_stream_s9``,
       ``meta_cache_base_s10``
     - ``dv/unit/meta_cache``, ``imc_meta_cache``
     - Agents issue ops on both op ports against a memory model with fill
       and writeback errors. ``+inject`` arms an ECC flip every so many
       cycles, ``+wr_hold`` stalls metadata writes for three quarters of
       each period so the writeback buffer fills, ``+banks``, ``+tags`` and
       ``+issue`` crowd one bank, ``+full=1`` keeps every MSHR busy and
       ``+streamers`` read lines in order so that the stream prefetch runs.
       ``+meta_base=40ff80`` places the table where the low half of the
       base (16 bits) carries into the high half when a page is added,
       which the MSHRs' split add of the fill address must handle.
       Before the random ops (unless ``+copy=0``), eight pages of bank 0,
       set 5 are made dirty, four are pushed out while the B of their
       writebacks is held, and each of the four is read once.
     - Each of the four directed reads waits on the copy out of the
       writeback buffer and counts one hit, no miss, no fill and no
       metadata read. Once no MSHR is busy, fills and fill errors equal the
       DRAM reads answered OKAY and with an error.
       Answers, entries and writebacks against a reference entry per
       page. Every op ends within ``+bound`` cycles, and ops answered
       ``FULL`` are woken in the order of refusal within each bank and
       served at their first lookup, unless a tag error or a closing fill
       of their page makes it a retry. Reclaim candidates are reported, and every path of the run
       is reached (hit, miss, fill, writeback, prefetch, errors, ECC).
   * - ``meta_cache_fatal_s11``
     - ``dv/unit/meta_cache``, ``imc_meta_cache``
     - With ``+fatal=1`` directed ops run one at a time before the random
       ops, with memory errors held off. The eight ways of bank 1, set 1
       are filled by reads, and bank 2, set 1 by eight pages that each get
       a raw write to a line with a smaller code. In each set bits 0 and 1
       of the stored tag row, which lie in the code word of way 0 whatever
       the order of the row, are then inverted in the first macro, and the
       eight pages are read. The dropped page of bank 2 is then written
       and read, and all eight pages are read again.
     - Clean set: one uncorrected error and one fill (the dropped page
       fetched again), no ``ev_fatal``.
       Dirty set: no writeback while it fills, then exactly one
       ``ev_fatal`` pulse with ``ev_fatal_way`` equal to ``{bank, set,
       way}`` (0x808), one uncorrected error and no corrected one, no poisoned
       page, a retry for the op that met the error, and exactly one page
       read back with the entry that memory holds, its changes lost and
       never written back. That page is then served like any other, and
       the other seven keep their entries. The random ops and checks of
       the other runs follow.
   * - ``meta_cache_fatal_ways_s12``
     - ``dv/unit/meta_cache``, ``imc_meta_cache``
     - With ``+fatal=2`` the directed ops of ``meta_cache_fatal_s11`` run
       on bank 3, set 2 only. After the set is filled with eight dirty
       pages, two bits of the code
       word of way 3 and then of way 1 are inverted in the stored tag row,
       which holds the ways' code words one after another, 64 bits to a
       macro column. The eight pages are then read, the two dropped pages
       written and read, and the set read again.
     - Exactly one ``ev_fatal`` pulse with ``ev_fatal_way`` equal to
       ``{bank, set, way}`` of the lower way (0xc11), no corrected error, at
       least one and at most two uncorrected errors, no poisoned page, a
       retry, and exactly two pages read back with the entries that memory
       holds. The random ops follow.
   * - ``mem_port_s1``, ``mem_port_s2``, ``mem_port_ids96_s3``
     - ``dv/unit/mem_port``, ``imc_mem_port`` (96 outstanding IDs in
       ``tb_ids96``)
     - Random traffic of every client over a few blocks against a DRAM
       model that answers out of order, then directed cases: ID
       exhaustion, urgency, merging and no merge past a read, write after
       read, write chains, a lone write under continuous reads, room kept
       for metadata writes, the direct host read path and filter buckets
       shared by two blocks. A flood of host reads sent on the credit and
       arriving five cycles later, as through the bank pipelines, first
       with AR held and then with AR ready half the time.
     - Read data against a reference taken at each request, block order
       and ID reuse in the DRAM model, the final memory image, every read
       answered, and more than 50 host reads on each of the direct and the
       checked path
   * - ``alloc_s1``, ``alloc_s2``
     - ``dv/unit/alloc``, ``imc_alloc``
     - A pool from pointer 0 taken, returned and taken again, a random mix
       with a busy stack, failed spills, refills that fail once and twice,
       a drain, and a pool from pointer 5000
     - Pointers against an ownership model (never pointer 0, never one
       owned), spills and refills, the retry of a failed refill and the
       burst lost by a second failure, the free count. The refill error
       event at every error response (once for a read that gets OKAY on
       its retry, twice for a skipped beat), the lost-chunk event only at
       the skip.
   * - ``alloc_small_s4``
     - ``dv/unit/alloc``, ``imc_alloc`` with a pointer cache of 64 and
       beats of 16 (``+define+ALLOC_SMALL``)
     - The ``alloc_s1`` sequence, then 38.5 beats of pointers returned and
       20 beats taken, each followed by 6,000 quiet cycles
     - The ``alloc_s1`` checks. The stack moves at most four beats in
       each quiet window.
   * - ``alloc_refill_s3``
     - ``dv/unit/alloc``, ``imc_alloc``
     - The ``alloc_s1`` sequence on seed 3, then four rounds on a pool of
       3,000 chunks from pointer 20000 and a drain. Stack reads in the
       rounds are answered ``+refill_wait`` (1,000) cycles late. Each round
       takes pointers until a refill is out and returns them at one a
       cycle, so the cache rows fill while the refill is out
     - The ``alloc_s1`` checks. Every round must reach a cycle in which a
       free waits, fewer than 16 rows are held, and the rows held and the
       refills out come to 16 or more (counted in the line ``rows full
       with refills out``). The drain hands out all 3,000 chunks
   * - ``realloc_s1``
     - ``dv/unit/realloc``, ``imc_realloc``
     - Repack requests past the queue depth, a request and a pop in one
       cycle, back-to-back slot claims and swaps
     - The queue head against a model in every cycle (arrival order, no
       duplicate, full drops), distinct slots for claims, slots freed by a
       swap
   * - ``host_port_s1``, ``host_port_s2``, ``host_port_hot``
     - ``dv/unit/host_port``, ``imc_host_port``
     - AXI traffic on four IDs over four pages (three in the host range)
       with refused bursts and page commands, against models of the
       metadata cache (``FULL`` answers and wakes by name), memory, codec,
       merge unit and reallocation buffer. ``+rd_rate``, ``+wr_rate`` and
       ``+bad_rate`` set the mix, and ``+hot_lines=4`` keeps bursts to the
       first lines of each page. Then four directed reads behind a write
       of their line: a full write whose fill fails 300 cycles later, a
       full write to a poisoned page, a merged partial write whose fill
       fails, and a full write that is committed.
     - Read data as the host last wrote it in acceptance order, R and B
       per ID, response codes and RUSER, nothing accepted before the port
       opens, and every response delivered. The three reads behind a
       failed write take no forward and return the old line or SLVERR
       (RUSER 1 for the poisoned page), and the read behind the committed
       write is answered by exactly one forward.
   * - ``sva_codec_wpat_s1``, ``sva_codec_bdelta_s1``,
       ``sva_alloc_own_s1``, ``sva_alloc_own_s2``,
       ``sva_realloc_lock_s1``, ``sva_realloc_lock_s2``,
       ``sva_mem_order_s1``, ``sva_mem_order_s2``
     - ``dv/unit/formal_sva``, the cores of the formal proofs
     - Random stimulus on each core under the input rules of its proof
     - The proofs' properties as concurrent assertions
       (``formal/README.rst``)
   * - ``csr_s1``
     - ``dv/unit/csr``, ``imc_csr``
     - Every register from reset, byte strobes, statistics events at random
       and a counter's upper half and wrap, interrupts, every error log
       kind with overflow, ECC injection, watermarks, enable and the locked
       registers, page commands (rejected ones included) and random mixes
     - Read data and ``PSLVERR`` against a model written from the register
       tables

Formal proofs
=============

``make formal`` runs the jobs of ``formal/*.sby`` through ``formal/run.sh``,
each on the RTL unit at a small configuration. A checker drives the unit's
core from free inputs under the unit's input rules and states the
properties. Every job must end PASS, and a job that times out or ends
undecided fails. Each file also has a cover task, which fails unless it
reaches every ``cover property`` of its checker. Engines, depths and
harnesses are given in ``formal/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - File
     - Jobs
     - Drives and checks
   * - ``codec_wpat``
     - ``w00`` to ``w15``, ``cover``
     - The word-pattern compressor and decompressor back to back on one
       free line, with the words below word k held to sign-extended bytes
       in job k. Word k of a line whose encoding fits 512 bits decodes back
       to itself, and the bucket count matches the bit count. Covers lines
       of 447 and of at most 448 bits.
   * - ``codec_bdelta``
     - ``b64d1``, ``b64d2``, ``b64d4``, ``b32d1``, ``b32d2`` and a
       ``_cover`` job for each
     - The base-delta compressor and decompressor of one encoding on one
       free line. A line that the encoding accepts decodes back to itself,
       and the encoder's answer holds while the line is held. Covers an
       accepted line.
   * - ``alloc_own``
     - ``bmc``, ``bmc_timing``, ``cover``
     - The allocator with 16 chunks and four pages that pop offered
       pointers and free chunks they own, with memory that answers at once
       (``bmc``) or after any delay (``bmc_timing``). No pointer 0 or
       pointer outside the pool is offered, no owned chunk is handed out,
       the free count plus the owned chunks equals the pool, and stack
       accesses stay in the stack. Covers a spill, a refill, a pointer
       handed out from a refill and every chunk owned.
   * - ``realloc_lock``
     - ``prove``, ``cover``
     - The reallocation buffer with four slots, a local read queue of
       four and two repack engines, under slot claims, writes, raw reads
       and locks. Local reads are sent on the read credit and arrive in
       the next cycle, so two are in flight when it falls (the block's
       six run only in the ``sva_realloc_lock`` unit runs). Lock and
       slot state follow a reference model, a lookup sees a lock, a
       released lock clears in one cycle and ``rb_unlock`` pulses one
       cycle later and only then, every local read finds room in the
       queue and leaves once, in order, with its own tag, within two
       cycles of being ready. Covers a full queue, a read waiting on a
       write and an unlock.
   * - ``mem_order``
     - ``prove``, ``bmc``, ``bmc_write``, ``cover``
     - The memory port with four IDs, two read and two write clients
       (one of each in ``bmc_write``, every client in ``prove``) on two
       free blocks, and memory that answers at any time. Host reads are
       sent on the read credit and arrive five cycles later into a queue
       of eight, so six are in flight when it falls, as in the block. No
       ID reused while in use, no two writes of one block outstanding
       and room for every host read, with invariants on the port's ID
       unit, table, queues, write chains and filter (``prove``,
       unbounded). Order between reads and writes of one block on AR and
       AW, a tracked read and write issued only after the older accesses
       of their block, and no merge past a read (``bmc`` and
       ``bmc_write``). Covers the first AW, a full host queue, a direct
       host read and a tracked write issued after the tracked read of
       its block.

The same properties run in simulation as the ``sva_*`` unit runs (Unit
tests).

Performance
===========

Performance tests run with no backpressure and memory latency drawn from 60
to 120 cycles, over an image written through the host port beforehand. They
print ``PERF <name> <figure> target <target> MET|MISSED``, and a missed
target fails the test like a data check. A share printed beside a figure
to explain it has no target and is printed as ``PERF <name> <share> (<part>
of <whole>)``. For each measured window they also print ``COUNT <window>
<counter> <value>``, the differences of the statistics
counters over the window, which explain a missed figure, and the lookups per
host line, ``(META_HITS + META_MISSES) / (HOST_RD_LINES + HOST_WR_LINES)``,
which counts every op and replay at the tag stage. The sweep and growth
windows also print the memory model's read and write beats of each region
(``model_wr_beats_pool``, for example). Every window also checks
that ``META_HITS + FWD_READS`` is at least its host lines, because every line
that is not forwarded finds its entry at least once. Rates are host lines
(R and W beats) over the cycles from the first request or beat of the window
to its last beat.

The host model issues its requests in the order they are drawn, with at
most three reads and three writes waiting for AR or AW and at most 250
requests in flight. A refused AW therefore stops the reads behind it as
well. The growth window prints the cycles in which AR, AW and W were
refused (``host_aw_refused_cycles``, for example) and how many B responses
left while an older burst of another AWID was still open
(``host_b_past_older_bursts``), which is zero when bursts retire in AW
order across IDs.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Figure
     - Measurement
     - Target
   * - ``random_read_lines_per_cycle``
     - Single-line reads on 128 IDs at uniformly random lines of an 8 MiB
       footprint (2048 pages)
     - at least 0.90
   * - ``mix_2to1_lines_per_cycle``
     - The same footprint, two reads per write, write data drawn from the
       image mix, with the share of writes that grew their line
       (``mix_2to1_grown_writes``)
     - at least 0.85
   * - ``read_sweep_lines_per_cycle``
     - Sequential reads of whole pages in 256-byte bursts
     - at least 0.85
   * - ``write_sweep_new_pages_lines_per_cycle``,
       ``overwrite_sweep_lines_per_cycle``
     - Sequential writes of whole pages in 256-byte bursts, into zeroed
       pages and then over the written image with new data of the same mix,
       with the share of lines that grew (``overwrite_sweep_grown_lines``)
     - at least 0.85
   * - ``fit_overwrite_sweep_lines_per_cycle``
     - Sequential writes of whole pages in 256-byte bursts over the written
       image, each line with new data of its own class that fits its slot
       (``perf_sweep_fit``)
     - at least 0.85
   * - ``read_sweep_meta_per_txn``, ``write_sweep_new_pages_meta_per_txn``,
       ``overwrite_sweep_meta_per_txn``, ``fit_overwrite_sweep_meta_per_txn``
     - Metadata traffic of the specification,
       ``(XB_META_FILL + XB_META_WB) / (HOST_RD_TXNS + HOST_WR_TXNS)``, over
       the sweep and its writebacks; the counters are compared with the
       memory model's metadata beats, and the window must fill the entries
       of at least half of its pages
     - at most 0.08
   * - ``growth_lines_per_cycle``
     - Two reads per write on 128 IDs over a written footprint, 10% of the
       writes grow their line (``growth_grown_writes``)
     - at least 0.75
   * - ``growth_extra_traffic``
     - Extra memory traffic of the specification over the same window, which
       ends once queued repacks have finished
     - at most 0.25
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
   * - ``random_large_lines_per_cycle``
     - Single-line reads on 128 IDs at random stored lines of a 128 MiB
       footprint (``perf_random_large``, below)
     - none
   * - ``<window>_retries_per_txn``, ``<window>_waits_per_txn``
     - RETRY and FULL answers of both op paths, counted by the probe,
       per host transaction of the window
     - none
   * - ``<window>_meta_fills_per_txn``
     - ``META_FILLS / (HOST_RD_TXNS + HOST_WR_TXNS)``, demand fills and
       prefetches
     - none
   * - ``<window>_ops_per_line``
     - Ops of both op paths, replays included, per host line
     - none

The figures come from the runs below. ``make test`` runs those of
``dv/tests.list`` and ``make perf`` those of ``dv/perf.list``. The targets
are those of the specification. The figures measured on the design are
given in the README (Measured results), with the run and target behind
each.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Run
     - List
     - Figures
   * - ``perf_latency``
     - both
     - ``added_read_latency_cycles``
   * - ``perf_random``
     - both (10,000 and 100,000 transactions)
     - ``random_read_lines_per_cycle``, ``mix_2to1_lines_per_cycle``
   * - ``perf_sweep``
     - ``dv/tests.list`` (listed in ``dv/known_failures.list``)
     - the read, new-page and overwrite sweeps' rates and metadata per
       transaction
   * - ``perf_sweep_read``
     - ``dv/tests.list``
     - the new-page sweep's rate, and the read sweep's rate and metadata
       per transaction
   * - ``perf_sweep_1g``, ``perf_sweep_512m``, ``perf_sweep_256m``,
       ``perf_sweep_128m``
     - ``dv/perf.list`` (1 GiB, 512 MiB, 256 MiB and 128 MiB of host
       pages)
     - ``write_sweep_new_pages_*`` and ``read_sweep_*``
   * - ``perf_sweep_fit``
     - ``dv/tests.list``
     - ``fit_overwrite_sweep_*``
   * - ``perf_ecr``
     - both
     - ``ecr_integer_image``
   * - ``perf_growth``, ``perf_growth_steady``
     - ``dv/tests.list``
     - ``growth_lines_per_cycle``, ``growth_extra_traffic``
   * - ``perf_growth_long``
     - ``dv/perf.list``
     - ``growth_lines_per_cycle``, ``growth_extra_traffic``
   * - ``perf_random_large``
     - ``dv/perf.list``
     - ``random_large_lines_per_cycle``

``make perf-fast`` runs ``dv/perf.list`` under Verilator instead of the
main simulator, built at ``-O2`` without coverage and with two threads a run
(``PERF_FAST_THREADS``), two runs at a time (``PERF_FAST_JOBS``), into
``build/perf-fast``. ``ONLY=regex`` picks runs as in ``make perf``, and the
``PERF`` lines are printed in the same form. The build has a folder of its
own under ``build/verilator`` and serves every later run while the sources
are unchanged.

The image mix is 10% zero lines, 30% small integers, 20% pointers, 15%
doubles, 15% random bytes and 10% mixed lines.

The metadata cache holds 4096 entries, so a sweep shorter than that would
never evict. The sweep in ``dv/tests.list`` covers 512 pages, and before
each of its three sweeps the cache is filled with entries of 9216 other
pages, twice the cache because victims need not be taken in age order:
dirty ones (one line written per page) before the write sweeps, and clean
ones (one line read from never-written pages) before the read sweep.
Every fill of the sweep then evicts one entry, as it would deep into a long
sweep, and the writebacks of dirty victims are counted. A sweep of 16,384
pages or more, as every sweep of ``dv/perf.list`` is, skips this step.

``+PHASES`` names the sweeps that run, in the order new-page write, read
and overwrite (default ``new,read,overwrite``). The sweeps of
``dv/perf.list`` run ``new,read``, the two sweeps that the requirement
names, and print the cycle count every million cycles
(``+PROGRESS=1000000``), so their rate can be read while they run.
``+META_PHASES`` names the sweeps whose metadata per transaction is checked
against its target (default, every sweep that runs). The figure of any
other sweep is printed without a check.

``perf_sweep`` runs all three sweeps and fails on the overwrite sweep's
rate and on metadata per transaction of the two write sweeps, so it is
listed in ``dv/known_failures.list`` with its closing line and those three
failed checks. ``perf_sweep_read`` runs the new-page and read sweeps with
``+META_PHASES=read`` and must pass. It holds the new-page sweep's rate,
the read sweep's rate and metadata per transaction, the fills and the
metadata beats against the memory model of both sweeps, and every read
against the reference model. The new-page sweep's metadata is checked in
``perf_sweep``.

In the overwrite sweep each line is drawn from the image mix independently
of the line it replaces, as a host rewriting a region with unrelated data
would do. A line grows where its new data is larger in buckets, by the codec
model, than the line it replaces, which after the new-page sweep is also
the size of its slot. Many lines grow, and their share is printed
(``overwrite_sweep_grown_lines``), so this sweep also measures inflation,
deferral and repack, and it changes the entries of its pages.

``perf_sweep_fit`` measures the rewrite that the design expects to leave
its entries clean. It writes 512 pages of the image mix and keeps the data
class of every line, evicts their entries with clean entries of 9216 other
pages, and then rewrites the pages in order. Each line gets new data of its
own class whose size in buckets is at most that of the line it replaces,
drawn up to 16 times, or else its present data again. The share of such
repeated lines is printed (``fit_overwrite_sweep_repeated_lines``). After
the window, clean entries of another 9216 pages evict the sweep's entries,
and the writebacks that this costs are added to the window's metadata
beats, as they would fall inside a long sweep.

In the growth runs, a growing write gets a line whose size in buckets (by
the codec model) exceeds the present size of the line it writes, on a line
that is not raw yet, and every other write gets a line no larger than the
present one. A page is repacked once seven of its lines are inflated (the
default ``REPACK.INFL_THRESHOLD``) or a write is deferred, so a short window
measures inflations alone. ``perf_growth_steady`` runs 40,000 host
transactions over 64 pages in ``make test`` and checks that the window held
at least one repack per page (``+MIN_REPACKS=64``), so its figures hold
repacks at their steady rate. ``perf_growth`` (64 pages and 9,000
transactions) ends before most pages reach a repack and checks placement by
inflation at speed. ``perf_growth_long`` runs 256 pages and 60,000
transactions in ``make perf``. The memory model's beats per host line are
printed beside the figure as a cross-check of the counters.

The op figures are printed for every window of ``perf_random``,
``perf_sweep`` and ``perf_random_large``, and for the whole of
``perf_sweep`` (``sweep_run``), whose fills of 9216 pages before each
sweep miss on every page and keep the MSHRs busy. Each window also prints
the RETRY answers given while every MSHR was busy and the cycles in which
every MSHR was busy.

``perf_random_large`` covers 128 MiB (32,768 pages), eight times the host
space whose entries the metadata cache holds, so nearly every read misses.
Every page is first written with one 256-byte burst of the image mix at a
line group drawn for the page, and the reads go to those 131,072 lines,
so each one reads a stored line from DRAM. The run in ``dv/perf.list``
makes 50,000 reads. The metadata beats of the counters are compared with
the memory model's.

The integer-heavy image is 1024 pages written once in 256-byte bursts into
zeroed pages. Each line takes its class independently, and each word of a
line is drawn independently, with every range below uniform and inclusive.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Class
     - Share
     - Content
   * - Zero
     - 20%
     - All 64 bytes zero
   * - Small integers
     - 50%
     - Sixteen 32-bit words, each a small word: 50% in -8 to 7, 30% in
       -128 to 127, 15% in -32768 to 32767 and 5% zero
   * - Pointers
     - 15%
     - Eight 64-bit words near the line's base: 15% zero, 65% the base plus
       8 times a value in 0 to 255, and 20% the base plus 16 times a value
       in 0 to 2^20
   * - Mixed
     - 10%
     - Eight 64-bit words, each of one of five kinds with equal shares: zero,
       two small words, a pointer near the line's base, a double, or 64
       random bits
   * - Random
     - 5%
     - Sixteen random 32-bit words

Each line draws its own pointer base: bits [47:40] are 0x7f, bits [39:32]
take a value in 0 to 255, bits [31:12] are random and the other bits are
zero. A double of a mixed line is 40% a value with exponent field 1023 to
1043, the top 4 mantissa bits random and the rest zero, 30% a value with
exponent field 1020 to 1030, mantissa bits [51:32] random and bits [31:0]
zero, 10% zero, and 20% 64 random bits with the exponent field set to 1000
to 1040. The first two kinds have the sign bit clear.

Cover points
============

The cover points are counters of the host and DRAM models, which every
top-level test prints as ``COVER`` lines before its closing line
(``finish_test`` in ``dv/tb/tb_tasks.svh``). A line with several values
names one point per value, by the last words of its name
(``mem_stall_ar_aw_w_r_b`` gives ``mem_stall_ar`` to ``mem_stall_b``). The
testbench holds no covergroup or ``cover property``. The formal cover tasks
are described under Formal proofs.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Counted for
   * - ``write_size_0`` to ``write_size_8``
     - A write line applied with any strobe set, by the size in buckets
       (codec model) of the merged line
   * - ``burst_len_0`` to ``burst_len_3``
     - An accepted read that is not refused, by ``ARLEN``
   * - ``partial_write``
     - A write line whose strobes are not all set
   * - ``refused_burst``
     - An accepted read of a refused shape
   * - ``same_cycle_read_write``
     - A read accepted in the cycle in which a W beat of the same line is
       taken
   * - ``read_during_command``
     - A read accepted while a zero-page or discard command on its page may
       still take effect (Order)
   * - ``host_r_stall``, ``host_b_stall``
     - A cycle in which the host model holds ``RREADY`` or ``BREADY`` low
       under a valid beat
   * - ``mem_out_of_order``
     - A DRAM read answered ahead of an older outstanding read
   * - ``mem_stall_ar``, ``mem_stall_aw``, ``mem_stall_w``
     - A cycle in which the DRAM model holds the ready of that channel low
       under a valid request
   * - ``mem_errors_rd``, ``mem_errors_poison``, ``mem_errors_wr``
     - A DRAM read answered SLVERR, a read answered with poison, and a write
       answered SLVERR
   * - ``mem_stall_r``, ``mem_stall_b`` (removed)
     - A cycle in which the block holds ``m_axi_rready`` or
       ``m_axi_bready`` low under a valid beat

Every point must be nonzero in at least one test. ``make coverage`` sums
the points over its top-level runs and fails if one stays at zero, if a
removed point is nonzero, or if a removed point is printed by no test. The
removed points and their reasons are listed in
``dv/coverage/removed_covers.txt``. ``mem_stall_r`` and ``mem_stall_b`` are
removed because the block keeps ``m_axi_rready`` and ``m_axi_bready`` high
from the second cycle after reset, and the DRAM model fails a test that
sees an R or B beat held.

Coverage
========

``make coverage`` runs the unit list and the top-level tests of
``dv/coverage/tests.list`` under Verilator with line coverage, merges the
data and reports lines and branches of every file in ``rtl/``, per file,
per unit and in total (``dv/coverage/run.py``). ``make coverage-full`` does
the same with the whole of ``dv/tests.list``. The testbench and models are
not instrumented.

A line is a source line that holds a statement or a branch arm, and it is
hit when any point that holds it was reached, in any instance. A branch is
one arm of an ``if``, ``case`` or conditional operator, named by its line,
column and arm. The unit builds and the ``tb_top`` build therefore count
the same arm once, and the instances of a module count together. The data
files are read directly, because Verilator's lcov output numbers the points
of a line by build and lists statement blocks among the branches.

Exclusions and their reasons are listed in ``dv/coverage/exclusions.txt``,
and an exclusion that matches no point is an error. The lines of named
property declarations are excluded by one rule, because Verilator counts
them as statements although only the assertions that use them run. Cover
points that no test can reach are listed with their reasons in
``dv/coverage/removed_covers.txt``.

The run fails if a test that is not a known failure fails, if a test leaves
no data file, if a file in ``rtl/`` has no point, if either figure is below
90%, if a cover point stays at zero or a removed one is reached, if a test
of ``dv/coverage/tests.list`` differs from its line in ``dv/tests.list``,
or if it merged only some runs (``--only`` or ``--runs``). It prints the
figures, the cover points and its run time.

The top-level list and the unit list run side by side. The unit list is
split into two lanes by build, and each lane and the top-level list build
under a lock of their own, so the unit builds go on beside the top-level
build. When ``VERILATOR_LOCK`` is set, every build takes that one lock.
``--jobs`` (``COVERAGE_JOBS``, 2 by default) sets the runs of each list.

Runs that make up the figure
----------------------------

``make coverage`` counts every run of the unit list and the top-level tests
of ``dv/coverage/tests.list``. That list is printed by
``dv/coverage/run.py --select`` from the folder of a ``make coverage-full``
run. Beside the unit list, it takes first the top-level test that adds the
most points and unreached cover points per second of run time, and goes on
until no test adds any, so the chosen tests reach every point that the
whole list reached in that run. Each line keeps its run time in that run as
a comment. ``--select`` is rerun when the design or the tests change enough
that ``make coverage`` falls behind ``make coverage-full``.

The figures of the last runs, per unit and in total, are given in the
README (Simulators and coverage).

Limits
======

Placement is predicted only in serialized tests, so random tests bound
``INFLATIONS``, ``DEFERRALS``, ``REPACKS`` and the lookups rather than
compare them. The model's growth history for uniform ``B`` = 8 takes the 15
growth repacks before the current one. The metadata walk relies on the
eviction sweep having written back every dirty entry of the footprint.

A double-bit error in the tag of a dirty way is driven only by
``meta_cache_fatal_s11`` and ``meta_cache_fatal_ways_s12``, which write the
flips into the tag array's macro model. ``ECC_INJECT`` flips only the code word of the way being
written by an install, which leaves the way clean (in the present design
also for an entry brought back from the writeback buffer). The repair of a
tag row writes the corrected row without flips, so no top-level stimulus
can place two flips in the tag of a dirty way.

A WRAP burst of one beat and a burst that is both refused by its shape
and above ``HOST_PAGES`` are not driven.

Most of the C++ of a Verilator build of ``tb_top`` is test functions, and
most of that is the reference model's functions copied into every test that
calls them. A profile of ``smoke`` under Verilator, made on an earlier
design, put the largest share of the run time in the host port's age
matrix (``imc_host_age``), whose 192 by 192 loop Verilator evaluates bit by
bit whenever the matrix changes.
