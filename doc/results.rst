Results
=======

The figures of the design are given here in full, each with the make target
that measured it and the commit it was measured on, together with what you
need to repeat it. The targets are those of the requirements. The README
gives the summary table, and the open items behind every missed figure are in
the known issues.

Throughput
----------

Throughput is counted per lane as the coding specification defines it, with
input starvation counted against the unit. The ``throughput`` test of
``make test`` encodes and then decodes one dense QP-4 10-bit frame of one
64-block tile per lane, so that every lane is busy at once, with an AXI
latency of 150 cycles. ``throughput_tcq`` does the same with the TCQ
quantizer. Each range covers the lanes of a build. The logs are
``$BUILD_DIR/logs/large.throughput.1.log`` and ``small.throughput.1.log``.
The figures are from ``make regression`` at commit ``0d6650a`` and equal
those at commit ``d2961f4``, before the retirement lag changed, because every
block of these tiles holds 128 coefficients or more. ``make soak`` runs the
seeds that miss (Known issues). With the reserve of the cap check's own bounds,
the margin at QP 4 and the second form of the cap check (RTL of commit
``12c4a84``), seed 1 of ``throughput``, ``throughput_tcq``,
``throughput_small``, ``ts_throughput``, ``ts_tcq_rate``, ``ts_dec_bin_rate``
and ``throughput_lossless`` printed the same figures as before on both builds,
and ``make rd`` gave the same figures.

============================================= ======== ============== ==============
Figure                                        Target   Large build    Small build
============================================= ======== ============== ==============
quantizer, coefficients a counted cycle       1.8      1.829 to 1.934 1.868 to 1.898
TCQ quantizer, coefficients a counted cycle   1.8      1.825 to 1.906 1.868 to 1.898
encoder coder, bins a counted cycle           1.5      2.805 to 2.827 2.811 to 2.822
decoder, bins a counted cycle                 1.2      2.611 to 2.637 2.626 to 2.637
quantizer, coefficients an eligible cycle              1.904 to 1.962 1.904 to 1.923
TCQ quantizer, coefficients an eligible cycle          1.904 to 1.947 1.904 to 1.919
============================================= ======== ============== ==============

The rates over eligible cycles leave input starvation out and are printed as a
diagnostic. The coder and decoder figures with starvation counted are within a
few thousandths of their eligible-cycle figures. In the TCQ runs the coder and
decoder give 2.782 to 2.811 and 2.591 to 2.618 bins a cycle on the large
build. To sort the counted cycles without a coefficient by cause, run the test
with ``+stall_detail``.

Transform skip
~~~~~~~~~~~~~~

``ts_throughput`` encodes and decodes the dense transform-skip frame of the
coding specification (Synthetic test frames), one 64-block tile a lane, with
an AXI latency of 150 cycles, and prints each unit's rate over its counted
cycles. The requirements give no target for it. The figures are of seed 1 in
``make regression`` at commit ``0d6650a``.

======================================= ============== ==============
Figure                                  Large build    Small build
======================================= ============== ==============
quantizer, coefficients a counted cycle 1.820 to 1.892 1.875 to 1.893
coder, bins a counted cycle             2.577 to 2.825 2.662 to 2.727
decoder, bins a counted cycle           2.259 to 2.517 2.410 to 2.424
======================================= ============== ==============

``ts_tcq_rate`` codes TCQ tiles of 64 blocks a lane, with trellis blocks alone
and with trellis and transform-skip blocks alternating, on dense QP-4 content
and on light content. Transform-skip groups in a TCQ tile are written into the
trellis's level buffer in block order, so the quantizer goes on while a
trellis block is traced back. The table gives the quantizer's coefficients a
counted cycle and, in brackets, a cycle of tile time (seed 1, ``make
regression``, commit ``0d6650a``).

============================ ============================= =============================
Tiles                        Large build                   Small build
============================ ============================= =============================
dense, trellis alone         1.817 to 1.893 (0.16 to 0.19) 1.865 to 1.883 (0.16 to 0.18)
dense, alternating           1.840 to 1.943 (0.15 to 0.17) 1.881 to 1.926 (0.15)
light, trellis alone         1.802 to 1.917 (1.52 to 1.76) 1.924 to 1.940 (1.63 to 1.78)
light, alternating           1.830 to 1.912 (1.04 to 1.29) 1.883 to 1.914 (1.13 to 1.25)
============================ ============================= =============================

In tile time the coder sets the dense figures, and the binarizer the light
alternating ones, because it takes one cycle for every pass-1 bin of a coded
transform-skip group.

Every context-coded bin of a transform-skip block takes one decoder cycle.
``ts_dec_bin_rate`` adds 4,096 context-coded bins to a frame, and the
decoder's counted cycles grow by exactly 4,096 on the small build. Of the
frame's bins, 13% are context-coded on the large build (308,148 of
2,330,326), so most of each coder cycle goes to its four bypass bins.

Lossless frames
~~~~~~~~~~~~~~~

``throughput_lossless`` encodes and decodes one tile of 64 blocks a lane of
the synthetic residual-like lossless content (coding specification, Lossless
tiles) at bit depths 10 and 15 with the recommended Rice parameter (4 and 8),
with an AXI latency of 150 cycles. Every frame is checked against the model and
every tile compares exact. The requirements give no target. The figures are of
seed 1 in ``make regression`` at commit ``aa59ba8``, each over its counted
cycles.

============================================ ============== ==============
Figure                                       Large build    Small build
============================================ ============== ==============
depth 10, quantizer, coefficients a cycle    1.784 to 1.908 1.872 to 1.898
depth 10, coder, bins a cycle                2.120 to 2.127 2.122
depth 10, coder, coefficients a cycle        0.266 to 0.268 0.267 to 0.268
depth 10, decoder, bins a cycle              1.760 to 1.790 1.789 to 1.790
depth 15, quantizer, coefficients a cycle    1.815 to 1.930 1.829 to 1.900
depth 15, coder, bins a cycle                2.611 to 2.614 2.611 to 2.612
depth 15, coder, coefficients a cycle        0.193 to 0.194 0.193
depth 15, decoder, bins a cycle              2.303 to 2.332 2.331 to 2.332
============================================ ============== ==============

Lossless blocks hold large levels, so most of their bins are bypass bins,
and each long Rice code leaves its last packet to the coder part filled. The
coder therefore sets the lane's rate on this content, at about an eighth of
the transform rate.

Small blocks
~~~~~~~~~~~~

``throughput_small`` of ``make test`` codes one tile of 1,024 4x4 blocks a
lane with each of the three quantizers, at QP 24 and the example's bits a
sample, and counts each lane from its first coefficient to its last. The
context-coded bins of every block (header flags, cbf, last-position
prefixes, coded-group flags, sig, gt1, par and gt3) are taken from the C
model per tile and checked against a count of the bins that each lane's
``scp_ctx`` takes from ``scp_bin``, and the two agree on every lane, mode and
syntax element. The terminate bins (1,024 tail flags and the end of the
tile) are counted apart. Each lane's tile is the same on both builds, so the
small build's two lanes give the figures of lanes 0 and 1 below (seed 1,
commit ``c1ce118``).

==== ===================== ===================== =====================
Lane Uniform               Sign hiding           TCQ
==== ===================== ===================== =====================
0    0.324, 3.08, 2.59     0.321, 3.11, 2.61     0.256, 3.91, 3.14
1    0.315, 3.18, 2.65     0.291, 3.44, 2.83     0.257, 3.89, 3.15
2    0.288, 3.47, 2.85     0.298, 3.36, 2.78     0.245, 4.09, 3.35
3    0.286, 3.49, 2.87     0.307, 3.26, 2.71     0.272, 3.68, 2.99
4    0.273, 3.66, 2.98     0.288, 3.47, 2.85     0.238, 4.20, 3.33
5    0.280, 3.58, 2.92     0.338, 2.96, 2.50     0.234, 4.28, 3.38
6    0.286, 3.50, 2.87     0.317, 3.15, 2.64     0.211, 4.74, 3.97
7    0.302, 3.31, 2.74     0.315, 3.17, 2.65     0.255, 3.92, 3.22
==== ===================== ===================== =====================

Each cell gives the context-coded bins a coefficient, the coder's bound in
coefficients a cycle (one over that figure, since ``scp_bace`` takes one
context-coded bin a cycle) and the bound with each terminate bin counted as a
cycle of its own. Coefficients are every stored coefficient that the lane's
quantizer takes, including blocks of the tail escape, as in the test's rate.
Most bins are the block header's: on lane 0 with the uniform quantizer a
coefficient takes 0.125 header flag bins, 0.062 cbf bins, 0.044
last-position bins, 0.080 sig bins and 0.013 gt1 bins, and no coded-group
flag, because a 4x4 block has one group. Every bound is at least 2.50
(counting terminate bins), well above the 1.384 of 8K 4:2:2 at 60 frames a
second, so the coder does not set the figure. Counting every packet that
``scp_bace`` takes as a cycle, bypass-only packets included, the lanes need
4,933 to 7,746 coder cycles for their 16,384 coefficients, 2.12 to 3.32
coefficients a coder cycle.

The rates of the same test in ``make regression`` at commit ``0d6650a`` (RTL
of commit ``324bb6c``, with the retirement lag of four to eight blocks) are
below, each a lane's stored coefficients over the cycles from its first
coefficient to its last, beside those of commit ``050c251`` under the fixed
lag of four blocks. The target is 1.384, and the test fails on any lane below
it. The escaped blocks are those of the whole frame.

============= ============== ============== ============== ==============
Quantizer     Large build    Small build    Large, lag 4   Small, lag 4
============= ============== ============== ============== ==============
uniform       1.481 to 1.989 1.969 to 1.986 1.383 to 1.812 1.474 to 1.530
sign hiding   1.466 to 1.967 1.906 to 1.995 1.386 to 1.757 1.497 to 1.768
TCQ           1.551 to 1.674 1.572 to 1.630 1.052 to 1.335 1.141
============= ============== ============== ============== ==============

============= =========================== ===========================
Quantizer     Escaped blocks, large build Escaped blocks, small build
============= =========================== ===========================
uniform       65 of 8,192 (0 with lag 4)  0 of 2,048 (0)
sign hiding   0 of 8,192 (0)              0 of 2,048 (0)
TCQ           192 of 8,192 (642)          156 of 2,048 (38)
============= =========================== ===========================

A 4x4 block now starts in the quantizer once block ``k - 8`` has retired, so
eight blocks (128 coefficients) share one pass around the loop, and the loop
no longer sets the figure. The QP of block ``k`` follows the bit position of
block ``k - 8``, so it reacts four blocks later than before, and a tile whose
bits run ahead can reach the cap check where the earlier QP would have held
it back. That moves escapes between the modes of this test, as the table
shows (Known issues). The cap check stays at block ``k - 4``. With it at block
``k - 8`` too, 1,207 of the small build's 2,048 uniform blocks escaped.

After the encode frame the throughput tests also print the read side's
figures. The read data channel's busy fraction is its beats over the cycles
from the frame's first read address to its last read beat, and it is printed
again over the cycles in which some lane's landing buffer is empty while its
quantizer could take data (its output has room and its retirement wait is
met). The frame's read bytes a coefficient are all its read bytes, headers and
directory included, over its stored coefficients. Each lane's empty landing
cycles are split by whether the lane has reads outstanding or finds every read
slot taken. The four soak runs that miss (``make soak``, commit ``0dd7b08``,
RTL of commit ``9487f57``, large build) give the figures below. Busy and
Waiting are the two busy fractions, Need at 1.8 is the bytes a cycle that eight
lanes at 1.8 coefficients a cycle would read, and the last four columns give
the lane that misses, its coefficients a counted cycle and its empty landing
cycles, all of them and those with its reads outstanding.

======================= ===== ======= =========== ========= ==== ======= ===== =========
Run                     Busy  Waiting Bytes a     Need at   Lane Counted Empty Reads out
                                      coefficient 1.8
======================= ===== ======= =========== ========= ==== ======= ===== =========
``throughput`` 203      0.091 0.777   2.026       29.18     5    1.764   694   677
``throughput_tcq`` 201  0.080 0.689   2.025       29.16     7    1.780   720   563
``throughput_tcq`` 203  0.092 0.812   2.026       29.18     5    1.780   626   609
``throughput_tcq`` 204  0.086 0.866   2.025       29.16     7    1.797   718   508
======================= ===== ======= =========== ========= ==== ======= ===== =========

The bus carries 32 bytes a cycle. In the same runs lanes 6 and 7 find every
read slot taken, with no read of their own outstanding, in 128 to 208 of their
empty landing cycles.

The trellis unit testbench (``tcq_trellis`` of ``make unit``) measures
``scp_tcq`` back to back with an always-ready consumer on 120 dense QP-4
10-bit blocks of the test frames' shape mix. With seed 1 it gives 1.982
coefficients an eligible cycle (42,224 coefficients in 21,309 eligible
cycles), and 1.979 to 1.987 over seeds 1 to 6 (commit ``8523074``, whose
trellis RTL commit ``41bcecd`` holds).

Rate-distortion
---------------

``make rd`` measures the trellis's two targets on the two sets of the test
plan (Rate-distortion sets), at QP 12, 22, 32 and 42 and every block shape.
The transform set, 12,000 blocks of a forward DCT of five camera-like
pictures, is the product's measure of both targets. The synthetic set (2,400
blocks) holds the synthetic test frames, whose nonzero coefficients have
uniform magnitudes of up to 4095, and is kept beside it. The three quantizers
of a block start from the same coder and context state, and each block's rate
is taken in fractional bits. The tables are from commit ``be7d26b``, and
``make rd`` at commit ``9487f57`` gave the same four target figures (1.045%
and 72.1% on the transform set, 0.217% and 80.9% on the synthetic set).
Since commit ``f8e981f`` the trellis reads the shadow after block
``k - d(k)``, which changes only the tiles of 4x4 blocks. ``make rd`` at commit
``0d6650a`` gives 1.042% and 72.1% on the transform set (81.1% for the
floating-point trellis) and 0.215% and 80.9% on the synthetic set (82.1%).

=============================================== ======== ========= =========
Figure                                          Target   Transform Synthetic
=============================================== ======== ========= =========
average cost excess over the floating-point     1.5%     1.045%    0.217%
trellis
blocks at or below sign hiding in cost          90%      72.1%     80.9%
floating-point trellis at or below sign hiding           81.2%     82.1%
=============================================== ======== ========= =========

The second target is missed on both sets, and the floating-point reference
trellis misses it too. ``make rd`` also breaks the share down by the share of
nonzero levels in the sign-hiding block. The Trellis and Reference columns
give the share of blocks at or below sign hiding.

=============== ========= ========= ========= ========= ========= =========
Nonzero levels  Transform                     Synthetic
--------------- ----------------------------- -----------------------------
\               Blocks    Trellis   Reference Blocks    Trellis   Reference
=============== ========= ========= ========= ========= ========= =========
none            31        100.0%    100.0%    129       100.0%    100.0%
up to 10%       6,251     71.0%     76.1%     165       47.3%     47.3%
10% to 30%      1,991     69.8%     81.4%     465       37.4%     37.6%
30% to 90%      3,614     74.3%     89.2%     282       92.9%     95.7%
over 90%        113       93.8%     94.7%     1,359     95.5%     97.1%
=============== ========= ========= ========= ========= ========= =========

On the transform set the trellis loses across every picture, least on noise
with a falling spectrum (78.3% of its blocks at or below sign hiding) and most
on edges (61.3%). In the 3,346 blocks where it loses, it codes 8.8 bits more
than sign hiding on average for a distortion lower by 3.2 bits' worth of cost.
In 6,646 of the 7,316 blocks where the integer trellis and the reference
choose differently, the integer trellis codes more bits, so its rate estimates
(the cost table, the lagged template sums and the budget) make most of the gap
between the two on this content.

Lambda of the trellis
~~~~~~~~~~~~~~~~~~~~~

``make rd RD_FLAGS="--lambda N"`` scales the lambda of both trellises by
``N / 256``, with the cost ``J`` kept at the specification's lambda. The table
is from commit ``dbd022c``. The best share is 72.6% at 284, short of 90%, so
the specification's trellis is unchanged. 203 is the lambda of the sign-hiding
step at the same QP (``2^(-1/3)``), 287 a lambda raised by the 12% of the
trellis's coarser step (``2^(1/6)``) and 322 one raised by the square of it
(``2^(1/3)``).

==== ================ ================ ===============
N    Transform excess Transform share  Synthetic share
==== ================ ================ ===============
128  1.468%           55.9%            79.0%
160  1.452%           62.6%            79.5%
203  1.311%           69.1%            80.3%
230  1.199%           71.2%            80.8%
256  1.045%           72.1%            80.9%
284  0.899%           72.6%            80.3%
287  0.883%           72.5%            80.6%
322  0.695%           71.3%            80.0%
406  0.287%           64.0%            77.0%
==== ================ ================ ===============

Changes to the integer trellis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The share on the transform set was also measured on a modified copy of the
model, which the repository does not hold, to find where the rest of the gap
to the reference lies.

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

The two-step lag of the template sums and the positions of other groups that
count 0 make most of the gap, and the cost table about two points. Both are
rules of the integer trellis (coding specification, Template sums with lag).
Three changes to the measurement give these shares on the transform set:

================================================================ =========
Measurement changed to                                           Share
================================================================ =========
reference trellis with the live contexts in place of the rate    81.7%
shadow
tiles of 32 blocks instead of 24 (``blocks 32`` in the cases     73.0%
file)
tile coded on from sign hiding's blocks, trellis run from copies 62.1%
================================================================ =========

Neither the lag of four blocks nor a trellis that matches the reference would
therefore reach 90% on this content.

Cap share and title cards
-------------------------

``make cap-share`` runs the C model under the present rule and under the
earlier one (a reserve of four times the largest bound in every frame, no
margin at QP 4 and no second form of the cap check). Each lossless share is
the smallest cap, in steps of 2% of the tiles' lossless bits with the caps
sized by the cap table, at which no tile of eight 2x2-tile frames goes lossy.
The title cards are the 20 frames of two tiles that the transform-skip tests
build, each tile using about half of its cap. The tight lossy tiles are
overlay tiles with transform skip and tiles of 4x4 blocks, every quantizer, at
budgets of 70% to 110% of their bits.

========================================================= ============ ============
Figure                                                    Earlier rule Present rule
========================================================= ============ ============
uneven lossless tiles, 400 4x4 blocks, lossless from      138%         104%
uneven lossless tiles, 40 8x8 blocks, lossless from       174%         114%
title cards, largest block QP                             10           4
title cards, blocks escaped                               0            0
tight tiles from QP 4, blocks escaped of 21,888           3,186        4,225
tight tiles from QP 24, blocks escaped of 21,888          1,119        1,158
========================================================= ============ ============

The design codes the same frames as the model. ``ll_cap_share`` encodes
uneven lossless tiles at 104% (4x4) and 114% (8x8) of their lossless bits and
finds every tile exact, ``ts_title_qp`` finds every block of its title cards
at QP 4, and ``ll_cap_edge``, ``rate_reserve_edge`` and ``rate_qp4_margin``
code tiles at the cap edge of each rule, both builds (``make regression``).

Synthesis
---------

``make synth`` synthesizes both builds whole at the slow corner and gives the
layout's worst slack against the 2.78 ns clock by its estimate, with the port
budgets of ``syn/constraints.sdc``. ``make synth-small`` runs the small build
alone. ``make synth-unit UNIT=name`` gives the same estimate for one unit at
its default parameters, with the port budgets (40% of the cycle on each side)
at its own ports.

The large build is too big to synthesize whole on a 24 GB machine, so
``make synth-large-parts`` synthesizes it in three parts at its own
parameters. ``make synth-large-top`` takes the top with the sixteen lanes as
black boxes, which times the DMA with its 17 clients, the scheduler, the
packer and the registers at full size. ``make synth-large-scp_enc_lane`` and
``make synth-large-scp_dec_lane`` take one lane of each kind alone, which
stands for all eight of its kind because the lanes are identical. In the top,
every lane output is taken to be ready, and every lane input to be due, at the
port budget of the constraints, and a lane alone takes the same budgets at its
ports. The worst part gives the large build's figure. ``make lane-models``
then writes a timing model of each lane's netlist, and
``make synth-large-crossing`` synthesizes the top again with these models,
which times the paths across the lane boundary whole.

=============================== ============ ========================= =======
Design                          Target       Worst slack               Commit
=============================== ============ ========================= =======
small build                     0 ps or more 21 ps (1,172,967 cells)   a5f5e4c
(``make synth-small``)
large build, worst part         0 ps or more 1 ps, ``scp_dec_lane``    a5f5e4c
top, large build                0 ps or more 12 ps (356,375 cells)     a5f5e4c
(``make synth-large-top``)
top, large build, lane models   0 ps or more 2 ps (357,153 cells)      a5f5e4c
(``make synth-large-crossing``)
``scp_enc_lane``, large build   0 ps or more 44 ps (402,882 cells)     a5f5e4c
(``make synth-large-parts``)
``scp_dec_lane``, large build   0 ps or more 1 ps (115,178 cells)      a5f5e4c
(``make synth-large-parts``)
``scp_tcq_trellis_acs`` alone   0 ps or more 8 ps (94,582 cells)       8523074
``scp_tcq_trellis_trace`` alone 0 ps or more 30 ps                     8c5037d
``scp_tcq_trellis_out`` alone   0 ps or more 8 ps                      8c5037d
``scp_tcq_trellis_store`` alone 0 ps or more 245 ps                    8c5037d
``scp_tcq_trellis_front`` alone 0 ps or more 4 ps (32,243 cells)       324bb6c
``scp_tcq_trellis`` alone       0 ps or more 22 ps (152,710 cells)     324bb6c
``scp_tcq`` alone               0 ps or more 60 ps (211,363 cells)     324bb6c
``scp_sdh`` alone               0 ps or more 8 ps (14,934 cells)       aa59ba8
``scp_bin`` alone               0 ps or more 51 ps (25,594 cells)      12c4a84
``scp_bacd`` alone              0 ps or more 24 ps (25,744 cells)      a5f5e4c
``scp_deq`` alone               0 ps or more 12 ps (14,232 cells)      aa59ba8
``scp_ctx`` alone               0 ps or more 165 ps (127,605 cells)    324bb6c
``scp_rc`` alone                0 ps or more 48 ps (19,809 cells)      12c4a84
=============================== ============ ========================= =======

Every figure of the builds is of the RTL of commit ``a5f5e4c``. The encoder
lane was synthesized at commit ``607e32f``, whose RTL of the lane is the same.
The figures of units alone name the commit that recorded them, and the RTL of
each unit is unchanged from that commit to ``a5f5e4c``, except in ``scp_bin``,
whose register files now take their delayed write without reset.

The lane writer of the packer adds a word's kept bytes to the low three bits
of the length and selects the upper bits or their increment by the carry, so
a lane's byte count no longer runs into a 32-bit adder, and ``scp_pack_ctl``
forms the bytes of each report in its report register, so that the frame's sum
takes a two-input add. With these stages the top's worst path runs from the
scheduler's setup phase into the read issue's address register
(``phase_q`` to ``last_q``), and the lane ports' worst path (an encoder lane's
``rd_abort_o`` into the read issue) has 15 ps to spare. With the lanes timed by
models of their netlists (``make synth-large-crossing``) the worst path lies
in the scheduler's setup (``item_data_q`` to ``slot_end_q``). The decoder lane
alone meets with 1 ps, in ``scp_bacd`` from ``range_q`` to the window's bit
count, and its layout meets with 84 ps (Layout). The small build's worst path
runs in the same decoder path of one of its decoder lanes. Figures move by
tens of ps between runs after small RTL changes.

Register files
~~~~~~~~~~~~~~

The RAM wrapper tiles every 128-word register-file array from two rows of
``fakeregfile_64x64`` files, because the router left spacing faults along the
pin edge of the 128x64 file in every layout that held one. The table gives the
four parts that held 128x64 files, synthesized alone (``make synth-unit``)
before the change (commit ``6346f0b``) and after it (commit ``61f5c9b``).
Area includes the macros.

================ ============ =========== =========== ========== ==============
Part             Cells before Cells after Area before Area after Register files
================ ============ =========== =========== ========== ==============
``scp_regs``     13,071       12,823      3,201.2     3,945.6    4 to 8
``scp_deq``      13,678       14,138      3,265.9     4,047.5    4 to 8
``scp_bin``      19,930       19,885      4,241.3     4,977.4    4 to 8
``scp_tcq_pool`` 16,600       16,607      3,572.4     4,320.2    4 to 8
================ ============ =========== =========== ========== ==============

Areas are in um\ :sup:`2`. Each part carries about 749 um\ :sup:`2` more macro area, and its standard
cells change by -13 to +33 um\ :sup:`2`. The trellis's survivor banks and
level buffer tile from 64x64 files as well, so the large build holds 392
register files instead of 196 (about 91,760 against 55,060 um\ :sup:`2`,
counted from the wrapper's choice), and the small build 104 instead of 52.

Layout
------

``make pnr`` lays out the design unit by unit, outside CI. Each line of
``syn/pnr_units.txt`` is synthesized alone and taken through the stock
OpenROAD flow, all from the one ``syn/config.mk`` and
``syn/constraints.sdc``. Every port of a layout therefore takes the port
budgets of the constraints, a maximum delay of 40% of the cycle and a minimum
of 20 ps on each side. The units of up to about 40,000 cells are laid out
whole at the large build's parameters. ``scp_dma``, ``scp_tcq`` and
``scp_pack`` are laid out by their submodules at the large build's
parameters, one layout for each module, and ``scp_dma`` and ``scp_pack`` are
also laid out whole at the small build's parameters (``scp_dma_small``,
``scp_pack_small``), which covers the logic between their parts. The list
holds ``scp_ctx`` in both of its forms (``DECODER`` 0 in the encoder lane, 1
in the decoder lane as ``scp_ctx_dec``). ``make pnr-unit PNR_UNIT=name`` lays
out one line, and ``make pnr-table`` prints the tables again from the reports.
Each layout keeps its routed netlist, final constraints and reports in
``$BUILD_DIR/pnr/NAME/final``.

A layout meets when every net is routed, the router reports no DRC violation,
and no setup or hold slack is negative at the slow (WC) or the fast (BC)
corner. ``scripts/pnr_table.py`` fails on a layout that did not run or whose
step failed, and on a missing report, a missing section or a line that it
cannot read. The routed cells include the buffers that the flow puts on every
port and the hold buffers, so compare the synthesized cells for area.

The table gives every layout of ``make pnr`` (``make pnr-table``).
``scp_bacd``, ``scp_pack_ctl``,
``scp_pack_lane_writer`` and ``scp_pack_small`` are of the RTL of commit
``a5f5e4c``, laid out from commits whose RTL of those parts is the same. The
layouts that hold a RAM wrapper on register-file macros (``scp_regs``,
``scp_sched``, ``scp_dma_landing``, ``scp_dma_block_writer``,
``scp_dma_small``, ``scp_tcq_pool``, ``scp_tcq_trellis_store``, ``scp_bin`` and
``scp_deq``) are of the RTL of commit ``4ddd97a``, laid out from commit
``1d0d0b6``. The other 17 keep their layouts of the RTL of commits ``aa59ba8``,
``324bb6c``, ``3ecd794``, ``12c4a84`` and ``342bdc7``. For every layout, the
RTL of its part at ``a5f5e4c`` differs from the RTL it was laid out from only
in package definitions that the part does not use.
The minutes are only a rough guide. Slacks are in ps.
Setup is the worst setup slack and hold the worst hold slack at the corner
named, and TNS the sum of the negative slacks. All 30 layouts meet.
``scp_dma_small`` meets with the setup margin of 50 ps in its line of
``syn/pnr_units.txt``. Without it, the same netlist missed setup by 38 ps on a
path from a lane read request input (commit ``41bcecd``, whose DMA RTL is
unchanged).

===================== ========= ================== =========== ============ ========= ====== ======== ====== ======= ====== ======== ======= ======== === ======= ======
layout                unit      how                synth cells routed cells registers macros WC setup WC TNS BC hold BC TNS BC setup WC hold unrouted DRC minutes result
===================== ========= ================== =========== ============ ========= ====== ======== ====== ======= ====== ======== ======= ======== === ======= ======
scp_regs              scp_regs  whole              12,851      17,218       3,311     8      89       0      25      0      889      80      0        0   2       meets
scp_sched             scp_sched whole              19,322      30,362       4,895     6      137      0      7       0      309      59      0        0   2       meets
scp_dma_rd_issue      scp_dma   part x1            14,807      21,999       1,994     0      38       0      14      0      834      45      0        0   1       meets
scp_dma_rd_slots      scp_dma   part x1            2,303       3,829        523       0      872      0      11      0      1226     36      0        0   1       meets
scp_dma_landing       scp_dma   part x17           2,718       5,568        670       4      835      0      20      0      1193     48      0        0   1       meets
scp_dma_block_parse   scp_dma   part x17           1,257       1,729        215       0      24       0      10      0      244      25      0        0   2       meets
scp_dma_block_writer  scp_dma   part x8            4,252       5,982        1,169     6      200      0      12      0      943      63      0        0   1       meets
scp_dma_wr            scp_dma   part x1            5,604       13,012       823       0      86       0      21      0      278      69      0        0   1       meets
scp_dma_small         scp_dma   whole, small build 60,555      79,831       14,604    20     58       0      4       0      323      65      0        0   3       meets
scp_tcq_ingest        scp_tcq   part x1            9,056       11,583       1,228     0      257      0      15      0      358      47      0        0   2       meets
scp_tcq_pool          scp_tcq   part x1            16,635      23,733       4,680     8      783      0      8       0      1180     49      0        0   1       meets
scp_tcq_prep          scp_tcq   part x1            9,396       10,430       2,231     0      86       0      13      0      310      44      0        0   2       meets
scp_tcq_quant         scp_tcq   part x1            33,047      39,335       8,157     0      27       0      10      0      246      39      0        0   4       meets
scp_tcq_trellis_front scp_tcq   part x1            32,243      46,599       3,717     0      69       0      7       0      850      36      0        0   13      meets
scp_tcq_trellis_acs   scp_tcq   part x1            94,582      113,463      4,358     0      112      0      14      0      1095     49      0        0   11      meets
scp_tcq_trellis_trace scp_tcq   part x1            3,545       4,384        786       0      245      0      20      0      391      44      0        0   1       meets
scp_tcq_trellis_out   scp_tcq   part x1            9,388       15,362       2,810     0      66       0      11      0      269      46      0        0   2       meets
scp_tcq_weights       scp_tcq   part x1            4,675       6,756        1,536     0      1222     0      13      0      1412     46      0        0   3       meets
scp_tcq_trellis_store scp_tcq   part x1            5,366       14,379       1,344     24     563      0      8       0      1128     36      0        0   1       meets
scp_sdh               scp_sdh   whole              14,934      19,750       3,240     0      147      0      11      0      306      39      0        0   4       meets
scp_bin               scp_bin   whole              25,753      32,649       5,557     8      283      0      14      0      411      66      0        0   2       meets
scp_ctx               scp_ctx   whole              127,691     157,841      33,094    0      29       0      28      0      259      72      0        0   12      meets
scp_ctx_dec           scp_ctx   whole              72,775      80,872       20,139    0      426      0      25      0      1016     66      0        0   8       meets
scp_bace              scp_bace  whole              2,359       2,595        330       0      202      0      13      0      335      26      0        0   2       meets
scp_rc                scp_rc    whole              19,809      23,323       3,537     0      70       0      28      0      846      71      0        0   2       meets
scp_pack_ctl          scp_pack  part x1            33,799      41,190       9,112     3      335      0      15      0      398      67      0        0   2       meets
scp_pack_lane_writer  scp_pack  part x8            18,812      21,912       5,106     0      220      0      29      0      948      74      0        0   1       meets
scp_pack_small        scp_pack  whole, small build 46,595      57,985       12,448    3      70       0      5       0      281      65      0        0   2       meets
scp_bacd              scp_bacd  whole              25,744      29,949       4,035     0      84       0      20      0      848      69      0        0   2       meets
scp_deq               scp_deq   whole              14,244      17,515       3,185     8      160      0      12      0      314      40      0        0   1       meets
===================== ========= ================== =========== ============ ========= ====== ======== ====== ======= ====== ======== ======= ======== === ======= ======

The unit table adds each part as many times as the unit holds it and leaves
out the logic between the parts. The layouts at the small build's size are
summed apart.

===================== =========== ============ ========= ========
unit                  synth cells routed cells registers layouts
===================== =========== ============ ========= ========
scp_regs              12,851      17,218       3,311     1 of 1
scp_sched             19,322      30,362       4,895     1 of 1
scp_dma               124,305     210,745      27,737    6 of 6
scp_dma, small build  60,555      79,831       14,604    1 of 1
scp_tcq               217,933     286,024      30,847    10 of 10
scp_sdh               14,934      19,750       3,240     1 of 1
scp_bin               25,753      32,649       5,557     1 of 1
scp_ctx               200,466     238,713      53,233    2 of 2
scp_bace              2,359       2,595        330       1 of 1
scp_rc                19,809      23,323       3,537     1 of 1
scp_pack              184,295     216,486      49,960    2 of 2
scp_pack, small build 46,595      57,985       12,448    1 of 1
scp_bacd              25,744      29,949       4,035     1 of 1
scp_deq               14,244      17,515       3,185     1 of 1
===================== =========== ============ ========= ========

The own logic of ``scp_tcq`` and ``scp_tcq_trellis``, synthesized with their
parts as black boxes at commit ``41bcecd``, is 2,058 cells with 297 registers
and 93 cells with 14 registers. Commit ``9487f57`` changes only the wiring of
the group map in ``scp_tcq``, and the retirement lag adds ``scp_lag`` and a
four-bit count of unretired blocks to ``scp_tcq``'s own logic, which no layout
holds.

At commit ``9487f57`` the group map moved out of ``scp_tcq_ingest`` into a
copy in each of its two readers, which removed the intake's path from its map
address inputs to its map word outputs (6 ps short at commit ``41bcecd``).
The three parts together grew from 45,204 to 50,586 cells and from 9,761 to
11,569 registers, one more copy of the map's 1,792 bits.

Equivalence of routed netlists
------------------------------

``make pnr-equiv PNR_UNIT=name`` proves a layout's routed netlist equal to its
RTL, at the parameters of its layout, and ``make pnr-equiv-all`` does so for
every layout. The registers are taken as free rather than paired, and the
proof starts after one cycle of reset. Each job has a wall budget of 1,800 s
(``EQUIV_BUDGET``), and only a proof passes. The table gives the verdict on
every routed netlist of the layouts above, each proved against the RTL of the
commit that its layout names (Layout). ``tools/logs/pnr_equiv.txt`` holds the
verdict lines. ``scp_tcq_trellis_acs`` ran on two threads with a budget of
3,600 s, which it needs. Times depend on the load of the machine, which ran
other jobs beside most of the proofs.

========================= ============ ========== =======
Layout                    Routed cells Verdict    Time
========================= ============ ========== =======
``scp_bacd``              29,949       equivalent 58 s
``scp_bace``              2,595        equivalent 2 s
``scp_bin``               32,917       equivalent 1,004 s
``scp_ctx``               157,841      equivalent 44 s
``scp_ctx_dec``           80,872       equivalent 24 s
``scp_deq``               17,329       equivalent 9 s
``scp_dma_block_parse``   1,729        equivalent 1 s
``scp_dma_block_writer``  5,975        equivalent 2 s
``scp_dma_landing``       5,496        equivalent 1 s
``scp_dma_rd_issue``      21,999       equivalent 16 s
``scp_dma_rd_slots``      3,829        equivalent 2 s
``scp_dma_small``         90,254       equivalent 17 s
``scp_dma_wr``            13,012       equivalent 10 s
``scp_pack_ctl``          41,190       equivalent 134 s
``scp_pack_lane_writer``  21,912       equivalent 9 s
``scp_pack_small``        57,985       equivalent 60 s
``scp_rc``                23,323       equivalent 22 s
``scp_regs``              18,539       equivalent 5 s
``scp_sched``             30,337       equivalent 6 s
``scp_sdh``               19,750       equivalent 58 s
``scp_tcq_ingest``        11,583       equivalent 16 s
``scp_tcq_pool``          23,961       equivalent 9 s
``scp_tcq_prep``          10,430       equivalent 5 s
``scp_tcq_quant``         39,335       equivalent 27 s
``scp_tcq_trellis_acs``   113,463      equivalent 830 s
``scp_tcq_trellis_front`` 46,599       equivalent 138 s
``scp_tcq_trellis_out``   15,362       equivalent 4 s
``scp_tcq_trellis_store`` 14,180       equivalent 2 s
``scp_tcq_trellis_trace`` 4,384        equivalent 3 s
``scp_tcq_weights``       6,756        equivalent 2 s
========================= ============ ========== =======

A copy of a routed ``scp_sdh`` (RTL of commit ``9487f57``) with one ``AND2`` cell changed into an ``OR2``
was found not equivalent, and the checker named that cell as the cause.

Gate-level simulation
---------------------

The small build's netlist was made by ``make synth-small`` from the RTL of
commit ``a5f5e4c`` (1,172,967 cells, 21 ps to spare by the layout estimate).
The test plan (Netlist checks) describes the runs, which used the testbench of
the same commit.

=================================================== ======= ============== ======= ========
Target                                              Result  Cycles         Time    Memory
=================================================== ======= ============== ======= ========
``make gls`` (``smoke`` seed 1)                     passed  19,608         108 s   2.6 GB
``make gls GLS_TEST=ll_degrade`` (seed 1)           passed  25,476         119 s   2.7 GB
``make gls GLS_TEST=ll_reencode`` (seed 1)          passed  61,078         322 s   2.6 GB
``make gls GLS_TEST=table_write_reset`` (seed 1)    passed  16,161         143 s   3.2 GB
``make gls GLS_TEST=record_write_error`` (seed 1)   passed  20,507         93 s    2.8 GB
``make gls GLS_TEST=dec_error_order`` (seed 1)      passed  89,736         428 s   2.9 GB
``make gls-reset``                                  passed  524 checked    7 s     1.6 GB
=================================================== ======= ============== ======= ========

``ll_degrade`` encodes and decodes lossless frames whose tiles raise their QP,
so that blocks use Rice parameters below ``k``, and compares every tile that
stays lossless with the encoder's input. ``ll_reencode`` encodes a lossless
frame, decodes it, and encodes the decoded buffer again, with every stream,
record and written block checked against the model. ``table_write_reset``
drops ``rst_ni`` right after table writes complete, which on the netlist
exercises the register-file macros that hold the table banks.
``dec_error_order`` stops decoder tiles with a decode error decided on the
last bit before a beat with a read error. Every run went
to its end and took as many cycles on the netlist as on the RTL. The earlier
netlist of commit ``324bb6c`` also passed ``ts_dec_frames`` seed 1 and
``reset_mid`` seed 12, which were not run again.

Coverage
--------

The test plan (Coverage) says what is counted. The figures are from
``make regression`` at commit ``4c37ea8``, whose RTL is that of ``a5f5e4c``,
336 runs, all passed (3,351 s on eight cores with six jobs, 19,919 s of CPU
time in the tests, 1,911 s of it in the decoder's unit testbench). Lines and
branches come from the small build's runs alone, and the cover points from
the small and macro builds.

==================== ======== =======================================
Figure               Target   Measured
==================== ======== =======================================
lines                90%      98.29%
branches             90%      98.06%
cover points hit     all      550 of 558
==================== ======== =======================================

Every unit is above 90% in both figures. The lowest is ``scp_bin``, with
95.16% of its lines and 95.83% of its branches. Lines and branches that are
elaborated only in the large or macro build are not counted. The eight cover
points not hit are listed with their reasons in
``dv/coverage/known_misses.txt`` and in the known issues. The lossless paths
are watched by the RTL's own cover points and by the testbench's monitors
``scp_tb_cover_lossless`` and ``scp_tb_cover_rice``, and every one of their
points is hit. The per-lane monitors take every value as an argument of
their covergroup's sample, because the simulator read the values of another
lane's monitor when a covergroup sampled the module's own variables.

Mutants
-------

The 66 rows of ``dv/mutants/table.csv`` run in ``make mutants`` (Mutants).
Eleven rows (7, 8, 19, 21, 24 to 26, 31, 33, 44 and 55) run against the unit
testbench that kills them. Rows 9, 10, 18, 23, 36, 38, 39, 52 and 54 survive
and are proved equivalent to the design by ``make mutants-equiv``, rows 18,
23 on the RTL of commit ``aa59ba8``, 52 on that of commit ``a26666e``, whose
RAM wrapper in ``scp_deq`` changed, and the others on that of commit
``324bb6c``, and rows 20 and 60 are waived, so CI runs no test for these
eleven and checks only that their lines hold the table's old text. Rows 58 to
67 of lossless mode and the per-tile caps were run once against their tests
before CI (``scripts/mutants.py run --rows``): 59, 62, 65 and 67 were killed,
58, 61, 63, 64 and 66 were killed by the tests that the table names since,
and 60 survived and is waived (Mutants). In the CI run of commit ``65c7d71``,
55 rows are killed and eleven run no test. Rows 68 to 71, on the reserve's
select and the margin in ``scp_rc`` and on the second form in
``scp_bin_cap``, were run the same way: 69, 70 and 71 were killed by
``rate_qp4_margin`` and ``ll_cap_edge``, and 68 by ``rate_reserve_edge``.

Example frame
-------------

``make example`` encodes the requirements' example descriptor (7680x4320
4:2:2, 10 bits, initial QP 24, 50,000,000 bits, 8x8 tiles) at full size on
the large build and compares every byte with the model. Its content is the
dense synthetic frame in 2,057 blocks a tile, at the coefficient amplitude at
which one tile coded at QP 24 needs its share of the budget (58, which the
target finds when ``AMPLITUDE`` is 0). Set ``QUANT`` to choose the quantizer
(1 sign hiding, 2 TCQ), and ``EXAMPLE_FLAGS=+model_only`` to run the model
alone.

The present rate rule keeps four times the largest bound of the four blocks in
flight aside for the cap check, and their sum at QP 4 or below (coding
specification, Rate control). The example's tiles start at QP 24 and end at
23 to 34 in the table below, measured under the rule before the sum. The
earlier rule kept four times the largest bound of the whole tile, which is
about 19,900 bits once a dense 64x64 block has been coded. The table gives
both quantizers with ``AMPLITUDE=58`` under both rules, from the model alone
(``make example QUANT=1 AMPLITUDE=58 EXAMPLE_FLAGS=+model_only`` and
``QUANT=2``), with the earlier rule at commit ``5daee14`` and the present one
at commit ``6d2b680``. Run times were taken on a shared machine under load.

================================ ================= ================= ================= =================
Figure (model alone)             Sign hiding,      Sign hiding       TCQ, earlier      TCQ
                                 earlier rule                        rule
================================ ================= ================= ================= =================
bytes written of 6,250,000       4,998,354 (80.0%) 5,370,570 (85.9%) 5,138,634 (82.2%) 5,405,497 (86.5%)
blocks through the tail escape   0                 0                 0                 0
final QP of the tiles            24 to 27          23 to 34          24 to 26          24 to 32
tiles that end at QP 63          0 of 64           0 of 64           0 of 64           0 of 64
QP rises at row starts           123               101               103               75
QP rises past the target         0                 42                0                 28
QP falls                         18                64                1                 20
run time, memory                 76 s, 2.3 GB      24 s, 2.4 GB      212 s, 2.3 GB     87 s, 2.4 GB
================================ ================= ================= ================= =================

The counts of rises and falls are the rule check's. No tile meets the
high-water mark below its target under either rule.

The design encoded the full frame with TCQ under the present rule byte for
byte equal to the model (``make example QUANT=2 AMPLITUDE=58``, the large
testbench of commit ``6d2b680``): 5,405,497 bytes or 86.5%, no block through
the escape, final QPs 24 to 32, 5,982,299 cycles, 57 minutes and 2.6 GB.
Under the earlier rule the design encoded the frame with sign hiding byte for
byte equal to the model (4,998,354 bytes or 80.0%, 5,498,550 cycles, 59
minutes, 2.6 GB).

The scaled version of this case (``rate_example`` in ``make test``, two tiles
of 640 blocks at the same bits per sample) codes no block through the escape
on the design and writes 48,796 of its 66,585 budget bytes (73.3%, against
66.1% under the earlier rule), with seed 1 on the small build at commit
``6d2b680``. Its tile 0 passes its target near the end and rises from QP 27
to 33 over its last six blocks.

Context tables per QP class
---------------------------

``sw/scp_ctx_tables.h`` holds one default context table for each QP class
(coding specification, QP classes). ``make ctx-measure`` codes frames that the
tables were not made from, with each class's own table and with one table for
every QP, and gives their bytes. The figures were recorded at commit
``ed5258d``. The gain is small on the noise-like synthetic content.

===================== ============ ============ =======
Class                 Class table  One table    Change
===================== ============ ============ =======
0 (QP 0 to 15)        775,052      775,638      -0.08%
1 (QP 16 to 31)       432,659      432,690      -0.01%
2 (QP 32 to 47)       224,626      224,811      -0.08%
3 (QP 48 to 63)       114,907      115,455      -0.47%
all                   1,547,244    1,548,594    -0.09%
===================== ============ ============ =======
