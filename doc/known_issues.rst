Known issues
============

Every feature of the requirements' unit list is built and in both builds.
Each entry below names one open item with its best figure and its reason, and
the results document gives the figures in full. No test is listed in
``dv/tests/known_failing.txt``, and the regression of the CI run of commit
``fd5e674`` passed all of its 127 runs.

Missed targets
--------------

- The trellis's share of blocks at or below sign hiding in cost is 72.1% on
  the transform set, the product's measure, against at least 90%, and 80.9% on
  the synthetic set (``make rd``, commit ``be7d26b``). The best design attempt,
  a lambda scaled by 284/256 (commit ``dbd022c``), gives 72.6%. The
  floating-point reference trellis itself reaches only 81.2% (82.1% on the
  synthetic set), and the integer trellis's rate estimates make most of the
  gap to it (Results, Rate-distortion), so the target is out of reach of the
  specification's trellis.
- CI on eight cores misses its half-hour aim. The run of commit ``fd5e674``
  passed in 1,949 s against 1,800 s, with one example simulation and one
  equivalence job beside it, and its mutant rows ended about 250 s after the
  regression.
- CI on two cores misses its aim of 5,400 s. The 12,487 s of CPU time of the
  eight-core run need at least 6,250 s on two idle cores, and the one two-core
  run (commit ``8fcc46d``, on a loaded machine, with counters still in the
  large testbench) took 7,836 s. A loaded two-core machine could pass the
  7,200 s limit of a CI run.

Sign-off
--------

- ``scp_tcq_trellis_trace`` misses setup at WC by -360 ps (TNS -45,569 ps over
  336 endpoints), from ``surv_rdata_i[13]`` to ``done_o[33]`` (``make pnr``,
  RTL of ``5daee14``). The path runs from an input port to an output port,
  which alone get the 20% of the cycle that the two port budgets leave, so the
  miss in place is not known. Registering ``done_o`` would remove the path.
- ``scp_dma_rd_issue`` misses setup at WC by -25 ps (TNS -302 ps over 16
  endpoints), from ``land_free_i`` to ``alloc_base_o[3]`` (``make pnr``, RTL of
  ``5daee14``). It is a port-to-port path as well, and registering
  ``alloc_base_o`` and ``alloc_beats_o`` would remove it.
- ``scp_dma_landing`` misses hold at BC by -80 ps (TNS -2,372 ps) and at WC by
  -132 ps over 45 endpoints, from the write data inputs to
  ``u_ram.g_macro.wr_data_q`` (``make pnr``, RTL of ``5daee14``). The input
  ports feed the write registers of its RAM wrapper directly, and hold repair
  stopped at its limit of 1,099 buffers.
- The layout of ``scp_deq`` ends with 327 router DRC violations along the pin
  edge of one 128x64 register file (369 with the wider halo and lower
  utilization alone), and its timing was not extracted. The faults stay at the
  same place with rows started 5 um from every macro, so their cause is more
  likely the position of that file's pins against the routing grid than the
  cells near them.
- The layout of ``scp_bin`` ends with 135 router DRC violations with the
  present settings of ``syn/pnr_units.txt``. With the default settings it
  still had 15 after 12 rounds and was stopped after 20 minutes.
- The layout of ``scp_tcq_pool`` ended with 348 router DRC violations at one
  register file's pin edge with the wider halo and lower utilization alone. It
  has not run with the present settings, which also start the rows 5 um from
  every macro.
- ``scp_tcq_trellis_acs`` has not been laid out, because its layout stopped in
  global placement. Synthesized alone (96,067 cells) it misses by 318 ps by the
  layout estimate, from ``step_i[2289]`` to ``a_second_q[453]``, on a path that
  starts at an input port, which in the design is a register of the trellis
  front.
- ``scp_ctx_dec``, the decoder form of ``scp_ctx``, has not been laid out.
- Every layout is of the RTL of commit ``5daee14``, before the registered lane
  boundary, the quantizer's area changes and the trellis's registered lag
  select. Every unit must be laid out again on the release RTL.
- The logic of the top modules of ``scp_dma``, ``scp_tcq``,
  ``scp_tcq_trellis`` and ``scp_pack``, between their laid-out parts, is not
  laid out.
- Three routed netlists have not been proved equal to their RTL
  (``make pnr-equiv``). ``scp_tcq_trellis_acs`` has none, and the layouts of
  ``scp_dma_block_writer`` and ``scp_tcq_trellis_out`` finished after the run.
  Every unit laid out again needs the check again, and a unit with RAM macros
  runs without hints (``scp_pack_ctl`` took 945 s of its 1,800 s budget), so a
  larger one could run out of budget, which counts as a failure.
- Neither build has been synthesized with the quantizer's area changes and
  the trellis's registered lag select (commit ``c20286d``). With them,
  ``scp_tcq`` alone meets 2.78 ns with 35 ps to spare. Should a lane miss, the
  bit-cost lookup can move back ahead of the trellis's step register, which
  gives back about 540 registers.
- The synthesis margins are thin against the 50 ps by which figures moved
  between runs. The small build meets 2.78 ns with 1 ps to spare
  (``make synth-small``, commit ``c0f4d67``) and the large build's top with
  0 ps (``make synth-large-top``, commit ``58599d6``).
- The lane boundary is registered only at the read requests and reports. By
  ``make lane-models`` (commit ``58599d6``) the encoder lane's ``sub_o`` is
  ready 997 ps after the clock and its ``cfg_i`` bits need up to 1,321 ps
  inside the lane, and the decoder lane's ``cfg_i`` bits up to 1,225 ps. Every
  part meets with these paths, and they are left as they are. The reset into
  the lanes is not timed across the boundary, because its tree is built after
  placement.
- Only ``smoke`` seed 1 and ``reset_mid`` seed 12 have been run on the small
  build's netlist (``make gls``, netlist of ``5daee14``). The netlist keeps no
  lane ports, and tests that compare the levels inside the lanes, such as
  ``enc_dec``, cannot run on it. The runs have no delays and use the project's
  own RAM macro models.
- ``make gls-reset`` starts from power-up with the AXI inputs idle. A reset in
  mid-traffic has been run on the netlist only as ``reset_mid`` seed 12, and
  ``reset_sweep`` has not been run there.
- The full-size example frame with TCQ under the present rate rule was
  encoded by the design byte for byte equal to the model from the testbench of
  commit ``6d2b680``, before the lane registers and the quantizer's area
  changes. The sign-hiding frame has been run on the design only under the
  earlier rule.

Coverage
--------

378 of the 387 cover points were hit in the regression of the CI run of
commit ``fd5e674``. The nine others are listed with their reasons in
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
- The register slice's stall (``held_word``) cannot be reached at the read
  request slices, and at the report slices only when two lanes of one
  direction report in the same cycle, which no run was seen to do.
- A trellis traceback that starts as the levels of the block before leave
  (``trace_back_to_back``) is reached only by the trellis unit testbench, 11
  times with seed 1, and the coverage report reads only the top-level suites.

Mutants
-------

- Rows 9, 10, 18, 23, 36, 38 and 39 survive their tests and are proved
  equivalent by ``make mutants-equiv``, rows 36 and 39 last at commit
  ``fd5e674`` (Results, Mutants). A change to a unit that holds a proved row
  needs the proof again, and under load the checks of rows 36 and 38 took 700
  to 810 s of the usual 1,800 s budget.
- Row 20 (``scp_bin``) survives and is waived. A group reaches pass 2 only
  with a level above 3, so its sign count is never 0 or 31, and a proof would
  need that invariant across the group record of ``scp_bin_prep``.
- Row 34 (``scp_bin_cap``) survives and is waived. The fault drops bit 23 of
  the block bound, which is clear for every legal block (at most 58,312), but
  at the unit's ports the bound is free, so no unit proof holds.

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
- ``make elab`` warns that two reads of the rate shadow in
  ``scp_tcq_trellis_costs`` (``entry_cost``) can pass the end of its 208
  entries. The indices stay inside for every legal block, but no proof or
  assertion shows it, and a read past the end gives x in simulation and any
  value in a netlist.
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
