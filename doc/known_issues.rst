Known issues
============

Each item names an open point and its reason. Failing tests and missed
targets come first, then timing and sign-off steps not yet run, then surviving
mutants, then weaknesses found by review. Every feature of the requirements'
unit list is built and in both builds.

Failing tests and missed targets
--------------------------------

The tests that run in ``make test`` but do not fail it are listed in
``dv/tests/known_failing.txt``, each with its reason.

- The trellis unit testbench (``tcq_trellis``) passes every level and metadata
  check and fails its back-to-back rate: 1.705 coefficients a cycle on dense
  QP-4 blocks with an always-ready consumer, against 1.8. The trellis output
  takes two cycles a group and its level buffer holds two blocks, which small
  blocks feel most. At the top level with AXI latency 150, ``throughput_tcq``
  measures 1.89 to 1.96 coefficients an eligible cycle.
- ``throughput`` and ``throughput_tcq`` fail their quantizer figure with
  input starvation counted (coding specification, Synthetic test frames). With
  one 64-block dense tile on every lane and AXI latency 150, the quantizer
  takes 0.930 to 1.805 coefficients a counted cycle on the large build and 1.734
  to 1.800 on the small build, against 1.8, and 1.229 to 1.329 in TCQ mode on
  the small build. The testbench option ``+stall_detail`` sorts every counted
  cycle without a coefficient by its cause and prints the counts at each tile
  end. The largest cause is the wait for the block's QP, because ``scp_rc``
  waits for the bound ``W`` of block ``k - 1`` to leave ``scp_sdh``: 729 to
  753 counted cycles a tile on the small build, 3,924 to 6,730 in TCQ mode and
  up to 17,410 on the large build. The next is the start of a tile, about 155
  cycles of read latency and then the landing of the first block (about 260
  cycles for a 32x32 block on the small build). A block cannot start before
  it has landed, because the first group in coding order is the last to arrive
  in raster order. The input pool now takes its words group by group, which
  removes the whole-block reservation. On the large build it cut the counted
  wait for a landing block from up to 1,030 cycles a tile to at most 290, and
  with the QP wait left out of the count the lanes would take 1.83 to 1.93.
  The small build's figures are unchanged, since its remaining wait is at the
  tile start. With ``scp_rc``
  changed locally to decide from the retirement of block ``k - 4`` alone (not
  part of the design), the earlier whole-block pool gave 1.69 to 1.83 on the
  large build. Its remaining wait is the 11 cycles of each QP decision after a
  retirement and the first blocks' landing at the shared bus rate of 4 bytes a
  cycle a lane. Keeping the DMA's last four read slots for clients with less
  than half of their landing buffer reserved gained under 1%, and was taken
  back because the DMA unit testbench's long raw range then stopped short in
  the large build.
- The trellis misses its second rate-distortion target (``make rd``): 78.0%
  of the measured blocks have a cost at or below sign hiding at the same QP,
  against at least 90%. The floating-point reference trellis reaches 80.9% on
  the same blocks, so most of the shortfall lies in the trellis as specified
  (its template sums leave out other groups and the two latest steps) and in
  the comparison, which costs the sign-hiding block with the trellis's
  lambda. The average cost excess over the reference is 0.38%, within the
  1.5% target.
- The full-size example frame (``make example``) has been encoded by the
  design with sign hiding, byte-exact against the model. With TCQ, which the
  example descriptor names, it has been run on the model alone (README,
  Example frame). The design run with TCQ takes about half an hour and has
  not completed.
- Line and branch coverage has not been measured against the 90% target, and
  the test plan's cover points are not written yet.
- ``.ci/run`` took 20 minutes (1,185 s) on an 8-core machine, against the
  aim of ten. The regression and the mutant runs take about 19 minutes each
  side by side, and the longest single jobs are the trellis and decoder unit
  testbenches and ``enc_tcq_sweep`` on the large build.

Timing and sign-off
-------------------

- The whole design has not been synthesized since the trellis and the
  decoder's bin-loop pipeline were added. Before both, ``make synth`` missed
  2.78 ns by 316 ps (large build, 2,472,765 cells) and 328 ps (small build),
  every failing path in the decoder's residual walk. After the decoder's
  change the small build missed by 88 ps, on the decoder's template window
  through the Rice parameter and the four-bin bypass decode into the walk's
  registers. Forming the next position's Rice parameter a cycle ahead would
  remove it. The large build needed 12.5 GB and 31 minutes with one thread
  without the trellis, which adds about 200,000 cells a lane, so a full run of
  the large build with the trellis may not fit a 24 GB machine.
- Units synthesized alone (``make synth-unit UNIT=name``) meet 2.78 ns by the
  layout estimate with thin margins: ``scp_tcq`` by 7 ps (199,590 cells, -260
  ps with ideal wires, on the port path from ``rd_item_i`` to
  ``rd_item_ready_o`` in ``scp_tcq_ingest``), ``scp_bacd`` by 9 ps,
  ``scp_dec_lane`` by 49 ps, ``scp_rc`` by 17 ps, ``scp_ctx`` by 30 ps and
  ``scp_deq`` by 136 ps. Figures moved by about 50 ps between runs after
  small RTL changes.
- ``scp_tcq`` has not been synthesized since its input pool took words from a
  free list with a group map (``make synth-unit UNIT=scp_tcq``). The one run
  was stopped by the host running out of memory. The read item's ready no
  longer depends on the item, so the port path above is gone, but the free
  list and map add about 2,700 flops a lane with their read multiplexers, and
  the map lookup for the quantizer's next group and the walk's new map stage
  are untimed. The run's early gate count put about a fifth of the gates in the
  free list, so a bit map of free words with a priority encoder may be the
  smaller choice.
- Layout has been run on ``scp_ctx`` and ``scp_pack_ctl`` alone (``make pnr``),
  which met timing at both corners with no router DRC violation. The whole
  design has not been laid out, and no routed netlist has been checked for
  equivalence.
- The specification gives the trellis's ``shift'`` as 20 to 41, but QP 0 to 4
  at bit depth 16 in 64-wide blocks gives 19. The RTL and the model handle 19.
- ``scp_bin`` (742 lines, about 412 of logic), ``scp_bacd`` (780 lines, mostly
  port connections), ``scp_deq`` (699) and ``scp_tcq_quant`` (714) are longer
  than the house guide of about 600 lines.

Surviving mutants
-----------------

Rows 9, 10, 18 and 23 of ``dv/mutants/table.csv`` survive and are proved
equivalent to the design by ``make mutants-equiv`` (``doc/mutants.rst``).
Row 23 was proved against ``scp_ctx`` before the rate shadow was added, and
must be proved again. These rows survive without a proof:

- Row 20 (``scp_bin``, sign pass entered with no signs): costs a cycle and
  codes nothing, and is probably equivalent in function.
- Row 34 (``scp_bin_cap``, bound of block ``k`` cut to 23 bits): a block's
  bound is below ``2^17`` for every legal block (the largest, a 32x32 block of
  16-bit levels, is 58,312), so the cut never changes the sum.

- Row 36 (``scp_tcq_trellis_acs``, end choice cleared to 1 instead of 0):
  the cleared value is probably overwritten before it is read. No proof has
  been run.
- Row 38 (``scp_tcq_trellis_front``, ``>`` for ``>=`` in a clamp to a cap):
  equivalent by inspection, because a value equal to the cap gives the cap
  either way. No proof has been run.
- Row 39 (``scp_tcq_trellis_acs``, loop bound one past the end): the extra
  iteration only reads past an array, and the row is probably equivalent.
- Row 44 (``scp_ctx``, read enable of a context bank raised for every way):
  it reads a way whose data is not used, so it probably changes only power.

Review weaknesses
-----------------

- The high-water rise of the rate controller only ever raises the QP. The mark
  ``T - (T >> 3)`` lies on the linear trajectory at seven eighths of the tile,
  so a tile that follows its trajectory passes the mark near its end and its
  QP then climbs by one on every block to 63. On the scaled example frame
  (``rate_example``) both tiles end at QP 63 and write 63% of the budget. On
  the full-size example (``make example AMPLITUDE=58``) 31 of the 64 tiles end
  at QP 63 and the frame writes 4,922,064 of its 6,250,000 bytes. No block
  escapes, but the last blocks of such a tile are coded with no levels. The
  rule is the specification's, so the model and the RTL agree, and the rule
  needs changing (a mark above the trajectory rather than on it).
- The QP of block ``k`` depends on ``Wmax`` over blocks 0 to ``k - 1``, so the
  quantizer can start block ``k`` only after block ``k - 1`` has left
  ``scp_sdh``. On the dense test frame this lowered the quantizer's eligible
  rate from 1.882 to 1.823 on the slowest lane of the small build. A ``Wmax``
  over blocks 0 to ``k - 4`` would remove the wait.
- The trellis's rates are estimates by design: template positions in other
  groups and in the two latest steps count 0, and the budget is taken two
  steps late. The coded bits always follow the syntax.
- The tile write-error bit (status bit 6, frame bit 14) and an input error
  after a tail escape are reached only by cover points, not by a test.
- The ``CutReadError`` case of the ``scp_bacd`` unit testbench sends its read
  error in place of the fourth data word, so a tile of four words or fewer
  ends normally and the case fails. Its draws follow the design's cycle
  timing, and with the current RTL seed 1 draws such a tile, so ``unit/bacd``
  is listed as failing. The testbench needs the error placed inside the tile.
- ``rate_cap_edge`` takes "a tile that lands exactly on its cap" as the cap
  check's sum equal to the capacity. A tile whose length equals its cap was
  not found in 6,750 model frames.
- The quantizer keeps quantizing the blocks of a tile after its tail escape.
  Their levels are dropped, which is harmless but costs time.
- The ``large-macro`` suite runs under Verilator, which has no x, so an
  undefined macro output would show only as a wrong value.
- The testbench's reference is the C model, and the model and the RTL were
  written from the same specification, so a shared misreading would not show.
  The trellis model is also checked against a second implementation
  (``dv/model/trellis_check.py``), and the unit testbenches of ``scp_bace``,
  ``scp_bin``, ``scp_bacd``, ``scp_ctx`` and ``scp_tcq`` carry references of
  their own, all written from the same specification.
- Byte flips inside a substream can decode to other legal levels with no
  error, because the format has no check bits. The decoder then stays within
  its region and the next tile is correct.
