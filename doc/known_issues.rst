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
  with sign hiding under the present rate rule, byte-exact against the model
  (README, Example frame). The design's TCQ run of the full frame, also
  byte-exact, was made under the rate rule before the present one and has not
  been repeated, so TCQ has only the model's figures for the full frame under
  the present rule. The scaled example (``rate_example``) and the other rate
  tests run on the design, ``enc_tcq_rate`` with TCQ.
- ``reg_w1c_race`` sweeps a W1C of ``IRQ_STATUS[0]`` across the edge at which
  a frame's end sets the bit. It first failed on a W1C that completed one edge
  after the set, which left the bit set. The register block applies a write at
  the end of the first cycle of its access phase, one edge before ``PREADY``
  completes it, so that W1C met the set in the same cycle, and a bit set and
  cleared in the same cycle stays set. The interface specification did not say
  at which edge a write takes effect. It now does, the test judges each clear
  from that edge, and it passes on both builds.
- Coverage was last measured on the regression data of the two-core
  ``.ci/run`` of commit ``8fcc46d`` (README, Coverage), 102 runs of the large,
  macro, small and small random-start suites, none known failing. Line and
  branch counters are now in the small build alone. Lines are at 98.41%
  (1,362 of 1,384) and branches at 97.82% (1,751 of 1,790), and every unit is
  above 90% in both, the lowest being ``scp_bacd`` in branches (94.94%) and
  ``scp_bin`` in lines (94.66%). Most uncovered branches are in
  ``scp_bacd_hdr`` (11) and ``scp_bin`` (6).
- 377 of the 385 cover points were hit on that data. The eight others
  are listed with their reasons in ``dv/coverage/known_misses.txt``. Four cannot be
  reached under the specification: the cap overflow, at ``scp_pack`` and in
  the tile status, because the cap check keeps every tile inside its slot, the
  directory range check code, which the specification does not define, and an
  encoder tile's write error in the lane's report, because ``scp_pack`` sets
  it after the report (``tile_write_error`` checks the bit in the record and
  the index). Three are reachable but not reached: a decoded byte count that
  differs from the index (the five such tiles of ``dec_stream_errors`` all stop through the decoder's header checks, which the model agrees with),
  two retirements waiting for one rate decision in ``scp_rc``, and a trellis
  traceback that is ready while the levels of the block before leave. The rate
  controller's rewrite added a fourth, a retirement that comes before its
  block's thresholds are formed (``scp_rc.thresholds_late``), which needs a
  block to retire within two cycles of leaving the quantizer. It also had a
  cover point for a high-water rise held back by a recent rise that could
  never be hit, because it asked for the tile to be below its trajectory while
  above the mark. It now asks for a block that is not a row start, and
  ``rate_high_water`` hits it.
- ``dec_axi_errors`` and ``tile_write_error`` found that a write error on a
  decoder tile's output set the tile's write-error bit but not frame status
  bit 4. The design now sets bit 4 for a write error in either direction, as
  the interface specification says, and both tests pass.
- Tests that fail with ``$fatal`` write no coverage data. No test failed in
  the run behind the figures above.
- CI has not been timed on eight cores in its present layout, in which the
  large and macro testbenches count cover points only and the line and branch
  counters are in the small build alone. The one run restricted to two cores,
  beside other jobs on a shared machine, passed in 7,836 s (commit
  ``8fcc46d``) against 5,400 s. The regression alone took 10,540 s of CPU
  time and the whole run 15,004 s, so two cores cannot meet the aim with this
  layout. The total is also more than eight cores give in 1,800 s, so the
  half-hour aim will be missed too unless an idle machine takes well less
  CPU time than this loaded one. README, CI time gives the CPU time of each part and what would
  bring it under.

Timing and sign-off
-------------------

- The small build synthesized whole (``make synth-small``, one of the two
  builds of ``make synth``, commit ``c7676a9``) meets 2.78 ns with 39 ps to
  spare by the layout estimate, with 1,030,787 cells. Its worst path runs in
  the trellis front of an encoder lane (``s6_token_q`` to ``step_o``). By ideal
  clocks and wires counted by fan-out alone the worst slack is -322 ps, which
  is the figure before any repair and is not the target's measure.
- The large build misses 2.78 ns by 23 ps by the layout estimate, in its top
  part. It was synthesized in parts from commit ``dc65f8f``
  (``make synth-large-parts``, README, Timing), because the whole large build
  would need about 20 GB. The top with the sixteen lanes as black boxes
  (``make synth-large-top``, 332,713 cells) misses by 23 ps, one encoder lane
  alone (``make synth-large-scp_enc_lane``, 363,303 cells, commit ``e6a4afd``
  with the new rate controller) meets with 29 ps to spare, and one decoder lane alone (``make synth-large-scp_dec_lane``, 88,751
  cells) with 80 ps. In the top, every lane output counts as ready at 40% of
  the cycle and every lane input as due at 60%, the port budgets of
  ``syn/constraints.sdc``. The worst path runs from the ``rd_req_o`` pin of an
  encoder lane into the DMA's read issue (``u_dma.u_rd_issue.last_q``), and the
  next from one lane's ``rpt_valid_o`` through the scheduler to another lane's
  ``rpt_ready_i`` (-3 ps), for which these budgets leave the top only a fifth
  of the cycle. With the lanes timed by models of their own netlists
  instead (``make synth-large-crossing``), the top meets 2.78 ns with 20 ps to
  spare, its worst paths lie in the packer (``u_pack.u_ctl.dir_off_q``) and the
  DMA's read issue, and no path across a lane boundary is among them. In the
  models, the encoder lane's ``rd_req_o`` and ``rpt_valid_o`` are ready within
  about 660 ps, as from a register, so the miss above is in the budgets rather than
  in the design as built. The large
  build's figure is still that of its worst part, -23 ps, because the lane
  models are made without wires and so are slightly optimistic at the lane
  ports. Registering the lane request in the DMA ahead of the adder of
  ``last_q`` could meet the budgets too, at the cost of a cycle on each
  request.
- The lane boundary is not registered at every port. By OpenSTA on the lanes'
  netlists without wires (``make lane-models``), the encoder lane's ``sub_o``
  is ready 971 ps after the clock and ``perf_q_eligible_o`` 1,006 ps, its
  ``perf_c_counted_o`` follows ``sub_ready_i`` through 74 ps of logic, and its
  ``cfg_i`` bits need up to 1,345 ps inside the lane (to the trellis's
  ``token_q``). The decoder lane's outputs are ready by 689 ps
  (``rpt_valid_o``) and its ``cfg_i`` bits need up to 1,224 ps. The other
  outputs of both lanes are ready within about 670 ps, as from a register. These paths are timed
  whole only by ``make synth-large-crossing``. The reset input is left out of
  the models, because its tree is built after placement, so the reset into
  the lanes is not timed across the boundary.
- Other units synthesized alone (``make synth-unit UNIT=name``) meet 2.78 ns
  by the layout estimate with thin margins: ``scp_bacd`` by 16 ps, ``scp_dec_lane`` by 129 ps, ``scp_rc`` by 39 ps (from the retire port
  through the product and compares of the retirement cycle, with about 0.6 ns
  to spare in a build for speed), ``scp_ctx`` by 30 ps and ``scp_deq`` by 159
  ps (after its split into stages, 136 ps before). Figures
  moved by about 50 ps between runs after small RTL changes.
- ``scp_tcq`` alone (``make synth-unit UNIT=scp_tcq``, commit ``dc65f8f``)
  meets 2.78 ns with 88 ps to spare by the layout estimate, with 215,375 cells
  and 31,009 registers, after the traceback went to two steps a cycle and the
  input pool took a free list with a group map. The worst path runs in the
  trellis's add-compare-select stage, from ``u_trellis.u_acs.a_valid_q`` to
  ``u_trellis.u_acs.a_second_q``, and the next in the trellis front, from
  ``s6_token_q`` to ``step_o``. By ideal clocks and wires counted by fan-out
  (``results.txt``) the worst slack is -203 ps. The run took 2.5 minutes and
  1.8 GB on a lightly loaded machine.
- Layout has been run on ``scp_ctx`` and ``scp_pack_ctl`` alone (``make pnr``),
  which met timing at both corners with no router DRC violation. The whole
  design has not been laid out, and no routed netlist has been checked for
  equivalence.
- ``scp_bacd`` (818 lines, about 240 of logic) and ``scp_tcq_trellis_front``
  (684 lines, about 460 of logic) are longer than the house guide of about 600
  lines. The stages of ``scp_bacd`` are already submodules, and most of its
  lines connect their ports. Its tile report and performance counts could
  move to a module of their own, but the new port list would add about as
  many lines as the move saves, so it was left whole. ``scp_bin`` (577 lines),
  ``scp_tcq_quant`` (404) and ``scp_deq`` (269) are now split along their
  stages.

Surviving mutants
-----------------

Rows 9, 10, 18, 23, 36, 38 and 39 of ``dv/mutants/table.csv`` survive and
are proved equivalent to the design by ``make mutants-equiv``, so
``dv/mutants/open.txt`` is empty. Rows 36 (``scp_tcq_trellis_acs``, end choice
loaded with all ones) and 38 (``scp_tcq_trellis_front``, ``>=`` for ``>`` in a clamp)
had earlier run out of a 3,600 s budget on a loaded machine, and row 36's
check had asked for the reset to be named. The job now names the reset
(``rst_ni`` low for one cycle), the unit's netlist keeps its registers under
their source names, and the job against the faulty reference also takes the
faulty copy's own synthesis stages as hints. With these, the last run of
``make mutants-equiv`` proved every row in 12 minutes on a machine at a load
average of about 30. Row 38's checks took 401 s (faulty reference) and 385 s
(design's reference), and row 36's 202 s each. Without the
faulty copy's stages, row 36's check against the faulty reference had still
not finished after 1,800 s, and a job that paired the registers one to one
gave no answer on row 38, because some registers of the reference have no
partner in the netlist. Rows 20 and 34 survive and are waived, each with its reason, in ``dv/mutants/waived.txt``.
Row 44 survives its original test, ``enc_frames``, and is run against the
context memory's unit testbench instead (``doc/mutants.rst``). After a change
to the RTL, rows whose line moved are followed with
``python3 scripts/mutants.py relocate``, and a change to a unit that holds a
proved row needs ``make mutants-equiv`` again.

Review weaknesses
-----------------

- A rate-controlled tile writes at most about ``T / C`` of its cap, because
  the target ``T = C - 32 - 4 Wmax`` keeps four times the largest block bound
  aside for the cap check. With 64x64 blocks in a dense tile ``Wmax`` is about
  19,900 bits. On the scaled example frame (``rate_example`` seed 1) ``T`` is
  177,336 of 256,992 bits (69%), and both tiles rise from QP 24 to 31 at row
  starts and write 44,014 of the 66,585 budget bytes (66.1%, against 56% under
  the rule before the present one). Neither tile meets the high-water mark.
  The full-size example writes 80.0% of its budget with sign hiding and 82.2%
  with TCQ, and no tile ends at QP 63 (7 of 64 with sign hiding under the rule
  before). Those 7 tiles were not examined, because their rule is gone. Under
  the present rule every QP step of both full-size runs is at a row start (123
  rises and 18 falls with sign hiding, 103 and 1 with TCQ), by the rule
  check's counts. ``+rate_log`` prints the model's per-block decisions of the
  tiles that end at QP 63 in any rate test, and ``+rate_log_all`` those of
  every tile.
- A tile that needs 16/17 of its target at the initial QP does not always
  follow its trajectory. In ``rate_on_track`` seed 3 (model alone, not in the
  regression) tile 0 of the first frame falls below seven eighths of its
  trajectory in its first half, falls from QP 35 to 29 at row starts, then
  runs ahead of it. At block 159 the bits of block 155 pass the target by 30
  bits and the QP rises there, which the test counts as a high-water rise, so
  it fails. The cause lies in the test's premise rather than in the mark. Once
  the QP has fallen, row starts every 8 blocks bring it back one step at a
  time, too slowly to keep the tile under its target. The regression's seed
  (1) passes with no rise at the mark or past the target.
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
  ``make test`` runs). The encoder lane has no such guard. The
  ``copy_not_restarted`` assertion of ``scp_ctx`` now fails if an encoder
  tile's copy starts while the one before is still streaming. It has not fired
  in ``tile_start_read_error``, which puts read errors on the first bytes of
  encoder tiles, nor in the encoder tests run with it.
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
