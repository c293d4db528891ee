Test plan
=========

Scorpius-CABAC is verified at its ports. The top-level testbench in
``dv/tb`` acts as firmware on the APB port, as memory on the AXI port and as
the forward and inverse transform engines, whose data it writes and reads in
that memory. Every frame it submits is also run through the C reference model
in ``dv/model`` over DPI, and the testbench compares the design's results with
the model's:

- every byte of the stream, index and completion record of an encode frame;
- the levels of every block leaving the encoder's quantizer;
- every dequantized coefficient and record of a decode frame, and the levels
  after decoding a stream that the design itself encoded;
- the register values and interrupts that firmware reads.

The memory model answers with a random latency of 1 to 150 cycles and random
ready and gap patterns, returns the read bursts of different IDs interleaved,
and can answer a chosen address range with an error. It checks that every
byte written lies in a region that the frame's descriptor names. Concurrent
assertions in the RTL check handshakes, FIFOs and invariants in every run.

Tests are tasks of the testbench selected with ``+test=NAME`` and are listed
with their seeds in ``dv/tests/cases/regression.txt``. They run on both
shipped builds (eight lanes on a 256-bit bus and two lanes on a 128-bit bus),
some from a random start state, a subset on the large build with the RAM
macros' models (``dv/tests/cases/macro.txt``), and a subset on the second
simulator. The units with the hardest arithmetic also have testbenches of
their own in ``dv/unit``. ``make test`` runs all of them, as ``README.rst``
describes.

Features and tests
------------------

==================================== =====================================================
Feature                              Top-level tests
==================================== =====================================================
Encode and decode of whole frames    ``smoke``, ``enc_frames``, ``dec_frames``,
with random parameters               ``enc_dec``, ``enc_tcq_frames``, ``enc_tcq_dec``
Every block shape from 4x4 to 64x64  ``enc_sweep``, ``dec_cases``, ``rate_escape_mid``,
                                     ``enc_tcq_sweep``
Bit depths 8 to 16, QP 0 to 63,      ``enc_sweep``, ``enc_tcq_sweep``, ``enc_frames``
chroma formats, scaling lists
Uniform, sign-hiding and TCQ         ``enc_sweep``, ``enc_cases``, ``enc_tcq_sweep``,
quantizers                           ``enc_tcq_rate``
Coder corner cases (carry through    ``enc_cases``
0xFF runs, budget out in mid-group,
sign hiding at distance 3 and 4,
level clamp)
Dequantizer clip and decoder shapes  ``dec_cases``
1 to 64 tiles, lanes kept busy       ``enc_sweep``, ``enc_frames``, ``throughput``
Rate control, high-water rise, QP    ``enc_rate``, ``rate_high_water``, ``rate_qp_max``,
at 63 and at 0                       ``rate_qp_min``, ``rate_random``, ``rate_example``,
                                     ``rate_on_track``
Cap check and tail escape            ``rate_escape_first``, ``rate_escape_mid``,
                                     ``rate_cap_edge``
Descriptor ring and its errors       ``ring``, ``desc_errors``
Setup checks of encode and decode    ``enc_setup``, ``dec_setup``, ``dec_cases``
Malformed decode streams             ``dec_corrupt``, ``dec_tile_start``,
                                     ``dec_stream_errors``
Context table banks                  ``busy_bank``
AXI error responses                  ``axi_errors``, ``dec_axi_errors``
Reset in mid-traffic, APB around     ``reset_mid``, ``reset_sweep``, ``apb_reset``
reset
Requests that meet in one cycle      ``reg_races``, ``reg_w1c_race``
(doorbell and take, W1C and set,
table read and table copy)
Small blocks back to back            ``enc_fast_blocks``
Throughput targets                   ``throughput``, ``throughput_tcq``
==================================== =====================================================

Cover points
------------

The cover points sit in monitors that ``dv/tb/scp_tb_cover_bind.sv`` binds
into the design, so the RTL carries none of them. A few units also have cover
points of their own, written with ``SCP_COVER`` next to their assertions.
Values are collected in covergroups, which Verilator writes bin by bin to its
coverage data, and events in named ``cover property`` statements. A bin or
property is hit when any run of the regression hits it in any lane or build.

=========================== ===============================================================
Monitor                     Cover points
=========================== ===============================================================
``scp_tb_cover_top``        Encode frames: each chroma format, bit depths 8, 10, 12, 16 and
                            the others, each quantizer, initial QP 0 and 63, flat and
                            programmed scaling lists, 1 and 64 tiles, both table banks,
                            quantizer crossed with chroma format and with bit depth.
                            Decode frames: chroma format, bit depth, quantizer and scaling
                            from the stream header. Each frame status bit, each decode
                            setup check code, and each tile status bit in encoder and
                            decoder reports. Reset asserted during an encode frame, a decode
                            frame and a table copy, with reads or writes outstanding and
                            in the middle of a write burst, and an APB
                            access in the first cycle after the internal reset releases.
                            Backpressure on AR, AW and W, 16 reads outstanding, read bursts
                            returned out of order and interleaved, read and write error
                            responses, APB wait states and error responses, every lane of
                            the build busy
``scp_tb_cover_enc``        Every block shape, component, QP range, coded and empty block,
                            each quantizer crossed with every shape, QP held at 63, QP held
                            at 0, QP reaching 0, QP rising and falling between blocks, a
                            block at a row start
``scp_tb_cover_cap``        Tail escape at the first block of a tile and in mid-tile, a cap
                            check whose sum equals the capacity, and one bit over it
``scp_tb_cover_dec``        Every decoded block shape, component, QP range, empty blocks,
                            uniform and TCQ reconstruction, each kind of decode error (block
                            or QP header, Rice or Exp-Golomb field, residual level, decoded
                            bytes against the index), a read error and a write error that
                            stop a tile, and a dropped block
``scp_tb_cover_dma``        The setup reader and every encoder and decoder lane holding its
                            maximum number of read slots
``scp_tb_cover_regs``       A table write refused on a busy bank, a table reload of the idle
                            bank while a frame runs, both banks busy, a full ring, a doorbell
                            refused on a full ring, descriptor error and frame error
                            interrupts
=========================== ===============================================================

Coverage
--------

Line and branch coverage is measured by Verilator on the top-level tests of the
small build, whose testbench is built with ``--coverage-line`` and
``--coverage-user`` (``COVERAGE=1``). The large and macro testbenches are
built with ``--coverage-user`` alone, so their runs add the cover points, the
lane bins of lanes 2 to 7 among them, but no line or branch counts. Each run
writes its own data file next to its log, and
``scripts/coverage_report.py`` merges them. The figures count only points in
``rtl/``. The unit testbenches and the second simulator add nothing to them.
Run the whole measurement with::

   make coverage

It runs the regression with instrumented testbenches in
``$BUILD_DIR/coverage`` and then ``make coverage-report``, which reads the
data of the run. ``make test COVERAGE=1`` followed by ``make coverage-report``
gives the same figures from one regression, which is how CI runs it. The
report fails when a run of the regression left no data file (unless the test
is listed as known failing), when a data file cannot be parsed, when the
design's or a unit's line or branch figure is below 90%, or when a cover point
is not hit,
unless ``dv/coverage/known_misses.txt`` lists that miss with its reason. It
lists the uncovered points with their source lines in
``$BUILD_DIR/coverage_misses.txt`` and writes the merged data in lcov form to
``$BUILD_DIR/coverage.info``.

Verilator 5.052 has no separate branch option. Its ``--coverage-line`` writes
two kinds of point, and the report keeps Verilator's own split:

- Lines are the points of kind ``line``: the body of every ``always`` block,
  ``initial`` block and continuous assignment, every ``case`` item, and the
  arms of an ``if`` ... ``else if`` chain.
- Branches are the points of kind ``branch``: both outcomes of a lone ``if``,
  the implied ``else`` included, both outcomes of the last ``if`` of a chain
  that ends without ``else``, and both outcomes of every ``?:``.

Every arm of a decision is therefore counted exactly once, as a line or as a
branch. A point counts as covered when it was reached at least once in any
run, build or instance. Expression coverage (``--coverage-expr``) and toggle
coverage are not measured.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line, as a
file pattern, the source text that marks the excluded lines (or a region from
one text to the next, or ``*`` for the whole file), and the reason. The report
prints how many points each entry removes.

The last measurement merged 93 runs: the small build's regression (``small``
suite, 48 runs that pass, the tests of ``dv/tb/scp_tb_tests_cover.svh``
included) and its ``small-random`` suite (2 runs), run with an instrumented
testbench, and the ``large`` (38 runs) and ``large-macro`` (4 runs) suites of
the last CI run, whose regression list did not yet hold those four tests. The
known-failing ``throughput``, ``throughput_tcq`` and ``reg_w1c_race`` left no
data. The report is that of ``make coverage-report`` on those data files.

================ ======== ==========================
Figure           Target   Measured
================ ======== ==========================
lines            90%      98.71% (1,378 of 1,396)
branches         90%      97.89% (1,764 of 1,802)
cover points     all      374 of 382
================ ======== ==========================

The eight cover points not hit, and their reasons, are in
``dv/coverage/known_misses.txt`` and ``doc/known_issues.rst``.
