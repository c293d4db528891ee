Known issues
============

Each line names an open item and its reason. Features that are specified but
not built come first, then failing tests and missed targets, then weaknesses
found by review.

Not built
---------

- The rate controller (``scp_rc``) is not built. Every block is coded at the
  frame's initial QP, which the specification's rate control would change at
  row starts.
- The cap check and the tail escape are not built in the encoder. The tail flag
  is always coded as 0, and a tile that outgrows its slot is cut at the cap
  with the cap-overflow status. The decoder handles the escape.
- A write error is recorded in the frame status only. The tile status bit for
  a write error is not set for encoder tiles, because the packer does not track
  which tile a failed burst belonged to.

Failing tests and missed targets
--------------------------------

The list of tests that fail and do not fail ``make test`` is
``dv/tests/known_failing.txt``. Each entry there has its reason. It holds
``enc_rate``, which runs rate control and the cap check in the model, and fails
because neither is built.

- The trellis tests ``enc_tcq_frames``, ``enc_tcq_sweep``, ``enc_tcq_dec``,
  ``enc_tcq_rate`` and ``throughput_tcq``, and the unit testbench
  ``tcq_trellis``, fail against the C model because of the model's template
  table, described below. ``enc_tcq_rate`` also needs rate control and the
  cap check.
- The trellis misses its second rate-distortion target (``make rd``): 76.9% of
  the measured blocks have a cost at or below sign hiding at the same QP,
  against at least 90%. The floating-point reference trellis reaches 76.2% on
  the same blocks, so the shortfall lies in the trellis as specified rather
  than in its integer rates. The average cost excess over the reference is
  0.08%, within the 1.5% target.
- ``.ci/run`` took 22 minutes on an 8-core machine that was running other
  builds, against the aim of ten minutes. Most of it is the mutant runs (each
  builds its own testbench) and the regression.
- Line and branch coverage has not been measured against the 90% target, and
  the test plan's cover points are not written yet.
- The packer's cover run (``make formal-cover``) reaches a whole encode frame
  only after many minutes, so CI runs the two proofs of ``scp_pack`` and
  ``scp_sched`` and leaves the cover run out.
- The whole design misses the 2.78 ns clock in synthesis by about 0.35 ns at
  the slow corner in both builds (layout estimate of ``make synth``). Every
  failing path starts at the position counter of the decoder's residual walk
  (``scp_bacd``) and runs through the template sums and context selection into
  the bit window, the template registers and the context read registers. The
  one-bin-a-cycle loop needs a pipeline cut there. ``scp_deq`` also missed in
  one run of the small build.
- Layout has been run on ``scp_ctx`` and ``scp_pack_ctl`` alone (``make pnr``),
  which met timing at both corners with no router DRC violation. The whole
  design has not been laid out, and no equivalence check has been run.
- Synthesis warns of 14 indexed reads that can pass the end of an array (in
  ``scp_bin``, ``scp_deq`` and ``scp_pack_ctl``). The index values are bounded
  by the syntax, but the code does not show it, so simulation and the netlist
  could differ if they were not.
- The RAM wrappers keep a pending-write register and a read-hold register in
  front of each macro, because the macro Liberty files define neither a read of
  the word being written nor the output after a cycle without a read.

- The trellis tests disagree with the C model because the model's integer
  trellis builds its template table with the group index function applied to
  a 4x4 group (``scp_group_index(2, 2, ...)``), which gives -1 for every
  position of the group but its top-left one. The model therefore rates every
  position with empty lagged template sums, where the trellis specification
  counts the positions of steps at or before ``t - 2`` in the current group.
  The RTL follows the specification. The floating-point reference takes its
  template from the same table, so the ``make rd`` figures above carry the
  same error.
- With that table corrected in a private copy of the model (scan index of
  ``(x & 3, y & 3)`` inside the group), and the merge numbering below, the
  unit testbench ``tcq_trellis`` (seed 1) passes every case up to and
  including 64-wide blocks at QP 0 and bit depth 16, except one block of its
  ``small steps`` tile (8x32, QP 0, bit depth 8), where the trellis places the
  last position in group 12 and the model in group 11.
- The specification gives ``shift'`` of the trellis as 20 to 41, but QP 0 to
  4 at bit depth 16 in 64-wide blocks gives 19. The RTL handles 19, and its
  range assertion allows it.
- The unit testbench ``tcq_trellis`` expects a rate-shadow merge for every
  block from block 0, while the port description of ``scp_ctx`` asks for a
  merge from block 4 on, which the RTL gives. With the merge count and block
  numbers of that description the testbench passes the blocks it reaches, up
  to the template difference above.
- ``scp_tcq`` alone (``make synth-unit SYNTH_UNIT=scp_tcq``, target 2.78 ns
  at the slow corner) has 203,599 cells and misses by 16 ps in the layout
  estimate. The only failing path there is the port path from ``rd_item_i``
  to ``rd_item_ready_o`` in ``scp_tcq_ingest``, which is combinational from
  input to output and so has 20% of the cycle under the 40% port budgets.
  Every path from a register meets the estimate: the add-compare-select loop
  and the trellis rate stage have 86 ps to spare. With ideal wires the worst
  slack is -193 ps, in the front end's reconstruction stage.
- With the corrected model, ``enc_tcq_frames``, ``enc_tcq_dec`` and
  ``throughput_tcq`` pass on the small build (seed 1). ``enc_tcq_sweep``
  fails on block 4 of its 64x32 frame, where one level is -1 against 0 in the
  model. Its cause is not found, like that of the ``small steps`` block above.
- The trellis emits a block only after its traceback, and its level buffer
  holds two blocks, so the output of block ``k`` must finish before the
  traceback of block ``k + 2`` starts. The output takes two cycles a group.

Surviving mutants
-----------------

The mutant run of ``make mutants`` left these rows of ``dv/mutants/table.csv``
alive. None is waived yet.

- Row 5 (``scp_sched_setup``, setup state compare): its named test
  ``dec_setup`` exercises only decode setup, and the row needs an encode setup
  test that catches it.
- Row 8 (``scp_dma_ram_fifo``, write pointer stepping backwards): not caught by
  ``axi_errors``, which suggests that the FIFO never holds more than one entry
  in that test. A test that fills it is needed.
- Rows 9, 10, 18 and 23 (loop bounds one past the end): the extra iteration only
  reads or writes past an array, and the rows are probably equivalent. No
  equivalence proof has been run.
- Row 13 (``scp_pack_ctl``, record two words longer): the testbench does not
  check bytes written just past the completion record. This is a testbench
  gap.
- Row 20 (``scp_bin``, sign pass entered with no signs): costs a cycle and
  codes nothing, and is probably equivalent in function.
- Row 22 (``scp_ctx``, forwarding register not cleared at tile start): a stale
  forward needs the new tile's first read of a context to follow the old
  tile's last update of that context, which the block syntax does not produce
  in the encoder. No test reaches it in the decoder.

Review weaknesses
-----------------

- The testbench's reference for a test is the C model, and the model and the
  RTL were written from the same specification. A shared misreading of the
  specification would not show. Unit testbenches of ``scp_bace``, ``scp_bin``,
  ``scp_bacd`` and ``scp_tcq`` carry independent behavioural references, written
  from the same specification.
- Byte flips inside a substream can decode to other legal levels with no
  error, because the format has no check bits. The decoder then stays within
  its region and the next tile is correct.
