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
     - DRAM write ID, one per outstanding transaction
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
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 38, 8, 3, 2
     - DRAM read address, single 64-byte beat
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
     - Base-delta, 64-bit words, 4-byte deltas
     - 331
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
     - 64-bit words (tags 1 to 3)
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

Uniform mode puts line ``i`` at cursor ``i * B``.

Inflation block ``k`` is block ``63 - k`` (block ``7 - k`` of chunk 7). A
line with code ``9 + k`` is stored raw there, whatever the mode.

Write placement
---------------

A write of line ``i`` with new size ``n`` (0 to 8 buckets) is placed by the
first rule that applies:

1. Zero into no slot. ``n = 0`` and line ``i`` has code 0: nothing is
   written. In a uniform page a zero line also sets the code to 0 and writes
   nothing.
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
   raw into block ``63 - k``, ``dead[k]`` takes its old slot size (0 for a
   code-0 line) and its code becomes ``9 + k``. Chunk 7 is taken from the
   allocator if its pointer is 0.
6. Deferral. The line is placed in the reallocation buffer and the page is
   queued for a repack. Reads and writes of the line are served by the
   buffer until the repack writes the page.

A write that needs a new chunk when none can be had waits, and is not
counted as written until it is placed.
