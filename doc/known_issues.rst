Known issues
============

Every feature of the requirements' unit list is built and in both builds, as
are transform skip, the retirement lag of four to eight blocks and lossless
mode with per-tile caps of the later work. The decoder with two context-coded
bins a cycle, region-of-interest QP maps and per-tile encryption, the other
items of the later work, are not built.
Each entry below names one open item with its best figure and its reason, and
the results document gives the figures in full. The runs listed in
``dv/tests/known_failing.txt`` are four soak seeds of the throughput tests
(Missed targets).

Lossless mode
-------------

A lossless frame returns the encoder's input exactly in every tile whose
status has neither bit 7 (lossy) nor an error bit. Tiles that raised their QP
or used the tail escape are lossy, a tile cut short by an input or decode error
is exact only up to its last good block, and bit depth 16 is refused.

- A lossless tile needs some room above its lossless bits, because the second
  form of the cap check still adds the block's own bound, several times its
  bits, and rate control holds that bound back. In the model, uneven 4:2:2
  10-bit tiles of 400 4x4 blocks stay lossless from 104% of their lossless bits
  and tiles of 40 8x8 blocks from 114% (``make cap-share``, against 138% and
  174% under the earlier rule of four bounds).
- In a lossless tile near its cap, each block whose first form of the cap check
  fails waits for the retirement of the block before it, so the binarizer and
  the coder idle between such blocks. ``ll_cap_edge`` checks these tiles
  against the model, but their coding rate is not measured, and the
  throughput tests code far from the cap.
- Lossless content is coded far below the transform rates, because most of
  its bins are bypass bins and each long Rice code leaves its last packet part
  filled. ``throughput_lossless`` seed 1 on the large build gives 0.27
  coefficients a counted cycle at bit depth 10 (``k = 4``) and 0.19 at bit
  depth 15 (``k = 8``) through the coder, which codes 2.12 and 2.61 bins a
  cycle. The requirements give no target, and lossless mode is meant for
  archive recording and stills, not the 8K60 stream.
- The cover point of a decode error on a dimension of 64 in a lossless frame
  counts every decode error of a lossless frame, because the monitor would
  need to decode the stream to tell them apart. ``ll_dec_corrupt`` checks
  that such a header gives the decode error.
- The packer's proofs of frames with a cap table (``make formal``, tasks
  ``order_caps`` and ``content_caps``) run at four index entries, so with a
  384-byte header, on a 128-bit bus, and check the writes of lane 0 alone,
  because more lanes and entries did not finish. Lane 1 is a copy of the same
  module. In simulation the encoder never fills a slot to its end, so the
  assertions at the slot edge (``burst_in_slot``, ``length_in_slot``) are only
  reached by the proof.

Transform skip
--------------

- In a TCQ frame a transform-skip block that follows a trellis block now
  waits in the trellis's level buffer, so the quantizer goes on while the
  trellis block is traced back. With an always-ready consumer, tiles that
  alternate the two kinds run at 1.874 coefficients a cycle of tile time
  against 1.781 for trellis blocks alone (unit testbench ``tcq_trellis`` seed
  1). In the lane, ``ts_tcq_rate`` seed
  1 gives 1.830 to 1.913 coefficients a counted cycle on such tiles on the
  large build and 1.887 to 1.913 on the small one, but the tile time stays at
  1.04 to 1.29. It is set by the binarizer, which takes one cycle for every
  pass-1 bin of a coded transform-skip group, so no content with coded
  transform-skip groups reaches 1.8 coefficients a cycle of tile time.
- Two transform-skip cover points of the testbench's monitors are rare. The
  budget running out at the last position of a group and an inferred last
  group after empty groups are hit in ``make regression`` only by a few
  blocks of ``ts_enc_frames``, ``ts_enc_dec`` and ``ts_throughput``, so a
  change of their content can lose them.
- Tiles that sit at QP 4 or below on a budget below their content escape more
  blocks than under the earlier rule, because rate control there holds back
  only the four bounds of the cap check and a row start rises only a sixteenth
  of the target past the trajectory. The margin keeps title cards and other
  transform-skip content exact at QP 4 (no title-card tile of
  ``make cap-share`` leaves QP 4, against QP 10 before), and tiles above QP 4
  keep the earlier reserve. Over the tight tiles of ``make cap-share`` (70% to
  110% of their bits, overlay and 4x4 content), 4,225 of 21,888 blocks escape
  from an initial QP of 4 against 3,186 under the earlier rule, and 1,158
  against 1,119 from QP 24.
- A legal stream can code ``ts_flag = 1`` on a block whose coded levels are
  all zero (every ``sig`` of its groups 0), which the encoder never writes,
  so only crafted streams reach it. ``ts_dec_crafted`` codes one such block
  in tile 1 of a two-tile stream for each of the 16 transform-skip shapes.
  The design must write it with flags bit 1 clear and every coefficient 0,
  and the model must decode it the same way.

Decoder errors
--------------

- A read error on substream bytes that the decoder never needs, past the bit
  at which the tile ends, is reported nowhere: the tile status stays clear.
  The tile can end and stop its read before such a beat returns, and the
  result must not depend on when it returns.

Missed targets
--------------

- The quantizer misses 1.8 coefficients a counted cycle on one lane of the
  large build in four of ten soak runs of the throughput tests: 1.764 to 1.797
  with ``throughput`` seed 203 and ``throughput_tcq`` seeds 201, 203 and 204
  (``make soak``, commit ``0dd7b08``, RTL of commit ``9487f57``). Over
  eligible cycles the same lanes give 1.868 or more. The bus does not set the
  figure. The read data channel is busy in 8.0 to 9.2% of the encode frame's
  cycles, and the frame reads 2.025 to 2.026 bytes a stored coefficient, so
  eight lanes at 1.8 would need 29.2 of the 32 bytes a cycle that it carries.
  The loss lies in the read path, which is not fixed. The failing lane's
  landing buffer is empty for 626 to 720 cycles while its quantizer could
  take data, with its own reads outstanding in 508 to 677 of them, and the
  channel is busy in only 69 to 87% of the cycles in which some lane waits
  so. In 128 to 208 of those cycles of lanes 6 and 7, the lane has no read
  outstanding and every read slot is taken.
  A slot is held until the last beat of its burst returns, and the
  testbench's memory interleaves that burst's beats with those of every other
  burst that is due, so the 16 slots can be taken while the channel idles.
  The figures of each run are in the results (Throughput). Every frame
  matches the model, and seed 1 of the regression and the small build's seeds
  101 to 105 meet 1.8.
- With the retirement lag of four to eight blocks, the QP of a 4x4 block
  follows the bit position of block ``k - 8`` instead of ``k - 4``, so rate
  control reacts four blocks later in runs of small blocks. In
  ``throughput_small``, tiles of 1,024 4x4 blocks at the example's bits a
  sample, the escaped blocks moved between modes: 65 of 8,192 uniform blocks
  on the large build (none under the fixed lag), and 192 TCQ blocks on the
  large build (642 before) and 156 of 2,048 on the small one (38 before). The
  cap check keeps every tile inside its slot. The example leaves 8 bits a
  raw header in reserve, two thirds of the 12 bits that a 4x4 block gets, so
  rate control has little room in these tiles.
- The trellis's share of blocks at or below sign hiding in cost is 72.1% on
  the transform set, the product's measure, against at least 90%, and 80.9% on
  the synthetic set (``make rd``, commit ``0d6650a``). The best design attempt,
  a lambda scaled by 284/256 (commit ``dbd022c``), gives 72.6%. The
  floating-point reference trellis itself reaches only 81.2% (82.1% on the
  synthetic set), and the integer trellis's rate estimates make most of the
  gap to it (Results, Rate-distortion), so the target is out of reach of the
  specification's trellis.
- CI misses the half-hour aim on two cores and its CPU time target of
  7,000 s. On eight cores it took 1,764 s with 12,085 s of CPU time at commit
  ``65c7d71`` (``.ci/run``), of which the tests took 7,951 s and the mutant rows
  3,721 s. The two-core run was not repeated. At commit ``9cdeef7``, with
  8,806 s of CPU time, it took 4,407 s (``taskset -c 0,1 .ci/run``), so the
  present list would take about 6,000 s at the same rate, inside the 7,200 s
  that a landing allows but with little room.

Sign-off
--------

The sign-off figures are of the RTL of commit ``a5f5e4c``, and the results
document gives them in full. Every one of the 30 layouts of ``make pnr``
meets and is proved equal to its RTL. Layouts whose RTL has not changed keep
their layouts and proofs of earlier commits, whose RTL of those parts differs
only in package definitions that they do not use.

- ``scp_dma_small`` meets only with a setup margin of 50 ps in its layout
  settings (20 ps to spare). Without it the same netlist missed by 38 ps, from
  a lane read request input through the read issue's address adder, which
  gets 60% of the cycle after the input budget. In the design the request
  comes from the top's register slice, and the large build's crossing run
  meets the clock with 15 ps to spare.
- The logic of ``scp_tcq``'s own top module (2,058 cells and 297 registers
  at commit ``41bcecd``, synthesized with its parts as black boxes, and now
  also its retirement wait with ``scp_lag``) and of ``scp_tcq_trellis``'s
  (93 cells and 14 registers) is not covered by a layout. The logic between
  the parts of ``scp_dma`` and ``scp_pack`` is laid out only at the small
  build's size (``scp_dma_small``, ``scp_pack_small``).
- The layouts of ``scp_dma_landing`` and ``scp_tcq_trellis_store`` meet hold
  only with a second hold repair after the clock tree, at a cap of half their
  cells in buffers (``syn/hold_repair.tcl``). Their wide input buses feed
  registers directly at the 20 ps minimum input delay, and the flow's own
  repair stops at a fifth of the cells.
- The synthesis margins are thin. By the layout estimate the small build meets
  2.78 ns with 21 ps to spare (``make synth-small``), the large build's top
  with 12 ps, its crossing run with 2 ps and its decoder lane with 1 ps
  (``make synth-large-parts``, ``make synth-large-crossing``), and the
  trellis's front alone with 4 ps and ``scp_sdh`` with 8 ps (``make
  synth-unit``). Figures move by tens of ps between runs after small RTL
  changes, so a small change near these paths can turn a run into a miss. The
  layouts, which time the parts with real wires, meet setup with 24 ps or more. The first synthesis of the small build with lossless mode missed by
  554 ps on one path of ``scp_sdh``, which alone met, and a stage moved in the
  RTL mended it.
- The lane boundary is registered only at the read requests and the reports.
  The other lane ports are timed across the boundary by
  ``make synth-large-crossing``, not by a layout. They meet there, and the
  run's worst path, with 2 ps to spare, lies in the scheduler's setup.
- Tiling the 128-word register-file arrays from 64x64 files, which removed the
  router faults at the 128x64 file's pin edge, doubles the register files of
  those arrays. Counted from the wrapper's choice, the large build's macro
  area grows by about 36,700 um\ :sup:`2` (55,060 to 91,760) and the small
  build's by about 9,740 um\ :sup:`2`.
- Only ``smoke``, ``ll_degrade``, ``ll_reencode``, ``table_write_reset``,
  ``record_write_error`` and ``dec_error_order`` seed 1 ran on the small
  build's netlist of commit ``a5f5e4c`` (``make gls``), and ``ts_dec_frames``
  seed 1 and ``reset_mid`` seed 12 on the earlier netlist of commit
  ``324bb6c``. The netlist keeps no lane ports, so tests that
  compare the levels inside the lanes, such as ``enc_dec``, cannot run on it.
  The runs have no delays and use the project's own RAM macro models.
- ``make gls-reset`` starts from power-up with the AXI inputs idle. A reset in
  mid-traffic runs on the netlist only as ``reset_mid`` seed 12.
- The full-size example frame with TCQ was encoded by the design byte for byte
  equal to the model from the testbench of commit ``6d2b680``, before the lane
  registers, the quantizer's area changes and the registered trellis ports.
  The sign-hiding frame has been run on the design only under the earlier rate
  rule.

Coverage
--------

550 of the 558 cover points were hit by ``make regression`` at
commit ``4c37ea8``. The others are listed with their reasons in
``dv/coverage/known_misses.txt``. A test that fails with ``$fatal`` writes no
coverage data.

- The cap overflow at ``scp_pack`` and in the tile status cannot be reached,
  because the cap check of the coding specification keeps every tile inside
  its slot.
- The write error of an encoder tile in the lane's report cannot be reached,
  because ``scp_pack`` sets it after the report. ``tile_write_error`` checks
  the bit in the record and the index.
- The rate controller's late thresholds and queued decisions cannot be
  reached in the lane, which retires a block three cycles after its bound at
  the earliest. The rate controller's unit testbench reaches both.
- The encoder lane's held report (``report_held_for_copy``) cannot be reached
  at the top level, because ``scp_bin`` and ``scp_ctx`` already wait for the
  context copy. The lane's unit testbench reaches it on a copy of the RTL
  without those holds.
- The register slice's flush (``flushed_word``) cannot be reached, because the
  report slices take no flush and a lane's read request always finds its DMA
  client idle.
- The register slice's stall (``held_word``) is reached only at the decoder's
  report slices, by ``report_together`` seed 9, in frames whose tiles stop
  with a decode error before they write. Seeds 2 and 5, which reached it
  before transform skip, no longer do. Two encoder reports never met in
  one cycle, because each follows its own slot's length write on the one write
  address channel, and a read request slice never holds a request.
- The cap check's wait (``check_waits_retirement``) is reached only by the
  second form of the cap check in lossless frames, which waits for block
  ``k - 1``. The first form never waits for block ``k - 4``, because the
  registers between ``scp_bin`` and the coder hold fewer items than two small
  blocks send. ``lag_cap_wait`` holds the coder's output back to try it, and
  the ``bin`` unit testbench never reaches it either.
- An allocation of a read slot in the cycle its client is flushed
  (``alloc_in_flush``) is reached only by the DMA's unit testbench, and the
  coverage report reads only the top-level suites.

Mutants
-------

- Rows 9, 10, 18, 23, 36, 38, 39, 52 and 54 survive their tests and are
  proved equivalent, rows 18, 23 and 52 on the RTL of commit ``aa59ba8`` and
  the others on that of commit ``324bb6c``, whose RTL of their units is
  unchanged. CI runs no test for a proved or waived row and only checks that
  its line still holds the table's old text, so a later change in a unit that
  holds a proved row needs ``make mutants-equiv`` again, which CI does not
  run.
- Row 20 (``scp_bin``) survives and is waived. A group reaches pass 2 only
  with a level above 3, so its sign count is never 0 or 31, and a proof would
  need that invariant across the group record of ``scp_bin_prep``.
- Row 60 (``scp_pack_ctl``) survives and is waived. Without a cap table the
  packer's kept cap of every tile equals the frame's equal cap when the index
  is written, so the fault changes no output, and a proof of the unit alone
  would need that invariant of its cap RAM. These are the two waivers that
  the requirements allow.

Weaknesses found by review
--------------------------

- A rate-controlled tile writes at most about ``T / C`` of its cap, because
  the target keeps four times the largest bound of the four blocks in flight
  aside for the cap check. The full-size example writes 85.9% of its budget
  with sign hiding and 86.5% with TCQ (model alone, commit ``6d2b680``), and
  ``rate_example`` seed 1 writes 73.3%. The row starts also hold the QP
  between seven eighths of the trajectory and the trajectory, so a tile can
  end up to an eighth below its target.
- A tile whose bits pass ``T`` rises at every block from there. The full-size
  frames have 42 rises past the target with sign hiding and 28 with TCQ, with
  final QPs up to 34 and 32, and tile 0 of ``rate_example`` seed 1 rises from
  QP 27 to 33 over its last six blocks.
- A tile that runs at its target while larger blocks enter the window of four
  can fail the cap check and escape its last blocks, although it stays inside
  its slot. No block escaped in the full-size example frames or in
  ``rate_example`` seed 1, and other seeds of the example frames were not run.
- ``rate_on_track`` seed 3 fails in the model alone and is not in the
  regression. Tile 0 of its first frame falls from QP 35 to 29 at row starts
  and then runs ahead of its trajectory, until the bits of block 155 pass the
  target by 30 bits and block 159 rises, which the test counts as a
  high-water rise. Row starts every 8 blocks bring a fallen QP back one step
  at a time, too slowly to keep the tile under its target, so the cause lies
  in the test's premise rather than in the mark.
- The trellis's rates are estimates by design, because template positions in
  other groups and in the two latest steps count 0 and the budget is taken two
  steps late. The coded bits always follow the syntax.
- The transform set applies no prediction, and every block carries the DC of
  its samples. Blocks of a prediction residual have not been measured.
- ``rate_cap_edge`` takes a tile that lands exactly on its cap as the cap
  check's sum equal to the capacity. A tile whose length equals its cap was
  not found in 6,750 model frames.
- The quantizer keeps quantizing the blocks of a tile after its tail escape.
  Their levels are dropped, which is harmless but costs time.
- The quantizer's group map is held twice, once beside the group walk and
  once beside the quantizer, so that neither lookup crosses a part. It costs
  1,792 registers an encoder lane more than a single map with two read ports.
- The input pool's group maxima (128 words of 32 bits) take 4,096 registers,
  because the RAM wrapper builds arrays of up to 4,096 bits from flops. A
  macro for that array needs a change to the wrapper, which other units share.
- The ``large-macro`` suite runs under Verilator, which has no x. An undefined
  macro output would show only as a wrong value.
- The model, the unit testbenches' references and the RTL were all written
  from the same specification, and a shared misreading would not show. The
  trellis model is also checked against ``dv/model/trellis_check.py``, which
  has the same origin.
- Byte flips inside a substream can decode to other legal levels with no
  error, because the format has no check bits. The decoder stays within its
  region and the next tile is correct.
- ``scp_bacd`` has 818 lines, about 240 of them logic, and most of them
  connect the ports of its stage submodules. Moving its tile report out would
  add about as many port lines as it saves, and it was left whole.
