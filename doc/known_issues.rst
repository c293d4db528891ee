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
- The rate shadow in ``scp_ctx`` belongs to the trellis and is not built.

Failing tests and missed targets
--------------------------------

The list of tests that fail and do not fail ``make test`` is
``dv/tests/known_failing.txt``. Each entry there has its reason. It is empty.
``dv/tests/known_failing.txt``. Each entry there has its reason. It holds
``enc_rate``, which runs rate control and the cap check in the model, and fails
because neither is built. It also holds ``throughput``, which fails on both
builds because the top level has no ``perf_q_counted``, ``perf_c_counted`` or
``perf_d_counted`` yet, so the rates with input starvation counted (the coding
specification, section Synthetic test frames) cannot be measured. The
testbench reads those signals only when ``SCP_PERF_COUNTED`` is defined, so
that it builds without them. That guard is to be removed once they are in.
The rates over eligible cycles, which the same test prints, meet their targets.

- ``enc_tcq_frames`` and ``enc_tcq_sweep`` each fail on one frame against
  the model (below), and ``enc_tcq_rate`` needs rate control and the cap
  check. ``enc_tcq_dec`` and ``throughput_tcq`` pass (seed 1, small build).
- The unit testbench ``tcq_trellis`` (seed 1) passes 561 of its 562 checks,
  every level and metadata check among them. It fails its back-to-back rate:
  1.705 coefficients a cycle on dense QP-4 blocks with an always-ready
  consumer, against 1.8. The top-level ``throughput_tcq`` meets 1.8 on both
  builds. The output still spends two cycles a group, and the traceback and
  the level buffer hold two blocks, which small blocks feel most.
- The trellis misses its second rate-distortion target (``make rd``): 78.0% of
  the measured blocks have a cost at or below sign hiding at the same QP,
  against at least 90%. The floating-point reference trellis reaches 80.9% on
  the same blocks, so most of the shortfall lies in the trellis as specified
  rather than in its integer rates. The average cost excess over the reference
  is 0.38%, within the 1.5% target.
- ``.ci/run`` took 22 minutes on an 8-core machine that was running other
  builds, against the aim of ten minutes. Most of it is the mutant runs (each
  builds its own testbench) and the regression.
- On long dense tiles with all eight encoder lanes of the large build
  running, the quantizer of some lanes waits for input often enough to put
  the 1.8 coefficients a cycle target at risk, counted from the tile's first
  read request. The largest part of the wait is inside ``scp_tcq``: a block
  enters the input pool only when the whole block fits, the quantizer starts it
  only once every group has landed, and the DMA delivers one 8-byte item a
  cycle, so a 32x32 block behind a busy pool costs up to 256 idle cycles. The
  rest is memory latency at the start of the tile, when every lane fills its
  landing buffer at once and shares the bus. A block that could start before
  its last group lands, or a wider read item, would remove most of it. The
  throughput test of ``make test`` gives the measured figures.
  builds, against the aim of ten minutes. Mutant builds, unit testbench builds
  and the order of the regression have been changed to cut that time, and
  ``make test`` now takes 25 minutes of CPU and ``make mutants`` 17 (README,
  section CI time). The whole run has not been timed since on an idle machine.
- Line and branch coverage has not been measured against the 90% target, and
  the test plan's cover points are not written yet.
- The packer's cover run (``make formal-cover``) reaches a whole encode frame
  only after many minutes, so CI runs the two proofs of ``scp_pack`` and
  ``scp_sched`` and leaves the cover run out.
- The whole design missed the 2.78 ns clock in synthesis by about 0.35 ns at
  the slow corner in both builds (layout estimate of ``make synth``), on paths
  from the decoder's residual walk through the template sums and context
  selection. The decoder's bin loop has since been pipelined, and
  ``scp_dec_lane``, ``scp_bacd`` and ``scp_deq`` each meet the clock when
  synthesized alone (``make synth-unit``, figures in the README). The whole
  design has not been synthesized again since that change.
- ``scp_bacd`` and ``scp_dec_lane`` meet the clock alone by only 9 ps and
  49 ps in the layout estimate, and the figure has moved by about 50 ps
  between runs after small changes of the RTL. With ideal clocks before repair
  their worst slack is about -0.17 ns and -0.23 ns. The latest paths run from the context entry, and from the
  template window, through the bin decode into the bit window, the residual
  walk's registers and the template window. ``scp_bacd`` alone takes its
  context entry at a port with 40% of the cycle spent outside it.
- The whole design misses the 2.78 ns clock in synthesis at the slow corner,
  by 316 ps in the large build and 328 ps in the small one (layout estimate of
  ``make synth``). Every failing path is in the decoder lane. It starts at the
  position counter of the residual walk (``scp_bacd``) and runs through the
  template sums and context selection into the bit window and the context read
  registers. The one-bin-a-cycle loop needs a pipeline cut there. The closest
  paths elsewhere meet the clock: an APB select into the read-hold register of
  the context-init table RAM (48 ps to spare in the large build) and the DMA's
  W channel to its output ports (127 ps).
- Layout has been run on ``scp_ctx`` and ``scp_pack_ctl`` alone (``make pnr``),
  which met timing at both corners with no router DRC violation. The whole
  design has not been laid out, and no equivalence check has been run.
- ``make elab`` warns on each build of four indexed reads that can pass the
  end of an array: one in ``scp_deq``, one in ``scp_pack_ctl`` and two in
  ``scp_fifo`` instances of 6 and 12 entries. The index values are bounded by
  the syntax or the FIFO pointers, but the code does not show it, so
  simulation and the netlist could differ if they were not.
- The RAM wrappers keep a pending-write register and a read-hold register in
  front of each macro, because the macro Liberty files define neither a read of
  the word being written nor the output after a cycle without a read. The
  ``large-macro`` suite of ``make test`` simulates them with the macro models,
  which turn both cases into random values. It runs under Verilator only, which
  has no x, so an x that reaches a port would show only as a wrong value.

- The specification gives ``shift'`` of the trellis as 20 to 41, but QP 0 to
  4 at bit depth 16 in 64-wide blocks gives 19. The RTL handles 19, and its
  range assertion allows it.
- ``scp_tcq`` alone (``make synth-unit SYNTH_UNIT=scp_tcq``, target 2.78 ns
  at the slow corner) meets the target by the layout estimate with 7 ps to
  spare, in 199,590 cells. The latest paths are the trellis rate stage and
  the port path from ``rd_item_i`` to ``rd_item_ready_o`` in
  ``scp_tcq_ingest``, which is combinational from input to output. Runs of
  the same flow on nearby versions of the RTL ranged from 7 ps met to 46 ps
  missed, by that port path. With ideal wires the worst slack is -260 ps, in
  the front end's exit costs (a product with ``Lambda`` and the zero-or-even
  choice of the position after an exit). No layout has been run.
- Against a copy of the model with the same template correction as the
  committed one, ``enc_tcq_dec`` passed on both builds (seed 1),
  ``throughput_tcq`` matched the model on both, and the uniform
  ``enc_frames`` still passed.
  ``enc_tcq_sweep`` matches 97 of its 98 frames and fails on block 4 of its
  64x32 frame, where one level is -1 against 0 in the model.
  ``enc_tcq_frames`` matches 9 of its 10 frames and fails on the frame of 25
  tiles of two blocks (4:2:2, bit depth 9, QP 34), where single levels differ
  by one in four tiles, on both builds. The cause of both is not found.
- The trellis emits a block only after its traceback, and its level buffer
  holds two blocks, so the output of block ``k`` must finish before the
  traceback of block ``k + 2`` starts. The output takes two cycles a group.

Surviving mutants
-----------------

The mutant run of ``make mutants`` left these rows of ``dv/mutants/table.csv``
alive. None is waived yet. Rows 9, 10, 18 and 23 also survive, and are proved
equivalent to the design by ``make mutants-equiv`` (``doc/mutants.rst``).

- Row 5 (``scp_sched_setup``, setup state compare): its named test
  ``dec_setup`` exercises only decode setup, and the row needs an encode setup
  test that catches it.
- Row 8 (``scp_dma_ram_fifo``, write pointer stepping backwards): not caught by
  ``axi_errors``, which suggests that the FIFO never holds more than one entry
  in that test. A test that fills it is needed.
- Row 13 (``scp_pack_ctl``, record two words longer): the testbench does not
  check bytes written just past the completion record. This is a testbench
  gap.
- Row 20 (``scp_bin``, sign pass entered with no signs): costs a cycle and
  codes nothing, and is probably equivalent in function.
- Row 22 (``scp_ctx``, forwarding register not cleared at tile start): a stale
  forward needs the new tile's first read of a context to follow the old
  tile's last update of that context, which the block syntax does not produce
  in the encoder. No test reaches it in the decoder.
- Row 34 (``scp_bin_cap``, bound of block ``k`` cut to 23 bits): a block's
  bound is below ``2^17`` for every legal block (the largest, a 32x32 block of
  16-bit levels, is 58,312), so the cut never changes the sum. The row is
  probably equivalent. No equivalence proof has been run.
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

- The ``CutReadError`` case of the ``scp_bacd`` unit testbench sends its read
  error in place of the fourth data word, so a tile of four words or fewer ends
  normally and the case fails. Seed 3 draws such a tile. The regression runs
  seed 1, which passes.

- The QP of block ``k`` depends on ``Wmax`` over blocks 0 to ``k - 1``, so the
  quantizer can start block ``k`` only after block ``k - 1`` has left
  ``scp_sdh``, and the search for its last coded group no longer overlaps the
  previous block. On the dense test frame the quantizer's rate fell from 1.882
  to 1.823 on the slowest lane of the small build (``throughput``), 0.023 above
  the target. A ``Wmax`` over blocks 0 to ``k - 4`` would remove the wait.

- The high-water rise of the rate controller only ever raises the QP. The mark
  ``T - (T >> 3)`` lies on the linear trajectory at seven eighths of the tile,
  so a tile that follows its trajectory passes the mark near its end and its QP
  then climbs by one on every block to 63. On the scaled example frame
  (``rate_example``, two tiles of 640 dense blocks at the example's bits per
  sample and QP 24) both tiles end at QP 63 and write 63% of the budget. On
  the full-size example (``make example AMPLITUDE=58``) 31 of the 64 tiles end
  at QP 63 and the frame writes 4,922,064 of its 6,250,000 bytes. No block
  escapes, but the last blocks of such a tile are coded with no levels. The
  trajectory target ``T`` also leaves out four times the largest ``W`` seen,
  which is about a tenth of the example's cap with dense 32x32 blocks.

- The testbench's reference for a test is the C model, and the model and the
  RTL were written from the same specification. A shared misreading of the
  specification would not show. Unit testbenches of ``scp_bace``, ``scp_bin``,
  ``scp_bacd`` and ``scp_tcq`` carry independent behavioural references, written
  from the same specification.
- Byte flips inside a substream can decode to other legal levels with no
  error, because the format has no check bits. The decoder then stays within
  its region and the next tile is correct.
