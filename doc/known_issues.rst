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

- ``throughput`` and ``throughput_tcq`` fail their quantizer figure with
  input starvation counted (coding specification, Synthetic test frames). With
  one 64-block dense tile on every lane and AXI latency 150, the quantizer
  takes 1.747 to 1.866 coefficients a counted cycle on the large build and
  1.776 to 1.831 on the small build (seed 1), against 1.8, and 1.744 to 1.853
  and 1.772 to 1.824 with TCQ. Four lanes of eight and one of two miss. These
  are the figures after the second attempt, in which the input pool took its
  words group by group and the rate decision came to depend on the retirement
  of block ``k - 4`` alone (before it, 0.93 to 1.80, and 1.23 to 1.33 with
  TCQ). The testbench option ``+stall_detail`` sorts every counted cycle
  without a coefficient by its cause. On lane 0 of the small build, out of
  12,846 counted cycles, 529 wait for the QP, because the decision takes about
  8 cycles after each retirement that releases a block, 453 wait for a block
  to land, and 155 are the read latency at the tile start. A block cannot
  start before it has landed, because the first group in coding order is the
  last to arrive in raster order. Forming ``T D`` and the other products before
  block ``k - 4`` retires (every input but ``P(k-4)`` is known once the block
  leaves ``scp_sdh``), so that only the compares follow the retirement, would
  remove most of the QP wait. A wider read item would shorten the landing.
- The trellis misses its second rate-distortion target (``make rd``): 81.0% of
  the measured blocks have a cost at or below sign hiding at the same QP,
  against at least 90%. This is after the second attempt, which flattened the
  trellis's bit-cost table (coding specification, Rates and costs) and took
  the figure from 78.0%. The floating-point reference trellis reaches 80.9% on
  the same blocks, so the integer trellis is no longer the limit. The
  shortfall is in the sparse blocks of the synthetic frames. The trellis is at
  or below sign hiding on 42% of the blocks with 10% to 30% nonzero levels and
  54% of those with fewer, against 95% with more than 30% (README, Measured
  results). The nonzero coefficients of a sparse block are
  drawn with uniform magnitudes of up to 4095, so its cost is nearly all rate
  and a TCQ block costs about as much as a sign-hiding block at the same QP.
  An isolated coefficient gains little from the choice of state, so its level
  comes from one quantizer whose step is 12% coarser than the sign-hiding
  step, while sign hiding saves a sign bit in many of those groups. Changes to
  the trellis's own lambda, to its cost table, to the context-init tables and
  to its parity rates each moved the share by a few points at most on these
  frames, and none of them, alone or together, came near 90%. Note also that
  23 of the 129 blocks that both quantizers leave all zero count against the
  trellis, because the coder's integer bit position splits a fractional bit
  differently in the two runs.
- The full-size example frame (``make example``) was encoded by the design
  with sign hiding, byte-exact against the model, under the earlier rate rule.
  Under the present rule it has been run on the model alone, with both
  quantizers (README, Example frame). A design run with TCQ was started and
  had not finished after 45 minutes on a loaded machine when these figures
  were recorded, so neither quantizer has a design run under the present rule.
  With sign hiding 7 of the 64 tiles still end at QP 63 (31 under the earlier
  rule), and why those tiles climb has not been examined.
- Coverage (``make coverage``) has been measured on the small build only
  (36 runs), without ``enc_tcq_frames`` and ``enc_tcq_sweep``. On a heavily
  loaded machine both passed the runner's 30-minute limit with the
  instrumented testbench, and the large build's instrumented testbench had not
  finished compiling after 100 minutes, so the large build and the macro suite
  have no figures yet. On the runs measured, lines are at 98.31% and branches
  at 97.45%, and every unit is above 90% in both. Four runs of the large build
  (``smoke``, ``enc_frames``, ``dec_frames`` and ``enc_sweep``) added to that
  data leave both figures unchanged and hit the 12 DMA lane bins below.
  The uncovered points are mostly decoder checks for truncated bits and level
  ranges in ``scp_bacd_hdr`` and ``scp_bacd_walk``, the default arms of
  state-machine cases in ``scp_deq``, ``scp_pack_ctl``, ``scp_sched`` and
  ``scp_regs`` (not excluded, because their cases were not checked to be
  full), and the arms taken when a ready is low while its valid is high, which
  the tests never arrange for those handshakes.
- 325 of the 376 cover points were hit on that data. Of the rest, 12 are the
  DMA lanes 2 to 7 that only the large build has, 24 are TCQ crosses that
  ``enc_tcq_sweep`` should reach, 4 are the decoder's read and write errors
  that ``dec_axi_errors`` aims at, and one (reset during an APB wait) was
  taken out of the plan because the specification does not say what an
  access cut by reset returns. The remaining 10 are listed with their reasons
  in ``dv/coverage/known_misses.txt``: a cap overflow, which the cap check
  prevents, an input error after a tail escape, a tile-owned write error on
  encode, three same-cycle races in ``scp_regs``, a decoded byte count that
  differs from the index, a residual level out of range, and the directory
  range check code.
- ``dec_axi_errors`` and ``tile_write_error`` found that a write error on a
  decoder tile's output set the tile's write-error bit but not frame status
  bit 4. The design now sets bit 4 for a write error in either direction, as
  the interface specification says, and both tests pass. The coverage figures
  above were taken before that change.
- Tests that fail with ``$fatal`` write no coverage data, so the known-failing
  ``throughput`` and ``throughput_tcq`` add nothing to the figures.
- ``make coverage-report`` on the data of the last ``.ci/run`` regression
  fails on two cover points that no run hit, ``scp_rc.decision_queued`` and
  ``scp_tcq_trellis.trace_back_to_back``. Lines (98.71%) and branches
  (97.72%) meet their target. The run before it had failed earlier, on a
  missing data file, so these two points had not been checked on the
  present design.
- CI is over its half-hour aim on a shared machine (README, CI time). The
  instrumented large testbench's build and its two ``throughput`` tests are
  the regression's critical path, and coverage counters make every
  regression test about 2.5 times slower than without them. Collecting
  coverage in a separate run outside the per-landing regression would remove
  most of that.

Timing and sign-off
-------------------

- The small build synthesized whole (``make synth-small``, one of the two
  builds of ``make synth``) meets 2.78 ns with 29 ps to spare by the layout
  estimate, with 1,009,253 cells. The first run of this session missed by 78
  ps on the rate controller's ``9 T D`` add after the product, which is now
  folded into the high-water compare as one three-operand sum. The second
  worst endpoints in that run were in the decoder's template window, so the
  decoder keeps a thin margin. The figure was taken just before the decoder's
  report was made to wait for its table copy (one register and two gates).
  The large build has not been synthesized with the trellis. Without it, it
  needed 12.5 GB and 31 minutes, and the trellis adds about 200,000 cells a
  lane, so it was not run on a 24 GB machine that was shared with the
  regression. Running it on a larger machine, or lane by lane at reduced size,
  is the next step.
- Units synthesized alone (``make synth-unit UNIT=name``) meet 2.78 ns by the
  layout estimate with thin margins: ``scp_tcq`` by 7 ps (199,590 cells, -260
  ps with ideal wires, on the port path from ``rd_item_i`` to
  ``rd_item_ready_o`` in ``scp_tcq_ingest``), ``scp_bacd`` by 16 ps,
  ``scp_dec_lane`` by 129 ps, ``scp_rc`` by 18 ps (in a digit-serial multiplier, with
  about 1.1 ns to spare in a build for speed), ``scp_ctx`` by 30 ps and
  ``scp_deq`` by 136 ps. Figures moved by about 50 ps between runs after
  small RTL changes. The ``scp_tcq`` figure was taken before the trellis's
  traceback went to two steps a cycle and its output to one item a cycle.
  A run of ``make synth-unit UNIT=scp_tcq`` after that change had not
  finished after 65 minutes on a loaded machine. Both instances of the
  changed ``scp_tcq`` are inside the small build's whole-design figure above,
  which meets 2.78 ns, but the unit's own figure has not been taken again.
- ``scp_tcq`` has not been synthesized alone since its input pool took words
  from a free list with a group map (``make synth-unit UNIT=scp_tcq``). The one
  run was stopped by the host running out of memory. The read item's ready no
  longer depends on the item, so the port path above is gone, but the free
  list and map add about 2,700 flops a lane with their read multiplexers. They
  are timed only inside the small build's whole-design run. The run's early gate count put about a fifth of the gates in the
  free list, so a bit map of free words with a priority encoder may be the
  smaller choice.
- Layout has been run on ``scp_ctx`` and ``scp_pack_ctl`` alone (``make pnr``),
  which met timing at both corners with no router DRC violation. The whole
  design has not been laid out, and no routed netlist has been checked for
  equivalence.
- ``scp_bin`` (742 lines, about 412 of logic), ``scp_bacd`` (800 lines, mostly
  port connections), ``scp_deq`` (699) and ``scp_tcq_quant`` (714) are longer
  than the house guide of about 600 lines.

Surviving mutants
-----------------

Rows 9, 10, 18, 23 and 39 of ``dv/mutants/table.csv`` survive and are
proved equivalent to the design by ``make mutants-equiv``. Rows 36
(``scp_tcq_trellis_acs``, end choice cleared to 1) and 38
(``scp_tcq_trellis_front``, ``>=`` for ``>`` in a clamp) survive and are
equivalent by inspection, but their checks ran out of a 3,600 s budget on a
loaded machine, for the design's own reference as well, so they have no proof
yet. They are listed in ``dv/mutants/open.txt``, so ``make mutants`` reports them and does not fail (``doc/mutants.rst``). For
``scp_tcq_trellis_acs`` the checker found no relation between the registers
and asked for the reset (``rst_ni``) to be named, which the job does not do
yet. Naming it, or raising ``EQUIV_BUDGET`` on an idle machine, is the next
step. Rows 20 and 34
survive and are waived, each with its reason, in ``dv/mutants/waived.txt``.
Row 44 survives its original test, ``enc_frames``, and is run against the
context memory's unit testbench instead (``doc/mutants.rst``). After a change
to the RTL, rows whose line moved are followed with
``python3 scripts/mutants.py relocate``, and a change to a unit that holds a
proved row needs ``make mutants-equiv`` again.

Review weaknesses
-----------------

- The rate controller's high-water mark is met in the first blocks of a
  tile. At block 4 the decision sees only block 0, which costs more bits per
  coefficient than the tile's average because its contexts start from the
  table, so the mark one eighth above the trajectory is passed. The decision
  lags four blocks, so the mark is met again at every block until blocks of
  the higher QP retire, and only row starts bring the QP down again. On the
  scaled example frame (``rate_example`` seed 1) both tiles rise from QP 24
  to 33 at blocks 4 to 12, fall one step at each row start (every 72
  blocks), end at QP 25 and write 37,460 of the 66,585 budget bytes (56%).
  No tile climbs to QP 63 any more. In ``rate_on_track`` seed 1, whose tiles
  need 16/17 of their target at the start QP, the QP rises up to 5 steps in
  blocks 4 to 10 and, without row starts, stays there to the end of the
  tile.
- The trellis's rates are estimates by design: template positions in other
  groups and in the two latest steps count 0, and the budget is taken two
  steps late. The coded bits always follow the syntax.
- A decoder tile cut short by a read error on its first words could report,
  and the lane take its next tile, while the tile's 128-beat context copy was
  still streaming. The new copy then restarted under the old one and the
  ``copy_beat_order`` assertion of ``scp_ctx`` fired. ``tile_start_read_error``
  reached it at the top level and the ``CutReadError`` case of the decoder unit
  testbench in its unit variant. The decoder now holds such a tile's report
  until its copy ends, and both pass (``unit/bacd`` seed 1, which
  ``make test`` runs). The encoder lane has no such guard. ``tile_start_read_error``
  passes with read errors on the first bytes of encoder tiles, but no
  assertion states that an encoder tile ends only after its copy.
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
