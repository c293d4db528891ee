Mutants
=======

The mutants are deliberate test bugs. Each is a one-line fault in the RTL that
a named test must catch. A fault is only ever applied to a copy of ``rtl/`` in
a temporary folder, never to the design itself.

The table is ``dv/mutants/table.csv``. Each row gives the unit, the file and
line, whether the line is control logic, the old text, the new text and the
test that must catch it. ``scripts/mutants.py draw`` draws a unit's lines with
``shuf`` from its RTL files, half from control logic and half from the rest,
skipping assertions, declarations and reset branches, and picks each fault from
a fixed list of operators. A unit's rows are drawn when its own tests first
pass, and the table is committed before they are run. A row leaves the table
only when its line is gone or its fault does not build, and later draws only
add rows.

Rows 45 to 52 cover transform skip. They were drawn with ``--since``, which
keeps only the lines added since release 1.0, two rows from each of
``scp_bin``, ``scp_bacd``, ``scp_tcq`` and ``scp_deq``, each pair one in
control logic and one in the rest, with seed 2612. Rows 53 to 57 cover the
retirement lag of four to eight blocks and the level buffer of
transform-skip blocks in TCQ frames. They were drawn with seed 29 from the
lines added since commit ``3ecd794``: two from ``scp_lag``, one from the rate
shadow of ``scp_ctx`` and two from ``scp_tcq``. Rows 43 (the block counter of
the rate shadow, now three bits wide) and 49 (the output queue's pass of
transform-skip groups, which no longer exists) left the table because their
lines are gone.

``make mutants`` runs the rows of every unit listed in
``dv/mutants/units.txt`` with ``scripts/mutants.py run``. Its base is a
small testbench of its own, built first in ``$BUILD_DIR/mutants/base``
without coverage, because a verdict needs none and the counters more than
double a test's run time. For each row it copies ``rtl/``, applies the fault,
generates the testbench's C++ from the copy with ``make mutant-gen`` and
copies the base's object folder. Only the generated files that differ from
the base's are replaced, and every generated file is compiled on its own, so
the compiler rebuilds only the one to three files that the fault changed. The
row's build log gives the time of both parts. A fault that changes the
design's state header would recompile nearly every file, so such a row is
generated again in eight groups of files and compiled without optimization.
The named test then runs with ``+max_errors=1`` so that it stops at its first
error. A failing test, a
failed assertion or the testbench's cycle watchdog kills the mutant. A build
error or a wall-clock time-out is no kill and is reported as such.

A row listed in ``dv/mutants/equivalent.txt`` or ``dv/mutants/waived.txt``
survives by construction, so no test is run for it. The run only checks that
its line still holds the table's old text, and a moved or lost line fails the
run. ``scripts/mutants.py relocate`` follows a moved line through the file's
history since the table was committed.

The rows that take longest start first: unit rows, which build their own
testbench, then rows in the order of their test's clean-run cycles, because a
survivor runs its test to the end. The run fails when a row gives no verdict
or when a row survives that is neither listed in
``dv/mutants/equivalent.txt``, nor waived in ``dv/mutants/waived.txt``, nor
listed in ``dv/mutants/open.txt``. That last list holds the survivors whose
proof has not been completed, which ``doc/known_issues.rst`` also lists. The
run reports them and does not fail on them, as ``make test`` treats its known
failing tests.

The test column names a top-level test as ``test/seed``. A unit testbench is
named ``unit:NAME/seed`` and runs through ``dv/unit/NAME/run.sh`` on the small
build, with ``RTL_DIR`` pointing at the changed copy, which the scripts of the DMA,
the context memory, the coder, the binarizer, the rate controller and the
quantizer take. A unit testbench builds in a fraction of the time of the
top-level testbench, so every row that its unit's testbench kills runs there:
7 and 8 (``unit:dma``), 19 and 21 (``unit:bin``), 24 to 26 (``unit:bace``), 31
and 33 (``unit:rc``), and 44 and 55 (``unit:ctx``). Rows 14, 16,
17, 22 and 35 survive their unit's testbench and keep their top-level tests. Options of the script
select rows (``--rows``), try another test (``--test``) and keep each row's
sources and objects for debugging (``--keep``). Each row's build and test logs
stay in ``$BUILD_DIR/mutants/rows/``.

Results of the last run are listed in ``doc/known_issues.rst`` where a mutant
survived.

Equivalent rows
---------------

A row whose fault changes nothing that a port can see survives every test,
and is proved equivalent to the design instead. ``make mutants-equiv`` takes
each line of ``dv/mutants/equivalent.txt`` (a row, the unit module that holds
its line, and the unit's parameters in one build), applies the fault to a copy
of ``rtl/`` and writes an equivalence reference of the unit from the design
and from the faulty copy. When the two references are the same, byte for
byte, the fault elaborates to the same logic and the row is proved. Otherwise
the unit is synthesized from the design, with its registers under their
source names, and its netlist is checked against the faulty reference, with
every undefined value of the reference (such as a read past the end of an
array) left free, so the proof holds whatever value a simulator or a synthesis
gives it. Where the unit has a reset input, both designs are compared from the
end of a one-cycle reset, as the design is used. The same check is run beside it against
the design's own reference, so that a proof cannot pass on a job that
compares nothing. Any result other than a proof fails the target, and each
check has a wall budget of 1,800 seconds unless ``EQUIV_BUDGET`` gives another.
``tools/README.rst`` names the tools that run these steps.

A proof at the ports of the unit that holds the line covers the whole design,
because the rest of the design sees the unit only through those ports and the
proof holds for every input sequence, legal or not. Each row is therefore
proved at the smallest unit that holds its line, which keeps ``scp_tcq``
(about 200,000 cells) out of the proofs.

===== ========================= ======================================== ================================
Row   Unit                      Fault                                    Proved by ``make mutants-equiv``
===== ========================= ======================================== ================================
9     ``scp_dma_rd_issue``      burst split generated once past the last same reference as the design, in
                                client                                   both builds
10    ``scp_dma_rd_slots``      free-slot search starts two slots past   same reference as the design, in
                                the last                                 both builds
18    ``scp_sdh``               candidate pricing runs to position 16    equivalent
23    ``scp_ctx``               forwarding compare runs to a third read  same reference as the design, as
                                                                         encoder and as decoder context
                                                                         memory
36    ``scp_tcq_trellis_acs``   end choice of the block-end record       equivalent
                                loaded with all ones
38    ``scp_tcq_trellis_front`` ``>=`` for ``>`` in the clamp of the     equivalent
                                lowest candidate level
39    ``scp_tcq_trellis_acs``   template base loop runs to index 5       same reference as the design
52    ``scp_deq``               ``<=`` for ``<`` in the transform-skip   equivalent, with the RAM macros
                                QP floor                                 as black boxes
54    ``scp_lag``               lag search starts two lags past the      same reference as the design
                                longest
===== ========================= ======================================== ================================

In rows 9, 10, 18, 23, 39 and 54 the extra iteration only writes past the end of an
array, which the language drops, or tests a bit past the end, which reads as x
and so takes the ``else`` branch. In row 36 the loaded field never reaches a
port, because the block-end output takes its end choice from the comparison
of the end metrics, and in row 38 a half level equal to the cap gives the cap
under either compare. In row 52 a QP of 4 is raised to 4 under either compare. The proofs hold for the units as they are now, so a
change to a listed unit or to one of its parameters needs
``make mutants-equiv`` to be run again. Rows 18, 23 and 52, whose units
changed with lossless mode, were proved again on the RTL of commit
``aa59ba8`` (``tools/equiv_row.sh``, as ``make mutants-equiv`` runs it), and
the other six on that of commit ``324bb6c``, whose RTL of their units is
unchanged.

Waived and retargeted rows
--------------------------

Two rows survive with neither a test nor a proof, and are waived in
``dv/mutants/waived.txt`` with their reasons.

===== ================ ================================================================
Row   Unit             Reason
===== ================ ================================================================
20    ``scp_bin``      A group reaches pass 2 only with a level above 3, so its sign
                       count is 1 to 16, never 0 or 31, and both conditions pick the
                       sign pass. A proof of ``scp_bin`` would need that invariant
                       across the group record of ``scp_bin_prep``.
60    ``scp_pack``     The packer steps a slot offset by the cap that it kept for
                       the tile, and the fault takes that kept cap also without a
                       cap table. Every tile of an encode frame is started before the
                       index is written, and its kept cap is then the frame's equal
                       cap, so both operands agree wherever the offset is used. A
                       proof of ``scp_pack_ctl`` alone would need that invariant of
                       its cap RAM.
===== ================ ================================================================

Two rows left the table because their lines are gone. Row 34
(``scp_bin_cap``, a cut of the newest block bound in the cap check's sum) went
when the cap check was rewritten to check a block as it enters an empty queue,
and row 30 (``scp_deq``, the TCQ choice of a block inverted) went when that
choice began to leave out transform-skip blocks.

Rows 58 to 67 cover lossless mode and the per-tile caps. They were drawn with
``--since 8329192``, the commit before the feature, with seeds 311 to 318:
two from ``scp_sched``, ``scp_bin`` and ``scp_bacd`` each, and one from
``scp_pack``, ``scp_sdh``, ``scp_rc`` and ``scp_deq``. No line of ``scp_dma``
took a fault of the operator list. Each was first run against a lossless test
chosen before the run (``scripts/mutants.py run --rows``). Rows 59, 62, 65 and
67 were killed. Rows 58, 61, 63, 64 and 66 survived, because their faults act
on lossy frames or on a tail escape that their first tests do not reach, and
were killed by ``smoke``, ``ll_lossy_escape``, ``dec_frames`` (63 and 64) and
``rate_qp_min``, which the table now names. Row 60 survived and is waived.

Row 51 (``scp_deq_out``, a block taken as nonzero from its start) survives
``ts_dec_frames``, whose streams are all written by an encoder, and is run
against ``ts_dec_crafted``, which decodes a transform-skip block coded with
every level zero and checks that its flag is written clear.

Row 44 (``scp_ctx``, read enable raised for every way) survives
``enc_frames``, in which no stall of the coder falls on such a read, and is run
against the context memory's unit testbench (``unit:ctx/1``). That testbench
holds the coder packets back on a quarter of the cycles, so the read data of
a stalled packet is overwritten by a read of another way before it is used.

Runs on the design before a fix
-------------------------------

A test written for a known weakness is also run on the design as it stands
before the fix, to show that the test catches the fault. These runs use the
design itself, not a planted copy, and are listed here with the deliberate
test bugs because they serve the same purpose.

==================================== ======================= ====== ===========================
Weakness                             Test                    Seeds  Result before the fix
==================================== ======================= ====== ===========================
An encoder tile cut short by a read  ``enc_copy_read_error`` 1 to 3 passes on the small build
error reports while its 128-beat                                    (seeds 1 to 3) and the
context copy still streams, and the                                 large build (seed 1), so
next tile's copy restarts under it                                  the fault is not caught
==================================== ======================= ====== ===========================

The test gives tiles of two 4x4 blocks a read error on their first beat, from
memory with a latency of 1 to 4 cycles, with the next tile queued for the same
lane, on every lane or on one. In every such tile of the three small-build runs the lane's
report was taken 25 cycles after its copy ended, by a temporary probe of the
lane's report handshake and of the copy's start and done, which is not kept in
the repository. The next copy therefore never starts under the old one, and
the ``copy_not_restarted`` assertion of ``scp_ctx`` does not fire. At the top
level the encoder lane does not reach the case, so the fault has to be shown
by a unit-level test of the lane.

Copy guard of the encoder lane
------------------------------

The encoder lane holds a tile's report until the tile's context copy ends
(Microarchitecture, Encoder lane). The lane's unit testbench
(``dv/unit/enc_lane``, seed 1) was run on three copies of ``rtl/`` with
deliberate test bugs applied, each copy outside ``rtl/`` and built through
``RTL_DIR``. The design itself is never changed. These copies are not rows of
``dv/mutants/table.csv``, because two of them change more than one line.

===== ==================================================== ==========================================
Copy  Deliberate test bug                                  Result of ``unit:enc_lane/1``
===== ==================================================== ==========================================
1     guard removed from ``scp_enc_lane``                  passes, and no substream ends before
                                                           its copy
2     guard removed, ``scp_bin`` takes a tile's closing    fails: the first tile reports while its
      metadata before the copy is done, and ``scp_ctx``    copy waits for its grant, the next copy
      takes packets during the copy                        restarts (``copy_not_restarted``) and its
                                                           beats arrive out of order
                                                           (``copy_beat_order``)
3     the two faults of copy 2, guard kept                 passes: 9 substreams end during their
                                                           copy, and every report waits for the
                                                           copy end
===== ==================================================== ==========================================

Copy 1 passes because the lane's report cannot overtake the copy without the
guard either. ``scp_bin`` waits for the copy before it takes any metadata of a
tile, and ``scp_ctx`` takes no packet before then, so the closing packet of
the tile and the end of its substream follow the copy. Copy 2 removes both of
these holds, which exposes the case that the guard covers, and copy 3 shows
that the guard alone holds it.
