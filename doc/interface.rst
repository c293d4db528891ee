Interface specification
=======================

Scorpius-CABAC is seen from outside through one AXI4 manager port, one APB4
subordinate port, one level interrupt, one clock and one active-low reset.
Firmware places frame descriptors in a four-entry ring in the register space,
rings a doorbell, and receives a completion record in memory and an interrupt
for every frame. Every number in this document is normative. Where a value
depends on the build, both builds are given.

Parameters and builds
---------------------

============== =============== ============== ==========================================
Parameter      Large build     Small build    Meaning
============== =============== ============== ==========================================
``NUM_LANES``  8               2              encoder lanes, and as many decoder lanes
``AXI_DATA_W`` 256             128            AXI data width in bits
============== =============== ============== ==========================================

Everything else is common to both builds: 40-bit AXI addresses, 4-bit AXI IDs,
16 reads outstanding, 16-beat bursts, a 13-bit APB address and 32-bit APB data.
A frame gives the same stream, record and coefficient output on both builds.

Ports
-----

=================== ====== ============== ==============================================
Port                Dir    Width          Description
=================== ====== ============== ==============================================
``clk_i``           in     1              clock, 360 MHz target
``rst_ni``          in     1              asynchronous active-low reset
``apb_psel_i``      in     1              APB select
``apb_penable_i``   in     1              APB enable
``apb_pwrite_i``    in     1              APB write
``apb_paddr_i``     in     13             APB byte address
``apb_pwdata_i``    in     32             APB write data
``apb_pstrb_i``     in     4              APB write strobes
``apb_pprot_i``     in     3              APB protection, ignored
``apb_prdata_o``    out    32             APB read data
``apb_pready_o``    out    1              APB ready
``apb_pslverr_o``   out    1              APB error
``irq_o``           out    1              level interrupt
``axi_aw*``         out/in AXI4           write address channel
``axi_w*``          out/in AXI4           write data channel
``axi_b*``          in/out AXI4           write response channel
``axi_ar*``         out/in AXI4           read address channel
``axi_r*``          in/out AXI4           read data channel
=================== ====== ============== ==============================================

The AXI channel signals are ``axi_awvalid_o``, ``axi_awready_i``,
``axi_awid_o[3:0]``, ``axi_awaddr_o[39:0]``, ``axi_awlen_o[7:0]``,
``axi_awsize_o[2:0]``, ``axi_awburst_o[1:0]``, ``axi_awlock_o``,
``axi_awcache_o[3:0]``, ``axi_awprot_o[2:0]``, ``axi_awqos_o[3:0]``,
``axi_wvalid_o``, ``axi_wready_i``, ``axi_wdata_o``, ``axi_wstrb_o``,
``axi_wlast_o``, ``axi_bvalid_i``, ``axi_bready_o``, ``axi_bid_i[3:0]``,
``axi_bresp_i[1:0]``, ``axi_arvalid_o``, ``axi_arready_i``, ``axi_arid_o[3:0]``,
``axi_araddr_o[39:0]``, ``axi_arlen_o[7:0]``, ``axi_arsize_o[2:0]``,
``axi_arburst_o[1:0]``, ``axi_arlock_o``, ``axi_arcache_o[3:0]``,
``axi_arprot_o[2:0]``, ``axi_arqos_o[3:0]``, ``axi_rvalid_i``, ``axi_rready_o``,
``axi_rid_i[3:0]``, ``axi_rdata_i``, ``axi_rresp_i[1:0]`` and ``axi_rlast_i``.

AXI use
~~~~~~~

Every burst is INCR with the full bus width as its size, at most 16 beats long,
and never crosses a 16-beat boundary, so it never crosses 4 KB. Burst addresses
are aligned to the bus width. ``AxLOCK``, ``AxCACHE``, ``AxPROT`` and ``AxQOS``
are driven to zero, except ``AxCACHE`` which is ``4'b0011``.

Reads use IDs 0 to 15, one per read slot, and at most 16 reads are outstanding.
``RREADY`` is high in every cycle from the second cycle after the internal reset
releases, before which nothing can be outstanding. Read data may return out of order
across IDs and interleaved between bursts.

Writes use ID 0. Write data of one burst is never interleaved with another, and
``WVALID`` for a burst is raised only after its address has been issued. ``WSTRB``
marks the bytes written in a partial first or last beat. ``BREADY`` is high from
the second cycle after the internal reset releases. An ``RRESP`` or ``BRESP`` other than OKAY is an error
for the tile or frame that owns the transfer (see Errors).

Reset
-----

``rst_ni`` is asynchronous on assertion and is synchronized inside the block on
release. While the internal reset is asserted every AXI valid and ready output
and ``apb_pready_o`` are low, so no port accepts a transfer. Reset clears the
ring slot words to 0, the producer, consumer and completion indexes, interrupt
status and enables, and abandons the frame in flight. The context-init table
banks and their identifiers are not cleared, and their content after a reset
that hit in the middle of an APB write to them is undefined.

Two cycles after ``rst_ni`` rises, the internal reset releases. From the first
cycle after that, the APB port accepts every access, and the AXI port is idle
until a doorbell starts a frame. An APB access that begins while the internal
reset is asserted is held (``PREADY`` low) and completes normally after release.

Reset abandons every outstanding AXI transaction. The AXI subordinate attached
to this port must be reset with the block and must drop every outstanding
transaction before reset is released. A read response or write response that
arrives after reset for a transaction issued before it is outside this
specification.

Register map
------------

All registers are 32 bits wide and are accessed with 32-bit transfers. Partial
strobes on a register write are applied bytewise. Accesses take one wait state,
except table reads, which take one to three. A write takes effect at the clock
edge that ends the first cycle of its access phase, one edge before the edge at
which ``PREADY`` completes it. An access to an unmapped address
completes with ``PSLVERR`` and no effect. A write to a read-only register has no
effect and no error.

============= ================ ====== ===================================================
Offset        Name             Access Description
============= ================ ====== ===================================================
0x000         ``ID``           RO     ``0x53430100``
0x004         ``CONFIG``       RO     [7:0] lanes, [15:8] AXI bytes per beat
0x008         ``STATUS``       RO     [0] busy, [1] direction of the active frame,
                                      [5:2] last decode check code, [8:6] ring fill
0x010         ``RING_PROD``    RO     [2:0] producer index
0x014         ``RING_CONS``    RO     [2:0] consumer index
0x018         ``DOORBELL``     WO     reads as 0, and any write, whatever its data and
                                      strobes, submits the slot at the producer index
0x01C         ``COMPLETE``     RO     [31:0] frames completed since reset
0x020         ``IRQ_STATUS``   W1C    [0] frame done, [1] frame error, [2] descriptor error
0x024         ``IRQ_ENABLE``   RW     [2:0] as ``IRQ_STATUS``, [31:3] read as 0
0x028         ``LAST_STATUS``  RO     [15:0] frame status of the last completed frame
0x02C         ``LAST_BYTES``   RO     bytes written by the last completed frame, 0 after
                                      a descriptor error
0x030         ``TABLE_ID0``    RW     identifier of table bank 0
0x034         ``TABLE_ID1``    RW     identifier of table bank 1
0x100-0x1FF   ``RING[s][w]``   RW     ring slot ``s`` word ``w`` at 0x100 + 64 s + 4 w
0x1000-0x17FF ``TABLE0[i]``    RW     table bank 0 entry ``i`` at 0x1000 + 4 i
0x1800-0x1FFF ``TABLE1[i]``    RW     table bank 1 entry ``i`` at 0x1800 + 4 i
============= ================ ====== ===================================================

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``. Writing 1 to a bit of
``IRQ_STATUS`` clears it. A status bit that is set and cleared in the same cycle
stays set.

Ring
~~~~

The producer and consumer indexes count modulo 8. Slot ``s`` of an index ``i``
is ``i mod 4``. The ring holds ``RING_PROD - RING_CONS`` (mod 8) pending
descriptors, at most four. A slot is pending from the doorbell that submits it
until the engine takes it, which advances ``RING_CONS``.

Firmware writes the descriptor into the slot at ``RING_PROD mod 4`` and writes
``DOORBELL``. The doorbell with four descriptors pending completes with
``PSLVERR`` and changes nothing. A write to a word of a pending slot completes
with ``PSLVERR`` and leaves the word unchanged. Reads of every slot are allowed.

When no frame is active and a descriptor is pending, the engine takes the oldest
one in the next cycle, validates it, and latches it as the active frame. A
descriptor that fails validation completes at once: no record is written,
``LAST_STATUS`` gets the descriptor error, ``COMPLETE`` advances and only
``IRQ_STATUS[2]`` is set.

Table banks
~~~~~~~~~~~

Each table bank holds 512 context-init entries (see the coding specification)
and has a 32-bit identifier. A bank is busy while the active frame names it or
any pending descriptor names it, in either direction. A write to a busy bank's
entries or to its identifier completes with ``PSLVERR`` and leaves the bank
unchanged. Reads are always allowed. A bank stops being busy in the cycle after
``COMPLETE`` advances for the last frame that names it.

Descriptors
-----------

A descriptor is 16 words. Unused and reserved fields must be zero and are not
checked.

===== ================= ==========================================================
Word  Name              Content
===== ================= ==========================================================
0     ``CTRL``          [0] direction (0 encode, 1 decode), [1] table bank,
                        [3:2] chroma format (0 4:0:0, 1 4:2:0, 2 4:2:2, 3 4:4:4),
                        [5:4] quantizer (0 uniform, 1 sign hiding, 2 TCQ,
                        3 lossless), [6] scaling lists on, [7] transform
                        skip on, [12:8] bit depth, [21:16] initial QP,
                        [27:24] lossless Rice parameter
1     ``SIZE``          [15:0] width, [31:16] height, in samples
2     ``TILES``         [7:0] tile columns, [15:8] tile rows
3     ``BUDGET``        frame budget in bits
4-5   ``COEF_BASE``     coefficient buffer address, low word then high 8 bits
6-7   ``STREAM_BASE``   stream buffer address
8-9   ``SCALING_BASE``  scaling matrices address (encode)
10-11 ``RECORD_BASE``   completion record address
12    ``STREAM_SIZE``   stream buffer size in bytes (decode)
13    ``COEF_SIZE``     coefficient buffer size in bytes (decode)
14-15 ``CAP_TABLE``     per-tile cap table address (encode), zero for equal caps
===== ================= ==========================================================

A decode descriptor uses only ``CTRL[1:0]``, the four addresses except
``SCALING_BASE``, and both sizes. Every other parameter of a decode frame comes
from the frame header.

Validation of an encode descriptor fails, with a descriptor error, when the
bit depth is outside 8 to 16, the initial QP exceeds 63, width or height is
zero, the tile count (columns times rows) is 0 or above 64, or an address,
``CAP_TABLE`` included, is not a multiple of 32. With transform skip on or the
lossless quantizer it also fails when the bit depth is 16, because a residual
sample of 16-bit video does not fit the signed 16-bit storage, or when the
content version of the named bank's identifier (bits [11:8], see the coding
specification) is 0, because such a table has no transform-skip contexts. With
the lossless quantizer it also fails when the initial QP is not 4 or the
lossless Rice parameter is outside 1 to 8. Validation of a decode descriptor
fails when an address is not a multiple of 32 or the stream size is below the
frame header size (2,304 bytes).

A lossless frame (quantizer 3) codes every block as a transform-skip block at
QP 4, where the decoder gives back exactly the samples of the coefficient
buffer. It uses the transform-skip syntax whatever ``CTRL[7]`` says. When a
tile cannot stay inside its slot losslessly, its rate control raises the QP
of later blocks and the tile is marked lossy in its status (bit 7). The
scaling-list enable does not change the coding of a lossless frame, although
the matrices are still read, checked and written to the header. The lossless
Rice parameter is ignored in other quantizer modes, and ``CAP_TABLE`` is
ignored by a decode descriptor.

Coefficient buffer
------------------

The coefficient buffer is what the forward transform engine writes and what the
decoder writes back. It begins with a tile directory of one 16-byte entry per
tile, in tile order. All fields are little-endian.

====== ===== ========================================================
Offset Size  Field
====== ===== ========================================================
0      4     data offset of the tile from the buffer start, multiple of 8
4      4     data bytes of the tile
8      4     block count of the tile
12     4     stored coefficient count of the tile
====== ===== ========================================================

A tile's data is a packed run of blocks. Each block is an 8-byte header and its
stored coefficients as signed 16-bit little-endian values in raster order
(row by row, x fastest).

====== ===== ========================================================
Offset Size  Field
====== ===== ========================================================
0      1     log2 width, 2 to 6
1      1     log2 height, 2 to 6
2      1     component, 0 (Y), 1 (Cb), 2 (Cr)
3      1     flags: [0] row start, [1] transform skip, others zero
4      2     stored coefficient count
6      2     zero
====== ===== ========================================================

A dimension of 64 stores only its first 32 rows or columns. The stored
coefficient count is therefore ``min(W,32) * min(H,32)``, at least 16, and a
block occupies ``8 + 2 * stored`` bytes. A transform-skip block (flags bit 1)
holds residual samples instead of coefficients. Both of its dimensions are 4
to 32, so every one of its ``W * H`` samples is stored. Coefficients outside the stored region
are zero by definition (the zero-out rule of *Quantization and Entropy Coding in
the Versatile Video Coding (VVC) Standard*, section III-B).

A block header is bad when a log2 dimension is outside 2 to 6, the component is
above 2 or is not 0 in a 4:0:0 frame, a flag bit other than bits 0 and 1 is
set, the stored count differs from the count given by the shape, or flags bit
1 is set with a log2 dimension of 6 or in a frame that is neither lossless
nor has transform skip on. In a lossless frame a block header is also bad when
flags bit 1 is clear. A directory entry is
inconsistent when its block count is reached before its data bytes are used,
or its data bytes end inside a block.

The decoder writes the directory at the start of the buffer and tile ``t``'s data
at offset ``16 T + sum over i < t of decoded bytes of tile i``, where ``T`` is the
tile count and the decoded bytes come from the stream index. Its directory
entries give the blocks, bytes and coefficients actually written. Each block
header it writes carries the row start of the decoded block, and flags bit 1
set exactly when the block was coded with ``ts_flag = 1`` and has a nonzero
level. A block with no nonzero level, escaped blocks of the tail escape and a
transform-skip block whose coded levels are all zero included, is written with
bit 1 clear, because its residual is zero either way. In a lossless frame
every block header the decoder writes has bit 1 set, zero and escaped blocks
included, so that the decoded buffer can be encoded losslessly again.

Scaling matrices
----------------

At ``SCALING_BASE`` lie three 8x8 matrices of 8-bit weights, for Y, Cb and Cr in
that order, each in raster order (192 bytes). With scaling lists off, every
weight is 16. Encode setup fails with a setup check error when a weight is 0.

Stream buffer
-------------

The stream begins with a frame header of 2,304 bytes, made of a 64-byte fixed
part, the scaling matrices and a 64-entry tile index.

====== ===== ========================================================
Offset Size  Field
====== ===== ========================================================
0      4     magic ``0x43504353``
4      2     version: 1, 2 with transform skip on, 3 lossless
6      2     header bytes, 2,304
8      2     width
10     2     height
12     1     chroma format
13     1     bit depth
14     1     quantizer
15     1     scaling lists on
16     1     initial QP
17     1     tile columns
18     1     tile rows
19     1     tile count
20     4     table identifier of the bank used
24     4     frame budget in bits
28     4     tile cap in bytes, 0 with a cap table
32     4     bytes written, header included
36     1     transform-skip syntax, 1 with version 2 or 3, else 0
37     1     lossless Rice parameter, 1 to 8 with version 3, else 0
38     26    zero
64     192   scaling matrices as above (weights 16 when off)
256    2048  tile index, 64 entries of 32 bytes, unused entries zero
====== ===== ========================================================

A tile index entry holds:

====== ===== ========================================================
Offset Size  Field
====== ===== ========================================================
0      4     slot offset from the stream start
4      4     tile bytes, the substream length without its prefix
8      4     block count coded
12     4     decoded bytes, the tile's data bytes in the coefficient buffer
16     1     first QP
17     1     final QP
18     1     tile status
19     1     zero
20     4     blocks sent through the tail escape
24     8     zero
====== ===== ========================================================

Tile ``t`` owns a slot of ``cap`` bytes at offset ``2304 + t * cap``, where
``cap = floor((budget / 8 - 2304) / T)`` rounded down to a multiple of 32,
unless the descriptor names a cap table. A slot
begins with a 4-byte little-endian tile length and holds the tile's substream
after it. The tile length plus 4 never exceeds ``cap``. The decoder takes each
tile's length from the index and does not read the slot's length word. Bytes
written is the header size plus the sum of ``4 + tile bytes`` over all tiles.
Bytes of a slot past its tile's length are not written. The frame header is
written after every slot write has its response, so the tile status in its
index holds every slot write error.

Encode setup fails with a budget error when ``cap`` is below 64 bytes, or when for
any tile ``8 * (cap - 4) < 32 + 8 * blocks``, that is when the slot cannot hold
the escape cost and one raw header for every block of the tile.

Per-tile caps
~~~~~~~~~~~~~

When ``CAP_TABLE`` is not zero, it holds ``T`` little-endian 32-bit words,
word ``t`` the cap ``cap(t)`` of tile ``t`` in bytes, read once at encode setup
after the directory. Tile ``t`` then owns ``cap(t)`` bytes at offset
``2304 + cap(0) + ... + cap(t - 1)``, and its rate control and cap check use
``cap(t)``. Every quantizer mode takes a cap table. The decoder does not
change, since the index carries every slot offset. Setup fails with a budget
error when any ``cap(t)`` is not a multiple of 32, is below 64 bytes or fails
``8 * (cap(t) - 4) >= 32 + 8 * blocks(t)``, or when ``budget / 8`` (rounded
down) is below ``2304 + cap(0) + ... + cap(T - 1)``, the sum taken without
overflow. A read error on the table is a setup read error, and the caps are
then not checked, so no budget error is reported with it. Firmware can size
the caps from the tile bytes of the previous frame's record.

Decode setup checks, in this order, and refuses the frame with a setup check
error and the first failing code in ``STATUS``:

======================= ===========================================================
Code                    Check
======================= ===========================================================
1 magic                 magic, version 1, 2 or 3, and header bytes as above
2 field range           chroma, bit depth 8 to 16, quantizer 0 to 3, QP 0 to 63,
                        tile count 1 to 64 and equal to columns times rows,
                        every first and final QP 0 to 63, every decoded byte
                        count a multiple of 8, the transform-skip byte 1
                        exactly with version 2 or 3 and then a bit depth
                        below 16, quantizer 3 exactly with version 3, and
                        with version 3 an initial QP of 4 and a Rice
                        parameter of 1 to 8, else a Rice byte of 0
3 table identifier      the header's identifier equals that of the named bank,
                        and with version 2 or 3 its content version (bits
                        [11:8]) is not 0
4 slot range            every slot offset, plus 4, plus its tile bytes, is at most
                        the stream size, and slot offsets are at least 2,304
5 coefficient size      ``16 T`` plus the sum of decoded bytes, in 40 bits, is at
                        most the coefficient buffer size
6 weight                no scaling weight is 0 when scaling lists are on
======================= ===========================================================

Completion record
-----------------

The record is 544 bytes at ``RECORD_BASE``, written after every data write of the
frame has its response, and after the stream header (encode) or the tile
directory (decode) has its response.

====== ===== ========================================================
Offset Size  Field
====== ===== ========================================================
0      2     frame status
2      2     zero
4      4     bytes written
8      4     blocks sent through the tail escape, all tiles
12     1     tile count
13     1     ring index of the descriptor
14     1     direction
15     17    zero
32     512   64 tile entries of 8 bytes
====== ===== ========================================================

A record tile entry holds the tile bytes (encode) or the decoded bytes written
(decode) in 4 bytes, the final QP, the tile status and two zero bytes. Entries
beyond the tile count are zero.

On decode, bytes written is ``16 T`` plus the data bytes written.

The record's frame status equals the frame's ``LAST_STATUS``, write errors of
the stream header or tile directory included, unless a write of the record
itself fails. Such an error cannot be recorded, and is seen in ``LAST_STATUS``
and ``IRQ_STATUS[1]`` only.

Status
------

Tile status bits: [0] read error, [1] bad block header, [2] inconsistent
directory entry, [3] decode error, [4] cap overflow, [5] tail escape used,
[6] write error, [7] lossy tile. The decoder sets bit [5] when it meets a
tail escape. On encode a tile's final QP is the QP of its last block coded
before any escape, or its start QP when it has none. On decode it is the QP
of the last block written, or the start QP when none is.

Bit [7] is set only in a lossless frame, on a tile in which a block was coded
with a QP above 4 or the tail escape was used. The encoder sets it from the
blocks it codes, and the decoder from the block QPs of the blocks it writes
and the tail flag it decodes, so a block stopped by a decode error does not
count. It is a status, not an error. A tile ended early by an input error or
a decode error is not exact past its last good block, whatever bit [7] says.

Frame status bits: [0] descriptor error, [1] budget error, [2] setup read error,
[3] setup check error, [4] write error, [5] some tile has an error bit ([0] to
[4] or [6]); bits [15:8] are the OR of every tile status.

A frame of either direction that passes validation completes with
``IRQ_STATUS[0]``, and also ``IRQ_STATUS[1]`` when its frame status has any
bit other than [13] (tail escape) and [15] (lossy tile) set. A write error
without a tile to blame sets frame status bit [4] only.

Errors
------

A descriptor error completes the descriptor without a record (see Ring). A
budget, setup read or setup check error ends the frame before any tile runs,
and the record is written with a tile count of 0 and zero tile entries.

A read error, bad block header or inconsistent directory entry ends the encoder
tile after the last good block. The substream is terminated normally and the
index gives the blocks coded, their decoded bytes and the status. No tail escape
is used for an input error.

A decode error stops the decoder tile. The blocks written before it stay, the
directory entry gives them, and the lane takes the next tile. The decoder never
writes outside the tile's region of ``decoded bytes``.

A write error sets frame status bit [4] on either direction, and also the
write-error bit of the tile that owns the write, when there is one. The frame
runs to completion.

Meeting requests
----------------

================================================ ====================================================
Case                                             Outcome
================================================ ====================================================
APB write to a busy table bank or its identifier ``PSLVERR``, no change
doorbell with four descriptors pending           ``PSLVERR``, no change
write to a pending ring slot                     ``PSLVERR``, no change
doorbell in the cycle the engine takes a slot    both take effect
two lanes finishing in the same cycle            both reports are kept, the index stays in tile order
a lane report and a new dispatch in one cycle    both take effect, the report frees the lane after
                                                 its reads have drained
APB read of a table during a lane's table copy   the read waits until the copy ends
W1C of a status bit in the cycle it is set       the bit stays set
reads and writes to one AXI address              order is free; buffers must not overlap
================================================ ====================================================
