Microarchitecture
=================

The block runs on one clock with one reset, synchronized on release by
``scp_reset_sync``. ``scp_top`` instantiates ``scp_regs``, ``scp_sched``, ``scp_dma``,
``scp_pack``, ``NUM_LANES`` encoder lanes (``gen_enc_lane[i].u_enc_lane``) and
``NUM_LANES`` decoder lanes (``gen_dec_lane[i].u_dec_lane``). An encoder lane is
``u_tcq``, ``u_rc``, ``u_sdh``, ``u_bin``, ``u_ctx`` and ``u_bace``. A decoder lane is ``u_bacd``,
``u_ctx`` and ``u_deq``. ``scp_dec_lane`` contains wiring only. ``scp_enc_lane``
also holds a tile's report while its context copy runs, and ``scp_top`` registers
the read requests and reports that cross the lane boundary (see Lane boundary).
Types come from ``scp_pkg``, except those that stay
inside the binarizer, the decoder and the trellis (``scp_bin_pkg``,
``scp_bacd_pkg``, ``scp_tcq_trellis_pkg`` and ``scp_tcq_cost_pkg``).

Every stream between units is a valid/ready handshake. A valid is never
withdrawn and its payload never changes until it is taken. Names end in
``_valid``, ``_ready`` and the payload name.

Frame control
-------------

``scp_regs`` takes the oldest pending descriptor when ``sched_idle_i`` is high,
validates it and, when it passes, pulses ``frame_start_o`` with ``frame_cfg_o``
held until ``frame_done_i``. ``scp_sched`` answers every frame start with one
``frame_done_o`` pulse carrying ``frame_status_o``, ``frame_bytes_o`` and
``check_code_o``, after the completion record's write response.

``scp_sched`` drives ``lane_cfg_o`` (the effective frame parameters, from the
frame header on decode) and broadcasts the scaling matrices as 24 ``scale_wr``
beats before the first dispatch of a frame. In a lossless frame ``lane_cfg_o``
has ``quant`` 3 and ``ts_en`` set, whatever ``CTRL[7]`` says, and ``rice``
holds the Rice parameter, from the descriptor on encode and from header byte 37
on decode.

On encode, setup reads the scaling matrices, the tile directory and then, when
``CAP_TABLE`` is not zero, the cap table, two caps to a word, into a 32 x 64 RAM
(``u_cap_table``). It then checks one tile a cycle. The cap and the tile's block
count are read from that RAM and the tile table together, and the compares and the
40-bit sum of the caps sit in separate register stages. Dispatch reads a tile's
cap with its tile table entry and places each slot at the running sum of the
caps before it, which is the prefix sum because tiles are dispatched in tile
order. ``scp_pack`` keeps each tile's cap from its job and sums the caps in the
same order for the slot offsets of the index.

Tile jobs and reports
---------------------

``scp_sched`` dispatches ``tile_job_t`` to a lane with ``job_valid``/``job_ready``.
For an encoder lane, ``src_addr`` and ``src_bytes`` are the tile's data range in the
coefficient buffer, ``dst_addr`` the slot address and ``dst_bytes`` the cap. For a
decoder lane, ``src_addr`` is the slot address plus 4, ``src_bytes`` the tile
bytes, ``dst_addr`` the tile's output address and ``dst_bytes`` its decoded bytes.
When the tile is finished and all its data writes have been handed to the DMA,
the lane returns ``tile_report_t`` with ``rpt_valid``/``rpt_ready``. A lane is free
again once its report is taken and its read client reports ``rd_busy`` low.

``scp_sched`` passes every report to ``scp_pack`` (``pk_rpt``), and with every
dispatch also sends the job to ``scp_pack`` (``pk_start``). An encoder lane's
substream writer takes its slot and cap from it, and the decode directory takes
each tile's region from it, so that a tile stopped by a decode error keeps the
offset of its region.

DMA read clients
----------------

Client 0 is ``scp_sched``, clients 1 to ``NUM_LANES`` the encoder lanes and the
next ``NUM_LANES`` the decoder lanes. A client sends one ``rd_req_t`` per range.
The DMA returns the range as 8-byte ``rd_item_t`` words covering the 8-byte
aligned addresses from ``addr & ~7`` to the end of the range, in order. In
``RD_MODE_BLOCK`` the words are tagged ``RD_ITEM_HEADER`` or ``RD_ITEM_DATA``; the
header is checked and its stored count used to find the next one, and after
``block_count`` blocks an ``RD_ITEM_END`` follows. In ``RD_MODE_RAW`` every word is
``RD_ITEM_DATA`` and the last is followed by ``RD_ITEM_END``. ``RD_ITEM_RERR``,
``RD_ITEM_BADHDR`` and ``RD_ITEM_DIRERR`` end a range early. ``rd_abort`` discards
whatever is left of the range, and ``rd_busy`` is high while any read of the
client is outstanding or a range is open.

Lane boundary
-------------

In the large build every lane is a partition of its own, timed at its ports
against the port budgets of the constraints. A lane output is therefore taken
to be ready at 40% of the cycle, and a lane input to be due at 60%, whatever
drives them inside the lane. A path from a lane output through the logic of the
top to a lane input has only about a fifth of the cycle left. ``scp_top``
places a register slice (``scp_reg_slice``) on each of these connections:

============================== ================================ ===================
Connection                     Slice                            Added latency
============================== ================================ ===================
lane read request to the DMA   ``gen_rd_req_slice[c].u_slice``  one cycle per range
(``rd_req``, clients 1 to
``2 * NUM_LANES``)
encoder lane report to         ``gen_rpt_slice[i].u_enc_slice`` one cycle per tile
``scp_sched``
decoder lane report to         ``gen_rpt_slice[i].u_dec_slice`` one cycle per tile
``scp_sched``
============================== ================================ ===================

A slice registers valid and payload towards the DMA or the scheduler, and
drives the lane's ready from its own state. It takes a new word only while it
is empty, so it passes one word every second cycle. Each client sends one range
per tile and each lane one report per tile, so the rate is never the limit.
The lane sees its request or report taken one cycle before the DMA or the
scheduler does.

A request held in a slice counts as a busy read (``rd_busy``) for the
scheduler, so a lane is never taken as free while its request is still on the
way. The lane's ``rd_abort`` empties the slice in the same cycle in which it
reaches the DMA, so an aborted request never opens a range later.

The other lane outputs (``sub_o``, ``job_ready_o``, ``tbl_req_o`` and the
rest) and ``cfg_i`` are not registered at the boundary, because every part
meets the clock with them as they are.

DMA write clients
-----------------

``scp_pack`` has ``NUM_LANES + 1`` burst write clients: one per encoder lane
substream and one for the header, index, directory and record. A burst client
sends ``wr_cmd_t`` (a bus-aligned address and beats minus one, at most 16 beats,
never across a 16-beat boundary) and then exactly that many data beats with
strobes, the last marked. Each decoder lane has a block writer in the DMA: after
``bw_base`` it takes ``bw_item_t`` words (an 8-byte header or four coefficients)
and writes them at consecutive 8-byte addresses, and ``BW_ITEM_END`` flushes the
last partial beat. ``wr_idle`` is high when no write is queued, in flight or
awaiting its response.

``scp_sched`` hands the frame status to ``scp_pack`` in ``pack_finish_t`` once
every tile has drained and ``wr_idle`` is high, before the header (encode) or
the directory (decode) is written. ``scp_pack_ctl`` collects the write errors
of its own client while it writes that region, and adds bit [4] to the status
in word 0 of the record when one was seen. The record therefore holds the
status that the scheduler reports with ``frame_done_o``, except for an error on
the record's own writes, whose responses arrive after its first beat.

The packer's proofs (``formal/pack``, run by ``make formal``) also take frames
with a cap table. The caps are free apart from the setup rules, and jobs arrive
in tile order as the scheduler sends them. The proofs show that index entry
``t`` carries tile ``t``'s report and the offset of the header plus
``cap(0) + ... + cap(t - 1)``, that no slot ends past ``budget / 8``, and that
every burst of a lane stays in the slot of its tile. A lane's body bursts
follow each other from the slot start, and its length beat is written once, at
the slot start. The proofs run with four index entries, so the header is 384
bytes there instead of 2,304, and they check lane 0 while lane 1 takes any
share of the jobs. In simulation the same rules are checked by the assertions
of ``scp_pack_ctl`` and ``scp_pack_lane_writer``, against the slot of each job.

Encoder lane
------------

``scp_tcq`` accepts the job, opens the block-mode read, and passes the tile start
to ``scp_ctx`` (table copy), ``scp_rc`` and ``scp_bin`` (block count, cap, start
QP). It stores each block's groups in its input pool with the weighted group
maxima, waits for the retirement of block ``k - d(k)`` and for the block's QP
from ``scp_rc``, quantizes two coefficients a cycle in coding order, and sends groups
with their residuals to ``scp_sdh``. The lag ``d(k)`` comes from an own copy
of ``scp_lag``, which is fed with the header's stored count and steps when the
block is taken. The wait holds while ``d(k)`` or more of the blocks already
taken are still to retire, which a 4-bit count of unretired blocks gives
without comparing block numbers. A block starts as
soon as the walk over its group maxima has found the last group that can be
nonzero. The walk runs ahead of the quantizer in the same order, and the final
coded-group flags are written into the block's metadata when its last group has
been quantized. ``scp_sdh`` fixes the
parity of groups that need it, computes the block bound ``W`` and writes the
level pool of ``scp_bin`` and the block's ``block_meta_t``. Its search for the
change takes three of its seven stages. An item that needs no change skips
them while no item is in the search, which keeps the order, so with the
uniform and TCQ quantizers, and for most blocks with sign hiding, a block's
metadata leaves four cycles after its last item arrives.

Inside a group, levels, residuals and coefficient signs are carried in raster
order (``y * 4 + x``), both in ``tq_item_t`` and in the level pool. A block's
groups are written to the pool in coding order from ``meta.base``, so group
``g`` is at ``meta.base + last_group - g`` modulo 128, and every group from
``last_group`` down to 0 is written, uncoded ones included. A block with
``cbf`` 0 writes no pool word, and the next block may start at its base.
``cg_flags[g]`` is
set exactly when group ``g`` holds a nonzero level. Column ``j`` of a scaling
matrix row is byte ``j`` of ``scale_wr_t.weights``. ``scp_bace`` gives one retire
pulse for every block that is coded, including blocks with ``cbf`` 0, and one
for every raw header of a tail escape, so every block of a tile retires exactly
once. ``scp_tcq``, ``scp_rc`` and ``scp_bin`` count these pulses.

``scp_bin`` codes a block once its metadata is present, its cap check is
complete and the context copy is done, and sends ``bin_pkt_t`` to ``scp_ctx``.
The tail flag goes out in the cycle the block is taken, and the block end is
marked on the last packet of the block's last item, so that a block costs no
cycle beyond its items. Only a block whose last group sends no item takes a
cycle of its own for the mark.
The state machine of the sequencer, the residual passes and the tail escape
are in ``scp_bin`` itself. The other stages are submodules:

====================== =======================================================
Module                 Contents
====================== =======================================================
``scp_bin_block``      metadata queue, the block being coded and its geometry,
                       the items of the block header states and the raw
                       header byte, with ``scp_bin_cap`` (cap check) and
                       ``scp_bin_header`` (QP change and last-position fields)
``scp_bin_prep``       level pool, template sums, Rice parameters and group
                       records, with ``scp_bin_ts_tmpl`` (transform-skip
                       template)
``scp_bin_pass``       operands of the residual passes
``scp_bin_ts``         coded-group flags and passes of transform-skip blocks
``scp_bin_emit``       binarization into packets
``scp_bin_report``     tile report
====================== =======================================================

``scp_ctx`` reads the context, sends
``coder_pkt_t`` with the probability to ``scp_bace`` and writes the updated entry
back, forwarding it when the same context follows within the read latency.
``scp_bace`` codes the packet, emits substream bytes (``sub_bytes_t``) to
``scp_pack``, and raises ``retire_valid`` with the bit position when a packet
marked ``block_end`` is coded. After ``scp_pack`` reports the slot's length
(``sub_done``), ``scp_bin`` sends the tile report, whose final QP is that of the
last block coded before any escape.

The tile's context copy (128 beats) must end before the lane takes its next
tile, because a new copy would restart its rows under the running one.
``scp_bin`` takes no metadata of a tile before its copy is done, including the
closing metadata of a tile cut short by a read error, so the report of such a
tile already follows the end of its copy. ``scp_enc_lane`` also holds the
report itself, as the decoder does: ``copy_open_q`` is set at the tile start
and cleared when the copy is done, and while it is set ``rpt_valid_o`` is low
and ``scp_bin`` sees no ``rpt_ready``. The hold adds no cycle, because the
report always comes later. The assertion ``job_after_copy`` checks that no job
is taken while the copy runs, and ``copy_not_restarted`` in ``scp_ctx`` checks
that no copy starts over another.

Quantizer input pool
~~~~~~~~~~~~~~~~~~~~

The input pool holds 128 group words in four row banks. ``scp_tcq_ingest``
takes a word for a group only when the first row of that group arrives, the
lowest word marked in a 128-bit map of free words, and appends the word to a
group map of 256 entries. The
groups of a block arrive in raster order, so group ``g`` of a block is map
entry ``base + g``, where ``base`` is the map position when the block's header
was taken. The group walk and the quantizer look each group up in the map, one
cycle ahead of their reads. Each of them holds its own copy of the map
(``scp_tcq_map``) beside its lookup, so that no lookup runs from one part to
another. The intake registers each new entry and sends it to both copies, which
write it a cycle after the intake takes the word. A block's groups are looked
up only after the block has landed, several cycles after its last entry,
so the extra cycle never shows, and an assertion in each reader checks that no
lookup meets an entry still being written. The quantizer frees a group's word when it has
finished the group, and the walk frees the words of the groups ahead of the
first coded group, which the quantizer never reads. Up to two words are freed
a cycle.

A header is taken whenever the block queue (eight entries) has room, and a
data row is held only when it starts a group and no word is free, so the ready
of the read item depends on registers alone. Blocks are quantized in coding
order, which runs nearly opposite to their raster arrival, so the first groups
of a block to arrive are the last to be read. Because words are taken group by
group, the next block lands in the words of groups already quantized instead
of waiting for a whole block's space.

The map never laps an entry still in use. Its span, from the base of the block
being quantized to the newest entry, is at most 255: that block (up to 64
groups), the block being walked (up to 64) and at most 127 live words after
them. Simulation checks this span and that every word is taken and freed
exactly once.

Quantizer stages
~~~~~~~~~~~~~~~~

``scp_tcq_quant`` issues the pairs, zero groups and block tokens of a block
and keeps the block metadata and the final group flags in issue order, in two
FIFOs. The flags are kept only in the flags FIFO and enter the metadata of a
coded block's block item as it is written, so group items carry no flags.
``scp_tcq_lanes`` picks two coefficients a cycle from the group word with
their weights, multiplies each by the reciprocal of its weight and rounds
both in two ``scp_tcq_scaler`` instances. ``scp_tcq_assemble`` gathers the
levels of a group, finds the last position and writes group and block items
to the output FIFOs. The three stages pass ``tq_token_t`` and ``tq_scaled_t`` from
``scp_pkg``.

Transform-skip blocks
~~~~~~~~~~~~~~~~~~~~~

A block whose header has ``ts`` set passes the same stages as any other block
and keeps its place in block order in every quantizer mode. Only its
parameters differ. ``scp_tcq_ingest`` takes its group maxima with 4096, the
reciprocal of the flat weight 16. ``scp_tcq_prep`` gives it ``gamma`` 0, the
step size of ``m`` and the shift ``26 + p``, where ``p`` and ``m`` come from
the block QP raised to ``TS_QP_FLOOR``, and ``scp_tcq_lanes`` weighs each of
its coefficients with 16. The metadata carries the block QP itself. Its
levels are clamped to signed 16 bits as for other blocks.

The walk offers a transform-skip block as soon as it has found a coded group,
as it does any block. The block starts at group ``G - 1`` (``G = stored /
16``) whatever its flags, and the quantizer issues every group down to 0,
pairs for the coded groups and zero tokens for the others, two coefficients a
cycle. The walk still frees the words of the uncoded groups ahead of the
first coded one, and the quantizer frees the words from that group down. A zero token at
the start of a block is held for one cycle when the previous block ended in
the cycle before, so that its group item does not meet that block's item in
the assembly. Other blocks never start with a zero group, so the hold never
acts on them. A transform-skip block without a nonzero level is taken as a
single token, as any block with ``cbf`` 0.

With the TCQ quantizer the tokens of a transform-skip block reach the trellis
without steps. The trellis counts the block for the shadow merges but neither
rates it nor takes survivor words for it, and ``scp_tcq_quant`` takes it
without waiting for survivor words or the context copy.
``scp_tcq_trellis_out`` writes the group items of such a block into the
trellis's level buffer as they arrive and queues only its block item, so the
quantizer goes on to the next block while a trellis block ahead of it is still
in its forward pass or traceback. The block leaves after that block's levels,
in its place (see Trellis quantizer). ``scp_sdh`` passes every group of a
transform-skip block unchanged, in a sign-hiding frame as in any other.

``scp_bin`` receives a transform-skip block in the same items as any other
block. Its group items arrive from group ``G - 1`` down to 0, and the fields of
``block_meta_t`` hold:

==================== ===========================================================
Field                Transform-skip block
==================== ===========================================================
``hdr.ts``           1, also when ``cbf`` is 0, when no ``ts_flag`` is coded
``qp``               the block QP, not the raised one
``cbf``              0 exactly when every level of the block is 0
``last_group``       ``G - 1``, with every group written to the level pool,
                     uncoded ones included, so group ``g`` is at
                     ``base + G - 1 - g`` modulo 128
``last_n``           15
``last_x``,          ``Ws - 1`` and ``Hs - 1``, the end of the scan, which is
``last_y``           not coded
``cg_flags[g]``      set exactly when group ``g`` holds a nonzero level
``wbound``           the transform-skip bound of the coding specification, over
                     the coded groups
==================== ===========================================================

A transform-skip block with ``cbf`` 0 carries the other fields of any block
with ``cbf`` 0. It writes no pool word, its last-position fields are 0 and its
bound is 264.

``scp_sdh`` bounds every block. For a transform-skip block, stage e takes
``7 (32 + G) + 40`` with no context bins, and stage f adds each pool word of a
coded group into two accumulators: ``byp(|q|)`` of its 16 positions into the
bypass sum, and 7 times the group's ``ctx(|q|)`` into a context sum held at
``7 rem0 = 49 N / 4``. A word of an uncoded group adds nothing. The metadata
takes the three sums when the block item leaves stage f. Both accumulators
are enabled by the pool write and not by ``advance``, and the group's counts
are formed from the stage f register, so the new logic stays off the path from
``meta_ready_i`` to ``item_ready_o``.

Cap check and tail escape
~~~~~~~~~~~~~~~~~~~~~~~~~

``scp_bin_cap`` checks the block at the head of ``scp_bin``'s metadata queue
while the block before it is coded. The queue holds eight blocks, as many as
the retirement lag lets into flight. The check keeps the bit positions of the
last four retirements, the bounds ``W`` of the last three blocks taken and the
raw-header reserve ``32 + 8 (K - 1 - k)``. In two register stages it takes the
position of block ``k - 4``, the reserve and the three bounds off the capacity,
and in a third it compares ``W(k)`` with the room that is left. The capacity
less the reserve is held in one register, which rises by 8 with each block
taken, so each of the two stages has a single subtraction. The register is
loaded a cycle after the tile start from the capacity and the reserve of the
tile's own job, which delays the tile's first check by that cycle. The room is
ready three cycles after the block before is taken. A block that enters an
empty queue later is compared as it enters, so a block held back by the
retirement wait loses no cycle to its check.

The quantizer can run up to eight blocks ahead of the retirements, so block
``k`` can reach the head before block ``k - 4`` has retired. The check then
waits (``position_ready``) and is ready three cycles after that retirement.

In a lossless frame a head that fails this first form is not reported to
``scp_bin``. The check marks the second form (``second_q``), waits until
block ``k - 1`` has retired, and forms the room again from ``P(k-1)`` with no
bounds of earlier blocks. Only that result can start the escape. The position
of each form comes from a register that is zero while the form is not in use
(``first_read_q``, ``second_bitpos_q``), so the form's select is an OR in
front of the subtraction and not a multiplexer behind it. Block ``k - 1`` is
already in the binarizer when block ``k`` reaches the head, so it retires
without the head, and the wait cannot hang the lane. Outside lossless frames
the check is the same cycle for cycle as before.
Block ``k - 1`` left the queue only after block ``k - 5`` retired, so the head
waits for one retirement at most (assertion ``wait_one_retirement``). The wait
holds only the loop through ``scp_bin`` and ``scp_bace``: a 4x4 block retires
about 15 cycles after ``scp_bin`` takes it, so four blocks pass it in about 18
cycles, against the 46 that 1.384 coefficients a cycle allow.

In the lane as built the wait never occurs. Every coded block sends at least
four items to ``scp_bin_emit`` (tail flag, shape, QP change and ``cbf``), and
the seven registers between ``scp_bin`` and the packet that ``scp_bace`` takes
from ``scp_ctx`` cannot hold the eight items of blocks ``k - 3`` and ``k - 2``.
Block ``k - 4`` has therefore retired by the time ``scp_bin`` starts block
``k - 1``. The wait is kept because a deeper queue in front of the coder would
need it.

When the check fails, ``scp_bin`` sends a terminate bin of 1 with ``flush`` and
raises ``escape_o`` for the rest of the tile. ``scp_bace`` takes the flush as a
tail escape: the flush bytes carry no tile end, and the coder then passes raw
header bytes from ``scp_bin`` (``raw_valid``/``raw_ready``, ``raw_byte``,
``raw_last``) to ``scp_pack``, one a cycle, giving a retire pulse for each. The
last raw byte carries the tile end. ``scp_bin`` sends a raw byte once the next
block's metadata is present or the block is the tile's last, so that a tile cut
short by an input error still marks its last byte. The levels of escaped blocks
are read out of the level pool and dropped to free its words. The quantizer
keeps quantizing the escaped blocks, whose levels are never coded.

Transform-skip blocks in the binarizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``cfg.ts_en`` set, ``scp_bin_block`` codes ``ts_flag`` (``hdr.ts``) after
a ``cbf`` of 1 for every block whose dimensions are both 32 or less
(``ts_shape_ok``). A block with ``hdr.ts`` then goes to ``scp_bin_ts``
instead of the last position. The choice is registered when the block is
taken, and a block with ``hdr.ts`` and a ``cbf`` of 1 must have both the
enable and such a shape (assertion ``ts_only_where_allowed``). Without the
enable the header states, the residual passes and their cycles are those of
a frame coded before transform skip.

Of a transform-skip block's metadata (see Transform-skip blocks above),
``scp_bin`` reads the header, ``qp``, ``cbf``, ``base`` and, in the cap check
only, ``wbound``. It ignores ``last_x``, ``last_y``, ``last_group``,
``last_n`` and ``cg_flags``. The block has ``G = N / 16`` groups, all of which
must be in the pool in the usual order, so group ``g`` is read at
``base + G - 1 - g``. The ``G`` words are released once group ``G - 1`` has been
read. Each group's coded-group flag is taken from its levels.

``scp_bin_prep`` walks the groups in ascending scan order. The left neighbour
of a group can lie several groups back in that order, so ``scp_bin_ts_tmpl``
keeps 16 edge registers beside the first stage: for each group row, the nonzero flags and signs of the
right column of the newest group in that row, and for each group column those
of the bottom row of the newest group in that column. With the order above,
these are always the groups to the left and above. The second stage forms
``u`` and ``v`` of all 16 positions from the group and its two edges, and the
record carries them with the levels and signs. The assertions
``ts_left_edge_adjacent`` and ``ts_above_edge_adjacent`` check that every
edge used belongs to the adjacent group of the same block.

``scp_bin_ts`` sends one item a cycle, as the other residual states do. The
bypass pass sends ``|q|`` in Rice 1 followed by its sign as one Rice 2
codeword of ``2 |q| + sign``, which has exactly the same bins, escape
included. That value can reach 65537, so items carry 17-bit values.

===================================== =========================================
Item                                  Cycles
===================================== =========================================
coded-group flag, or a group of 0     1
inferred flag of the last group       1, without a bin
pass 1 and pass 2 bin                 1
pass 3 or bypass-pass codeword        1, or one per four bins when longer
===================================== =========================================

The budget counter and a count of the block's context-coded bins are checked
against each other at every group start (``ts_budget_balance``), and no counted
bin is sent with the budget at 0 (``ts_budget_kept``). A transform-skip block
takes every other path of an ordinary block: the cap check, the tail escape,
which drops its ``G`` pool words, and the retirement.

Lossless blocks in the binarizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a lossless frame (``cfg.quant`` of ``QUANT_LOSSLESS``) ``scp_bin_block``
codes no ``ts_flag`` and sends every block with a ``cbf`` of 1 to
``scp_bin_ts``, whatever ``cfg.ts_en`` says. Such a block must carry
``hdr.ts`` and have both dimensions at most 32 (assertion
``lossless_block_flagged``), because the quantizer lays out its pool words by
``hdr.ts``. When the block is taken, ``scp_bin_block`` also registers its Rice
parameter ``ts_rice(lossless, cfg.rice, qp)``. The parameter is 1 in every
other frame, so their streams do not change.

``scp_bin_ts`` codes pass 3 in Rice ``mt`` and the bypass pass as one codeword
of ``2 |q| + sign`` in Rice ``mt + 1``, or a zero level in Rice ``mt``. Items
therefore carry a 4-bit Rice parameter of up to 9, and ``scp_bin_emit`` splits
them as before. A larger parameter shortens the escape, so no codeword exceeds
the 34 bins of the lossy case. Long codewords leave in packets of four bypass
bins a cycle, as in the table above. On dense lossless tiles at ``k`` of 3 the
unit testbench measures 2.8 to 3.0 bins a cycle (seeds 1 to 3), against 1.7
on dense transform-skip tiles of lossy frames.

``scp_bin_report`` sets tile status bit 7 (``TS_LOSSY``) in a lossless frame
when it takes a block with a QP above 4 or an escaped block. It is not an
error bit.

Rate controller
~~~~~~~~~~~~~~~

``scp_rc`` gives ``scp_tcq`` the QP of the next block (``qp_valid``/``qp``),
taken with ``block_take``. The controller has its own ``scp_lag``, fed with
the stored count of the header on offer and stepped at each take, and block
``k`` uses the state at the retirement of block ``j = k - d(k)``. A block with
``j < 0`` gets the tile's start QP at once. These are blocks 0 to 3, and up to
block 7 in a tile that starts with small blocks. Because the lag follows the
header on offer, ``qp_valid`` means something only while ``block_valid`` is
high.

Every input of a decision that uses block ``j`` except ``P(j)`` and the row
start of block ``k`` is known when the bound of block ``j`` arrives from
``scp_sdh``, which is always before that block retires. The controller
therefore prepares a verdict for each block ``j`` at its bound and finishes it
at its retirement. When the bound of block ``j`` arrives, it forms ``T`` with
the reserve of block ``j`` (see the coding specification, Rate control) and
``D`` from the stored coefficient counts of blocks 0 to ``j``. The next cycle
forms ``T D`` and ``T Ctile`` in two parallel multipliers (36 by 33 bits), and
the cycle after that writes the four thresholds ``T D``, ``7 T D``,
``9 T D + T Ctile`` and ``16 T D + T Ctile``, with ``T`` itself, into an
eight-entry ring indexed by the block number modulo 8. The fourth threshold is
made from the same two products by a shift and an add.

Both reserves are formed in the cycle of the bound, and the QP of block ``j``
picks one of them. Three registers hold the capacity less the last one, two
and three bounds, so the sum of four bounds costs the arriving bound one
subtract. In a lossless frame the capacity itself takes the place of the
three. A fourth register holds the largest of the last three bounds, so four
times the largest costs one compare and one subtract. The select is one bit
for each of eight block slots, written with the result of ``qp <= 4`` when the
QP of a block is handed out and read at the slot of the arriving bound. The QP
of block ``j`` is always handed out before its bound arrives, and its slot is
next written by block ``j + 8``, which is taken only after block ``j`` has
retired. Because the bit comes from a register, the select adds only the last
multiplexer to the path from the bound to ``T``.

In the cycle in which block ``j`` retires, the controller multiplies the bit
position on the retire port by ``Ctile`` (32 by 32 bits) and compares the
product with the four thresholds, and the bit position with ``T``. The
verdict is kept in a second ring of eight until block ``j + 8`` overwrites it,
by which time every block that reads it has been taken. A verdict serves
several blocks in a row when the lag grows, and none when ``j`` moves on by two.
Whether the verdict of ``j(k)`` is in follows from the count of verdicts less
``j(k)``, which lies between -1 and 8 and is therefore formed on five bits.
When a block that reads verdict ``j`` is already on offer, the cycle of the
verdict steps the previous QP by it and the block's ``row_start``, so the QP is
valid in the cycle after the retire pulse. A row start from QP 4 or below
rises on the fourth threshold instead of ``T D``. A block offered later gets its QP
two cycles after it is offered, because the lag of the block on offer is
registered from its header first, which keeps the lag's sums off the path to
the QP output. Verdicts are made in block order, one a
cycle, and a retirement that comes before its thresholds keeps its bit
position in a ring until they are in.

====================================== ================================
Event                                  Cycle
====================================== ================================
bound of block ``j`` arrives           ``b``
thresholds of block ``j`` in the ring  ``b + 3``
block ``j`` retires                    ``r``, at least ``b + 1``
verdict of block ``j``                 the later of ``r`` and ``b + 3``
QP of a waiting block that reads ``j`` one cycle after the verdict
====================================== ================================

In the encoder lane a block retires no sooner than ``b + 3``. A coded block
waits in the block queue of ``scp_bin`` for the three cycles of the cap check,
and an escaped block sends its raw header after it leaves that queue. The
verdict therefore always comes in the cycle of the retirement there, and
only the unit testbench makes a retirement wait for its thresholds.

The high-water mark raises the QP only if it rose at none of blocks ``j + 1``
to ``k - 1``. A seven-bit record, shifted at each take, holds whether the QP of
each of the last seven blocks was above that of the block before it, and the
lag masks it to its newest ``d(k) - 1`` bits. A rise of any cause sets its
bit, and a block held at QP 63 does not.

The bit position is below ``2^32`` because the cap check keeps it within the
tile's capacity. ``T`` is signed and 36 bits wide, the coefficient counts are
32 bits, ``P Ctile`` is below ``2^64`` and the thresholds are kept as signed
73-bit numbers. The two multipliers of the threshold stage and the product
and compares of the retirement cycle are the controller's longest paths.

``dv/unit/rc`` tests the controller on its own against a reference written
from the coding specification, with exact wide products, under random lane
timing, with tiles cut short and with directed tiles of the high-water rule.
Directed tiles also put a row start from QP 4 and 5 on the fourth threshold,
and the bits of blocks with four unequal bounds on the targets of both
reserves, first at one QP and then with the QP of block ``j`` moving between 4
and 5. The testbench also measures the QP latency with spaced retirements.

Trellis quantizer
~~~~~~~~~~~~~~~~~

With the TCQ quantizer ``scp_tcq_quant`` issues every group of a trellis block
from the start group down to 0 as pairs, and the fourth pipeline stage of ``scp_tcq_lanes``
(``|c|`` times the reciprocal, the weight and the block facts) is tapped into
``scp_tcq_trellis``.
Its own levels are discarded. Its output items are read by the trellis, which
drops the group items of trellis blocks and keeps the block items in order, so that blocks
without a residual and the tile's final item stay in sequence with the coded
blocks.

=========================== ================================================
Module                      Job
=========================== ================================================
``scp_tcq_trellis_front``   five stages: the block parameters, ``z``,
                            candidates and reconstruction by equation (4),
                            and the retirement lag for the shadow merges
``scp_tcq_trellis_costs``   the sixth stage: distortions, Rice lengths,
                            context states from the rate shadow,
                            last-position and group rates, and the exit rates
                            that do not depend on a survivor
``scp_tcq_trellis_acs``     the step register, the rate stage (bit costs from
                            the context states, exit costs, lagged template
                            sums and budget, one cycle) and the
                            add-compare-select of one step a cycle, with the
                            survivor registers and registered outputs
``scp_tcq_trellis_trace``   traceback from the survivor memory, two steps a
                            cycle, writing each finished group to the level
                            buffer through a register
``scp_tcq_trellis_out``     the level buffer's allocation, the writes of
                            transform-skip groups, the block items, and the
                            groups from the last group down to 0 with the
                            final metadata, one item a cycle
=========================== ================================================

The survivor memory is a ring of 1,024 steps in two ``scp_ram_1r1w`` banks of
512 words, one for the even and one for the odd addresses. A word holds both
positions' ``z`` capped at 16 bits, their signs, the group coordinates and,
for every end state, the 3-bit decision and the two zero-or-even bits. A
coded block takes eight words a group when ``scp_tcq_quant`` takes it, which
it may do only while that many words are free. The add-compare-select writes
each block from its own base address, which advances by the block's step
count, and places step ``t`` of a block with last step ``T`` at word
``T - t`` above the base. The traceback therefore reads upwards, in the order
in which the ring is allocated, two words (one step pair) a cycle from one row
of both banks, and frees each pair as it reads it. An all-zero block gives
its words back when it passes the traceback. The forward passes of several
small blocks, or of one 32x32 block, run while an earlier block is traced
back, and a large block's words come free over its traceback instead of at
its end.

The traceback takes a block in the cycle of the previous block's last read,
so blocks follow each other with no gap. An all-zero block passes in one
cycle, which keeps the blocks in order.

The level buffer (``scp_ram_1r1w``, 128 group words) is a ring as well, and
``scp_tcq_trellis_out`` allocates it in block order. A trellis block takes its
start group plus one words when its block item arrives from the quantizer
(the first of its dropped group items names the start group), and its base
goes to the traceback through a queue of four bases, one for every open block.
The traceback starts a block only once its base is there and writes group
``g`` at ``base + g``. A transform-skip block takes ``G`` words at its first
group item and writes every group there itself, so a block of up to 64 groups
waits in the buffer rather than in front of the quantizer. Either kind waits
while the ring has too few free words. The output frees a block's words when
its block item leaves, an all-zero trellis block's as well. The queue of block
items holds four entries, each with the block's base and word count, and the
queue of traceback results has the same depth, so the traceback never waits
on it.

The level buffer has one write port. The traceback writes a group word at most
once in four cycles (one group is four step pairs), and its write goes first.
A transform-skip group is written from a register one cycle after it arrives,
or two when it meets a traceback write, and a new group is taken only when the
register is free by then. A transform-skip block at the head of the queue
starts only once the register is empty, so that its last group is written
before it is read. ``make synth-unit`` meets 2.78 ns by the layout estimate
with 8 ps to spare in ``scp_tcq_trellis_out``, 245 ps in
``scp_tcq_trellis_store`` and 30 ps in ``scp_tcq_trellis_trace``.

The output issues one item a cycle, either a group read or a block
item, and each item waits one cycle in a push register, where a group meets
its level word, so a coded block of ``g`` groups leaves in ``g + 1`` cycles.
A 4x4 block thus takes 8 cycles in the forward pass, 4 in the traceback and 2
in the output, and none of the three adds a cycle between blocks.

The survivor banks, the level buffer with its write select, and the queues of
forward results, level bases and traceback results sit in
``scp_tcq_trellis_store``, and
the scaling matrices of ``scp_tcq`` sit in ``scp_tcq_weights``, so that each
is laid out as a part of its own. The count of free survivor words and open
blocks stays in ``scp_tcq_trellis``, because ``take_ok_o`` is formed from
``take_group_i`` in the same cycle. In a part of its own that path would run
from an input to an output, and the port budgets leave it a fifth of the
cycle.

In TCQ mode ``scp_tcq_quant`` takes a coded block only when the trellis has
survivor words for it and the lane's context copy is done (``shadow_ready_i``
from ``init_done_o`` of ``scp_ctx``). The first blocks of a tile are rated
from the initial shadow, which the copy writes, and in the large build a lane
can wait for the shared table longer than its first fetch takes.

The front end registers ``shadow_i`` before its context lookups, so that the
lookups and the last-position sums start from a flop. A step carries the
``pq`` of every context that each position can use (162 bits a position)
rather than both bit costs of each (432 bits), and the rate stage looks the
costs up. The candidate levels are formed again from ``z`` and the sign in
each stage that needs them rather than carried down the stages.

Before block ``k`` is rated, the front end merges into the rate shadow every
block from the first unmerged one to block ``j = k - d(k)``. Its own copy of
``scp_lag`` steps on the first token of every block, including transform-skip
blocks and blocks with ``cbf`` 0, and reads the token's stored count. Because
``j`` moves on by two blocks at most, a merge takes zero, one or two blocks
(``shadow_merge_o``, ``shadow_block_o`` with the first block's number modulo
8, and ``shadow_second_o`` for the block after it). The merge is decided at
stage 2 and leaves a register when the block's first token is at stage 3, two
stages ahead of the stage that reads the registered shadow. The block has then
passed the retirement wait, so every merged block has retired, and the last
token of the previous block reads the old shadow. Metrics are 42 bits.

The rate stage and the add-compare-select are one cycle each, and the rate
stage reads the survivor registers of the step before the one in the
add-compare-select. The lagged template sums do not depend on the step being
rated, only on the survivor two steps back, so the add-compare-select forms
them for the step two ahead: for every end state and every candidate it adds
the two levels of the candidate to the sums of its predecessor's window,
turns them into the context indices (``fs``, ``fg`` and both Rice
parameters), and keeps the winner's indices with the survivor. The rate stage
then starts from registered indices. Its select between the survivor
registers and their lagged copies is driven by a register of its own
(``a_lag_q``), loaded from the step valid alone, because ``a_valid_q`` also
enables every survivor register. The two differ only in the cycle after a
tile start, when both sources are cleared. With this, ``make synth-unit
UNIT=scp_tcq_trellis`` (commit ``c20286d``) meets 2.78 ns with 16 ps to spare.

Each part of the trellis is laid out alone under the port budgets of the
constraints, which leave a path from an input port to an output port a fifth
of the cycle. The parts therefore register these paths at their own edges.
The step register is the first register of ``scp_tcq_trellis_acs``, so
``scp_tcq_trellis_costs`` hands the step over unregistered, with the rates of
the exits, the group flag and the block flag rather than their costs. The rate
stage scales these rates by lambda beside the branch costs, in the same cycle
as before. Three registers at the outputs add latency but no cycle between
blocks:

=============================== ========================= =====================
Register                        Outputs                   Cycle it adds
=============================== ========================= =====================
survivor write                  ``surv_we_o``,            a survivor word is
(``scp_tcq_trellis_acs``)       ``surv_waddr_o``,         written one cycle
                                ``surv_wdata_o``          after its
                                                          add-compare-select
block end                       ``done_valid_o``,         the forward result
(``scp_tcq_trellis_acs``)       ``done_o``                leaves one cycle after
                                                          the end compare, one
                                                          cycle after the last
                                                          survivor write as
                                                          before
level write and report          ``level_we_o``,           a group word is
(``scp_tcq_trellis_trace``)     ``level_waddr_o``,        written, and the block
                                ``level_wdata_o``,        reported, one cycle
                                ``done_valid_o``,         after the last pair
                                ``done_o``                of the group or block
=============================== ========================= =====================

A coded block thus reaches the output two cycles later, and the forward pass,
the traceback and the output still take blocks back to back. The output
still finds every level word of a block written before it reads the block's
report, because the level write and the report move together.

These figures were measured on the parts alone at the slow corner, with the
layout estimate of synthesis and at both corners of the layout:

=========================== ======== ========= ============== =================
Part                        Commit   Cells     Synthesis      Layout, setup at
                                               slack (ps)     WC / hold at BC
=========================== ======== ========= ============== =================
``scp_tcq_trellis_front``   8523074  31,925    4              74 / 14
``scp_tcq_trellis_acs``     e4d2f32  94,582    8              112 / 14
``scp_tcq_trellis_trace``   32186e3  3,594     6              67 / 22
=========================== ======== ========= ============== =================

Synthesis is ``make synth-unit UNIT=<part>`` and the layout ``make pnr-unit
PNR_UNIT=<part>``. Every layout was routed with no DRC violation and no
unrouted net, and ``make pnr-equiv`` proved every routed netlist equivalent to
its RTL. The unregistered step outputs of ``scp_tcq_trellis_front`` have 16
ps left against their output budget in its synthesis. ``make synth-unit
UNIT=scp_tcq_trellis`` (commit ``8523074``) meets with 6 ps to spare, with
148,414 cells and 12,479 registers. The trellis unit
testbench (``tcq_trellis`` of ``make unit``, commit ``8523074``) measures
1.979 to 1.987 coefficients an eligible cycle over seeds 1 to 6, and
``throughput_tcq`` seed 1 on the small build 1.868 and 1.897 coefficients a
counted cycle on its two lanes, against the target of 1.8.

Decoder lane
------------

``scp_bacd`` accepts the job, opens the raw read of the substream, starts the
context copy in ``scp_ctx``, gives ``scp_deq`` the tile's output address, parses
the substream, and sends ``dec_block_t`` headers and ``dec_level_t`` nonzero levels
to ``scp_deq``. ``scp_deq`` reconstructs into a ping-pong raster buffer and writes
each block with its header through the block writer. ``scp_bacd`` uses the
decoder ports of ``scp_ctx``: two reads from different banks a cycle, one write,
and forwarding of a write to a read of the same context in the next cycle.

``scp_bacd`` is built from these parts:

==================== ==========================================================
Module               Contents
==================== ==========================================================
``scp_bacd_bits``    bit window over the substream and its read request
``scp_bacd_engine``  arithmetic decoding of a context, bypass or terminate bin
``scp_bacd_hdr``     tile start, block header, last position and raw headers
``scp_bacd_walk``    residual walk over groups and passes 1 to 4
``scp_bacd_tmpl``    template window and the template sums
``scp_bacd_plan``    context reads, selection and write-back
``scp_bacd_field``   Rice, Exp-Golomb and fixed-length bypass fields
``scp_bacd_ts``      transform-skip walk, its template buffers and contexts
``scp_bacd_emit``    output register towards ``scp_deq``
==================== ==========================================================

The bin loop decodes one context-coded bin a cycle. While a bin is decoded,
``scp_bacd_plan`` reads the context of the next bin for each of its two
outcomes, one from each bank, and the decoded bin selects between the two
entries in the next cycle. The read addresses come from registers alone. The
choice between the RAM entry and the update of the previous bin (forwarding) is
decided when the reads are planned, and a bin that waits for substream bits or
for room at the output keeps its entry in a hold register, so no select waits
for a compare of context indexes.

The candidates of the next position need its template sums. ``scp_bacd_tmpl``
keeps the partial and excess sums of the current scan position and of the next
one in registers. When position ``n`` closes, the sums of ``n - 1`` and
``n - 2`` are formed from the window before the write, and the level being
written is added where ``n`` lies in their template. The template of ``n - 1``
holds ``n`` only at ``n`` equal to 1 and 15, and the planner adds the final
level of ``n`` there as well. After a group is entered, the sums are rebuilt in
the first cycle, which is also the cycle in which the group's first context is
read.

The bypass-coded remainders and absolute levels take their Rice parameter from
a register, which ``scp_bacd_tmpl`` loads a cycle ahead, so the four-bin field
decode does not wait for the template sums. When a pass is entered, the
parameter is formed from the window for the first position of the pass. When a
field ends, it is formed for the next position of the same pass (``n - 1`` for
an absolute level, the next position with ``gt3`` for a remainder). The
template of that position can hold the position whose level is being decoded
(``n - 1`` holds ``n`` at ``n`` equal to 1 and 15, and the next remainder's
template can hold the position just decoded). The sum of the other template positions then gives, for each
threshold, the room left for the new level, and the level from the field
decoder is compared with that room. The thresholds are at most 48, so the
compare uses the level's low six bits and a test that the rest is zero.

The loop takes a cycle without a bin (a fetch cycle) in these cases:

- the first context-coded bin of a group, and the first bin after a
  bypass-coded field whose next context is not known ahead;
- both candidates in one bank, where only the candidate for a bin of 1 is read
  (the top-left position of a group, the inferred last significance flag of a
  group and the last-position prefix).

Substream window and its end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scp_bacd_bits`` keeps up to 128 bits of the substream and takes the next
8-byte word when it holds 64 bits or fewer. A step of the parser waits until the
window holds 9 bits, the most that any step reads, or until no more bits will
come. The window ends at the tile's last byte, and also at a word with a read
error, which ends it in the same way and keeps the bits of the words before it.
A step that then needs more bits than the window holds stops the tile, and so
does a step of the escape that needs a raw header byte. The blocks completed
before it are written and the block in progress is dropped. Three steps take
bins of more than one syntax element: ``StSign`` takes two signs, and
``StShapeHigh`` and ``StShapeLow`` take the eight shape bins four at a time.
When the window ends inside such a step, after a bin that already decides a
decode error (a positive 32768, ``lw - 2`` or ``lh - 2`` out of range, or a
block past the tile's room), the stop is taken as that decode error and not as
a missing bit. ``StShapeLow`` does the same for an ``lw - 2`` error that
``StShapeHigh`` passed on.

The stop is registered together with whether it ran out of a window closed by a
read error, and the tile status takes the read error or the decode error in the
next cycle, when the tile has already left the bin loop. The result therefore
depends only on the bytes ahead of the first word with a read error, never on
when that word arrives. A read error only in bytes that the decoder never reads
(bytes past the stop bit that the tile's length takes in) leaves the tile
status clear, because the tile can end and stop its read before that word
arrives.

Transform-skip blocks
~~~~~~~~~~~~~~~~~~~~~

When the frame enables transform skip (``ts_en`` of ``frame_cfg_t``), a block
with ``cbf = 1`` and both dimensions at most 32 decodes its ``ts_flag`` before
the last position, and ``scp_bacd`` sends the block header after that flag, with
``hdr.ts`` set to its value. A block with ``cbf = 0``, a block that cannot carry
the flag and every escaped block is sent with ``hdr.ts`` clear. A frame without
the enable takes the same states and cycles as before transform skip existed.

``scp_bacd_ts`` walks a flagged block in ascending groups and positions and
keeps its own budget, group masks and pass state. Each position keeps its
significance and sign in the current group (4x4 cells) once they are known. Two
buffers keep the edges that the next groups read:

=============== ===================== ==========================================
Buffer          Index                 Holds
=============== ===================== ==========================================
column buffer   group column (0 to 7) bottom row of the latest group of the column
row buffer      group row (0 to 7)    right column of the latest group of the row
=============== ===================== ==========================================

A position writes its cell when its sign is decoded or its level is found to
be zero, and an uncoded group writes zeros into both edges. The left group of a
position can lie several groups back in diagonal order, which the row buffer
covers. Within a group, the position before ``n`` in scan is a neighbour of
``n`` only at ``n`` equal to 1 and 15, and there the candidate for a bin of 0
takes that neighbour as zero, which it is until its sign is decoded.

The walk forms the context of the current bin and the two candidates of the
next one from registers alone, as ``scp_bacd_plan`` expects. The context map
puts the two candidates of every branching transform-skip bin in different
banks. The one pair in a single bank, the coded-group flag of group ``G - 2``
when no earlier group is coded, has two equal candidates, and the planner reads
it once. The walk does not branch on a decoded bin beyond choosing between two
prepared steps. During a pass-3 or bypass-pass field the planner reads the
coded-group flag of the next group ahead (a guess that is always exact, because
that flag is the next context-coded bin), so the first bin after a field takes
no fetch cycle either. Every context-coded transform-skip bin therefore takes
one cycle, and an assertion in ``scp_bacd_plan`` checks that every cycle in a
context state of the walk has its entry ready.

Levels leave as they become final: a ``gt1`` of 0, the last greater-than flag of
0 in pass 2, the end of a pass-3 field, or the sign of a bypass-pass level. One
level goes out a beat, always with TCQ state 0. Because a level can become final
on any bin, every transform-skip state waits for room at the output before it
decodes.

The walk stops the tile with a decode error on a level above 32768 or of 32768
with a positive sign. The field decoder stops it on 15 ones in the Exp-Golomb
part of an escape, and the header parser on a bit past the tile's bytes. A
block has at most 64 groups, each with a bounded number of bins, so a corrupt
stream cannot hold the walk.

The unit testbench counts these bins and cycles in the walk's states, with an
always-ready output and no gaps in the substream (seed 1):

=========================== ======================= ======================
Content                     Context-coded bins in   All bins in cycles
                            cycles
=========================== ======================= ======================
16x16 block with every pass 461 in 461              956 in 675
eight dense blocks          3,810 in 3,810          11,376 in 7,154
eight overlay blocks        3,823 in 3,823          5,327 in 4,367
=========================== ======================= ======================

Lossless frames
~~~~~~~~~~~~~~~

In a lossless frame (``cfg.quant`` of ``QUANT_LOSSLESS``) no ``ts_flag`` is
decoded. A block with ``cbf = 1`` goes from the cbf bin straight into the
transform-skip walk, to its first coded-group flag or, for a 4x4 block, to the
``sig`` of its only group, and its header leaves with the cbf bin and
``hdr.ts`` set. The planner reads that first context as the candidate for a cbf
of 1, so the walk still takes one context-coded bin a cycle.

Pass 3 and the bypass pass take the Rice parameter ``ts_rice`` of the frame's
``k`` and the block QP, from a register that follows the QP register of
``scp_bacd_hdr``. The QP is final before the cbf bin, so the register holds the
block's parameter before the first field, and an assertion checks it in every
field state. The field decoder keeps its four bypass bins a cycle for every
parameter. Its value and base are 25 bits wide, because an escape at parameter 8
with 14 ones in its Exp-Golomb part reaches 2\ :sup:`24`. Such a value is far
past the level range and ends the tile with a decode error.

The header parser stops the tile with a decode error on ``lw - 2`` or
``lh - 2`` of 4 in a coded or a raw header. Tile status bit 7 (``TS_LOSSY``)
is set when a block with a QP above 4 is written, and together with bit 5 on a
tail flag of 1. A block that ends in a decode error does not set it, and
neither does a QP below 4, where the reconstruction is exact too.
``scp_deq_out`` writes flags bit 1 in every block header of a lossless frame,
zero and escaped blocks included.

The unit testbench counts 3,776 context-coded bins in 3,776 cycles and 24,695
bins in 9,969 cycles on ten dense lossless blocks of ``k = 6`` with an
always-ready output (seed 1).

``scp_deq`` works in four stages: the scaling weight and the TCQ level, the
product with the weight, the product with the level scale of equation (4)
together with the rounding term, and one shift with the clip to signed 16 bits.
The two shifts of equation (4) are merged per block into a single left or right
shift. ``scp_deq`` takes the blocks, holds the scaling matrices and forms the
first stage. ``scp_deq_scale`` holds the other three, and ``scp_deq_out``
assembles groups into the raster buffer, owns its two halves and writes each
block out. A ``deq_tag_t`` (lanes, group slots and block events) travels with
every stage.

A block whose ``dec_block_t.hdr.ts`` is set is reconstructed by equation (5)
in the same stages: the block QP raised to ``TS_QP_FLOOR``, the weight 16
whatever the scaling lists, ``gamma`` 0 and ``b = 10``, with the TCQ state of
each level ignored in every frame. The merged shift is then a right shift by
``10 - p`` with its rounding term, or none at ``p = 10``. ``scp_deq_out``
notes whether each half holds a nonzero coefficient and sets flags bit 1 of
the written header only for a flagged block that does, or for every block of a
lossless frame. A transform-skip level never reconstructs to zero, because its
step is at least 1, so this is the block with a nonzero level.

Context memory ports
--------------------

``scp_ctx`` holds four banks of 128 entries in ``scp_ram_1r1w``. In the encoder it
is a pipeline stage between ``scp_bin`` and ``scp_bace``. In the decoder it offers
two read ports ``dec_rd_en_i[1:0]``/``dec_rd_idx_i[1:0]`` whose ``dec_rd_entry_o``
is valid one cycle later, and one write port ``dec_wr_en_i``/``dec_wr_idx_i``/
``dec_wr_entry_i``. A read returns the latest write to its index, including a
write in the same cycle as the read. The two reads of a cycle address different
banks or the same index. ``init_start_i`` starts the copy of the frame's table
bank, and ``init_done_o`` rises when it is complete.

Rate shadow
~~~~~~~~~~~

The encoder instance also keeps the rate shadow, from which ``scp_tcq`` takes the
trellis rates of a block. It holds a 6-bit quantized probability
``pq = ((p0 + p1) >> 1) >> 9`` for each of 208 contexts, and changes only between
trellis blocks, so the trellis reads it directly.

=================== ========= ==================================================
Port                Direction Use
=================== ========= ==================================================
``shadow_o``        output    ``shadow_t``, the ``pq`` of every shadow entry
``shadow_merge_i``  input     one-cycle pulse, merge the oldest unmerged block
``shadow_block_i``  input     that block's number modulo 8, valid with
                              ``shadow_merge_i``
``shadow_second_i`` input     merge the block after it as well
=================== ========= ==================================================

Only the contexts that the trellis rates use have an entry. Every other context
has none.

============= ============= ======================================
Shadow entry  Context       Syntax
============= ============= ======================================
0 to 59       0 to 59       SIG, luma and chroma
60 to 155     128 to 223    GT1, PAR, GT3
156 to 207    256 to 307    LAST_X, LAST_Y, CGF, CBF
============= ============= ======================================

The blocks of a tile are numbered from 0 in packet order, and a block ends with
the packet marked ``block_end``. Eight pending arrays ``P[0]`` to ``P[7]`` hold a
valid bit and a ``pq`` for every entry. When a context-coded bin of block ``b``
updates a context that has an entry, ``P[b mod 8]`` of that entry becomes valid
with the ``pq`` of the updated estimates, so the latest write of a block wins.
On the clock edge where ``shadow_merge_i`` is high, every valid entry of
``P[shadow_block_i]`` is copied into the shadow and every valid bit of that
array is cleared. With ``shadow_second_i`` the array of the next block is
merged in the same edge and its valid entries take precedence, which gives
the same shadow as two merges in block order. ``shadow_o`` shows the merged
values from the next cycle.

During the tile-start copy every shadow entry is set to the ``pq`` of its table
entry (the top six bits of the table estimate) and every pending valid bit is
cleared, so nothing carries from one tile to the next.

The trellis merges block ``b`` only after its retirement and before any packet
of block ``b + 8`` reaches ``scp_ctx``, which shares its array, and never during
the tile-start copy. Until the first merge the shadow is the tile's initial
state. Concurrent assertions check these rules, that merges come in block
order, and that no pending write lands in an array being merged.

The shadow (1,248 bits) and the pending arrays (8 x 208 x 7 bits) are flops,
because a merge takes one cycle and the trellis reads many entries a cycle. A
pending write is made one cycle after its context update, from the forwarding
register, which keeps the probability sum out of the read-modify-write loop.
Retirement comes later than that, so a merge always sees the write. The decoder
instance (``DECODER`` set) leaves the shadow out and drives ``shadow_o`` to 0.
``dv/unit/ctx`` tests the shadow on its own against a reference written from
this section.

Performance ports
-----------------

``scp_tcq`` drives ``perf_coefs_o`` (coefficients taken this cycle) and
``perf_eligible_o``; ``scp_bace`` drives ``perf_bins_o`` and ``perf_eligible_o``;
``scp_bacd`` drives ``perf_bins_o``, ``perf_eligible_o`` and ``perf_counted_o``.
The lanes bring them to their own ports. The testbench sums them. Every
performance output of ``scp_bacd`` is registered, so it follows the cycle it
counts by one. In TCQ mode ``scp_tcq`` is not eligible while a block waits for
the lane's context copy, which is the retirement wait of the tile's first blocks.

==================== ======================================================================
Port of scp_bacd     Asserted
==================== ======================================================================
``perf_bins_o``      bins decoded this cycle (0 to 4)
``perf_eligible_o``  parsing, with substream bits in the window and room at the output
``perf_counted_o``   every cycle from the tile's first substream read request to its last
                     bin, except the cycles in which the output to ``scp_deq`` is full
==================== ======================================================================

``scp_dec_lane`` brings these out as ``perf_d_bins_o``, ``perf_d_eligible_o``
and ``perf_d_counted_o``, and ``scp_top`` collects them in ``perf_d_bins``,
``perf_d_eligible`` and ``perf_d_counted`` (``NUM_LANES`` wide), which the
testbench reads hierarchically.

Both encoder units also drive ``perf_counted_o``, which an encoder lane brings
out as ``perf_q_counted_o`` and ``perf_c_counted_o`` and ``scp_top`` gathers in
``perf_q_counted`` and ``perf_c_counted``.

============ ==================================================================
Unit         ``perf_counted_o`` is high
============ ==================================================================
``scp_tcq``  from the tile's read request to the cycle of its last coefficient,
             except cycles in which nothing is issued while the output is held
             by its consumer or the next landed block waits for the retirement
             of block ``k - d(k)``. Cycles spent waiting for ``scp_rc`` are
             counted.
``scp_bace`` from the tile's first packet to the cycle in which its flush is
             taken (tile end or tail escape), except cycles in which no packet
             is taken while the byte output is held by ``scp_pack``
============ ==================================================================

RAM wrappers
------------

Every memory of the design sits behind ``scp_ram_1r1w`` (one read port and one
write port) or ``scp_ram_1p`` (one port that reads or writes). Read data comes
one cycle after the read and is held until the next read. In
``scp_ram_1r1w`` a read of the word written on the same edge returns the old
word.

In simulation and in the proofs the wrappers are a behavioral array. In
synthesis, and in simulation with ``SCP_MACRO_SIM`` defined, an array of up to
4,096 bits is built from flops and a larger one is tiled from the ASAP7
platform's macros. ``scp_ram_1r1w`` takes the register file, ``fakeregfile_64x64``
or ``fakeregfile_32x46``, whose tiling has the smaller total area. An array
deeper than one file is tiled in rows. The top address bits select the row to
read or write, and the read data is taken from the row that was registered with
the read. The macros leave a read of the word being written undefined, so the
wrapper delays every write by one cycle, and a read that hits the delayed write
takes the data from the write register instead of the macro.

Reset never clears a wrapper's array and never undoes a write that the wrapper
has sampled before reset asserts. The delayed write and the flag that marks
fresh read data therefore have no reset. They load from the wrapper's inputs on
every edge and are known after the first clock edge in reset. A read issued
just before reset still returns its word.

``fakeregfile_128x64`` is never used, because the router left spacing faults
along its pin edge. A 5 um halo and 30% utilization cleared them in ``scp_regs``,
but ``scp_tcq_pool``, ``scp_deq`` and ``scp_bin`` kept them even with the rows
kept 5 um away from the macros. An array of 128 words of 64 bits therefore
takes two 64x64 files, 468 um² of macro area against 281 um² for one 128x64
file.
