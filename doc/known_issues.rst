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

- The trellis misses its second rate-distortion target (``make rd``, commit
  ``be7d26b``). On the transform set, the product's measure (test plan,
  Rate-distortion sets), 72.1% of the 12,000 blocks have a cost at or below
  sign hiding at the same QP, against at least 90%. The floating-point
  reference trellis reaches 81.2%, so the target is out of reach of the
  trellis's design as it stands. On the synthetic set the figures are 80.9%
  and 82.1%. The first target holds on both sets (1.045% and 0.217% against
  1.5%). On the transform set the trellis loses across every share of nonzero
  levels up to 90% (70% to 74%) and across every picture, least on noise with
  a falling spectrum (78.3%) and most on edges (61.3%). In the 3,346 blocks
  where it loses, it codes 8.8 bits more than sign hiding on average for a
  distortion lower by 3.2 bits' worth of cost. In 6,646 of the 7,316 blocks
  where the integer trellis and the reference choose differently, the integer
  trellis codes more bits, so its rate estimates (the cost table, the lagged
  template sums and budget) make most of the gap between the two on this
  content.
- The design attempt scaled the lambda of both trellises by ``N / 256``
  (``make rd RD_FLAGS="--lambda N"``, commit ``dbd022c``), with ``J`` kept at
  the specification's lambda. The table gives the transform set's average
  excess and share, and the synthetic set's share. The best share is 72.6% at
  284, short of 90%, so the specification's trellis is unchanged. The lambda
  of the sign-hiding step at the same QP (203, ``2^(-1/3)``) gives 69.1%, a
  lambda raised by the 12% of the trellis's coarser step (287, ``2^(1/6)``)
  gives 72.5%, and one raised by the square of it (322, ``2^(1/3)``) 71.3%.

  ==== ========= ========= ===================
  N    Excess    Share     Synthetic set share
  ==== ========= ========= ===================
  128  1.468%    55.9%     79.0%
  160  1.452%    62.6%     79.5%
  203  1.311%    69.1%     80.3%
  230  1.199%    71.2%     80.8%
  256  1.045%    72.1%     80.9%
  284  0.899%    72.6%     80.3%
  287  0.883%    72.5%     80.6%
  322  0.695%    71.3%     80.0%
  406  0.287%    64.0%     77.0%
  ==== ========= ========= ===================

  Probes on a modified copy of the model, which the repository does not hold,
  show where the rest of the gap to the reference lies. On the transform set
  they gave:

  ================================================================ =========
  Integer trellis changed to                                       Share
  ================================================================ =========
  none (the specification's trellis)                               72.1%
  lambda alone scaled by 300/256, by 340/256                       72.3%,
                                                                   70.3%
  cost table at 32 units a bit, with and without its flattening    72.4%,
                                                                   69.6%
  budget of each survivor, without lag                             72.3%
  template positions of other groups from the lagged survivor      74.5%
  template sums from the survivor itself, without lag              78.2%
  every rule of the reference but the integer cost table           79.1%
  ================================================================ =========

  The two-step lag of the template sums and the positions of other groups
  that count 0 therefore make most of the gap, and the cost table about two
  points. Both are rules of the integer trellis (coding specification,
  Template sums with lag). The reference itself gave 81.7% with the live contexts in place of the
  rate shadow, so neither the lag of four blocks nor a trellis that matches
  the reference would reach 90% on this content. Tiles of 32 blocks instead
  of 24 (``blocks 32`` in the cases file) gave 73.0%. A tile coded on from
  sign hiding's blocks instead of the trellis's, with the trellis run from
  copies, gave 62.1%. That leaves the contexts that only TCQ states 2 and 3
  select at their initial values.
- Under the present measurement, blocks that both quantizers leave all zero
  cost the same in every run, because each block's rate is fractional and all
  three quantizers start from one state. The synthetic set's all-zero blocks
  are all at or below sign hiding now (129 of 129), where 23 counted against
  the trellis when rates came from integer bit positions of separate runs. Its
  share moved from 81.0% to 80.9%, as the classes with up to 30% nonzero
  levels fell from 53.9% and 41.9% to 47.3% and 37.4% once sign hiding was
  coded from the trellis's state.
- The transform set applies no prediction, so every block carries the DC of
  its samples. Blocks of a prediction residual, as an intra codec with
  prediction would deliver, have not been measured.
- The full-size example frame (``make example``) was encoded by the design
  with TCQ under the present rate rule, byte for byte equal to the model
  (README, Example frame), from the large testbench of commit ``6d2b680``,
  before the lane registers and the quantizer's area changes were merged. The
  sign-hiding frame was last run on the design under the rule before this
  one, also byte-exact, and has only the model's figures under this rule.
- ``reg_w1c_race`` sweeps a W1C of ``IRQ_STATUS[0]`` across the edge at which
  a frame's end sets the bit. It first failed on a W1C that completed one edge
  after the set, which left the bit set. The register block applies a write at
  the end of the first cycle of its access phase, one edge before ``PREADY``
  completes it, so that W1C met the set in the same cycle, and a bit set and
  cleared in the same cycle stays set. The interface specification did not say
  at which edge a write takes effect. It now does, the test judges each clear
  from that edge, and it passes on both builds.
- Coverage was last measured on the regression of the last ``.ci/run``
  (commit ``fd5e674``, README, Coverage). Line and branch counters are in the
  small build alone, and the cover points come from the small and macro
  builds. Lines are at 98.42% (1,374 of 1,396) and branches at 97.89% (1,760
  of 1,798), and every unit is above 90% in both, the lowest being
  ``scp_bacd`` in branches (95.24%) and ``scp_bin`` in lines (94.66%).
- 378 of the 387 cover points were hit on that data. The nine others are
  listed with their reasons in ``dv/coverage/known_misses.txt``. Three cannot
  be reached under the specification: the cap overflow, at ``scp_pack`` and in
  the tile status, because the cap check keeps every tile inside its slot,
  and an encoder tile's write error in the lane's report, because
  ``scp_pack`` sets it after the report (``tile_write_error`` checks the bit
  in the record and the index). Five cannot be reached in the design as
  built: the rate controller's late thresholds and queued decisions, because
  the lane retires a block three cycles after its bound at the earliest, when
  its thresholds are in (the rate controller's unit testbench reaches both),
  the encoder lane's held report, because ``scp_bin`` and ``scp_ctx`` wait for
  the context copy already, and the register slice's flush and stall, because
  a lane's read request always finds its DMA client idle and the report slices
  take no flush. A report slice stalls only when two lanes of one direction
  report in the same cycle, which no run was seen to do. One is reached only
  by a unit testbench: a trellis traceback that starts as the levels of the
  block before leave (the trellis unit testbench's directed tile, 11 times
  with seed 1). The directory range bin and its check code, which the
  specification does not define, were removed. ``dec_escape_byte_count`` now
  reaches the decoder's byte-count check after a tail escape.
- ``dec_axi_errors`` and ``tile_write_error`` found that a write error on a
  decoder tile's output set the tile's write-error bit but not frame status
  bit 4. The design now sets bit 4 for a write error in either direction, as
  the interface specification says, and both tests pass.
- ``make test`` ran whole in the last ``.ci/run`` (commit ``fd5e674``), 127
  runs with none failing and none known failing, on the design with the lane
  registers, the encoder lane's copy guard, the quantizer's area changes, the
  trellis's registered lag select, the decode setup's byte-count check and the
  present rate rule.
- Tests that fail with ``$fatal`` write no coverage data. No test failed in
  the run behind the figures above.
- CI misses both of its time aims. The last ``.ci/run`` (commit
  ``fd5e674``) passed in 1,949 s on eight cores against 1,800 s, with one
  example simulation and one equivalence job beside it, and took 12,487 s of
  CPU time in all (README, CI time). The mutant rows end last, about 250 s
  after the regression. On two idle cores that CPU time alone needs at least
  6,250 s, against 5,400 s, and the one two-core run, of commit ``8fcc46d``
  beside other jobs on a loaded machine, took 7,836 s. A two-core machine that
  is also loaded could pass the 7,200 s limit of a CI run. The run has not
  been timed on two cores since the large testbench lost its counters.

Timing and sign-off
-------------------

- The small build synthesized whole (``make synth-small``, one of the two
  builds of ``make synth``, commit ``c0f4d67`` with the lane registers) meets
  2.78 ns with 1 ps to spare by the layout estimate, with 1,019,908 cells
  (39 ps and 1,030,787 cells on commit ``c7676a9``). Its worst path runs in
  the trellis front of an encoder lane (``s6_token_q`` to ``step_o``), the
  next (37 ps) in the trellis's add-compare-select stage (``a_valid_q`` to
  ``a_second_q``). By ideal clocks and wires counted by fan-out alone the
  worst slack is -337 ps, which is the figure before any repair and is not
  the target's measure.
- The large build meets 2.78 ns by the layout estimate, with 0 ps to spare in
  its top part. It was synthesized in parts from commit ``58599d6``
  (README, Timing), because the whole large build would need about 20 GB. The
  top with the sixteen lanes as black boxes (``make synth-large-top``, 345,456
  cells) meets with 0 ps to spare, one encoder lane alone
  (``make synth-large-scp_enc_lane``, 359,805 cells) with 30 ps and one
  decoder lane alone (``make synth-large-scp_dec_lane``, 90,521 cells) with
  54 ps. In the top, every lane output counts as ready at 40% of the cycle and
  every lane input as due at 60%, the port budgets of ``syn/constraints.sdc``.
  Without these registers (commit ``dc65f8f``) the top missed by 23 ps, from an encoder lane's
  ``rd_req_o`` into the DMA's read issue (``u_dma.u_rd_issue.last_q``) and
  from one lane's ``rpt_valid_o`` through the scheduler to another lane's
  ``rpt_ready_i`` (-3 ps). The top now registers every lane's read request and
  report (Microarchitecture, Lane boundary), at a cycle per tile on each. Its
  worst path now runs from the scheduler's own read request
  (``u_sched.u_setup.phase_q``) into the same ``last_q`` adder, the next in the
  packer (``u_pack.u_ctl.dir_off_q``, 4 ps) and the next from an encoder
  lane's ``sub_o`` into the packer's ``len_q`` (8 ps). These margins are thin
  against the 50 ps by which figures moved between runs. With the lanes timed
  by models of their own netlists (``make synth-large-crossing``, 347,083
  cells) the top meets with 104 ps to spare, and its worst paths lie in the
  scheduler's setup (``u_sched.u_setup.decoded_sum_q``).
- The lane boundary is not registered at every port. By OpenSTA on the lanes'
  netlists without wires (``make lane-models``, commit ``58599d6``), the
  encoder lane's ``sub_o`` is ready 997 ps after the clock and
  ``perf_q_eligible_o`` 1,008 ps, its ``perf_c_counted_o`` follows
  ``sub_ready_i`` through 74 ps of logic, and its ``cfg_i`` bits need up to
  1,321 ps inside the lane (to the trellis's ``token_q``). The decoder lane's
  outputs are ready by 504 ps and its ``cfg_i`` bits need up to 1,225 ps (to
  ``u_bacd.status_q``). Every part meets with these paths as they are, so they
  are left unregistered. The ``perf_*`` outputs are read only by the
  testbench and drive no logic of the top. The reset input is left out of
  the models, because its tree is built after placement, so the reset into
  the lanes is not timed across the boundary.
- Other units synthesized alone (``make synth-unit UNIT=name``) meet 2.78 ns
  by the layout estimate with thin margins: ``scp_bacd`` by 16 ps, ``scp_dec_lane`` by 129 ps, ``scp_rc`` by 46 ps (through the ``T D``
  multiplier of its threshold stage, with about 0.6 ns to spare in a build for
  speed), ``scp_ctx`` by 30 ps and ``scp_deq`` by 159
  ps (after its split into stages, 136 ps before). Figures
  moved by about 50 ps between runs after small RTL changes.
- ``scp_tcq`` alone (``make synth-unit UNIT=scp_tcq``, commit ``d055636``)
  meets 2.78 ns with 39 ps to spare by the layout estimate, with 209,706 cells
  and 27,858 registers. Before the area changes (commit ``5daee14``) it had
  215,375 cells and 31,009 registers and 88 ps to spare (README, Quantizer
  area). The trellis front lost 1,607 registers, the intake 776 and the
  quantizer's metadata FIFO 768, and the cells fell by 2.6%. The worst path
  now runs in the add-compare-select, from ``u_trellis.u_acs.a_step_q`` to
  the template sums ``u_trellis.u_acs.sums_q``, whose logic the changes did
  not touch. By ideal clocks and wires counted by fan-out (``results.txt``) the
  worst slack is -196 ps, against -203 ps before. Each run took about 3
  minutes and 1.4 GB on a machine at a load of 20 to 30. The group maxima of
  the input pool (128 words of 32 bits) still take 4,096 registers, because
  the RAM wrapper builds arrays of up to 4,096 bits from flops. A macro for
  that array needs a change to the wrapper, which is shared by other units.
  Neither build and no encoder lane has been synthesized again with these
  changes. ``scp_tcq_trellis`` synthesized alone (``make synth-unit
  UNIT=scp_tcq_trellis``, commit ``c20286d``) meets 2.78 ns with 16 ps to spare,
  with 150,890 cells and 12,252 registers. At commit ``fbfd7ed`` it missed by
  33 ps inside the rate stage, from ``u_acs.a_valid_q`` to ``u_acs.a_first_q``,
  where it had met with 18 ps before (commit ``5daee14``). The rate stage's
  lag select now has a register of its own and follows the clearing of both
  sources, and ``take_ok_o`` compares whole groups of free survivor words.
  The bit costs are still looked up in the rate stage, and the worst path
  still starts at the lag select. At the same commit ``scp_tcq`` alone (``make
  synth-unit UNIT=scp_tcq``) meets 2.78 ns with 35 ps to spare, with 207,969
  cells and 27,859 registers. If a lane misses there, the lookup can move
  back ahead of the step register, which would give back about 540 of the
  registers saved.
- ``make pnr`` lays out the design unit by unit, and by parts for ``scp_dma``,
  ``scp_tcq`` and ``scp_pack`` (README, Layout). The last run, from the RTL of
  commit ``5daee14``, left these layouts short of the sign-off rule:

  ========================= ==================================================
  Layout                    Best figure
  ========================= ==================================================
  ``scp_tcq_trellis_trace`` setup at WC -360 ps, TNS -45,569 ps over 336
                            endpoints, from ``surv_rdata_i[13]`` to
                            ``done_o[33]``
  ``scp_dma_rd_issue``      setup at WC -25 ps, TNS -302 ps over 16 endpoints,
                            from ``land_free_i`` to ``alloc_base_o[3]``
  ``scp_dma_landing``       hold at BC -80 ps (TNS -2,372 ps) and at WC -132 ps
                            over 45 endpoints, from the write data inputs to
                            ``u_ram.g_macro.wr_data_q``
  ``scp_deq``               the router left 327 DRC violations along the pin
                            edge of one register file (369 with the halo and
                            utilization alone), and timing was not extracted
  ``scp_bin``               the router had 15 DRC violations left after 12
                            rounds with the default settings and was stopped
                            after 20 minutes, and it left 135 with the present
                            settings
  ``scp_tcq_pool``          the router left 348 DRC violations at one register
                            file's pin edge with the halo and utilization
                            alone, and it has not run with the present
                            settings
  ``scp_tcq_trellis_acs``   not laid out; synthesized alone (96,067 cells) it
                            misses by 318 ps by the layout estimate, from
                            ``step_i[2289]`` to ``a_second_q[453]``
  ``scp_ctx_dec``           not laid out by the deadline
  ========================= ==================================================

  The units whose layouts miss timing have had no RTL change for timing yet.
  ``scp_tcq_trellis_trace`` and ``scp_dma_rd_issue`` miss on paths from input
  ports to output ports, which alone get the 20% of the cycle that the two
  port budgets leave. In the design these ports meet the survivor RAM and the
  done FIFO of the trellis, and the landing buffers and the read slots, so
  the miss in place is not known. Registering ``done_o`` of the traceback and
  ``alloc_base_o`` and ``alloc_beats_o`` of the read issue would remove the
  paths. The input ports of ``scp_dma_landing`` feed the write registers of
  its RAM wrapper directly, and hold repair stopped at its buffer limit (1,099
  buffers). The miss of ``scp_tcq_trellis_acs`` starts at an input port,
  which in the design is a register of the trellis front.
- The router left spacing faults along the pin edge of some 128x64 register
  files (``fakeregfile_128x64``) with the default 2 um halo at 40%
  utilization, where ``scp_regs`` ended with 394. The layouts that hold these
  files take a 5 um halo and 30% utilization (``syn/pnr_units.txt``), with
  which ``scp_regs`` closed. ``scp_tcq_pool`` and ``scp_deq`` still failed
  there. A hard keep-out beside the pin edges covered the end caps of the cut
  rows and failed the placement check of ``scp_tcq_pool``, ``scp_deq`` and
  ``scp_bin``, and was taken out again. The list now starts the rows 5 um
  from every macro in these three layouts (``MACRO_ROWS_HALO_X``), with which
  ``scp_deq`` and ``scp_bin`` have run. The faults in ``scp_deq`` stay at the
  same place, so the cause is more likely the position of that file's pins
  against the routing grid than cells near them. ``scp_dma_wr`` has 6,136
  port bits and is laid out at 15% utilization to give them room.
- The logic of the top modules of ``scp_dma``, ``scp_tcq``,
  ``scp_tcq_trellis`` and ``scp_pack``, between their laid-out parts, is not
  laid out. ``scp_ctx`` (99,201 cells) and ``scp_tcq_trellis_acs`` (96,067)
  are past 40,000 cells but have no submodules of their own beyond RAM
  wrappers, so they are laid out whole.
- Every routed netlist that the unit layouts had left at the time of the run
  was proved equivalent to its RTL (``make pnr-equiv``, README, Netlist
  checks). ``scp_tcq_trellis_acs`` was not checked, because its layout
  stopped in global placement, nor were ``scp_dma_block_writer`` and
  ``scp_tcq_trellis_out``, whose layouts were still running. The proofs take
  the registers as free rather than paired and start after one cycle of
  reset. A unit laid out again needs the check again. For a unit with RAM
  macros the checker cannot read the synthesis stages as hints, because they
  name the macros without a definition, so those jobs searched without hints
  (``tools/README.rst``). They all ended in proofs, but ``scp_pack_ctl`` took
  945 s of its 1,800 s budget, so a larger unit with macros could run out of
  budget, which counts as a failure.
- The gate-level run of the small build's netlist (``make gls``) checks what
  the design writes to memory and what the registers return, but not the
  levels of each block inside the lanes, because the netlist keeps no lane
  ports for the level monitors. Tests that compare those levels, such as
  ``enc_dec``, cannot run on the netlist. Only ``smoke`` seed 1 and
  ``reset_mid`` seed 12 have been run there. The netlist runs without delays,
  so these runs say nothing about timing, and the RAM macros are the
  project's own models.
- The reset check from x (``make gls-reset``) keeps the AXI inputs idle and
  starts from power-up. A reset in mid-traffic was run on the netlist once
  (``make gls GLS_TEST=reset_mid GLS_SEED=12``), whose port checks fail on an
  unknown valid, ready or ``PREADY`` in reset and on any unknown control
  output out of reset. It passed in 103,318 cycles, as at the RTL. Other
  seeds and ``reset_sweep`` have not been run on the netlist.
- ``scp_bacd`` (818 lines, about 240 of logic) is longer than the house guide
  of about 600 lines. ``scp_tcq_trellis_front`` (684 lines) was split at its
  sixth stage into ``scp_tcq_trellis_costs``. The stages of ``scp_bacd`` are
  already submodules, and most of its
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
partner in the netlist. After the area changes to ``scp_tcq_trellis_acs`` and
``scp_tcq_trellis_front`` (commits ``d055636`` and ``fbfd7ed``, which differ
in one comment, the front now with ``scp_tcq_trellis_costs`` inside), rows
36, 38 and 39 were proved again one by one with the job of
``make mutants-equiv`` and a budget of 4,000 s, on a machine at a load of 25
to 30. Row 36's checks took about 810 s each and row
38's about 700 s, both inside the usual 1,800 s, and row 39's faulty copy
elaborates to the design's own reference. Every check was equivalent. After
the rate stage's lag select got a register of its own (commit ``c20286d``),
rows 36 and 39 were proved again with ``tools/equiv_row.sh`` on commit
``fd5e674``, both checks of row 36 equivalent and row 39's faulty copy again
the design's own reference. Rows 20 and 34 survive and are waived, each with its reason, in ``dv/mutants/waived.txt``.
Row 44 survives its original test, ``enc_frames``, and is run against the
context memory's unit testbench instead (``doc/mutants.rst``). After a change
to the RTL, rows whose line moved are followed with
``python3 scripts/mutants.py relocate``, and a change to a unit that holds a
proved row needs ``make mutants-equiv`` again.

Review weaknesses
-----------------

- A rate-controlled tile writes at most about ``T / C`` of its cap. The
  target ``T = C - 32 - R`` keeps ``R``, four times the largest bound of the
  four blocks in flight, aside for the cap check. On the dense example frames
  a block of 1,024 stored coefficients is drawn one time in four, so about two
  windows in three hold one and ``R`` is then four times its bound. The
  full-size example writes 85.9% of its budget with sign hiding and 86.5% with
  TCQ (model alone), against 80.0% and 82.2% under the earlier rule, which
  kept four times the largest bound of the whole tile aside. The scaled
  example (``rate_example`` seed 1, on the design) writes 73.3%, against
  66.1%. The row starts also hold the QP while the bits lie between seven
  eighths of the trajectory and the trajectory, so a tile can end up to an
  eighth below its target.
- A tile whose bits pass ``T`` rises at every block from there. Tile 0 of
  ``rate_example`` seed 1 passes it near its end and rises from QP 27 to 33
  over its last six blocks. The full-size frames have 42 rises past the target
  with sign hiding and 28 with TCQ, by the rule check's counts, and final QPs
  up to 34 and 32. The earlier rule had none on these frames. The rule check confirms every QP
  step of these runs, and no tile meets the high-water mark below its
  target. ``+rate_log`` prints the model's per-block decisions of the tiles
  that end at QP 63 in any rate test, and ``+rate_log_all`` those of every
  tile.
- The reserve covers four blocks as large as the largest in flight, where the
  earlier one covered four as large as the largest coded so far. A tile that
  runs at its target while larger blocks enter the window can therefore fail
  the cap check and escape its last blocks, although the cap check still keeps
  it inside its slot. No block escaped in the full-size example frames or in
  ``rate_example`` seed 1, and other seeds of the example frames were not run
  through the make targets.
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
  ``make test`` runs). The encoder lane now holds its report in the same way.
  Its report could not overtake the copy before either, because ``scp_bin``
  takes no metadata of a tile, the closing one of a cut tile included, until
  the copy is done, and ``scp_ctx`` takes no packet before then. The encoder
  lane's unit testbench (``unit/enc_lane`` seed 1, in ``make test``) puts read
  errors on the first words of tiles of one to three 4x4 blocks while the copy
  waits up to 500 cycles for its grant or streams on a few of the cycles, and
  offers the next job as soon as the report leaves. It passes, and no
  substream ends there before its copy. It fails on a copy of the RTL without
  the guard and without those two holds, and passes on one with the guard
  alone (Mutants, Copy guard of the encoder lane). The ``copy_not_restarted``
  assertion of ``scp_ctx`` has not fired in ``tile_start_read_error`` or in
  any other encoder test run with it. At the top level, ``enc_copy_read_error``
  gives tiles of two 4x4 blocks a read error on their first beat from fast
  memory, with the next tile queued for the same lane, and each such tile
  reports 25 cycles after its copy ends, so the case is not reached there
  (Mutants, Runs on the design before a fix).
- ``make elab`` warns that two reads of the rate shadow in
  ``scp_tcq_trellis_costs`` (``entry_cost``, used by the rate stage) can pass
  the end of its 208 entries. Each index is a context base of the shadow plus
  a small offset from the chroma flag, the neighbour flag or the template sum
  class, and these stay inside the shadow for every legal block, but no proof
  or assertion shows it. A read past the end would give x in simulation and
  any value in a netlist. The last-position reads are clamped
  (``last_entry``). The warning was there before the rate stage moved into
  this module.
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
