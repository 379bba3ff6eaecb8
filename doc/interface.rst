==========================
Dockyard-IMC specification
==========================

Dockyard-IMC is an inline memory compression controller for one DDR5
channel. The host addresses 512 GiB in 64-byte lines through an AXI4 slave.
Every line written is compressed into a slot of 8-byte buckets, slots are
packed into 64-byte blocks of 512-byte chunks in DRAM, and one 64-byte page
entry per 4 KiB host page records where each line of the page is stored.
The block reaches DRAM through an AXI4 master. A host read returns the last
data written to its line. The host never sees compressed data.

One clock and one active-low asynchronous reset drive the whole block.

Ports
=====

All signals are synchronous to ``clk``. Widths are those of the reference
configuration.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 533 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously inside
   * - ``s_axi_awid``
     - in
     - 8
     - Host write ID
   * - ``s_axi_awaddr``
     - in
     - 39
     - Host write byte address
   * - ``s_axi_awlen``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - Beat size, must be 6 (64 bytes)
   * - ``s_axi_awburst``
     - in
     - 2
     - Burst type (0 FIXED, 1 INCR, 2 WRAP)
   * - ``s_axi_awvalid`` / ``s_axi_awready``
     - in / out
     - 1 / 1
     - Write address handshake
   * - ``s_axi_wdata``
     - in
     - 512
     - Write data, byte ``k`` on bits ``8k+7:8k``
   * - ``s_axi_wstrb``
     - in
     - 64
     - Write byte strobes, any pattern
   * - ``s_axi_wlast``
     - in
     - 1
     - Last beat of the burst
   * - ``s_axi_wvalid`` / ``s_axi_wready``
     - in / out
     - 1 / 1
     - Write data handshake
   * - ``s_axi_bid``
     - out
     - 8
     - Write response ID
   * - ``s_axi_bresp``
     - out
     - 2
     - 0 OKAY, 2 SLVERR, 3 DECERR
   * - ``s_axi_bvalid`` / ``s_axi_bready``
     - out / in
     - 1 / 1
     - Write response handshake
   * - ``s_axi_arid``, ``s_axi_araddr``, ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``
     - in
     - 8, 39, 8, 3, 2
     - Read address, as for writes
   * - ``s_axi_arvalid`` / ``s_axi_arready``
     - in / out
     - 1 / 1
     - Read address handshake
   * - ``s_axi_rid``
     - out
     - 8
     - Read data ID
   * - ``s_axi_rdata``
     - out
     - 512
     - Read data
   * - ``s_axi_rresp``
     - out
     - 2
     - 0 OKAY, 2 SLVERR, 3 DECERR
   * - ``s_axi_ruser``
     - out
     - 1
     - Poison: the data of this beat is known to be corrupt (RRESP is SLVERR)
   * - ``s_axi_rlast``
     - out
     - 1
     - Last beat of the burst
   * - ``s_axi_rvalid`` / ``s_axi_rready``
     - out / in
     - 1 / 1
     - Read data handshake
   * - ``m_axi_awid``
     - out
     - 8
     - DRAM write ID. Every outstanding read or write has an ID of its own
   * - ``m_axi_awaddr``
     - out
     - 38
     - DRAM byte address, always 64-byte aligned
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - Always 0, 6 and 1 (single 64-byte beat)
   * - ``m_axi_awvalid`` / ``m_axi_awready``
     - out / in
     - 1 / 1
     - DRAM write address handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 512, 64, 1
     - DRAM write data, WLAST always 1
   * - ``m_axi_wvalid`` / ``m_axi_wready``
     - out / in
     - 1 / 1
     - DRAM write data handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 8, 2
     - DRAM write response
   * - ``m_axi_bvalid`` / ``m_axi_bready``
     - in / out
     - 1 / 1
     - DRAM write response handshake
   * - ``m_axi_arid``
     - out
     - 8
     - DRAM read ID. Every outstanding read or write has an ID of its own
   * - ``m_axi_araddr``
     - out
     - 38
     - DRAM byte address, always 64-byte aligned
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - Always 0, 6 and 1 (single 64-byte beat)
   * - ``m_axi_arvalid`` / ``m_axi_arready``
     - out / in
     - 1 / 1
     - DRAM read address handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 8, 512, 2, 1
     - DRAM read data
   * - ``m_axi_ruser``
     - in
     - 1
     - Poison from the DRAM controller, treated as an error on that read
   * - ``m_axi_rvalid`` / ``m_axi_rready``
     - in / out
     - 1 / 1
     - DRAM read data handshake
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1, 1, 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 12
     - Register byte address
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - APB4 write data, strobes and protection (protection is ignored)
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled cause is pending

From the second cycle after the internal reset is released the block keeps
``m_axi_rready`` and ``m_axi_bready`` high, so a DRAM R or B beat is always
taken in the cycle it is presented.

Addresses
=========

A host line address is AXI address bits [38:6]. Its page is bits [38:12]
and its line index within the page is bits [11:6].

Machine addresses are 38 bits. A chunk pointer is machine address bits
[37:9] (29 bits) and pointer 0 means that no chunk is held. A block is 64
bytes, so a chunk holds blocks 0 to 7 and block ``j`` of chunk pointer ``p``
is at machine address ``{p, j[2:0], 6'b0}``.

Line format
===========

A line is 64 bytes, seen as sixteen 32-bit words (word ``i`` is bytes
``4i`` to ``4i+3``, little endian) or eight 64-bit words (word ``i`` is
bytes ``8i`` to ``8i+7``). A stored line occupies a slot of 1 to 8 buckets
of 8 bytes that starts at a bucket boundary of a block and never crosses the
block's end.

The encoded line is a bit string. Bit ``n`` of the string is bit ``n mod 8``
of byte ``n / 8`` of the slot, and every field is placed least significant
bit first at the position given. Bits after the end of the encoding, up to
the end of its last bucket, are zero.

Tag
---

Bits [2:0] of every compressed line hold the tag.

.. list-table::
   :header-rows: 1

   * - Tag
     - Encoding
     - Size in bits
   * - 0
     - Word patterns
     - 51 plus the payload widths
   * - 1
     - Base-delta, 64-bit words, 1-byte deltas
     - 139
   * - 2
     - Base-delta, 64-bit words, 2-byte deltas
     - 203
   * - 3
     - Base-delta, 64-bit words, shared high half
     - 299
   * - 4
     - Base-delta, 32-bit words, 1-byte deltas
     - 179
   * - 5
     - Base-delta, 32-bit words, 2-byte deltas
     - 307
   * - 6
     - Unreadable line: the block writes it in place of a line whose data
       was lost, and a read of it returns SLVERR
     - 3
   * - 7
     - Reserved, decoded as an unreadable line
     - 3

Word patterns
-------------

The sixteen 3-bit pattern codes come first: the code of 32-bit word ``i``
is at bits ``[3+3i+2 : 3+3i]``. The payloads follow from bit 51 in word
order, each payload as wide as its code gives, with no gaps.

.. list-table::
   :header-rows: 1

   * - Code
     - Pattern
     - Payload bits
     - Condition on word ``w``
     - Payload ``p``, and the word rebuilt from it
   * - 0
     - Zero
     - 0
     - ``w == 0``
     - none, ``w = 0``
   * - 1
     - 4-bit sign-extended
     - 4
     - ``w`` equals the sign extension of ``w[3:0]``
     - ``p = w[3:0]``, ``w = sext(p)``
   * - 2
     - 8-bit sign-extended
     - 8
     - ``w`` equals the sign extension of ``w[7:0]``
     - ``p = w[7:0]``, ``w = sext(p)``
   * - 3
     - 16-bit sign-extended
     - 16
     - ``w`` equals the sign extension of ``w[15:0]``
     - ``p = w[15:0]``, ``w = sext(p)``
   * - 4
     - Halfword with a zero low half
     - 16
     - ``w[15:0] == 0``
     - ``p = w[31:16]``, ``w = {p, 16'h0}``
   * - 5
     - Two halfwords, each a sign-extended byte
     - 16
     - ``w[15:0]`` equals the sign extension of ``w[7:0]`` and ``w[31:16]``
       the sign extension of ``w[23:16]``
     - ``p = {w[23:16], w[7:0]}``, ``w = {sext16(p[15:8]), sext16(p[7:0])}``
   * - 6
     - Repeated byte
     - 8
     - all four bytes of ``w`` are equal
     - ``p = w[7:0]``, ``w = {4{p}}``
   * - 7
     - Uncompressed
     - 32
     - always
     - ``p = w``

The encoder gives each word the code with the smallest payload among those
whose condition holds, and the lowest code number among equal payloads. The
size is ``51 + sum of payload widths`` bits.

Base-delta
----------

A base-delta encoding with word width ``W`` (64 or 32 bits, ``N`` = 8 or 16
words) and delta width ``D`` bytes has this layout:

.. list-table::
   :header-rows: 1

   * - Field
     - 64-bit words (tags 1 and 2)
     - 32-bit words (tags 4 and 5)
   * - base
     - bits [66:3]
     - bits [34:3]
   * - mask, bit ``i`` for word ``i``
     - bits [74:67]
     - bits [50:35]
   * - delta of word ``i``
     - ``8D`` bits from bit ``75 + 8D*i``
     - ``8D`` bits from bit ``51 + 8D*i``

A word ``w`` fits zero when it equals the sign extension of its low ``8D``
bits. The base is the first word, in word order, that does not fit zero, or
0 when every word fits zero. Word ``i`` with a clear mask bit is stored as
its low ``8D`` bits and rebuilt by sign extension. Word ``i`` with a set
mask bit is stored as the low ``8D`` bits of ``w - base`` (modulo
``2^W``) and rebuilt as ``base + sext(delta)`` modulo ``2^W``. The mask bit
is clear exactly when the word fits zero. The encoding is valid when every
word with a set mask bit has ``w - base`` equal to the sign extension of its
low ``8D`` bits.

Tag 3 is the base-delta encoding of 64-bit words with 4-byte deltas whose
base has a zero low half. Only the base's high half ``h`` is stored, and a
word is rebuilt without an addition, which suits pointers into one 4 GiB
region. A word fits zero when it equals the sign extension of its low 32
bits. ``h`` is bits [63:32] of the first word, in word order, that does not
fit zero, or 0 when every word fits zero. The mask bit of a word is clear
exactly when the word fits zero. Every word is stored as its low 32 bits.
Word ``i`` with a clear mask bit is rebuilt by sign extension, and word
``i`` with a set mask bit as ``{h, low}``. The encoding is valid when every
word with a set mask bit has bits [63:32] equal to ``h``.

.. list-table::
   :header-rows: 1

   * - Field
     - Tag 3
   * - ``h``
     - bits [34:3]
   * - mask, bit ``i`` for word ``i``
     - bits [42:35]
   * - low half of word ``i``
     - 32 bits from bit ``43 + 32i``

Size and choice
---------------

A compressed line of ``n`` bits takes ``ceil(n / 64)`` buckets. The encoder
forms the word-pattern encoding and every valid base-delta encoding, and
keeps the one with the fewest buckets. Among equal bucket counts the lowest
tag wins, so word patterns win every tie.

A line whose chosen encoding needs more than 7 buckets is raw: its 64 bytes
are stored unchanged in an 8-bucket slot, with no tag. Whether a slot holds
a raw or a compressed line is known from the page entry, never from the
data.

A line whose 64 bytes are all zero is a zero line. Its size is 0 buckets
when it is given no slot. Written into an existing compressed slot, it is
stored as the word-pattern encoding with sixteen zero codes (one bucket).

The compressed size used in every placement rule below is the bucket count:
0 for a zero line, 1 to 7 for a compressed line, 8 for a raw line.

Page entry
==========

Every host page has one 64-byte entry in the metadata table at machine
address ``meta_base + 64 * page``. Fields, least significant bit first:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``chunk[c]``, ``c`` = 0 to 7
     - ``[29c+28 : 29c]``
     - Chunk pointer, 0 where none is held
   * - ``code[i]``, ``i`` = 0 to 63
     - ``[232+4i+3 : 232+4i]``
     - Slot code of line ``i``
   * - ``dead[k]``, ``k`` = 0 to 6
     - ``[488+3k+2 : 488+3k]``
     - Size in buckets of the slot that the line now in inflation block
       ``k`` left behind (0 when it had none)
   * - ``mode``
     - ``[511:509]``
     - 0 packed, 1 to 4 uniform with ``B`` = 1, 2, 4 or 8 buckets, 7
       poisoned, 5 and 6 invalid (treated as poisoned)

An all-zero entry is a packed page whose lines all read as zero and that
holds no chunk. It is the state of every page after initialization and
after a zero-page or discard command.

.. list-table::
   :header-rows: 1

   * - Code
     - Packed page
     - Uniform page
   * - 0
     - zero line, no slot
     - zero line, its slot is kept
   * - 1 to 7
     - compressed line in a slot of that many buckets
     - compressed line in the page's slot, code equals ``B``
   * - 8
     - raw line in an 8-bucket slot
     - raw line, ``B`` is 8
   * - 9 to 15
     - raw line in inflation block ``k = code - 9``, and ``dead[k]`` still
       counts in the layout
     - raw line in inflation block ``k = code - 9``

A code records a slot, not the present size of its line. A line that
shrinks keeps its slot until the page is repacked.

Layout
------

The eight chunks of a page hold blocks 0 to 63, and block ``b`` is block
``b mod 8`` of ``chunk[b / 8]``. A line's position is a bucket cursor ``q``
(0 to 511): block ``q / 8``, bucket ``q mod 8`` within the block.

Slot size of line ``i``, packed mode: ``s = code`` for codes 1 to 8,
``s = dead[code - 9]`` for codes 9 to 15, and ``s = 0`` for code 0.

Packed mode places the lines in index order with a cursor that starts at 0.
For each line with ``s > 0``: if ``(q mod 8) + s > 8`` the cursor first
moves to the next block start (``q = 8 * (q / 8 + 1)``); the line's slot
starts at ``q``; then ``q = q + s``. A line with ``s = 0`` takes no space
and leaves the cursor unchanged. The block end after the last line is
``ceil(q / 8)`` blocks, the page's data blocks.

Uniform mode puts line ``i`` at cursor ``i * B``. Every line of a uniform
page has a slot of ``B`` buckets, whatever its code, the page's data blocks
are blocks 0 to ``8B - 1``, and the page holds the chunks of all of them.

Inflation block ``k`` is block ``63 - k`` (block ``7 - k`` of chunk 7). A
line with code ``9 + k`` is stored raw there, whatever the mode.

Write placement
---------------

A write of line ``i`` with new size ``n`` (0 to 8 buckets) is placed by the
first rule that applies:

1. Zero into no slot. ``n = 0``, and line ``i`` has code 0 or the page is
   uniform: nothing is written and the code becomes 0. A uniform page keeps
   the slot.
2. In place. The line's slot is raw (codes 8 to 15, or uniform with ``B`` =
   8), or ``n`` is at most the slot size: the line is written into its slot
   and the code is unchanged. A raw slot always receives the full 64-byte
   raw line with every strobe set. A compressed slot receives the
   compressed encoding (a zero line as the one-bucket zero encoding) with
   strobes on its ``max(n, 1)`` buckets. In a uniform page with code 0 and
   ``n`` at most ``B``, the code becomes ``B``.
3. Growth into room (packed). The slot is compressed (code 1 to 7),
   ``n`` is at most 7, and the slot ends the block's used space: no later
   line with ``s > 0`` starts in the same block. If ``(start mod 8) + n``
   is at most 8, the line is written in place and its code becomes ``n``.
   No other line moves.
4. Append (packed). No later line of the page has ``s > 0``. The line is
   placed as the packed rule gives for its new size after the last earlier
   line (its old slot, if any, is abandoned), its code becomes ``n`` (8 for
   raw), and it is written there. This needs every inflation block in use to
   lie above the new data blocks, and the chunk of its block, taken from the
   allocator if the pointer is 0.
5. Inflation. The lowest ``k`` (0 to 6) that no line's code uses, whose
   block ``63 - k`` lies above the page's data blocks: the line is written
   raw into block ``63 - k``, ``dead[k]`` takes the line's old code (0 for a
   code-0 line, also in a uniform page, where ``dead`` is not used) and its
   code becomes ``9 + k``. Chunk 7 is taken from the allocator if its
   pointer is 0.
6. Deferral. The line is placed in the reallocation buffer and the page is
   queued for a repack. Reads and writes of the line are served by the
   buffer until the repack writes the page.

A write whose rule needs a new chunk while the pool is at or below its
critical watermark waits, without trying a later rule, and is not counted
as written until it is placed (see Capacity).

Registers
=========

The registers are 32 bits wide on an APB4 port with a 12-bit byte address.
Every transfer completes with no wait state once the internal reset has
ended, and a read returns the value that the register held in the cycle of
its setup phase. A write updates only the byte lanes whose ``apb_pstrb``
bit is set. Reads of an unused address return 0, and writes to an unused
address or to a read-only field are ignored. ``apb_pslverr`` is asserted
only in two cases: a write to a locked register while ``CTRL.ENABLE`` is
set (below), and a write of ``CMD.GO`` while a command is running or the
host port is closed (see Page commands). Bits not listed read as 0.

Access types: RW is read and write, RO is read only, W1C is cleared by
writing 1 (writing 0 has no effect), and WO reads as 0.

The region and policy registers (``META_BASE`` to ``WQ_WM``) are locked
while ``CTRL.ENABLE`` is set. A write to a locked register leaves its value
unchanged and completes with ``apb_pslverr`` asserted.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 18 6 12 40

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - [31:16]
     - ``MAGIC``
     - RO
     - 0x494D
     - Block identifier
   * -
     -
     - [15:8]
     - ``MAJOR``
     - RO
     - 1
     - Major version of this specification
   * -
     -
     - [7:0]
     - ``MINOR``
     - RO
     - 1
     - Minor version of this specification. It is 1 since tag 3 of the
       line format became the shared-high-half encoding.
   * - 0x004
     - ``CTRL``
     - [0]
     - ``ENABLE``
     - RW
     - 0
     - Writing 1 starts initialization (see Reset and initialization).
       Once set, the bit stays set until reset, and a write of 0 has no
       effect.
   * - 0x008
     - ``STATUS``
     - [0]
     - ``INIT_BUSY``
     - RO
     - 0
     - Initialization is running
   * -
     -
     - [1]
     - ``INIT_DONE``
     - RO
     - 0
     - Initialization has completed
   * -
     -
     - [2]
     - ``INIT_FAILED``
     - RO
     - 0
     - An initialization write failed, and the host port stays closed
   * -
     -
     - [3]
     - ``HOST_OPEN``
     - RO
     - 0
     - The host port accepts transfers
   * -
     -
     - [4]
     - ``FATAL``
     - RO
     - 0
     - A fatal tag error occurred. Data integrity is no longer guaranteed
       until reset.
   * -
     -
     - [5]
     - ``LOW``
     - RO
     - 0
     - ``FREE_COUNT`` is below ``LOW_WM``
   * -
     -
     - [6]
     - ``CRITICAL``
     - RO
     - 0
     - ``FREE_COUNT`` is at or below ``CRIT_WM``
   * - 0x010
     - ``META_BASE``
     - [31:0]
     - ``BLOCK``
     - RW, locked
     - 0
     - Metadata table base, as a 64-byte block number (machine address
       bits [37:6])
   * - 0x014
     - ``STACK_BASE``
     - [31:0]
     - ``BLOCK``
     - RW, locked
     - 0
     - Free-chunk stack base, as a 64-byte block number
   * - 0x018
     - ``POOL_BASE``
     - [28:0]
     - ``CHUNK``
     - RW, locked
     - 0
     - First chunk of the pool, as a chunk pointer. Must not be 0.
   * - 0x01C
     - ``POOL_CHUNKS``
     - [28:0]
     - ``COUNT``
     - RW, locked
     - 0
     - Number of chunks in the pool
   * - 0x020
     - ``HOST_PAGES``
     - [27:0]
     - ``COUNT``
     - RW, locked
     - 0
     - Host size in 4 KiB pages, 1 to 2^27. A line whose page is at or
       above it gets DECERR.
   * - 0x024
     - ``LOW_WM``
     - [28:0]
     - ``CHUNKS``
     - RW, locked
     - 0
     - Low watermark in chunks
   * - 0x028
     - ``CRIT_WM``
     - [28:0]
     - ``CHUNKS``
     - RW, locked
     - 16
     - Critical watermark in chunks
   * - 0x02C
     - ``REPACK``
     - [6:0]
     - ``INFL_THRESHOLD``
     - RW, locked
     - 7
     - A page is queued for a background repack when its count of
       inflated lines (codes 9 to 15) reaches this value. 0 disables
       background repacks.
   * -
     -
     - [11:8]
     - ``MODE_SLACK``
     - RW, locked
     - 1
     - Chunks that packed mode must save before a repack chooses it for a
       page that has code 0 lines
   * - 0x030
     - ``WQ_WM``
     - [7:0]
     - ``HIGH``
     - RW, locked
     - 48
     - Memory write queue level at which writes drain ahead of reads
   * -
     -
     - [15:8]
     - ``LOW``
     - RW, locked
     - 16
     - Level at which the drain stops
   * - 0x034
     - ``FREE_COUNT``
     - [28:0]
     - ``CHUNKS``
     - RO
     - 0
     - Free chunks: the free-chunk stack in DRAM, the on-chip pointer
       cache and the never-used range
   * - 0x038
     - ``LOST_CHUNKS``
     - [31:0]
     - ``COUNT``
     - RO
     - 0
     - Chunks that are neither free nor owned by a page (see Errors)
   * - 0x040
     - ``CMD``
     - [1:0]
     - ``KIND``
     - RW
     - 0
     - 0 zero page, 1 discard, 2 repack, 3 reserved (rejected)
   * -
     -
     - [31]
     - ``GO``
     - WO
     - 0
     - Writing 1 starts the command described by ``KIND``, ``CMD_PAGE``
       and ``CMD_COUNT``. The parameters are taken at this write.
   * - 0x044
     - ``CMD_PAGE``
     - [26:0]
     - ``PAGE``
     - RW
     - 0
     - First page of the command
   * - 0x048
     - ``CMD_COUNT``
     - [27:0]
     - ``COUNT``
     - RW
     - 0
     - Number of pages
   * - 0x04C
     - ``CMD_STATUS``
     - [0]
     - ``BUSY``
     - RO
     - 0
     - A command is running
   * -
     -
     - [1]
     - ``DONE``
     - W1C
     - 0
     - Set when a command ends, rejected or not
   * -
     -
     - [2]
     - ``ERROR``
     - W1C
     - 0
     - Set when a page of the command could not be processed (see Page
       commands)
   * -
     -
     - [3]
     - ``REJECTED``
     - W1C
     - 0
     - Set when a command was rejected without touching a page
   * -
     -
     - [4]
     - ``SKIPPED``
     - W1C
     - 0
     - Set when a repack command left a page unchanged because it could
       not improve it (see Repack)
   * - 0x050
     - ``IRQ_STATUS``
     - [10:0]
     - causes
     - W1C
     - 0
     - Pending interrupt causes (table below)
   * - 0x054
     - ``IRQ_ENABLE``
     - [10:0]
     - causes
     - RW
     - 0
     - ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero
   * - 0x060
     - ``ERR_LOG``
     - [3:0]
     - ``KIND``
     - RO
     - 0
     - Kind of the first logged error (table in Errors)
   * -
     -
     - [8]
     - ``VALID``
     - W1C
     - 0
     - The log holds an error. Writing 1 clears the whole log.
   * -
     -
     - [9]
     - ``OVERFLOW``
     - RO
     - 0
     - A further error occurred while ``VALID`` was set
   * -
     -
     - [31:16]
     - ``COUNT``
     - RO
     - 0
     - Errors since the log was cleared, saturating at 65535
   * - 0x064
     - ``ERR_ADDR_LO``
     - [31:0]
     - ``ADDR``
     - RO
     - 0
     - Machine address bits [31:0] of the first error, its page number
       in bits [26:0], or the way of a fatal tag error (see Errors)
   * - 0x068
     - ``ERR_ADDR_HI``
     - [5:0]
     - ``ADDR``
     - RO
     - 0
     - Machine address bits [37:32] of the first error, 0 for a page
   * - 0x070
     - ``ECC_INJECT``
     - [0]
     - ``ARM``
     - RW
     - 0
     - Apply the flips to the next write into the chosen array that takes
       them (see Error injection). Cleared by the block when they are
       applied. A write of ``ECC_INJECT`` in that cycle takes precedence
       over the clear, so a write that leaves ``ARM`` set arms the next
       array write.
   * -
     -
     - [1]
     - ``TAG``
     - RW
     - 0
     - 0 data array, 1 tag array
   * -
     -
     - [2]
     - ``TWO``
     - RW
     - 0
     - 0 flips bit ``BIT0`` only, 1 flips ``BIT0`` and ``BIT1``
   * -
     -
     - [13:4]
     - ``BIT0``
     - RW
     - 0
     - First bit position in the stored word
   * -
     -
     - [25:16]
     - ``BIT1``
     - RW
     - 0
     - Second bit position in the stored word
   * - 0x100 + 8n
     - ``STAT_<name>_LO``
     - [31:0]
     - ``VALUE``
     - RO
     - 0
     - Bits [31:0] of statistics counter ``n``
   * - 0x104 + 8n
     - ``STAT_<name>_HI``
     - [15:0]
     - ``VALUE``
     - RO
     - 0
     - Bits [47:32] of the counter whose ``LO`` register was read last

Interrupt causes
----------------

A cause bit is set in every cycle in which its event occurs, and for the
watermark causes in the cycle in which the condition becomes true. If an
event and a write of 1 to its bit fall in the same cycle, the bit stays
set.

An error response on ``m_axi`` is an event of the cycle in which the
register block sees it, which the table gives from the cycle of its R or B
handshake (H). Its cause bit is written at the end of
that cycle and reads as set from the next. The error log's record and
``COUNT`` are written one cycle later. A write of 1 to the cause bit is
ordered against the cycle in which the register block sees the error, not
against the handshake, and a write of 1 to ``ERR_LOG.VALID`` in that cycle
or the next keeps the error in the new log.

.. list-table::
   :header-rows: 1

   * - Error response
     - Cycle seen by the register block
   * - Host data read or partial-write read (R)
     - H + 1
   * - Host data write (B)
     - H + 2
   * - Metadata writeback, stack spill or repack write (B)
     - H + 1
   * - Initialization write (B)
     - H + 1 for the log. The ``INIT_FAILED`` cause is raised when
       initialization ends (see Reset and initialization).
   * - Stack refill (R)
     - H + 1
   * - Repack read (R)
     - H + 6
   * - Metadata fill (R)
     - The cycle in which the fill ends in its bank, which depends on the
       bank's other work

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Event
   * - 0
     - ``LOW_WM``
     - ``FREE_COUNT`` falls below ``LOW_WM``
   * - 1
     - ``CRIT_WM``
     - ``FREE_COUNT`` falls to ``CRIT_WM`` or below
   * - 2
     - ``CMD_DONE``
     - A page command ended (``CMD_STATUS.DONE`` set)
   * - 3
     - ``HOST_WR_ERR``
     - A write of host data to DRAM got an error response
   * - 4
     - ``META_WB_ERR``
     - A metadata writeback got an error response
   * - 5
     - ``STACK_ERR``
     - A spill or refill of the free-chunk stack got an error response
   * - 6
     - ``INIT_FAILED``
     - An initialization write got an error response
   * - 7
     - ``META_UNCORR``
     - An uncorrectable error in a dirty entry, so its page is poisoned
   * - 8
     - ``FATAL``
     - An uncorrectable error in the tag of a dirty way
   * - 9
     - ``CHUNKS_LOST``
     - ``LOST_CHUNKS`` increased
   * - 10
     - ``REPACK_ERR``
     - A repack read or write failed, or a line was stored as unreadable

Statistics counters
-------------------

Each counter is 48 bits wide and wraps at 2^48. A read of ``STAT_<name>_LO``
returns bits [31:0] and, in the same cycle, copies bits [47:32] of that
counter into one snapshot register shared by all counters. A read of any
``STAT_<name>_HI`` returns the snapshot, so software reads ``LO`` and then
``HI`` of one counter with no other ``LO`` read between them. Counters are
cleared only by reset. The Statistics section defines each event.

.. list-table::
   :header-rows: 1

   * - n
     - Offset
     - Name
     - n
     - Offset
     - Name
   * - 0
     - 0x100
     - ``HOST_RD_TXNS``
     - 15
     - 0x178
     - ``META_HITS``
   * - 1
     - 0x108
     - ``HOST_WR_TXNS``
     - 16
     - 0x180
     - ``META_MISSES``
   * - 2
     - 0x110
     - ``HOST_RD_LINES``
     - 17
     - 0x188
     - ``META_FILLS``
   * - 3
     - 0x118
     - ``HOST_WR_LINES``
     - 18
     - 0x190
     - ``META_WRITEBACKS``
   * - 4
     - 0x120
     - ``PARTIAL_WRITES``
     - 19
     - 0x198
     - ``XB_META_FILL``
   * - 5
     - 0x128
     - ``FWD_READS``
     - 20
     - 0x1A0
     - ``XB_META_WB``
   * - 6
     - 0x130
     - ``COMP_BYTES``
     - 21
     - 0x1A8
     - ``XB_RMW_READ``
   * - 7
     - 0x138
     - ``COMP_LINES``
     - 22
     - 0x1B0
     - ``XB_ALLOC``
   * - 8
     - 0x140
     - ``CHUNKS_ALLOC``
     - 23
     - 0x1B8
     - ``XB_REPACK_RD``
   * - 9
     - 0x148
     - ``CHUNKS_FREED``
     - 24
     - 0x1C0
     - ``XB_REPACK_WR``
   * - 10
     - 0x150
     - ``MAPPED_PAGES``
     - 25
     - 0x1C8
     - ``XB_INIT``
   * - 11
     - 0x158
     - ``INFLATIONS``
     - 26
     - 0x1D0
     - ``ECC_CORRECTED``
   * - 12
     - 0x160
     - ``DEFERRALS``
     - 27
     - 0x1D8
     - ``ECC_UNCORRECTED``
   * - 13
     - 0x168
     - ``REPACKS``
     - 28
     - 0x1E0
     - ``DRAM_ERRORS``
   * - 14
     - 0x170
     - ``REPACK_ABORTS``
     - 29
     - 0x1E8
     - ``UNREADABLE``
   * -
     -
     -
     - 30
     - 0x1F0
     - ``RECLAIMS``

Configuration rules
-------------------

Software must program the locked registers so that:

* ``HOST_PAGES`` is 1 to 2^27 and ``POOL_BASE`` is not 0.
* The metadata table (``HOST_PAGES`` blocks from ``META_BASE``), the
  free-chunk stack (``ceil(POOL_CHUNKS / 16)`` blocks from ``STACK_BASE``)
  and the pool (``POOL_CHUNKS`` chunks from ``POOL_BASE``) lie inside the
  38-bit machine space and do not overlap.
* ``CRIT_WM`` is at least 16 (eight chunks for each repack engine) and
  ``LOW_WM`` is above ``CRIT_WM``.
* ``WQ_WM.LOW`` is below ``WQ_WM.HIGH``, and ``WQ_WM.HIGH`` is 64 or less.

The block does not check these rules, and its behaviour is undefined when
they are broken.

Error injection
---------------

``ECC_INJECT`` flips bits of the word stored by the next write into the
data array or the tag array of any metadata bank (the lowest-numbered bank
when several write in one cycle). In the data array, fills, entry updates
and writebacks of corrected entries are all writes that take the flips. In
the tag array only the tag written by a fill takes them. The repair of a
tag row with a single-bit error writes the corrected row without flips and
leaves ``ARM`` set, so the flips go to the next fill. Bit positions 0 to
511 of the data array are bits 0 to 511 of the entry, and positions 0
upward of the tag array are the stored tag bits, least significant first.
Check bits follow the data bits. The eight check bits of word ``w`` of the
entry are at positions ``512+8w`` to ``512+8w+7``, and the check bits of a
tag follow its last bit. A position past the check bits flips nothing. One
flip at any position is always correctable. Two flips at different
positions in one 64-bit word of the entry (bits ``64w`` to ``64w+63``), or
in the tag bits, are always uncorrectable. Other pairs of positions have
no specified outcome.

Free-chunk stack
================

The free-chunk stack in DRAM holds 4 bytes per chunk, 16 pointers per
64-byte beat. Pointer ``j`` of the stack, counted from the bottom, is at
byte ``4 * (j mod 16)`` of beat ``j / 16`` of the stack region, that is, at
machine address ``64 * STACK_BASE + 4 * j``. The pointer is the low 29 bits
of the little-endian 32-bit word. Bits [31:29] are written as 0 and ignored
when read.

Spills and refills move whole beats of 16 pointers, so the depth of the
stack in DRAM is always a multiple of 16. The stack is empty after
initialization, and chunks that were never allocated are handed out in
increasing order from ``POOL_BASE``. Which free chunk an allocation
receives is otherwise not specified.

Reset and initialization
========================

The block has one clock domain and one reset. ``rst_n`` is asserted
asynchronously, and the internal reset is released at the second rising
edge of ``clk`` after ``rst_n`` rises. Reset discards every state of the
block: the metadata cache with its dirty entries, the trackers and queues,
the reallocation buffer, the pointer cache, the registers and the counters.
The contents of host memory are therefore lost, and the memory behind
``m_axi`` must be reset with the block so that no response to a
transaction issued before the reset arrives after it.

While the internal reset is asserted every VALID and READY output is low,
``apb_pready`` is low and ``irq`` is low. The APB port serves transfers from
the first cycle after the internal reset is released, so a transfer whose
access phase starts earlier waits. ``m_axi`` is idle until ``CTRL.ENABLE``
is set. ``s_axi_awready``, ``s_axi_arready`` and ``s_axi_wready`` stay low
until ``STATUS.HOST_OPEN`` is set and may first be high in the cycle in
which it reads 1. ``s_axi_wready`` is high only for a burst whose AW has
been accepted.

Software brings the block up in this order:

1. Program the locked registers (see Configuration rules) and
   ``IRQ_ENABLE``.
2. Write 1 to ``CTRL.ENABLE``. ``STATUS.INIT_BUSY`` is set in the next
   cycle.
3. The block writes an all-zero entry for every page from 0 to
   ``HOST_PAGES - 1`` at ``64 * META_BASE + 64 * page``, issuing at most
   one write beat per cycle. In parallel the allocator starts with an
   empty stack in DRAM and the whole pool never used, so ``FREE_COUNT``
   becomes ``POOL_CHUNKS``. The stack region is not written.
4. When every initialization write has received OKAY, ``INIT_BUSY`` is
   cleared and ``INIT_DONE`` and ``HOST_OPEN`` are set in the same cycle.

If an initialization write receives an error response, the remaining
writes are still issued and their responses collected. Then ``INIT_BUSY``
is cleared and ``INIT_FAILED`` is set, the ``INIT_FAILED`` cause is raised,
and the error log records the first failed address. The host port stays
closed and page commands are refused until the next reset.

The watermark conditions (``STATUS.LOW``, ``STATUS.CRITICAL`` and their
causes) are evaluated only while ``HOST_OPEN`` is set. A pool that is
already low or critical when ``HOST_OPEN`` is set raises the cause in that
cycle.

Order and hazards
=================

Requests to one host line take effect in the order in which they were
accepted. A read is accepted at its AR handshake (every line of the burst
at once), and a write line at the handshake of its own W beat. A read and a
write line accepted in the same cycle are ordered read first. A page
command on page ``p`` is ordered as a write of 64 zero lines (zero page and
discard) or as no change (repack) to every line of ``p``, after every host
request accepted in the same cycle or earlier (see Page commands).

In that order a read returns the data of the last write to its line, or
zero when the line has not been written since initialization or since the
last zero-page or discard command on its page. A partial write changes the
bytes whose strobe is set and keeps the others as the line stands before
it. Repacks, evictions, fills and writebacks never change the data of a
line.

There is no order between different lines, even within one burst or one
page. Read responses with one ARID return in AR order, and write responses
with one AWID in AW order. Beats of one read burst return in address order,
and beats of bursts with different IDs may interleave. Reads and writes are
not ordered with each other at the response ports. The B response of a
burst is sent once every line of it has been committed (placed in DRAM's
write path or the reallocation buffer, dropped by a later command, or
refused with an error). It does not mean that DRAM has acknowledged the
write.

The table gives the outcome of every meeting of requests on one line, page
or resource. The outcome is the one the order above gives, and the table
adds what the host can observe beyond it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Read after a pending write of its line
     - The read returns the write's data. It may take it from the pending
       write once that write holds a full line (a full write, or a partial
       write after its merge) and has been committed or dropped by a
       zero-page or discard command, and is then counted in ``FWD_READS``.
       Otherwise it waits until the write is committed.
   * - Write after a pending read of its line
     - The write waits until the read is ordered (its block read is queued
       at the memory port, or its data has been taken), so the read
       returns the older data.
   * - Write after a pending write of its line
     - The younger write waits until the older one is committed. A partial
       write merges with the result of every older write.
   * - Partial write to a zero line, a line with code 0, or an
       unreadable line
     - A zero line needs no memory read and merges with zeros. A partial
       write to an unreadable line fails (B is SLVERR) and the line stays
       unreadable. A line whose W beat has no strobe set changes nothing
       and is answered OKAY. It counts in ``HOST_WR_LINES`` and
       ``PARTIAL_WRITES``, is not placed and makes no metadata lookup or
       memory access.
   * - Requests to a line held in the reallocation buffer
     - Reads and writes are served by the buffer until a repack writes the
       page.
   * - Write that must be deferred while the reallocation buffer is full
     - The write waits for a free slot and holds its tracker. Requests to
       other pages go on while the host port has free trackers.
   * - Requests to a page while its entry is being filled
     - They wait for the fill. A line whose page has a fill pending waits
       on it without a metadata lookup of its own. Only ops that reach the
       metadata cache in the five cycles after the op that started the
       fill make a lookup of their own, and they join it.
   * - Requests to a page that a repack holds locked
     - They wait until the lock is released. A repack changes no data, so
       whether a request is served before or after it is not specified.
   * - Zero page or discard, and host requests to the page
     - The command waits for older requests to the page to be ordered and
       holds younger ones until the entry is zero. Older reads are served.
       An older write that waits for a chunk at the critical watermark or
       for room in the reallocation buffer, or waits in its line's order
       behind such a write, is answered OKAY and dropped, because the
       command overwrites it. A read between such
       writes and the command takes the data of the youngest write before
       it, and a partial write behind a waiting write merges with that
       write's data.
   * - Repack command, and host requests to the page
     - The command passes older writes that wait for a chunk or for room
       in the reallocation buffer, and older writes that wait in their
       line's order behind another write. These writes are kept, not
       dropped, and are committed before or after the repack. Later
       requests of their lines still order behind them. Older reads that
       wait for the data of a write of their line are passed as well,
       because that write may wait for the chunks the repack frees. Other older requests are served first, as for
       a zero-page command.
   * - Background repack and a repack command on one page
     - Only one repack of a page runs at a time. The second starts after
       the first, and finds less or nothing to do.
   * - Entry change while the page's writeback is in flight
     - At most one writeback per page is in flight. The writeback buffer
       releases the entry at its B response only if the entry has not
       changed since. Otherwise, and after an error response, only the
       newest version is written next, so an old version never lands last.
   * - Fill of a page whose writeback is pending
     - The writeback buffer answers the lookup, so the fill is not needed.
   * - Two requests for one free chunk
     - Every pointer is handed out once. A pointer is free again only after
       the entry that held it no longer holds it.
   * - Two transactions to one 64-byte machine block on ``m_axi``
     - Requests to one block are ordered as the memory port accepted them.
       A read is issued only after the B of every earlier write to its
       block, and a write only after the R of every earlier read and the B
       of every earlier write to its block. Reads of one block may be
       outstanding together. Conflicts are found per block exactly, so a
       request never waits on a transaction to another block, and requests
       to other blocks pass a waiting one. Writes still queued inside the
       block may be merged into one beat only if no read of that block was
       accepted between them.
   * - Writes and reads competing for ``m_axi``
     - Reads go first. A write is issued while the write queue is draining
       (from ``WQ_WM.HIGH`` down to ``WQ_WM.LOW``, or while a write waits
       for room), when a read waits on it or on a later write to its block,
       when it is a repack write or a metadata writeback, or when no read
       is ready. After 255 cycles in which a write was ready and none was
       issued, one write is issued ahead of reads. Two of the 64 write
       queue entries are kept for metadata writebacks and repack writes.

Internal ordering rules
-----------------------

The outcomes above depend on these rules inside the block, which the
protocol models check:

* A tracker accepts its read data before or after it sees its op's
  answer, and a wake that arrives before the tracker has seen its answer
  is kept, so the tracker replays instead of sleeping.
* A fill is installed only when no op that was answered, or is still to
  be answered, with a miss on its MSHR is in the bank pipeline. Trackers
  woken by the fill pin its way until they have passed the tag stage.
* A fill is installed in a cycle in which no op enters the tag stage, so
  no op compares against a tag that is being replaced. The victim's
  newest version is taken from the update buffer when it holds one, and
  that update is dropped.
* The layout stage takes the entry from an older op of the same page in
  the layout or update stage, because the data stage's array read cannot
  see an update written in the same cycle.
* A deferred line keeps its old slot and chunk in the entry until the
  repack swaps the entry.
* Requests that the block makes in answer to a memory response
  (writeback retries, repack writes) have room reserved at the memory
  port, so taking a response never waits for queue room that host traffic
  holds.

Page commands
=============

Software starts a command by writing ``CMD_PAGE``, ``CMD_COUNT`` and then
``CMD`` with ``KIND`` and ``GO``. A write of ``GO`` while ``CMD_STATUS.BUSY``
is set or ``STATUS.HOST_OPEN`` is clear is ignored and completes with
``apb_pslverr``. A command with ``KIND`` 3, a count of 0, or
``CMD_PAGE + CMD_COUNT`` above ``HOST_PAGES`` is rejected: no page is
touched, and ``DONE`` and ``REJECTED`` are set with the ``CMD_DONE`` cause.
Otherwise ``BUSY`` is set and the pages are processed in increasing order.
``BUSY``, or ``DONE`` for a rejected command, is set in the cycle after the
``GO`` write.
Each page is accepted into the order of host requests separately, at some
cycle between the ``GO`` write and the end of the command.

Zero page and discard have the same effect. The entry of each page becomes
all zero, its chunks are returned to the allocator (``CHUNKS_FREED``), and
its lines in the reallocation buffer are dropped. A page that is already
zero is left as it is. A poisoned page (mode 5 to 7) is zeroed too, but its
pointers cannot be trusted, so none is freed. Every nonzero pointer of the
poisoned entry is added to ``LOST_CHUNKS`` instead, with the
``CHUNKS_LOST`` cause and a ``CHUNKS_LOST`` error-log record of the page.

A repack command orders each page as the Order and hazards section gives,
then repacks it tightly (see Repack) on the next engine that is free, ahead
of queued pages, and waits for that repack to end before it takes the next
page. It changes no data. A page that the repack cannot improve is skipped
and left as it is, and ``CMD_STATUS.SKIPPED`` is set.

The command ends when every page has been processed and every freed chunk
is counted in ``FREE_COUNT``. Then ``BUSY`` is cleared and ``DONE`` is set
in the same cycle, with the ``CMD_DONE`` cause. ``ERROR`` is set as well
when a page was skipped because its entry could not be read (a failed
fill, also one met by the repack), because it was poisoned (repack only),
or because its repack failed on a memory error. Each such page is logged:
a failed fill as ``META_FILL``, a poisoned page as ``POISONED`` and a
failed repack write as ``REPACK_WR``, each with the page. A repack that ends for lack of chunks, or a page skipped because
the repack cannot improve it, is not an error.

Repack
======

A repack rewrites one page under its page lock. It reads the page's data
blocks and its inflation blocks. Each line with a nonzero code that is not
held in the reallocation buffer is read with a block read of its own, so a
block is read once for each such line stored in it, and each of these reads
counts in ``XB_REPACK_RD``. The repack takes the
page's lines from the reallocation buffer, lays the page out afresh,
writes the new blocks, swaps the entry once every write has returned OKAY,
drops the page's buffered lines in the same step, releases the lock and
frees the chunks it replaced. A repack is started by:

* a deferral (write placement rule 6), which queues the page;
* a write that raises the page's count of inflated lines to
  ``REPACK.INFL_THRESHOLD``, which queues the page for a background repack
  when the repack engines are idle;
* a repack command.

The deferral queue holds eight pages and the background queue four. A page
already in a queue is not added to it again, and a request that finds its
queue full is dropped. A page whose deferred lines are not in the deferral
queue is found again from the reallocation buffer. Free engines take, in
this order, a repack command's page, the head of the deferral queue, a page
with deferred lines, and, only while both engines are idle, the oldest page
of the background queue. A page that an engine holds is not started on the
other engine.

The new layout takes each line's present size ``s`` in buckets (0 for a
zero line, 1 to 7 compressed, 8 raw). Lines that stay compressed keep
their bytes. A growth repack (the first two causes) lays the page out in
both modes:

* Packed, by the layout rule of the Layout section, except that the last
  line with ``s > 0`` in each block takes the rest of the block as its slot
  and its code is that slot's size. A line alone in its block therefore
  gets an 8-bucket slot, code 8, and is stored raw.
* Uniform, with ``B`` the largest ``s`` rounded up to 1, 2, 4 or 8. Zero
  lines take code 0 and every other line code ``B``.

A page that has a zero line takes uniform mode unless packed mode needs at
least ``REPACK.MODE_SLACK`` fewer chunks. A page without zero lines takes
the mode that needs fewer chunks, and uniform mode on a tie. A page whose
growth repack is the second within the last 16 growth repacks of the block
is laid out uniform with ``B`` = 8 instead, provided ``STATUS.LOW`` is
clear, because it keeps running out of inflation blocks.

A tight repack (a repack command) lays the page out packed with every slot
equal to ``s`` and takes uniform mode only when it needs fewer chunks.

A line that a repack stores as unreadable (tag 6) has ``s`` = 1 and must
keep a compressed slot. As the last line of its block it takes at most 7
buckets. A page that holds such a line is not given the uniform ``B`` = 8
layout of a repeated growth repack, and it takes packed mode wherever
uniform mode would have ``B`` = 8.

After a repack ``dead`` is zero and no line is inflated. A line keeps its
place when all of these hold:

* its new code is not 0;
* it was read from its slot in DRAM without error, so it is neither held in
  the reallocation buffer nor stored as unreadable;
* its new slot starts at the same bucket of the same page block as its old
  slot (bucket 0 of block ``63 - k`` for an inflated line);
* it is stored raw in both layouts (codes 8 to 15, or uniform with
  ``B`` = 8) or compressed in both.

Chunk ``c`` of the new layout keeps its pointer when the old entry holds a
pointer at ``c`` and every line with a nonzero new code whose slot lies in
chunk ``c`` keeps its place. The blocks of a kept chunk are not written.
Every other chunk that the new layout uses is newly allocated, in
increasing ``c``, and each of its data blocks is written with one full
beat. Every old chunk that is not kept is freed after the swap. A repack
of a page that is already laid out as the repack lays it out therefore
keeps every chunk, writes no block and swaps in an equal entry.

A tight repack is skipped when it cannot improve the page. For a repack
command that is when the new layout would take no new chunk and free no
old one, that is, every chunk ``c`` below the new layout's chunk count
keeps its pointer and the old entry holds no pointer at or above that
count. For a reclaim repack it is when the new layout needs at least as
many chunks as the old entry holds pointers, so a reclaim never ends with
more chunks than the page held. Both are decided after the page has been
read and its layout chosen, before any chunk is taken. A skipped repack
takes and frees no chunk, writes no block, leaves the entry as it is and
releases the lock. It counts in none of ``REPACKS``, ``RECLAIMS`` and
``REPACK_ABORTS``, and its reads count in ``XB_REPACK_RD``.

A repack read whose entry is not cached waits for the fill of the entry.
When that fill fails, the repack ends once its reads in flight have been
answered, with the page unchanged and nothing taken, written or freed. It
counts in ``REPACK_ABORTS`` and is not started again by its engine. The
failed fill is logged as for any request (``META_FILL``), and a repack
command reports the page with ``CMD_STATUS.ERROR``. A page whose deferred
lines are still in the reallocation buffer is found again from the buffer
as any such page is, and that repack is a new attempt that fills the entry
again.

A repack decides once whether it may take chunks, after it has read the
page and chosen its layout. If the pool is critical at that point and the
layout needs more chunks than the old entry holds, the repack ends for lack
of chunks. Otherwise it takes its chunks, even if the pool becomes critical
while it does. A repack that ends for lack of chunks, or whose write
fails, frees the chunks it took, leaves the page unchanged, counts in
``REPACK_ABORTS`` and releases the lock. A growth repack that ended this
way stays with its engine and starts again from its reads, after a lack of
chunks once the pool is no longer critical and after a write error at
once. Every attempt that ends this way counts. A tight repack is not
started again.

An engine whose repack waits for the pool to leave critical gives that
repack up when a repack command or a reclaim waits for an engine, and takes
the waiting request. A growth page given up this way keeps its deferred
lines in the reallocation buffer and is found again from the buffer as any
such page is. A background repack given up this way is started again only
when its page reaches the inflation threshold again. Without this rule, two
engines waiting at critical would hold a repack command, and with it every
later page command, until the pool recovered, which only those commands can
bring about.

Capacity
========

``FREE_COUNT`` is the number of chunks in the DRAM stack, in the on-chip
pointer cache and in the never-used range. The pool is low while
``FREE_COUNT`` is below ``LOW_WM`` and critical while it is at or below
``CRIT_WM``.

When the pool becomes low, the ``LOW_WM`` cause is raised. Software is
expected to discard or zero pages until the pool is no longer low. The
block also reclaims chunks by itself (see Reclaim).

While the pool is critical, a host write whose placement rule needs a new
chunk (an append into a block of a chunk with pointer 0, or an inflation
into chunk 7 with pointer 0) waits, and every other request proceeds:
reads, writes in place, growth into room, appends and inflations into held
chunks, deferrals, page commands and repacks that need no more chunks than
they free. A waiting write resumes as soon as the pool is no longer
critical. Its burst's B response waits with it, and other bursts with the
same AWID wait behind that B. Nothing is lost while writes wait. A zero
page or discard command on the page answers the waiting writes as the
Order and hazards section gives.

A repack may take chunks while the pool is critical only if it needs no
more chunks than it frees. Because each of the two repack engines holds at
most eight chunks beyond those it frees, ``FREE_COUNT`` never falls below
``CRIT_WM - 16``, and host writes never allocate while the pool is
critical.

Reclaim
-------

While the pool is low the block recovers chunks by itself. It repacks
tightly, as a repack command does, pages that are likely to give chunks
back, one page at a time. Reclaim is on from the cycle the pool becomes
low until ``FREE_COUNT`` is at least ``LOW_WM + 16``. While it is on, the
oldest candidate is taken whenever an engine may start a reclaim (below),
and a page that becomes a candidate while reclaim is on is taken in its
turn, even when the pool is no longer low. The margin keeps reclaim from
starting again for every chunk that is taken at the watermark.

A page becomes a candidate when a host write to it is placed, its entry is
not poisoned, and its entry after the write has at least one of:

* an inflated line (code 9 to 15);
* a nonzero ``dead`` size;
* a chunk pointer with no line that has a slot in it. In a packed page that
  is a chunk ``c`` with the end of the packed lines at or below bucket
  ``64c``, and in a uniform page a chunk in which every line has code 0.

Candidates are kept in a table of eight pages, whether or not the pool is
low. A page already in the table is not added again, and when the table is
full a new candidate replaces the oldest one. A page leaves the table when
its reclaim repack starts. A page whose reclaim repack gave back no chunk
(it freed no more chunks than it took) is not taken as a candidate again
until its entry is replaced by another repack or zeroed by a page command.
The block remembers eight such pages and forgets the oldest first. Reset
empties both lists.

An engine starts a reclaim repack only when no repack command is waiting,
the deferral and background queues are empty and no page with deferred
lines waits for an engine. A reclaim repack follows the Repack section as
a repack command does: it keeps chunks as given there, changes no data and
holds the page lock. One that ends for lack of chunks or on a write error
counts in ``REPACK_ABORTS`` and is not started again. A reclaim of a page
whose entry reads as poisoned ends at its first read, with the page
unchanged and nothing freed, and counts in ``REPACK_ABORTS``, as does one
whose fill fails (see Repack). A reclaim that the Repack section skips
because its layout needs at least as many chunks as the page holds counts
in neither ``REPACKS`` nor ``RECLAIMS``, and the page is treated as one
whose reclaim gave back no chunk.

Software sees reclaim only through ``FREE_COUNT`` and the counters. A
reclaim repack that swaps the entry counts in ``REPACKS`` and in
``RECLAIMS``, its beats count in ``XB_REPACK_RD`` and ``XB_REPACK_WR``, and
the chunks it frees in ``CHUNKS_FREED``. Errors are reported as for any
repack (the ``REPACK_ERR`` cause and the ``REPACK_RD`` and ``REPACK_WR``
log kinds). The ``LOW_WM`` cause is raised as before, and software may
discard pages while reclaim runs.

Errors
======

A host request that fails is answered on its own response only. A failed
read beat has RRESP SLVERR or DECERR and RDATA of no defined value, and
``s_axi_ruser`` is set only when the line is known to be corrupt. A write
burst's B carries DECERR if its lines lie at or above ``HOST_PAGES``, else
SLVERR if any of its lines failed, else OKAY. Lines of a burst that did
not fail are written normally.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Case
     - Host sees
     - Block state, registers and interrupt
   * - AxSIZE not 6, AxBURST 3, AxLEN above 3, any WRAP burst, FIXED
       with AxLEN above 0, or a burst crossing 4 KiB
     - SLVERR on every R beat (RLAST on beat AxLEN), or every W beat taken
       and B SLVERR, also when the page is at or above ``HOST_PAGES``
     - No memory access, no statistics beyond the transaction count
   * - Page at or above ``HOST_PAGES``
     - DECERR on every R beat, or B DECERR
     - No memory access
   * - Host data read gets an error response or poison
     - SLVERR on that line's beat only, RUSER = the poison bit from DRAM
     - ``DRAM_ERRORS``, log ``HOST_RD`` with the machine address
   * - Partial-write read gets an error response or poison
     - B SLVERR, the line unchanged
     - ``DRAM_ERRORS``, log ``RMW_RD``
   * - Metadata fill gets an error response or poison
     - SLVERR (RUSER 0) for every request waiting on the fill, written
       lines unchanged. A request whose op waits for an MSHR is not
       waiting on a fill (see Predicted counts).
     - No entry installed, so a later request fills again. ``DRAM_ERRORS``,
       log ``META_FILL`` with the page. A command skips the page.
   * - Host data write gets an error response
     - Nothing (B was sent). Every line stored in that machine block reads
       as undefined data until it is written again.
     - ``DRAM_ERRORS``, log ``HOST_WR`` with the address, cause
       ``HOST_WR_ERR``
   * - Metadata writeback gets an error response
     - Nothing. Lookups are served from the writeback buffer.
     - The newest version is written again until it gets OKAY.
       ``DRAM_ERRORS``, log ``META_WB``, cause ``META_WB_ERR``
   * - Stack spill gets an error response
     - Nothing
     - Pointers stay on chip, the stack top does not move, the spill is
       retried. ``DRAM_ERRORS``, log ``STACK_SPILL``, cause ``STACK_ERR``
   * - Stack refill gets an error response
     - Nothing
     - The beat is read once more. After a failed retry it is skipped: its
       16 pointers are never used, they are taken off ``FREE_COUNT`` and
       added to ``LOST_CHUNKS``. ``DRAM_ERRORS``, log ``STACK_REFILL``,
       causes ``STACK_ERR`` and, on the skip, ``CHUNKS_LOST``
   * - Initialization write gets an error response
     - Host port stays closed
     - See Reset and initialization. Log ``INIT_WR``, cause
       ``INIT_FAILED``
   * - Single-bit error in a tag or entry read from the arrays
     - Nothing
     - Corrected, the corrected word written back to the array,
       ``ECC_CORRECTED``. A clean entry whose corrected word finds the
       update buffer full is dropped and fetched again on demand instead.
   * - Double-bit error in a clean entry, or in the tag of a clean way
     - Nothing
     - The way is dropped and the entry fetched again on demand,
       ``ECC_UNCORRECTED``
   * - Double-bit error in a dirty entry
     - SLVERR with RUSER 1 on every read of the page, B SLVERR on every
       write (nothing written), until the page is zeroed
     - The entry's mode is set to 7 (poisoned) and it is kept dirty, so it
       is written back poisoned. ``ECC_UNCORRECTED``, log ``META_UNCORR``
       with the page, cause ``META_UNCORR``
   * - Entry filled from DRAM with mode 5, 6 or 7
     - As for a poisoned page
     - None
   * - Repack command on a poisoned page (mode 5 to 7)
     - Nothing. The page is not repacked and its entry is not written.
     - ``CMD_STATUS.ERROR``, log ``POISONED`` with the page. No cause
       beyond ``CMD_DONE``.
   * - Double-bit error in the tag of a dirty way
     - Data of any page may be wrong from then on
     - The way is dropped. ``STATUS.FATAL``, ``ECC_UNCORRECTED``, log
       ``FATAL_TAG`` with ``{bank, set, way}`` in ``ERR_ADDR_LO`` bits
       [11:10], [9:3] and [2:0], cause ``FATAL``. Only reset recovers.
       When one lookup finds such errors in several dirty ways of a set,
       every one of them is dropped and the log names the lowest way.
   * - Repack read gets an error response or poison
     - Nothing at first
     - The block is read once more. After a failed retry every line of
       that block is stored as the unreadable tag 6 and the repack goes
       on. ``DRAM_ERRORS`` per failed beat, log ``REPACK_RD`` and
       ``UNREADABLE`` with the page, the ``UNREADABLE`` counter once per
       line, cause ``REPACK_ERR``
   * - Read of an unreadable line (tag 6 or 7)
     - SLVERR with RUSER 1, until a full write of the line
     - None
   * - Repack write gets an error response
     - Nothing. The page keeps its old layout and data.
     - The entry is not swapped, the new chunks are freed, the repack is
       aborted (``REPACK_ABORTS``). ``DRAM_ERRORS``, log ``REPACK_WR``
       with the page, cause ``REPACK_ERR``

The error log keeps the first error after it was cleared. Every error
increments ``COUNT``, and every error after the first sets ``OVERFLOW``.
When several errors occur in one cycle, the lowest kind is kept. An error
in the cycle of a clear is kept in the new log. ``ERR_ADDR`` holds a
machine address for kinds 1 to 3 and 6 to 8, a page for kinds 4, 5, 9 and
11 to 15, and the way for kind 10.

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - Kind
     - Name
   * - 1
     - ``HOST_RD``
     - 9
     - ``META_UNCORR``
   * - 2
     - ``HOST_WR``
     - 10
     - ``FATAL_TAG``
   * - 3
     - ``RMW_RD``
     - 11
     - ``REPACK_RD``
   * - 4
     - ``META_FILL``
     - 12
     - ``REPACK_WR``
   * - 5
     - ``META_WB``
     - 13
     - ``CHUNKS_LOST``
   * - 6
     - ``STACK_SPILL``
     - 14
     - ``UNREADABLE``
   * - 7
     - ``STACK_REFILL``
     - 15
     - ``POISONED``
   * - 8
     - ``INIT_WR``
     -
     -

A chunk that is lost is neither free nor owned by a page. The ownership
invariant is that every pool chunk is free, owned by exactly one page, or
counted in ``LOST_CHUNKS``.

Statistics
==========

Every counter counts one kind of event exactly. Some counts depend on
timing (forwarding, hits and misses, repacks), so a transaction-level model
can predict them only within the bounds given under Predicted counts.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Event
   * - ``HOST_RD_TXNS``, ``HOST_WR_TXNS``
     - An AR or AW handshake on ``s_axi``
   * - ``HOST_RD_LINES``
     - A read line that passed the burst and host-size checks
   * - ``HOST_WR_LINES``
     - A write line that passed the burst and host-size checks
   * - ``PARTIAL_WRITES``
     - A counted write line whose strobes are not all set
   * - ``FWD_READS``
     - A read line answered from a pending write in the host port
   * - ``COMP_BYTES``
     - For each line placed by a host write (full or merged, deferrals
       included), when it is placed: 0 for a zero line, ``ceil(bits / 8)``
       of its encoding for a line of 1 to 7 buckets, 64 for a raw line
   * - ``COMP_LINES``
     - A line placed by a host write with a size of 1 to 7 buckets, when it
       is placed
   * - ``CHUNKS_ALLOC``, ``CHUNKS_FREED``
     - A pointer handed out by, or returned to, the allocator
   * - ``MAPPED_PAGES``
     - A level, not a sum: pages whose entry holds a nonzero pointer. It
       rises when an entry gets its first pointer and falls when it loses
       its last.
   * - ``INFLATIONS``, ``DEFERRALS``
     - A host write placed by rule 5 or rule 6
   * - ``REPACKS``, ``REPACK_ABORTS``
     - A repack that swapped the entry, or that ended with the page
       unchanged for lack of chunks, a write error, a poisoned entry or a
       failed fill (a skipped repack counts in neither)
   * - ``RECLAIMS``
     - A reclaim repack that swapped the entry
       (two when both engines finish in one cycle)
   * - ``META_HITS``, ``META_MISSES``
     - A host or command op at the tag lookup that finds its entry (in the
       arrays or the update buffer), or that does not find it and waits for
       its fill. Replays count again. An op whose entry is in the writeback
       buffer counts no miss. It waits while the entry is copied back into
       the arrays, and its replay counts the hit.
   * - ``META_FILLS``
     - An entry installed from DRAM (demand, prefetch or refetch)
   * - ``META_WRITEBACKS``
     - A metadata writeback that received OKAY
   * - ``XB_META_FILL``, ``XB_META_WB``
     - A metadata read or write beat issued on ``m_axi``, retries included
   * - ``XB_RMW_READ``
     - A partial-write read beat on ``m_axi``, counted at its R beat
   * - ``XB_ALLOC``
     - A stack spill or refill beat issued on ``m_axi``
   * - ``XB_REPACK_RD``, ``XB_REPACK_WR``
     - A repack read or write beat issued on ``m_axi``
   * - ``XB_INIT``
     - An initialization write beat issued on ``m_axi``
   * - ``ECC_CORRECTED``, ``ECC_UNCORRECTED``
     - A correctable, or an uncorrectable, error in a word of a tag or data
       array, counted once, when the block repairs the word, drops its way
       or poisons its entry. A read whose repair cannot be written yet (the
       update buffer is full, the bank's previous poisoned page is not yet
       logged, or the repair of another tag row is waiting) is retried and
       counts nothing, and the retry finds the error again.
   * - ``DRAM_ERRORS``
     - An R beat with RRESP not OKAY or RUSER set, or a B with BRESP not
       OKAY, on ``m_axi``
   * - ``UNREADABLE``
     - A line stored as tag 6 by a repack

Predicted counts
----------------

The values below hold at a quiet point, when no host request, repack or
page command is in flight. A model that applies the requests in the order
of Order and hazards and sees the memory's responses can predict the
exact counters. A write that a zero-page or discard command drops while it
waits for a chunk or for room is never placed, so it is not counted in
``COMP_BYTES``, ``COMP_LINES`` or ``DEFERRALS``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exact counter
     - Value at a quiet point
   * - ``HOST_RD_TXNS``, ``HOST_WR_TXNS``, ``HOST_RD_LINES``,
       ``HOST_WR_LINES``, ``PARTIAL_WRITES``
     - Given by the requests alone
   * - ``COMP_BYTES``, ``COMP_LINES``
     - Given by the encoding of each written line (a merged line as it
       stands after the merge) at its order point
   * - ``MAPPED_PAGES``
     - Pages whose entry holds a nonzero pointer
   * - ``CHUNKS_ALLOC - CHUNKS_FREED``
     - Chunks owned by pages, plus the pointers of zeroed or discarded
       poisoned pages, which are counted in ``LOST_CHUNKS`` and never freed
   * - ``XB_INIT``
     - ``HOST_PAGES`` after an initialization
   * - ``XB_META_FILL``, ``XB_META_WB``, ``XB_ALLOC``
     - Read beats of the metadata region, write beats of the metadata
       region less initialization, and beats of the stack region, as the
       memory sees them
   * - ``DRAM_ERRORS``
     - Error and poison responses that the memory gave

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Counter that depends on timing
     - Bound at a quiet point
   * - ``FWD_READS``
     - At most ``HOST_RD_LINES``
   * - ``META_HITS``, ``META_MISSES``
     - Every op that completes counts at least one hit. An op is a read
       line that is not forwarded, a full write line, the read and the
       write of a partial write (also where the old line is a zero line and
       no memory read follows), and a page of a command. The repack
       engines' own lookups and prefetches count in neither.
   * - ``META_FILLS``
     - At most ``XB_META_FILL``
   * - ``META_WRITEBACKS``
     - At most ``XB_META_WB``
   * - ``XB_RMW_READ``
     - At most ``PARTIAL_WRITES``
   * - ``INFLATIONS``, ``DEFERRALS``
     - Their sum is at most ``HOST_WR_LINES``
   * - ``CHUNKS_ALLOC``, ``CHUNKS_FREED``
     - Their difference is exact (above)
   * - ``REPACKS``, ``REPACK_ABORTS``, ``RECLAIMS``, ``XB_REPACK_RD``,
       ``XB_REPACK_WR``, ``UNREADABLE``
     - 0 when no write was deferred, no page reached
       ``REPACK.INFL_THRESHOLD``, no repack command ran and the pool was
       never low
   * - ``ECC_CORRECTED``, ``ECC_UNCORRECTED``
     - 0 when no error was injected and the arrays hold none. An injected
       error counts at most once, and exactly once when its entry or tag
       is read after the injection and before the word is written again

With one host request at a time and the block otherwise idle, an op whose
entry is cached counts one hit. An op whose entry is not cached counts one
miss and, after the fill, one hit. An op that is retried at the lookup,
for example while an update of its entry is written to the arrays, counts
its hit or miss again. An op that misses while no free MSHR is set aside
for its metadata bank (page bits [1:0]), or while older ops of that bank
wait for one, waits until an MSHR is kept for it and then looks its entry
up again. That lookup takes the kept MSHR unless the entry is now cached or
being filled. The refused lookup counts as neither a hit nor a miss. The
ops of one bank are served in the order in which they were refused, and
ops of different banks may pass each other. At most four MSHRs are kept
for the woken ops of a bank at a time. The block sets at most one free
MSHR aside a cycle. While a bank has waiting ops and fewer than four
kept MSHRs, at least one of every four goes to that bank, unless one set
aside for it already waits for its next op. An op refused
with j ops of its bank ahead of it is therefore woken after at most
4(j + 1) MSHRs have been set aside in such cycles after its refusal.

A request whose op waits for an MSHR does not wait on a fill, so a fill of
its page that fails meanwhile does not end it, even when that fill opens
after the op is woken. The op makes its own lookup, and the request meets
a failed fill only through the fill that this lookup starts or joins.

Prefetches start only for a stream. A host read, partial-write read or
write that hits line 0 of page P may start a prefetch of the entry of page
P + 3 when the upper half (lines 32 to 63) of page P - 1 was looked up
recently. One that hits line 32 of page P may start prefetches of pages
P + 2 and P + 3 when the lower half of page P was looked up recently. Recently means
that the page is among the last four different pages that host reads and
writes looked up in its metadata bank (page bits [1:0]), so a page looked
up again is the most recent one. The prefetched page must
be below ``HOST_PAGES``, and its entry must be neither cached nor being
filled. Random traffic therefore starts almost no prefetch. A prefetch is
a hint that the block may drop, and it counts in ``META_FILLS`` and
``XB_META_FILL`` only. A prefetch whose page is in the writeback buffer
copies the entry back into the arrays and counts in neither.

The compression figures follow the definitions in "A Space-Efficient
Virtual Memory Organization for On-Chip Compressed Caches" (section 3,
Performance evaluations): CR is compressed data over original data, IFR
is internal fragmentation over original data, ECR is their sum, that is,
physical memory used over logical memory provided, and MER is
``1 / ECR - 1``. Over an image written once, line by line, into zeroed
pages, they are formed from the counters as:

.. list-table::
   :header-rows: 1

   * - Figure
     - Formula
   * - CR
     - ``COMP_BYTES / (64 * HOST_WR_LINES)``
   * - ECR
     - ``512 * (CHUNKS_ALLOC - CHUNKS_FREED) / (64 * HOST_WR_LINES)``
   * - IFR
     - ``ECR - CR``
   * - MER
     - ``1 / ECR - 1``

IFR thus covers bucket rounding, block ends, chunk ends, dead slots and
inflation blocks. The metadata table is not counted. For any other
traffic the same formulas over the differences of two counter readings
give averages over the written data.

Metadata traffic is the metadata beats per host AXI transaction,
``(XB_META_FILL + XB_META_WB) / (HOST_RD_TXNS + HOST_WR_TXNS)``. Extra
memory traffic is the memory beats beyond one per host line,
``(XB_META_FILL + XB_META_WB + XB_RMW_READ + XB_ALLOC + XB_REPACK_RD +
XB_REPACK_WR) / (HOST_RD_LINES + HOST_WR_LINES)``, and each term gives the
share of its cause. Initialization beats are reported on their own.
