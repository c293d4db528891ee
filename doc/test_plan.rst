Test plan
=========

Scorpius-CABAC is verified at its ports. The top-level testbench in
``dv/tb`` acts as firmware on the APB port, as memory on the AXI port and as
the forward and inverse transform engines, whose data it writes and reads in
that memory. Every frame it submits is also run through the C reference model
in ``dv/model`` over DPI, and the testbench compares the design's results with
the model's:

- every byte of the stream, index and completion record of an encode frame;
- the levels of every block leaving the encoder's quantizer;
- every dequantized coefficient and record of a decode frame, and the levels
  after decoding a stream that the design itself encoded;
- the register values and interrupts that firmware reads.

The memory model answers with a random latency of 1 to 150 cycles and random
ready and gap patterns, returns the read bursts of different IDs interleaved,
and can answer a chosen address range with an error. It checks that every
byte written lies in a region that the frame's descriptor names. A test can
also make it hold write data off in long stretches and delay write responses,
so that the lanes read far ahead of their output. Concurrent
assertions in the RTL check handshakes, FIFOs and invariants in every run.

Tests are tasks of the testbench selected with ``+test=NAME`` and are listed
with their seeds in ``dv/tests/cases/regression.txt``. They run on both
shipped builds (eight lanes on a 256-bit bus and two lanes on a 128-bit bus),
some from a random start state, a subset on the large build with the RAM
macros' models (``dv/tests/cases/macro.txt``), and a subset on the second
simulator. The units with the hardest arithmetic also have testbenches of
their own in ``dv/unit``. ``make regression`` runs all of them and
``make test`` the CI list (Continuous integration), as the README describes.

Features and tests
------------------

==================================== =====================================================
Feature                              Top-level tests
==================================== =====================================================
Encode and decode of whole frames    ``smoke``, ``enc_frames``, ``dec_frames``,
with random parameters               ``enc_dec``, ``enc_tcq_frames``, ``enc_tcq_dec``
Every block shape from 4x4 to 64x64  ``enc_sweep``, ``dec_cases``, ``rate_escape_mid``,
                                     ``enc_tcq_sweep_shapes``
Bit depths 8 to 16, QP 0 to 63,      ``enc_sweep``, ``enc_tcq_sweep_qps``,
chroma formats, scaling lists        ``enc_tcq_sweep_depth16``, ``enc_frames``
Uniform, sign-hiding and TCQ         ``enc_sweep``, ``enc_cases``,
quantizers                           ``enc_tcq_sweep_cases``, ``enc_tcq_rate``
Coder corner cases (carry through    ``enc_cases``
0xFF runs, budget out in mid-group,
sign hiding at distance 3 and 4,
level clamp)
Dequantizer clip and decoder shapes  ``dec_cases``
1 to 64 tiles, lanes kept busy       ``enc_sweep``, ``enc_frames``, ``throughput``
Rate control, high-water rise, QP    ``enc_rate``, ``rate_high_water``, ``rate_qp_max``,
at 63 and at 0                       ``rate_qp_min``, ``rate_random``, ``rate_example``,
                                     ``rate_on_track``
Cap check at the retirement of       ``rate_escape_first``, ``rate_escape_mid``,
block ``k - 4`` and tail escape      ``rate_cap_edge``, ``lag_cap_edge``,
                                     ``lag_cap_wait``
Retirement lag of 4 to 8 blocks in   ``lag_rate_mixed``, ``lag_cap_edge``,
rate control and the trellis, held   ``rate_cap_edge``, ``throughput_small``
by its floor, and tail escapes at
lag 8 in runs of 4x4 blocks
Descriptor ring and its errors       ``ring``, ``desc_errors``
Setup checks of encode and decode    ``enc_setup``, ``dec_setup``, ``dec_cases``
Malformed decode streams             ``dec_corrupt``, ``dec_tile_start``,
                                     ``dec_stream_errors``, ``dec_byte_count``,
                                     ``dec_index_unaligned``,
                                     ``dec_escape_byte_count``,
                                     ``dec_shape_overrun``,
                                     ``dec_abort_in_flight``
Context table banks                  ``busy_bank``
Table writes completed just before   ``table_write_reset``
reset
AXI error responses                  ``axi_errors``, ``dec_axi_errors``,
                                     ``tile_start_read_error``,
                                     ``enc_copy_read_error``,
                                     ``tile_write_error``,
                                     ``escape_read_error``,
                                     ``cap_read_error``,
                                     ``dec_read_error_timing``,
                                     ``dec_error_order``,
                                     ``dec_error_sweep``
Write errors on the stream header    ``record_write_error``
and the tile directory
Reset in mid-traffic, APB around     ``reset_mid``, ``reset_sweep``, ``apb_reset``
reset
Requests that meet in one cycle      ``reg_races``, ``reg_w1c_race``,
(doorbell and take, W1C and set,     ``report_together``
table read and table copy, lanes of
one direction reporting together)
Small blocks back to back            ``enc_fast_blocks``
Quantizer group map wrapping within  ``enc_map_wrap``
and across tiles, with the output
held off and small blocks queued,
for each quantizer
Throughput targets                   ``throughput``, ``throughput_tcq``,
                                     ``throughput_small``
Transform-skip overlay frames of     ``ts_enc_frames``, ``ts_enc_dec``, ``ts_dec_frames``,
every quantizer and chroma format    ``ts_dec_crafted``
Every transform-skip shape, 4x4 to   ``ts_shapes``, ``ts_dec_crafted``
32x32
Transform-skip budget out in         ``ts_budget_mid``
mid-group
Tail escape among transform-skip     ``ts_escape``
blocks, in each quantizer mode
Bit depth 15 at QP 0 to 4 and 63     ``ts_depth15``
Transform-skip enable, header        ``ts_desc_errors``, ``ts_bad_header``,
version 2, flagged bad headers and   ``ts_dec_version``
decode setup checks
Transform-skip template across       ``ts_left_neighbour``
groups
Transform-skip bit bound over coded  ``ts_title_card``
groups on a sparse title card
Malformed transform-skip substreams  ``ts_dec_corrupt``
Table reload and reset with overlay  ``ts_busy_bank``, ``ts_reset_mid``
frames
Transform-skip rates                 ``ts_throughput``, ``ts_dec_bin_rate``,
                                     ``ts_tcq_rate``
Lossless frames: shapes, bit         ``ll_shapes``, ``ll_full_depth``, ``ll_rice_escape``,
depths 8 and 15, Rice parameters,    ``ll_reencode``, ``ll_back_to_back``,
exact decode and encode again        ``ll_reset_mid``
Lossless refusals, bad headers and   ``ll_refused``, ``ll_bad_block``,
version 3 checks                     ``ll_dec_corrupt``
Per-tile cap tables                  ``cap_table_lossy``, ``cap_table_bad``,
                                     ``ll_caps_lossy``, ``ll_cap_table_bad``
Lossless rate control: fallback to   ``ll_fallback``, ``ll_lossy_escape``
QP 4, lossy and escaped tiles
Per-tile caps on uneven tiles        ``ll_uneven``, ``ll_cap_share``
Rice parameter per block QP          ``ll_degrade``
Reserve of rate control, row-start   ``rate_reserve_edge``, ``rate_qp4_margin``,
margin from QP 4 and the second      ``ll_cap_edge``, ``ll_cap_share``,
form of the lossless cap check       ``ts_title_qp``
Lossless rates                       ``throughput_lossless``
==================================== =====================================================

The slot placement of cap table frames is also proved: ``make formal`` runs the
packer tasks ``order_caps`` and ``content_caps``, and the cap table tests
check the same rules with the packer's assertions.

Throughput
----------

The ``throughput`` test encodes and then decodes one frame of one tile per
lane, so that every lane is busy at once. Each tile holds 64 dense blocks at
QP 4, 10 bits and 4:2:2, and the memory answers every read after exactly 150
cycles with no backpressure. ``throughput_tcq`` runs the same frame with the
TCQ quantizer. The testbench sums the performance ports of every lane
(Microarchitecture, Performance ports) and prints two rates a lane for the
quantizer, the coder and the decoder: over the counted cycles of the coding
specification, in which input starvation counts against the unit, and over
the eligible cycles. It fails when any rate of any lane is below its target
(1.8 coefficients, 1.5 bins and 1.2 bins a cycle) or when a lane did no work.
Run it with ``+stall_detail`` to break the quantizer's counted cycles without
a coefficient down by cause.

Note that the quantizer's counted cycles leave out the cycles in which a
landed block waits for the retirement of block ``k - d(k)``, so these figures
do not show a lane held up by its retirement lag. ``throughput_small`` measures
that case. It encodes one tile of 1,024 4x4 blocks a lane, once with each
quantizer, at QP 24 and 10 bits in 4:2:2, with content whose need at QP 24
meets the example descriptor's bits a sample, rate control on and the memory
as above. A lane's rate is its stored coefficients over the cycles from its
first coefficient to its last, with every wait included. The test fails when a
lane is below 1.384 coefficients a cycle, the rate at which eight lanes at
2.78 ns take 8K 4:2:2 at 60 frames a second (and two lanes 4K).

Cap check
---------

``rate_cap_edge`` searches frames of 64 tiles of 16 4x4 blocks at caps from the
smallest that setup accepts up to 1,024 bytes, and works out the cap check of
every block from the model's bit positions and bounds. It looks for two cases
apart: a coded block whose checked sum equals ``C``, and an escape whose sum is
``C + 1``. The frame of each case is encoded and decoded on the design, and the
test fails when either case is in none of the 40 frames it searches.

``lag_cap_wait`` drives the cap check as close as it comes to waiting for the
retirement of block ``k - 4``. It encodes one tile a lane of empty 4x4 blocks at
QP 63, which the binarizer takes in four cycles each, in three sections: with
a fast memory, with write data held 2,000 of every 2,200 cycles and write
responses 1,000 cycles late, and with every ready at 5%. The testbench counts,
in every lane, the cycles in which the cap check waits, the most blocks started
past the last retirement while a block is at the head, and the cycles in which
the coder's output holds a packet back. The test fails when the output never
held the coder or when no lane started three blocks past its last retirement.
A wait needs the items of two whole blocks between the binarizer and the
coder, more than their pipeline holds (Microarchitecture, Cap check and tail
escape), so the wait is listed in ``dv/coverage/known_misses.txt``.

``cap_table_lossy`` encodes lossy frames with a cap table sized from the
tiles, with random caps and with equal caps, then frames of 3 and 64 tiles with
random caps, and decodes each one. Four frames then run back to back, every
other one with a table. Header byte 28 must be 0, and every slot offset of the
index must be the sum of the caps before it, read from the table in memory.
A table of one of these modes that setup refuses is a failure.
``cap_table_bad`` runs tables with a cap off the 32-byte grid, a sum 32 bytes
past the budget and a cap below the tile check, at 1 and 4 tiles, each of which
must give a budget error and a record without tile entries. A read error on the
table must give a setup read error alone, and a frame with a good table
follows. Both tests need the write check of the testbench to place slots at
the prefix sums of the table.

Read errors
-----------

``cap_read_error`` runs four pairs of encode frames of two tiles. The first
frame has no cap table and completes, or is refused with a setup check error
for a zero weight. The second names a cap table, random or with equal caps,
whose every read beat is answered with ``SLVERR``. The second frame must end
with the setup read error alone in ``LAST_STATUS`` and in the record, a tile
count of 0 and zero tile entries, and no assertion of the design may fire.

``dec_read_error_timing`` decodes one tile of 36 to 44 blocks of 4x4 to 8x8
with ``SLVERR`` on the 16 beats of one aligned 16-beat window of the substream
and every other beat OKAY. The test finds from the model the substream bytes
that each block needs, then moves the slot so that the window starts where it
wants: 1 to 5 bytes after the end of block 10 or a later block, right after
that block, on its last byte, inside the next block and, on the first frame, at
the first byte of the substream. Each placement is decoded twice into two
buffers, once with the bad burst at the normal latency of 2 to 20 cycles and
once with that burst alone 4,000 cycles late. Both runs must write every block
whose bytes lie before the window and no other, with the directory block count,
the read error status and the coefficients of the model, which stops the tile
at the first needed bit of a bad beat (Coding specification, Decoder errors).
Last, each frame pads the tile's substream with a window of bytes that the
decoder never needs, lengthens the tile in the index to hold them, and puts
the read errors there. Every block must then be written and the tile status
must stay clear, with the bad burst on time and late.

``dec_error_order`` checks that a decode error is taken at its deciding bin
(Coding specification, Decoder errors) when the bits after that bin are
missing. Each frame holds one tile of five 4x4 blocks, written with the
model's coder, whose block 3 carries one decode error: ``lw - 2`` of 5, 6
and 7, ``lh - 2`` of 5, 6 and 7, an 8x8 block past the decoded bytes, a
component of 3 and a component of 1 in a 4:0:0 frame, ``lw - 2`` of 4 in a
lossless frame, a QP change prefix of six ones, a level of +32768 followed by
a second sign of its group, a level above 32768, and a transform-skip level
of +32768 and one above 32768, each followed by a second remainder. Blocks 0
and 1 take 0 to 7 extra bypass bins, so that the deciding bin reads bit 7 or
bit 0 of a chosen byte, and the slot is moved so that the next byte starts a
beat. The testbench memory then answers that beat alone with ``SLVERR``, or
the next beat alone, or the tile is cut short in the index after that byte
or before it. The tile status must be the decode error (0x08) in every
placement but one, and the read error (0x01) when the deciding bin reads the
first bit of the bad beat. Blocks 0 to 2 must be written in every placement,
and the model must agree with these statuses before the frame runs. Each run
checks the directory block count, the tile status in the record,
``LAST_STATUS`` and the record's frame status (``0x0820`` or ``0x0120``).

``dec_error_sweep`` checks which error stops a decoder tile when a decode error
and a read error are close together. Each of its 54 frames holds one tile of
three to six blocks of 4x4 to 16x16, whose levels the model's quantizer makes
from random coefficients with the uniform, sign-hiding or TCQ quantizer at a
random QP. The testbench codes the substream itself, from the coding
specification and with the model's arithmetic coder, and puts one decode error
into one block, six frames of each kind:

- a level of 32768 whose sign bin is 0, or whose hidden sign is positive;
- a level above 32768;
- ``lw - 2`` or ``lh - 2`` above 4;
- a block larger than the tile's remaining decoded bytes;
- a bad component;
- a QP change prefix of six ones, or a block QP outside 0 to 63.

The error is decided by one bin, the last bin that the decoder needs to see it
(the sign bin, the last bin of the remainder, the third bin of ``lh - 2``, and
so on). On every other frame the blocks are drawn again until that bin reads
the last bit of a byte. The model must decode the tile without the error to
every block as coded, and the tile with it to a decode error in that block.

The tile is then decoded four times. Three runs put ``SLVERR`` on the one beat
that starts at each substream byte holding a bit within 8 bits of the deciding
bin, and the fourth has no bus error and cuts the tile after the deciding
bin's byte. A run must end with the read error when the bad beat's first bit
is at or before the deciding bin and with the decode error otherwise, and must
write the blocks whose bins all lie before whichever comes first. The model
must agree with that, and the design with the model and with it in the tile
status, ``LAST_STATUS``, the directory block count and the written blocks. At
the end the test prints how many runs took the decode error and how many the
read error.

Transform skip
--------------

The transform-skip tests run overlay frames, in which transform-skip blocks
(flags bit 1 of the block header, residual samples) are mixed with transform
blocks, and set the enable (``CTRL[7]``) in every encode descriptor. Each bank
is loaded with an identifier of content version 1 first, since the enable is
refused on version 0. Three sources of frames are used:

- the overlay frames of the C model (coding specification, Synthetic test
  frames), in every quantizer mode and chroma format, for encode and decode;
- frames of the model's generator whose blocks the testbench overwrites with
  its own content and flags (edges at full scale, levels on the group edges,
  levels that exhaust the budget in mid-group), with a budget of 8 bytes a
  sample, so that no tile escapes;
- decode streams written by the testbench's own transform-skip coder, which
  implements the syntax and contexts of the coding specification
  (Transform-skip groups) on the model's arithmetic coder. The model decodes
  each of them as well, and its coefficients must equal the testbench's own
  equation (5) of the crafted levels, so that the two implementations check
  each other as well as the design.

Every encode is compared byte for byte with the model, the header must carry
version 2 and byte 36 set, and the design's stream is decoded again on the
design. The decoded levels must equal the encoder's, and flags bit 1 of every
decoded header must be set exactly when the input block was flagged and has a
nonzero level, which must also be the model's ``ts_flag`` of the block. The
overlay tests fail on a frame in which the model codes no block with
``ts_flag = 1``.

The directed tests and the checks they make beside the comparison with the
model are these.

======================= ============================================================
Test                    Stimulus and check
======================= ============================================================
``ts_shapes``           Overlay tiles of one transform-skip shape, each of the 16
                        from 4x4 to 32x32, and a flagged block of that shape in
                        every frame
``ts_budget_mid``       Levels that the testbench's walk of the 1.75 N budget shows
                        running out at a position other than 0 of a group, in
                        encode frames of four shapes and in a crafted stream. A
                        frame without such a block fails.
``ts_depth15``          Bit depth 15 with edges of +32,767 and -32,767 at QP 0 to 4
                        and 63, and the model's edges of 32,767 and -32,768 at QP 0
                        and 63. At QP 0 to 4 the step is 1, so every flagged sample
                        must decode to itself.
``ts_desc_errors``      The enable at bit depth 16 and on banks of content version
                        0 must give the descriptor error. Bit depth 15 and content
                        version 15 are accepted, and bit depth 16 and a bank of
                        content version 0 are accepted without the enable.
``ts_bad_header``       A flagged block with a dimension of 64 (64x8, 4x64, 64x64)
                        and a flagged block without the enable, in tile 0 of two.
                        Tile 0 must end after its last good block with the bad
                        header status and no escaped block, and tile 1 must code all
                        of its blocks. The model's two cases follow.
``ts_left_neighbour``   8x8 and 32x32 blocks with levels only on the columns either
                        side of each group edge (design review, finding 15)
``ts_dec_version``      Version 2 headers with an identifier of content version 0,
                        an enable byte of 0, version 4 and bit depth 16 must give
                        check codes 3, 2, 1 and 2, on crafted and on the model's
                        streams, and the same crafted stream with a version 1
                        table must decode
``ts_busy_bank``        A random reload of the idle bank, with a random content
                        version, while the tiles of an overlay frame drain, then
                        overlay frames on the reloaded bank. A write to the busy
                        bank must be refused.
``ts_reset_mid``        Reset in an overlay encode frame and in a decode frame,
                        with AXI transactions outstanding, and an identifier write
                        in the first cycle after the reset, then a clean round trip
``ts_dec_corrupt``      A Rice escape with 15 Exp-Golomb ones and a substream cut
                        inside a block must stop tile 1 of three with the decode
                        error and write exactly the blocks before it. The model's
                        byte flips and truncations of overlay streams follow.
``ts_title_card``       Two frames of the model's title card (design review,
                        finding 18): two tiles of 64 blocks, 32x32 blocks of zero
                        residual, stray samples and rules, and lines of text in
                        16x16 and 8x8 blocks, at 10 bits and QP 4. The content of
                        every tile must come to 0.25 to 0.75 bits a sample with the
                        cap at one bit a sample, the model must escape under the
                        bound over all groups and not under the bound now, and
                        every transform-skip block must code within its bound.
                        The frames are then encoded and decoded on the design.
``ts_escape``           Overlay tiles whose cap is a share of the model's coded size
                        of a tile, so that a tile escapes after a block coded with
                        ``ts_flag = 1`` and before a flagged block with a nonzero
                        level, in one frame of each quantizer mode. No tile may pass
                        its cap, the bytes written must stay within the budget, and
                        on decode every escaped block must be zero with flags bit 1
                        clear. A mode with no such frame fails.
======================= ============================================================

``ts_throughput`` runs the model's dense transform-skip frame (one tile a lane,
64 blocks, 10 bits, QP 4, 4:2:2, every read after 150 cycles) and prints the
quantizer, coder and decoder rates of every lane over their counted cycles.
No target applies, so it fails only when a lane did no work.

``ts_tcq_rate`` measures the quantizer of every lane in TCQ tiles that hold
transform-skip blocks, with every read answered after 150 cycles. It encodes
the TCQ overlay frames of ``ts_enc_frames`` one at a time, then dense frames of
one 64-block tile a lane (the throughput frame's shapes) with trellis blocks
alone and with every other block flagged as a transform-skip block. The dense
frames come twice: with the throughput frame's coefficients, on which the coder
sets the tile time, and with light content (one coefficient at the end of each
trellis block, one small sample in each group of a transform-skip block), on
which the coder keeps up with the trellis blocks. For every
lane it prints the coefficients a counted cycle and a cycle of tile time (first
coefficient to last) and whether both reach 1.8. Only a stream that differs
from the model fails it.

``ts_dec_bin_rate`` checks that the decoder takes one context-coded
transform-skip bin a cycle. It decodes two crafted frames of 32x32
transform-skip blocks, one tile a lane, that differ only in the levels of their
groups: one level of ±1 a group in the first and five in the second. Neither has
a bypass-pass position or a pass-3 remainder (the test walks the budget of every
block to make sure), and both have the same headers and coded-group flags, so
every bin that the second frame adds is a context-coded ``sign`` or ``gt1``
bin. The sum over lanes of the decoder's counted cycles may grow by at most the
number of added bins plus 1/32 of it, the margin for the reads of the longer
substream. A bin that took a second cycle would raise the growth to about twice
the added bins. The test also fails when the lanes count fewer bins than the
frame's context-coded bins, so that a decoder that does no work cannot pass. The counted cycles of each frame also hold the start of the
substream and the block headers, which is why the test compares two frames
rather than one.

The tests also check their own stimulus and fail without it: a flagged block
of every shape, a budget that runs out in mid-group, crafted frames without
bypass-pass positions, and an escape between transform-skip blocks. The cover
monitors bound into the design (Cover points) watch the same paths from
outside.

``ts_escape`` takes its caps from the model's figures for each frame, not from
fixed values. It codes the frame once in the model with neither rate control
nor the cap check, and then tries caps of 8, 6, 10, 4, 12 and 3 sixteenths of
each tile's coded size until a tile escapes between transform-skip blocks. A
change of the block bit bound therefore moves the cap that it finds, not the
case that it runs.

Table writes across reset and record status
-------------------------------------------

``table_write_reset`` writes a new value to one entry of a table bank over
APB and asserts ``rst_ni`` a fraction of a cycle after the edge at which
``PREADY`` completes the write, 0.1 to 0.3 ns after it or 0.1 to 0.3 ns before
the next edge. It holds the reset for three cycles and reads the entry back in
the cycle the internal reset releases or up to two cycles later. The entry must
hold the new value and the other entry of its 64-bit row its old one. The test
covers both banks, both halves of each bank, even and odd entries and the first
and last rows, then repeats with the reset one and two edges after the
completing edge, and does the same for ``TABLE_ID0`` and ``TABLE_ID1``. A frame
on each bank then checks the changed tables against the model. The test runs
on both builds, and also on the large build with the RAM macros' models from a
random start state (``dv/tests/cases/macro.txt``), where the table banks sit in
the macro branch of the RAM wrapper as synthesis maps them.

``record_write_error`` answers every write burst of the stream header
(``STREAM_BASE`` to ``STREAM_BASE + 2,303``) of an encode frame of one tile of
two blocks with ``SLVERR``, then every burst of the tile directory of a decode
frame of two tiles, then the header of an encode frame whose tile takes the
tail escape. The record's frame status must carry bit [4] and equal
``LAST_STATUS``, ``IRQ_STATUS[1]`` must be raised, and the record, the stream
and the coefficients must match the model. The memory notes the cycle of every
error response and of the record's write address, and the test fails unless
the error responses came first.

Netlist checks
--------------

The small build's synthesized netlist is simulated at gate level from x, with
the platform's cell models and the RAM macro models (``tools/README.rst``).
``make gls`` runs ``smoke`` on it against the C model. The netlist keeps no
lane ports, so the testbench is built with ``SCP_GATE_LEVEL``, which leaves
out the level monitors and the lane counters. The frame checks then compare
every byte that the design writes and every register that firmware reads with
the model, but not the levels of each block inside the lanes, and tests that
need those levels (``enc_dec`` among them) cannot run on the netlist. The
testbench's port checks hold in every run and matter most here, where values
can be unknown: from the second edge of a reset every AXI valid and ready and
``apb_pready_o`` must be 0, and out of reset none of them, nor
``apb_pslverr_o`` or ``irq_o``, may be x or z.

``make gls-reset`` runs ``dv/tb/scp_tb_reset_x.sv``, which starts the netlist
from x, holds the reset for 16 cycles and then runs 500 cycles with two
register reads, with the AXI inputs idle. At every rising edge, every AXI
valid and ready, ``apb_pready_o``, ``apb_pslverr_o`` and ``irq_o`` must be 0
or 1, and in reset the valids, the readies and ``apb_pready_o`` must be 0. The
test prints the first 20 breaks of either rule and fails if there is any.

Lossless frames
---------------

Each lossless test encodes frames of the model's synthetic lossless content on
the design, decodes the design's streams on the design, and checks both against
the model, the tile and frame status bits included. ``scp_model_check_lossless``
then compares the decoder's output with the encoder's input, sample for sample,
in every tile that the model marks neither lossy nor in error, and every block
header that the decoder writes must carry flags bit 1. A frame in which the
model compares no tile fails the test unless the test asks for lossy tiles.

======================== ============================================================
Test                     Stimulus and checks
======================== ============================================================
``ll_shapes``            Every shape from 4x4 to 32x32, one frame a shape, with
                         random bit depths, ``k`` and cap modes.
``ll_full_depth``        Bit depths 8 and 15 with every sample at ``+/-(2^B - 1)``,
                         signs alternating.
``ll_rice_escape``       ``k`` of 1 and 8 on content that reaches the Rice escape in
                         pass 3 and in the bypass pass.
``ll_refused``           Bit depth 16, initial QP 0 and 5, ``k`` of 0 and 9, a bank of
                         content version 0 and a cap table address off the 32-byte
                         grid. Each must give a descriptor error and no record.
``ll_bad_block``         An unflagged block, a flagged block with a dimension of 64
                         and an unflagged one, in tile 0 of lossless frames: bad
                         block header, the tile ends after its last good block, and
                         the other tiles compare exact.
``ll_cap_table_bad``     Cap tables off the grid, over the budget by one byte and
                         below the tile check (budget error), a sum equal to the
                         budget (taken), and a read error on the table (setup read
                         error), in lossless and lossy frames.
``ll_caps_lossy``        Sized, random and equal cap tables in frames of quantizers
                         0 to 2, with and without transform skip.
``ll_reencode``          A lossless frame decoded on the design is encoded again on
                         the design (design review finding 21). The second stream
                         must equal the model's and decode exact again, also with a
                         short budget that makes tiles lossy.
``ll_back_to_back``      Lossless and lossy frames of both directions queued four at
                         a time on the ring.
``ll_reset_mid``         A reset in the middle of a lossless encode and of a lossless
                         decode, then a clean lossless frame.
``ll_dec_corrupt``       Version 3 headers with a Rice byte of 0 and 9, initial QP 5,
                         quantizer 3 with version 2 and the other field edits (check
                         code 2), and a coded header with a dimension of 64 in tile 0
                         (decode error in that tile only).
======================== ============================================================

Lossless rate control
---------------------

These tests run lossless frames (quantizer 3) of the model's synthetic
lossless content, with a budget that is a share of the bits the model needs to
code the frame losslessly. Each frame is encoded on the design, its stream is
decoded on the design, and both are checked against the model, the tile and
frame status bits included. ``scp_model_check_lossless`` then compares the
decoder's output with the encoder's input, sample for sample, in every tile
that the model marks neither lossy nor in error. The model picks the frames
and shares that show each case, and a test fails when none of the frames it
tries shows it.

The tiles hold 4x4 blocks, 30 to 400 of them. The cap check's first form adds
four block bounds, and the bound of a larger block of lossless content is a
large part of a tile of a few kilobytes, so such tiles wait for the second form
at almost any budget.

======================== ============================================================
Test                     Stimulus and checks
======================== ============================================================
``ll_fallback``          Burst tiles (blocks 0 to 5 at ten times the spread of the
                         rest, design review finding 19) of 30 to 60 blocks at bit
                         depth 8 and 114% to 128% of the lossless bits, until the
                         model's block QPs of a tile rise above 4 and come back to
                         4. The tile must be lossy in the index and the record, and
                         the frame status must carry bit 15 and no error. Longer
                         tiles and deeper samples do not run the sixteenth of the
                         target ahead that a rise from QP 4 needs.
``ll_lossy_escape``      One frame with a tile lossy through its QP alone (80% to
                         100% of the lossless bits) and one with a tile that escapes
                         (15% to 60%). Both tiles must carry the lossy bit, the
                         second also the escape bit, the bytes written must stay
                         within the budget, and ``IRQ_STATUS[1]`` must stay clear.
``ll_uneven``            Uneven tiles (upper half about 3 bits a sample, lower half
                         about 9, finding 17) at about 130% of the lossless bits.
                         With a cap table sized from the tiles no tile may be lossy
                         and every tile must compare exact. With equal caps only
                         lower tiles may be lossy, and at least one must be.
``ll_degrade``           Levels near 512 at 15 bits with ``k = 8`` (finding 20) and
                         a budget that raises the QP of some blocks to 10 or more,
                         whose Rice parameter is then below 8. The coded blocks are
                         counted by Rice parameter. The model does not code a frame
                         at a fixed ``k``, so no saving is printed.
``throughput_lossless``  One tile a lane of 64 blocks of residual-like content at
                         bit depths 10 and 15 with the model's recommended ``k``
                         and every read after 150 cycles. It prints the quantizer
                         rate, the coder's bins and coefficients and the decoder's
                         bins a counted cycle of every lane. No target applies. It
                         fails when a frame differs from the model, a tile is not
                         exact or a lane did no work.
======================== ============================================================

Reserve, margin and second form
-------------------------------

The testbench works out every rate-control decision and every cap check of a
frame again from the coding specification (Rate control, Cap check and tail
escape), with the model's bit positions, bounds, stored counts and lags, and
fails when a block QP, a final QP, an escape or a count of blocks checked again
(``SCP_T_CAP_WAITS``) differs from the model's. Each rate test and lag test
runs this check on its frames before the design does. It also counts the
row-start rises that the margin held, those that passed it and the decisions
taken on each reserve, which the tests below use to pick their frames. Model
option 5 (``OPT_CAP_RULE_EARLIER``) gives the earlier reserve, rise and cap
check for comparison. The design has no such switch.

Each test below compares the design's stream, levels and registers with the
model's, requires every tile of the stream to lie inside its slot with the
model's status byte and escaped count in the index, and fails when its search
finds no frame.

========================== ==========================================================
Test                       Stimulus and checks
========================== ==========================================================
``ll_cap_share``           Uneven 4:2:2 10-bit lossless tiles (one above the other)
                           with caps sized at 104% of their lossless bits for 400 4x4
                           blocks a tile and 114% for 40 8x8 blocks, the shares of
                           ``make cap-share``. No tile may be lossy, every tile must
                           decode exact and some block must take the second form of
                           the cap check. The model under the earlier rule must leave
                           a tile of the same frame lossy, and both results are
                           printed.
``ts_title_qp``            Three title cards of the set that ``make cap-share``
                           measures, built as ``ts_title_card`` builds them, whose
                           tiles use 25% to 75% of their cap. No block of the model
                           or of the design's stream may rise above QP 4. The largest
                           QP of the earlier rule is printed.
``ll_cap_edge``            Lossless tiles of 16 4x4 blocks at the caps, searched from
                           the smallest that setup accepts up to 2,048 bytes, where a
                           block is coded after the second form with its sum equal to
                           ``C`` and where a block escapes one bit over it. Then tiles
                           that escape at block 0 at the smallest cap, each counted as
                           checked again once, and a frame at a share of its lossless
                           bits with tiles that wait and fit and tiles that wait and
                           escape.
``rate_reserve_edge``      Lossy tiles of mixed block sizes from QP 4, one frame of
                           each quantizer, at the largest cap at which a tile escapes
                           and at the next. Both frames must take decisions on the sum
                           of four unequal bounds and on four times the largest, and
                           differ in block QPs from the earlier rule.
``rate_qp4_margin``        Lossy tiles at QP 4 at the largest cap below their need,
                           and lossless tiles at the largest share, at which the
                           margin holds a row-start rise and a later one passes it in
                           the same tile. The block QPs of the design's stream are
                           compared with the model's block by block.
========================== ==========================================================

The title-card figure holds for the frames that ``make cap-share`` measures.
Over other seeds of the title card a few tiles meet the high-water mark, which
the margin does not hold, and rise above QP 4.

Cover points
------------

The cover points sit in monitors that ``dv/tb/scp_tb_cover_bind.sv`` binds
into the design, so the RTL carries none of them. A few units also have cover
points of their own, written with ``SCP_COVER`` next to their assertions.
Values are collected in covergroups, which Verilator writes bin by bin to its
coverage data, and events in named ``cover property`` statements. A bin or
property is hit when any run of the regression hits it in any lane or build.

=========================== ===============================================================
Monitor                     Cover points
=========================== ===============================================================
``scp_tb_cover_top``        Encode frames: each chroma format, bit depths 8, 10, 12, 16 and
                            the others, each quantizer, initial QP 0 and 63, flat and
                            programmed scaling lists, 1 and 64 tiles, both table banks,
                            transform skip off and on, quantizer crossed with chroma format
                            and with bit depth. Decode frames: chroma format, bit depth,
                            quantizer, scaling and the header version (1 or 2) from the
                            stream header. Each frame status bit, each decode
                            setup check code, and each tile status bit in encoder and
                            decoder reports. Reset asserted during an encode frame, a decode
                            frame and a table copy, with reads or writes outstanding and
                            in the middle of a write burst, and an APB
                            access in the first cycle after the internal reset releases.
                            Backpressure on AR, AW and W, 16 reads outstanding, read bursts
                            returned out of order and interleaved, read and write error
                            responses, 128 read beats taken during one write data wait of
                            1,000 cycles or more, APB wait states and error responses, every
                            lane of the build busy
``scp_tb_cover_enc``        Every block shape, component, QP range, coded and empty block,
                            each quantizer crossed with every shape, QP held at 63, QP held
                            at 0, QP reaching 0, QP rising and falling between blocks, a
                            block at a row start
``scp_tb_cover_cap``        Tail escape at the first block of a tile and in mid-tile, a cap
                            check whose sum equals the capacity, and one bit over it
``scp_tb_cover_ts``         Coded transform-skip blocks (``ts_flag = 1``): every shape from
                            4x4 to 32x32, bit depths 8 to 15 one by one, QP 0 to 3 one by one,
                            each quantizer. ``ts_flag`` 0 and 1 for luma and for chroma
                            blocks that code it. From the levels of each coded block, walked
                            as the coding specification gives: the budget running out in pass
                            1 at the first, a middle and the last position of a group, a
                            pass-2 position met with the budget out, a bypass-pass level of 12
                            or more (the Rice escape), an inferred last group after groups
                            that are all zero, a nonzero left neighbour in a group two or more
                            groups back in scan, and a nonzero above neighbour in the group
                            above. Escaped blocks are not sampled.
``scp_tb_cover_parse``      A block header refused only for flags bit 1, once with a dimension
                            of 64 and once in a frame without transform skip
``scp_tb_cover_dec``        Every decoded block shape, component, QP range, empty blocks,
                            uniform and TCQ reconstruction, transform and transform-skip
                            blocks, a transform-skip block whose levels are all zero, each
                            kind of decode error (block
                            or QP header, Rice or Exp-Golomb field, residual level, decoded
                            bytes against the index), a read error and a write error that
                            stop a tile, and a dropped block
``scp_tb_cover_dma``        The setup reader and every encoder and decoder lane holding its
                            maximum number of read slots
``scp_tb_cover_lossless``   A lossless frame encoded and one decoded, each Rice parameter
                            ``k`` from 1 to 8, a decoded header of version 3, lossy tiles
                            in encoder and decoder reports through a QP raise alone and
                            through the tail escape, a cap table in a frame of each
                            quantizer mode, and each rule of a cap table that a budget
                            error breaks (a cap not a multiple of 32, below 64, below the
                            per-tile check, and the sum past the budget). From the
                            coefficient buffer in memory: an encoder tile of a lossless
                            frame ended by an unflagged block, by a flagged block with a
                            dimension of 64 and by an unflagged one, and a decoded
                            lossless frame whose every block header carries flags bit 1.
                            A decoder tile of a lossless frame stopped by a decode error
                            (the monitor does not decode the stream, so it cannot tell a
                            64 dimension from the other decode errors)
``scp_tb_cover_rice``       Coded blocks of lossless frames at each Rice parameter ``mt``
                            from 1 to 8, at QP 4 and above it, a block back at QP 4 after
                            one of its tile above it, and, from the levels walked as the
                            coding specification gives, a Rice escape in pass 3 and in
                            the bypass pass with ``mt`` above 1
``scp_tb_cover_regs``       A table write refused on a busy bank, a table reload of the idle
                            bank while a frame runs, both banks busy, a full ring, a doorbell
                            refused on a full ring, descriptor error and frame error
                            interrupts
=========================== ===============================================================

Coverage
--------

Line and branch coverage is measured by Verilator on the top-level tests of the
small build, whose testbench is built with ``--coverage-line`` and
``--coverage-user`` (``COVERAGE=1``). The macro testbench, at the large
build's parameters, is built with ``--coverage-user`` alone, so its runs add
the cover points, the lane bins of lanes 2 to 7 among them, but no line or
branch counts. The large testbench is built without counters, and its runs
add nothing to the figures. Each run
writes its own data file next to its log, and
``scripts/coverage_report.py`` merges them. The figures count only points in
``rtl/``. The unit testbenches and the second simulator add nothing to them.
Run the whole measurement with::

   make regression

It runs every run of the regression with instrumented testbenches and then
``make coverage-report LIST=regression``, which reads the data of the run.
``make coverage`` does the same for the CI list in ``$BUILD_DIR/coverage``,
and ``make test COVERAGE=1`` followed by ``make coverage-report`` gives the CI
list's figures from one run, which is how CI runs it. The report fails when a
run of its list left no data file (unless the test is listed as known
failing), when a data file cannot be parsed, when the design's or a unit's
line or branch figure is below 90%, or when a cover point is not hit, unless
``dv/coverage/known_misses.txt`` lists that miss with its reason. It
lists the uncovered points with their source lines in
``$BUILD_DIR/coverage_misses.txt`` and writes the merged data in lcov form to
``$BUILD_DIR/coverage.info``.

Verilator 5.052 has no separate branch option. Its ``--coverage-line`` writes
two kinds of point, and the report keeps Verilator's own split:

- Lines are the points of kind ``line``: the body of every ``always`` block,
  ``initial`` block and continuous assignment, every ``case`` item, and the
  arms of an ``if`` ... ``else if`` chain.
- Branches are the points of kind ``branch``: both outcomes of a lone ``if``,
  the implied ``else`` included, both outcomes of the last ``if`` of a chain
  that ends without ``else``, and both outcomes of every ``?:``.

Every arm of a decision is therefore counted exactly once, as a line or as a
branch. A point counts as covered when it was reached at least once in any
run, build or instance. Expression coverage (``--coverage-expr``) and toggle
coverage are not measured.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a
file pattern, the source text that marks the excluded lines (or a region from
one text to the next, or ``*`` for the whole file), and the reason. The report
prints how many points each entry removes.

The figures of the last measurement are in the results document
(Coverage), and the cover points not hit, with their reasons, in
``dv/coverage/known_misses.txt`` and the known issues.

Continuous integration
----------------------

``.ci/run`` runs ``make test`` with ``COVERAGE=1`` and, beside it at a lower
priority (``nice``), lint, elaboration, the proofs and the mutant rows, which
take the cores that the tests leave idle. The coverage report then reads the
data of the tests just run. With N cores ``make test`` runs N/2 tests at a
time and compiles each testbench with N/2 jobs, and ``make mutants`` runs N/2
rows at a time, two at least in both cases. A mutant row compiles with two
jobs on more than four cores and with one otherwise. Each step's log is
printed when the step ends, with its time and the CPU time of every process
that it started, and the run ends with its total time. The script installs the
compilers and ccache when they are missing, and stops when Verilator, slang or
SymbiYosys is missing.

CI list
~~~~~~~

``make test`` runs the CI list, ``dv/tests/cases/ci.txt``, which is drawn from
the regression lists and names the suite of every run. ``make regression``
runs every run of the regression lists with coverage and then the coverage
report of all of them. You run it before a release and when a feature closes,
and its result is a row of the README's results. The runs that CI leaves to it
are listed in ``dv/tests/cases/deferred.txt``. Before any test starts,
``make test`` stops when one of these holds:

- a run of the regression lists is in neither list, or in both;
- a test has no run in the CI list;
- the test of a row of ``dv/mutants/table.csv`` is not in the CI list, as a
  run of the small build (which the mutant testbench is) or as the unit
  testbench that the row names.

A change that adds a test must therefore place each of its runs in one of the
two lists.

The CI list was chosen from the CPU time and the coverage data of every run of
the regression at commit ``40f907f``, whose ``make test COVERAGE=1`` ran every
run. Runs were added in this order, each group only where the groups before it
did not already meet its rule:

#. every unit testbench;
#. ``throughput``, ``throughput_tcq`` and ``throughput_small``, which measure
   the requirements' targets, on both builds;
#. the test of every mutant row, on the small build;
#. the cheapest run of every other test;
#. for the cover points that the regression reaches and these runs miss, the
   runs that reach the most of them for each second of CPU time, until none is
   missed;
#. the same for the cover points that the regression reaches on the small
   build, which alone carries line and branch counters;
#. runs of the large build that reach its cover points not yet reached, while
   each run costs at most 5 s of CPU time a point;
#. both runs on the second simulator.

The transform-skip tests joined the list later, each once on the small
build and ``ts_throughput`` on both builds, with their large-build runs and
second seeds deferred, and the dequantizer's unit testbench joined the unit
group. ``report_together`` seed 9 replaced seed 5 in the list, because seed 5 no
longer brings two decoder reports into one cycle on the present design and
seed 9 does. The lossless and cap-table tests joined in the same way, seed 1
of each on the small build and eight of the functional lossless tests also on
the large build, with their other seeds and builds deferred.
``dec_error_order`` joined with seed 1 on both builds, and
``dec_error_sweep`` with seed 1 on the small build, which reaches every cover
point of its large-build run, with its other seeds and builds deferred. No run had to be added for line and branch coverage, because every unit was
above the target once these groups were in. Runs that add nothing were then
taken out. A cover point that no run of the CI list reaches fails the coverage
step until it is listed, with its reason, in ``dv/coverage/known_misses.txt``,
so a cover point that a new test alone reaches must also come with a run in
the CI list. The table compares the two lists.

======================================== ======================== ========================
Figure                                   Regression               CI list
======================================== ======================== ========================
Runs                                     336                      153
CPU time of the runs (s)                 19,919                   7,210
Lines                                    98.29%                   98.29%
Branches                                 98.06%                   97.83%
Lowest unit, lines                       95.16%, ``scp_bin``      95.16%, ``scp_bin``
Lowest unit, branches                    95.83%, ``scp_bin``      95.83%, ``scp_bin``
Cover points hit                         550 of 558               550 of 558
======================================== ======================== ========================

The regression's figures are of ``make regression`` at commit ``4c37ea8``, and
those of the CI list of the eight-core CI run of commit ``65c7d71``, whose RTL
is that of ``a5f5e4c`` as well.

Time and CPU time
~~~~~~~~~~~~~~~~~

Line and branch counters are compiled into the small testbench alone
(``small_COVERAGE`` in the ``Makefile``), because they more than double a
test's run time. CI builds one large testbench, the one with the RAM macros'
models (``large-macro``), which is the design that synthesis reads. The large
suite runs on it from a zero start state and the macro suite from a random
one. It is built with ``--coverage-user``, so the cover points of the large
parameters come from both suites. ``make example`` still builds the large
testbench without the macro models.

A free test job takes the ready test with the most CPU time in
``dv/tests/cases/run_times.txt``, so the long large-build tests start as soon
as their testbench is built. A test that the table does not list counts as
long as the longest listed test of its suite. ``make test`` writes the CPU
time of each run, merged with the table, to ``$BUILD_DIR/run_times.txt``. To
refresh the order, copy that file over the table after ``make regression``.

The top-level testbenches are compiled in eight groups of generated files
(``--output-groups 8``), so that the design's headers are parsed once a group,
and compilers run through ccache when it is installed. Code that runs once at
start-up (the ``__Slow`` files) is compiled without optimization
(``SLOW_OPT``), and the rest with ``-O1`` (``FAST_OPT``). The unit testbenches
are compiled without optimization. The mutant rows use a small testbench of
their own without coverage, compiled one generated file at a time so that a
fault recompiles only what it changes (Mutants). The mutant step runs no test
for a row proved equivalent or waived, and runs eleven rows on the unit
testbench that kills them.

Most of the mutant step's CPU time goes to builds, not to tests. With two rows
at a time, one compile job each and no ccache (``make mutants MUTANT_JOBS=2
MUTANT_BUILD_JOBS=1``) at commit ``40f907f``, the base testbench took 258 s of
CPU time and the rows 1,766 s. Of the rows' time, the unit testbenches that
build and run for eleven rows took 38%, Verilator's new run over the whole
small design for each of the 23 top-level rows 33%, compiles 21% (17% for the
three rows whose fault changes a header, so that every file recompiles) and
the tests themselves 8%. A mutant's test stops at its first error and at three
times the cycles of its clean run, so a shorter test cannot save much, and no
cheaper build was found that keeps each row's test and verdict.

The tables give runs from a clean clone with an empty home folder, each timed
as a whole by ``.ci/run``. The run of commit ``1031eae`` was restricted to two
cores with ``taskset -c 0,1 .ci/run`` while the machine's other cores were
idle, and two compile jobs share each core there, which costs more CPU time
than on eight cores. The run of commit ``65c7d71`` had all eight cores to
itself. It holds the tests of lossless mode, the per-tile caps, the mends of
commit ``4ddd97a`` and the decoder's error order, and mutant rows up to 71.
The step table is of that run.

============================ ======== ======== ============
Run                          Commit   Time (s) CPU time (s)
============================ ======== ======== ============
Two cores                    1031eae  4,184    8,357
Eight cores                  65c7d71  1,764    12,085
============================ ======== ======== ============

========== ================================================ ===============
Step       Result                                           Eight cores
========== ================================================ ===============
lint       passed, Verilator and slang, both builds         405 / 97
elab       passed, both builds                              3 / 3
formal     passed, scheduler and packer proofs              451 / 301
test       153 passed, 0 failed                             1,751 / 7,951
mutants    66 rows, all killed, proved or waived            1,296 / 3,721
coverage   passed, 550 of 558 points                        12 / 12
whole run  passed                                           1,764 / 12,085
========== ================================================ ===============

Each step's cell gives its time and its CPU time in seconds. The decoder's
unit testbench (``bacd``, seeds 1 to 3 in both of its forms) takes 703 s of
the test step's CPU time. Its two forms are built at once and without
Verilator's gate optimization, which took about 480 s of the 517 s that each
form's translation took with it and saves under a tenth of its run time.

Rate-distortion sets
--------------------

``make rd`` measures the trellis's two rate-distortion targets on two sets of
blocks. The transform set holds what a forward transform of camera-like
pictures delivers, which is the product's input, so it is the measure of both
targets. The synthetic set holds the blocks of the synthetic test frames and is
kept beside it for comparison with earlier figures. The sets, their QPs and
their seeds are listed in ``dv/tests/cases/rd.txt``. Every block is coded at
bit depth 10 in 4:2:2 with flat weights, with rate control and the cap check
off, so each block keeps the QP of its tile.

Transform set
~~~~~~~~~~~~~

The model draws five pictures of 256x256 luma samples and 128x256 samples of
Cb and Cr, each picture from its own seed. The generators work in 8-bit units,
and a value ``v`` becomes the sample ``clamp(round(v * 2^(B - 8)), 0, 2^B - 1)``.
Chroma sample ``(x, y)`` takes the generator's value ``v`` at luma position
``(2 x + 0.5, y)``, with parameters drawn after those of luma, as
``128 + (v - 128) / 2``. Random values come from the xorshift generator of the coding
specification (Synthetic test frames). A uniform value is ``next() / 2^32`` and
a Gaussian value is the sum of twelve uniform values less 6.

=========== ===================================================================
Picture     Content
=========== ===================================================================
gradient    A level of 128, a plane that rises by up to 80 across the picture
            in each direction, and a cosine of period 300 to 600 samples and
            amplitude 20 to 60 at a random angle.
edges       A level of 60 to 200 cut by six straight edges at 0, 30, 45, 60,
            90 and 135 degrees through random points. Each edge is a step of
            20 to 80 up or down, with a linear ramp two samples wide.
texture     A level of 80 to 180 and eight gratings of period 2.5 to 8 samples
            and amplitude 4 to 12 at random angles, under an envelope that
            swings between 0.6 and 1 over 200 samples.
falloff     A level of 128 and seven octaves of lattice noise with cells of 64
            down to 1 sample, interpolated with cubic weights. The standard
            deviation is 40 at the first octave and halves at each, so the
            amplitude spectrum falls as 1/f.
sensor      A gradient picture with Gaussian noise of variance
            ``0.25 + 0.02 v`` added to each sample, where ``v`` is the
            noiseless value (read noise and shot noise).
=========== ===================================================================

For each of the 25 block shapes (index ``5 (lw - 2) + (lh - 2)``), the model
cuts each plane into a grid of ``W x H`` blocks and draws 12 luma, 6 Cb and 6
Cr blocks from it without repeats, from seed ``1000 s + index + 1`` where ``s``
is the picture's seed. The 24 blocks form one tile in the order Y, Y, Cb, Cr,
with the row-start flag on the first block only, and the tile is coded at each
QP of the set (12, 22, 32 and 42). The set has 5 x 25 x 4 x 24 = 12,000 blocks.

The transform input is the block's samples less ``2^(B - 1)``, with no
prediction. The model takes the orthonormal two-dimensional DCT-II ``X(u, v)``
of the whole ``W x H`` block in double precision and stores

::

  c(u, v) = clamp(round(X(u, v) * 2^(15 - B - (lw + lh) / 2)), -32768, 32767)

for ``u < 32`` and ``v < 32``, with halves rounded away from zero. At this
scale a level step at a given QP is ``2^((QP - 4) / 6)`` sample units for both
the quantizer and the dequantizer's equation (4), so it is the output of the
forward transform engine at the frame's bit depth ``B``. A block mean of
``2^(B - 1)`` gives a DC coefficient of ``2^14``.

Synthetic set
~~~~~~~~~~~~~

For each shape and each QP of the set (12, 22, 32 and 42), the synthetic frame
generator (coding specification, Synthetic test frames) makes one tile of 24
blocks of that shape, with the components cycling Y, Y, Cb, Cr, from seed
``1000 s + 40 QP + index + 1``. The set has 2,400 blocks.

Measurement
~~~~~~~~~~~

Each tile is coded with the integer trellis. Before each block, the model
copies the coder and context state, and the floating-point trellis and sign
hiding quantize and code the block from these copies. All three read the same
rate shadow (the contexts after block ``k - d(k)`` of the trellis's run), so every
quantizer of a block starts from exactly the same state. The tile then goes on
from the trellis's block.

The rate ``R`` of a block is taken from the coder's state. With ``bitpos`` the
encoder's bit position and ``range`` its 9-bit range,

::

  F = bitpos + log2(512 / range)

and ``R`` is ``F`` after the block's last bin less ``F`` before its tail flag.
The log term is the part of the next output bit that the range has used up
since the last renormalization. It is 0 for a range of 512 and 1 for a range of
256, so a renormalization, which doubles the range and adds one to ``bitpos``,
leaves ``F`` unchanged. Two runs that code the same bins from the same state
therefore cost exactly the same.

The cost of a block is ``J = D + lambda R``, where ``D`` is the sum of squared
differences between the stored coefficients and the dequantized ones and
``lambda`` is the trellis's real lambda ``Delta^2 / 8`` at the block's QP
(coding specification, Rates and costs). For each set, ``make rd`` reports:

- the average over blocks of ``J`` of the integer trellis divided by ``J`` of
  the floating-point trellis, less 1 (target at most 1.5%);
- the share of blocks whose ``J`` with the integer trellis is at or below
  ``J`` with sign hiding (target at least 90%);
- that share by the share of nonzero levels in the sign-hiding block (none, up
  to 10%, 10% to 30%, 30% to 90% and over 90%).

``make rd`` fails when a target is missed in either set.
