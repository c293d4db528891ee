Known issues
============

Each line names an open item and its reason. Features that are specified but
not built come first, then failing tests and missed targets, then weaknesses
found by review.

Not built
---------

- The trellis quantizer is not built and not yet specified bit for bit, so an
  encode descriptor with the TCQ quantizer is refused with a descriptor error.
  TCQ streams are decoded.
- The rate controller (``scp_rc``) is not built. Every block is coded at the
  frame's initial QP, which the specification's rate control would change at
  row starts.
- The cap check and the tail escape are not built in the encoder. The tail flag
  is always coded as 0, and a tile that outgrows its slot is cut at the cap
  with the cap-overflow status. The decoder handles the escape.
- The rate shadow in ``scp_ctx`` belongs to the trellis and is not built.
- A write error is recorded in the frame status only. The tile status bit for
  a write error is not set for encoder tiles, because the packer does not track
  which tile a failed burst belonged to.

Failing tests and missed targets
--------------------------------

The list of tests that fail and do not fail ``make test`` is
``dv/tests/known_failing.txt``. Each entry there has its reason. It holds
``enc_rate``, which runs rate control and the cap check in the model, and fails
because neither is built. It also holds ``throughput``, which fails on both
builds because the top level has no ``perf_q_counted``, ``perf_c_counted`` or
``perf_d_counted`` yet, so the rates with input starvation counted (the coding
specification, section Synthetic test frames) cannot be measured. The
testbench reads those signals only when ``SCP_PERF_COUNTED`` is defined, so
that it builds without them. That guard is to be removed once they are in.
The rates over eligible cycles, which the same test prints, meet their targets.

- ``.ci/run`` took 22 minutes on an 8-core machine that was running other
  builds, against the aim of ten minutes. Mutant builds, unit testbench builds
  and the order of the regression have been changed to cut that time, and
  ``make test`` now takes 25 minutes of CPU and ``make mutants`` 17 (README,
  section CI time). The whole run has not been timed since on an idle machine.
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

Surviving mutants
-----------------

The mutant run of ``make mutants`` left these rows of ``dv/mutants/table.csv``
alive. None is waived yet.

- Rows 9, 10, 18 and 23 (loop bounds one past the end): the extra iteration only
  reads or writes past an array, and the rows are probably equivalent. No
  equivalence proof has been run.
- Row 20 (``scp_bin``, sign pass entered with no signs): costs a cycle and
  codes nothing, and is probably equivalent in function.

Rows 5, 8, 13 and 22 survived earlier runs and are now killed. Row 5 by
``enc_setup``, row 8 by the DMA unit testbench, row 13 by the testbench
memory's check that every write lands in a region of its frame, which every
top-level test carries, and row 22 by ``dec_tile_start``.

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
