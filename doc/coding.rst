Coding specification
====================

This document defines the bits of a tile substream, the quantizer that makes
the levels, and the dequantizer that turns them back into coefficients. A C
model written from it produces the same bytes as the encoder and the same
levels and coefficients as the decoder. The method follows *Quantization and
Entropy Coding in the Versatile Video Coding (VVC) Standard* (below, the VVC
paper) and *Entropy Coding of Syntax Elements Related to Block Structures and
Transform Coefficient Levels in HEVC* (the HEVC paper). The format is the
camera's own and is not a VVC bitstream.

Notation: ``>>`` is an arithmetic right shift (floor), ``/`` on integers is not
used, ``div`` and ``mod`` are floor division and remainder on non-negative
values. Bits are written most significant first.

Tiles and blocks
----------------

A tile is coded on its own. Its contexts are initialized from the frame's table
bank at its start, and its arithmetic coder starts fresh. A block has width
``W = 2^lw`` and height ``H = 2^lh`` with ``lw, lh`` in 2 to 6. Its stored region
is ``Ws x Hs`` with ``Ws = min(W,32)`` and ``Hs = min(H,32)``, holding
``N = Ws * Hs`` levels. Levels outside the stored region are zero.

The stored region is divided into 4x4 coefficient groups, ``Ws/4`` across and
``Hs/4`` down. The diagonal scan of an array of ``w x h`` elements orders them by
``d = x + y`` ascending and, within one ``d``, by ``x`` ascending. The groups of a
block are ordered by the diagonal scan of the group array, and the 16 positions
of a group by the diagonal scan of 4x4. Position ``n`` (0 to 15) of group ``g``
has block scan index ``S = 16 g + n``. Coding order is descending ``S``.

Block coordinates are ``x`` (column) and ``y`` (row). The diagonal of a position
is ``d = x + y`` in block coordinates.

Substream syntax
----------------

A tile of ``K`` blocks is the sequence below. Context-coded bins name their
context, bypass bins are marked ``B`` and terminate bins ``T``.

::

  for k in 0 .. K-1:
    tail_flag                      T   (0; 1 starts the tail escape)
    row_start                      ctx ROW_START
    lw - 2                         B x3
    lh - 2                         B x3
    component                      B x2
    qp_delta_nz                    ctx QP_DELTA
    if qp_delta_nz:
      qp_delta_sign                B   (1 negative)
      |qp_delta| - 1               B   EG0
    cbf                            ctx CBF + (component != 0)
    if cbf and ts_on and not lossless and lw <= 5 and lh <= 5:
      ts_flag                      ctx TS_FLAG + (component != 0)
    if cbf and ts_flag:
      transform-skip groups
    elif cbf:
      last_x_prefix                ctx, TU
      last_y_prefix                ctx, TU
      last_x_suffix                B   FL
      last_y_suffix                B   FL
      residual groups
  end_of_tile                      T   (1)
  flush

``ts_on`` is the frame's transform-skip enable and ``ts_flag`` is 0 wherever it
is not coded, except in a lossless frame (quantizer 3), where it is not coded
and equals ``cbf``. A frame without the enable that is not lossless has
exactly the syntax of a frame coded before transform skip existed.

``qp_delta`` is the block QP minus the previous block's QP. Before block 0 the
previous QP is the tile's start QP, which is the frame's initial QP. A block QP
outside 0 to 63 is a decode error.

The tail escape replaces everything from block ``k`` onward. The tail flag of
block ``k`` is coded as 1, the coder flushes, and the stream continues from the
next byte boundary with one raw header byte per block ``k`` to ``K-1``:
``[4:0]`` shape ``5 (lw-2) + (lh-2)``, ``[6:5]`` component, ``[7]`` row start.
Nothing follows the raw headers. The decoder writes every escaped block with
all-zero coefficients.

Last position
~~~~~~~~~~~~~

The last position is the position with nonzero level and the largest ``S``. Each
coordinate ``v`` (``last_x`` against ``Ws``, ``last_y`` against ``Hs``) is coded as in
the VVC paper, section III-C, Table III. With
``groupIdx = {0,1,2,3,4,4,5,5,6,6,6,6,7,7,7,7,8,8,8,8,8,8,8,8,9,9,9,9,9,9,9,9}``
and ``minInGroup = {0,1,2,3,4,6,8,12,16,24}``, the prefix is ``groupIdx[v]`` coded
as truncated unary with ``cMax = groupIdx[dim - 1]`` (``dim`` is ``Ws`` or ``Hs``):
``prefix`` ones then a zero, the zero left out when ``prefix = cMax``. When the
prefix exceeds 3, the suffix is ``v - minInGroup[prefix]`` in
``(prefix >> 1) - 1`` bypass bins.

Prefix bin ``i`` of a coordinate whose full transform dimension is ``2^l`` uses
context ``base + off + (i >> sh)``, with ``base`` LAST_X or LAST_Y. For luma,
``off`` is 0, 3, 6, 10, 15 and ``sh`` is 0, 1, 1, 1, 1 for ``l`` of 2 to 6. For
chroma, ``off`` is 20 and ``sh = min(2, l - 2)``. This is Table IV of the VVC paper.

Residual groups
~~~~~~~~~~~~~~~

Let ``L`` be the group holding the last position. Groups are coded from ``L``
down to 0. The budget of context-coded bins for the block is
``rem = (7 N) >> 2`` (1.75 N, the VVC paper section III-D). Only ``sig``, ``gt1``,
``par`` and ``gt3`` bins count against it. The TCQ state
``s`` is 0 at the last position.

For each group ``g`` from ``L`` down to 0:

1. Coded-group flag. For ``0 < g < L`` it is coded with context
   ``CGF + 2 (component != 0) + (cg(right) | cg(below))``, where ``cg`` of the
   group to the right and the group below is its coded-group value, 0 outside
   the array. For ``g = L`` and ``g = 0`` it is 1 and not coded. A group after
   ``L`` in scan has value 0.
2. If the flag is 0, every position of the group is zero, and the TCQ state
   steps once per position with parity 0.
3. Pass 1. Positions ``n`` from the start position (the last position's ``n``
   for ``g = L``, else 15) down to 0, while ``rem >= 4`` at the start of the
   position:

   - ``sig``, context below, unless inferred. It is inferred 1 at the last
     position, and at ``n = 0`` of a group with ``0 < g < L`` when every ``sig``
     coded before it in the group is 0.
   - If ``sig``: ``gt1`` (``|q| > 1``). If ``gt1``: ``par`` (``(|q| - 2) & 1``) and
     ``gt3`` (``|q| > 3``).
   - Each coded bin takes one from ``rem``.
   - The partial level is ``p1 = sig + gt1 + par + 2 gt3``, and the state steps
     with ``p1 & 1``.

   The first position at which ``rem < 4`` and every later position of the
   block (in coding order) are coded in pass 3 instead. This can happen in the
   middle of a group.
4. Pass 2. For every pass-1 position of the group with ``gt3 = 1``, in coding
   order: ``rem_value = (|q| - 4) >> 1``, binarized with Rice parameter
   ``m = R(A - 20)``.
5. Pass 3. For every pass-3 position of the group, in coding order:
   ``decAbsLevel`` with Rice parameter ``m = R(A)``, and the state steps with
   ``|q| & 1``. With ``pos0 = (s < 2 ? 1 : 2) << m``, where ``s`` is the state at the
   position, the coded value is ``pos0`` for ``|q| = 0``, ``|q| - 1`` for
   ``0 < |q| <= pos0`` and ``|q|`` otherwise (the VVC paper, equation (17)).
6. Pass 4. For every nonzero position in coding order, a bypass sign bin, 1 for
   negative, except the hidden sign. With sign hiding on, let ``f`` and ``l`` be
   the smallest and largest ``n`` with a nonzero level in the group. When
   ``l - f > 3`` the sign of position ``f`` is not coded. It is negative when the
   sum of ``|q|`` over the group is odd.

``A`` is the sum of ``|q|`` over the template of the position. ``R(v)`` is 0 for
``v < 7``, 1 for ``v < 14``, 2 for ``v < 28`` and 3 otherwise (the VVC paper,
equation (16)). The template of ``(x, y)`` is ``(x+1, y)``, ``(x+2, y)``,
``(x, y+1)``, ``(x, y+2)`` and ``(x+1, y+1)``. Template positions outside the
stored region count 0. Every template position is coded before the position
itself, so its level is known to encoder and decoder.

The TCQ state steps as ``s = trans[s][parity]`` with
``trans = {{0,2},{2,0},{1,3},{3,1}}`` once per position, from the last position
down to ``S = 0``, including positions of uncoded groups. With the uniform and
sign-hiding quantizers the state stays 0 because the transition is not applied.

Context selection
~~~~~~~~~~~~~~~~~

For a pass-1 position, ``P`` is the sum of ``p1`` over its template and ``Z`` the
count of template positions with ``p1 > 0``. Template positions in pass 1 hold
their ``p1``; positions outside the coded region hold 0.

``sig``: with ``fs = min(3, (1 + P) >> 1)`` and ``t = max(0, s - 1)``:

- luma: ``SIG + 12 t + fs + (d < 2 ? 8 : d < 5 ? 4 : 0)``
- chroma: ``SIG + 36 + 8 t + fs + (d < 2 ? 4 : 0)``

``gt1``, ``par`` and ``gt3`` share one offset ``o``. At the last position ``o = 0``.
Elsewhere, with ``fg = min(4, P - Z)``:

- luma: ``o = fg + (d = 0 ? 16 : d < 3 ? 11 : d < 10 ? 6 : 1)``
- chroma: ``o = fg + (d = 0 ? 6 : 1)``

The context is ``GT1 + o``, ``PAR + o`` or ``GT3 + o`` for luma and the same plus 21
for chroma. ``P - Z`` is the sum of ``max(0, p1 - 1)`` (the VVC paper, equations
(9) to (14)).

Transform-skip groups
~~~~~~~~~~~~~~~~~~~~~

A block with ``ts_flag = 1`` holds residual samples instead of transform
coefficients (the transform skip mode of the VVC paper, section II-A) and is
coded with the transform skip residual coding of the VVC paper, section
III-G, in the form below. Its dimensions are 4 to 32, so ``N = W * H`` and
every sample is stored. There is no last position. Groups are coded in
ascending ``g`` from 0 to ``G - 1`` (``G = N / 16``) and the positions of a group
in ascending ``n`` from 0 to 15, so in ascending ``S``. The budget is
``rem = (7 N) >> 2`` and counts every bin of ``sig``, ``sign``, ``gt1``,
``par``, ``gt3``, ``gt5``, ``gt7`` and ``gt9``. ``ts_flag`` and the coded-group
flags do not count. The TCQ state stays 0.

For each group ``g`` from 0 to ``G - 1``:

1. Coded-group flag, context ``TS_CGF + 3 (component != 0) + cg(left) +
   cg(above)``, with ``cg`` the flag of the group to the left and of the group
   above (0 outside the array). For ``g = G - 1`` when every earlier flag of the
   block is 0, the flag is 1 and not coded. A group with flag 0 is all zero,
   and nothing more of it is coded.
2. Pass 1. Positions ``n`` from 0 to 15, while ``rem >= 4`` at the start of the
   position:

   - ``sig``, context ``TS_SIG + 3 (component != 0) + u``. It is never
     inferred.
   - If ``sig``: ``sign`` (1 negative), context ``TS_SIGN + 3 (component != 0)
     + v``, then ``gt1`` (``|q| > 1``), context ``TS_GT1 + 3 (component != 0) +
     u``. If ``gt1``: ``par`` (``(|q| - 2) & 1``), context ``TS_PAR + (component !=
     0)``.
   - Each coded bin takes one from ``rem``.

   The first position at which ``rem < 4`` and every later position of the
   block are coded in the bypass pass instead. This can happen in the middle
   of a group.
3. Pass 2. For every pass-1 position of the group with ``gt1 = 1``, in
   ascending ``n``, when ``rem >= 4`` at the start of the position: ``gt3``
   (``|q| > 3``), context ``TS_GT3 + (component != 0)``, then while the last
   flag coded is 1, ``gt5``, ``gt7`` and ``gt9`` (``|q| > 5``, ``> 7``, ``> 9``),
   contexts ``TS_GT5``, ``TS_GT7`` and ``TS_GT9`` plus ``(component != 0)``.
   Each bin takes one from ``rem``. A pass-2 position met with ``rem < 4``, and
   every later one of the group, codes no flag. Let ``j`` be the number of
   flags coded for the position (0 to 4) and ``e`` whether the last of them is
   0.
4. Pass 3. For every pass-1 position of the group with ``gt1 = 1`` and not
   ``e``, in ascending ``n``: ``(|q| - 2 - 2 j) >> 1`` with Rice parameter
   ``mt`` in bypass.
5. Bypass pass. For every bypass-pass position of the group, in ascending
   ``n``: ``|q|`` with Rice parameter ``mt`` in bypass, then for ``|q| > 0`` a
   bypass sign bin (1 negative).

``mt`` is 1 except in a lossless frame (Lossless frames).

A pass-1 position with ``gt1 = 1`` has ``|q| = 2 + par + 2 (j - 1)`` when ``e``,
and ``|q| = 2 + par + 2 j + 2 r`` otherwise, with ``r`` its pass-3 value. Levels
are coded as they are, with no prediction from the neighbours.

The template of ``(x, y)`` is its left neighbour ``(x - 1, y)`` and its above
neighbour ``(x, y - 1)``, each counting as zero outside the block. Both come
before the position in the order above, and a neighbour in the same group is
a pass-1 position whenever the position itself is, so its ``sig`` and ``sign``
are known. ``u`` is the number of nonzero neighbours (0 to 2). With ``a`` and
``b`` the signs of the left and above levels (-1, 0 or 1):

- ``v = 0`` when ``a = b = 0`` or ``a = -b``;
- ``v = 1`` otherwise when ``a >= 0`` and ``b >= 0``;
- ``v = 2`` otherwise.

The contexts are placed so that the two candidates of every bin whose value
chooses the next context lie in different banks: after ``sig`` the next
``sig`` or ``gt3`` (bank 0), the next group's flag (bank 1), or a ``sign``
(bank 3); after ``gt1`` the next position's bin (bank 0 or 1) or a ``par``
(bank 3); after ``gt3``, ``gt5`` or ``gt7`` the next ``gt3`` or flag (bank 0 or
1) or the next greater-than flag (bank 3); after a coded-group flag the next
group's flag (bank 1) or a ``sig`` (bank 0); after ``ts_flag`` a coded-group
flag or ``sig`` (bank 1 or 0) or the last position (bank 2). The one pair in a
single bank is the coded-group flag of group ``G - 2`` when every earlier flag
is 0. Its value 1 leads to ``sig`` at ``n = 0`` of group ``G - 2`` and its value
0 to ``sig`` at ``n = 0`` of group ``G - 1``, whose template lies wholly in
uncoded groups in both cases, so both are the same context ``TS_SIG + 3
(component != 0)``.

Lossless frames
~~~~~~~~~~~~~~~

In a lossless frame every coded block is a transform-skip block, so no block
may be wider or taller than 32, and the frame header carries the lossless
Rice parameter ``k`` (1 to 8). A block coded at QP ``b`` uses

::

  mt = max(1, k - (max(b, 4) - 4) div 6)

in pass 3 and in the bypass pass, the Rice escape included. A block at QP 4
(or, in a stream not made by this encoder, below 4) uses ``k``, and every
step of 6 above QP 4, which halves the levels, takes one from it. The
decoder knows ``b`` before the first bin of the block's groups, so both ends
derive ``mt`` alike. The block QP change is coded as in any frame, and the
contexts are those of transform-skip blocks, with no new entries.

A block header in a lossless stream, coded or raw, with ``lw - 2`` or
``lh - 2`` of 4 is a decode error.

The recommended ``k`` per bit depth below is the one that gives the fewest
bits over the C model's synthetic lossless tiles (Lossless tiles), measured
by ``make lossless-k``. Residual-like content of a bit depth ``B`` spreads
over about ``2^(B - 5)``.

========= ===
Bit depth k
========= ===
8         2
9         3
10        4
11        5
12        6
13        7
14        8
15        8
========= ===

Context map
~~~~~~~~~~~

Contexts are numbered 0 to 511, in four banks of 128.

===== ========== ======= ==================================================
Bank  Name       Index   Use
===== ========== ======= ==================================================
0     SIG        0       sig, 36 luma then 24 chroma
1     GT1        128     gt1, 21 luma then 11 chroma
1     PAR        160     par, same layout
1     GT3        192     gt3, same layout
2     LAST_X     256     last x prefix, 20 luma then 3 chroma
2     LAST_Y     279     last y prefix, same layout
2     CGF        302     coded-group flag, 2 luma then 2 chroma
2     CBF        306     coded-block flag, luma then chroma
2     ROW_START  308     row start
2     QP_DELTA   309     QP change present
0     TS_SIG     60      transform-skip sig, 3 luma then 3 chroma
0     TS_GT3     66      transform-skip gt3, luma then chroma
1     TS_CGF     224     transform-skip coded-group flag, 3 luma then 3 chroma
2     TS_FLAG    310     transform-skip flag, luma then chroma
3     TS_SIGN    384     transform-skip sign, 3 luma then 3 chroma
3     TS_GT1     390     transform-skip gt1, 3 luma then 3 chroma
3     TS_PAR     396     transform-skip par, luma then chroma
3     TS_GT5     398     transform-skip gt5, luma then chroma
3     TS_GT7     400     transform-skip gt7, luma then chroma
3     TS_GT9     402     transform-skip gt9, luma then chroma
===== ========== ======= ==================================================

Entries 68 to 127, 230 to 255, 312 to 383 and 404 to 511 are reserved. Their
table entries are loaded and never used.

Binarizations
~~~~~~~~~~~~~

EG ``k`` of a value ``u``: while ``u >= 2^k``, write 1, subtract ``2^k`` from ``u`` and
add 1 to ``k``; then write 0 and ``u`` in ``k`` bits.

Rice with parameter ``m`` of a value ``v`` (``rem_value`` and ``decAbsLevel``): when
``v >> m < 6``, write ``v >> m`` ones, a zero, and the low ``m`` bits of ``v``.
Otherwise write six ones and then EG ``(m + 1)`` of ``v - (6 << m)``, whose ones
are limited to 14. This is the TR and EG concatenation of the VVC paper, section
III-F, Table VI, without its 32-bin limit.

The QP change uses EG0 of ``|qp_delta| - 1`` with at most 5 ones.

Probability estimation
----------------------

Each context holds two 15-bit estimates ``p0`` and ``p1`` of the probability of a
1, and two 4-bit shift rates ``s0`` and ``s1``. A table entry is 32 bits:
``[14:0]`` initial estimate, ``[19:16]`` ``s0`` and ``[23:20]`` ``s1``. Its other
bits are ignored by the coder, stored and read back. At tile start both
estimates of context ``i`` are set from entry ``i`` of the named bank.

After a bin ``b`` is coded with the context, each estimate is updated as
``p = p - (p >> s) + (b ? (32767 >> s) : 0)`` with its own shift (the VVC paper,
equation (26)). A shift of 0 is legal. The estimate always stays in 0 to 32767.

QP classes
~~~~~~~~~~

Firmware loads a bank with the default table of the QP class of the frame's
initial QP before it submits the frame. There are four classes of 16 QPs, and
the class of a QP is ``QP >> 4``:

===== ========
Class QP
===== ========
0     0 to 15
1     16 to 31
2     32 to 47
3     48 to 63
===== ========

Sixteen QPs change the quantizer step by a factor of about 6, so inside one
class the share of zero and small levels, which sets most initial states,
moves little, and the class is a shift of the QP. The default tables and their
identifiers (``0x7AB1C100`` plus the class) are in ``sw/scp_ctx_tables.h``,
which ``make ctx-tables`` generates from the C model's synthetic frames. The
hardware does not know the classes. A bank holds whatever table firmware
wrote, and the frame header records its identifier.

Bits ``[11:8]`` of an identifier give the table's content version. Version 0
tables (the defaults ``0x7AB1C000`` plus the class, of streams coded before
transform skip) hold no transform-skip entries, and version 1 tables hold
them. The version 1 defaults keep every entry of the version 0 defaults bit
for bit, so a version 1 stream without transform skip decodes alike with
either table, and only their transform-skip entries are trained, on synthetic
frames with overlay tiles. A frame with transform skip needs a table of
version 1 or more (see the interface specification).

Arithmetic coder
----------------

The coder range is 9 bits. For a context bin, with ``p = (p0 + p1) >> 1``,
``mps = p >> 14`` and ``q = mps ? 32767 - p : p``, the LPS range is

::

  rlps = (((range >> 5) * (q >> 9)) >> 1) + 4

Encoder
~~~~~~~

The encoder state is ``low`` (32 bits), ``range``, ``bits_left``, ``buffered`` (a
count) and ``buffered_byte``. A tile starts with ``low = 0``, ``range = 510``,
``bits_left = 23``, ``buffered = 0``, ``buffered_byte = 0xFF``.

::

  context bin b:
    range -= rlps
    if b != mps: n = shifts to bring rlps to 256 or more
                 low = (low + range) << n; range = rlps << n; bits_left -= n
    elif range < 256: low <<= 1; range <<= 1; bits_left -= 1
    put_out()
  bypass bin b:
    low <<= 1; if b: low += range
    bits_left -= 1; put_out()
  terminate bin b:
    range -= 2
    if b: low += range; low <<= 7; range = 256; bits_left -= 7
    elif range < 256: low <<= 1; range <<= 1; bits_left -= 1
    put_out()
  put_out():
    if bits_left < 12:
      lead = low >> (24 - bits_left); bits_left += 8
      low &= 0xFFFFFFFF >> bits_left
      if lead == 0xFF: buffered += 1
      elif buffered > 0:
        carry = lead >> 8
        emit(buffered_byte + carry)
        repeat buffered - 1 times: emit((0xFF + carry) & 0xFF)
        buffered = 1; buffered_byte = lead & 0xFF
      else: buffered = 1; buffered_byte = lead
  flush (after a terminate bin of 1):
    if low >> (32 - bits_left):
      emit(buffered_byte + 1); repeat buffered - 1 times: emit(0x00)
      low -= 1 << (32 - bits_left)
    else:
      if buffered > 0: emit(buffered_byte)
      repeat buffered - 1 times: emit(0xFF)
    write the low 24 - bits_left bits of (low >> 8)
    write a 1 (stop bit), then zeros to the next byte boundary

A run of buffered 0xFF bytes has no length limit. The tile length is the byte
count after the final flush.

The bit position of the encoder is the number of shifts of ``low`` since the
tile started: one for each renormalization step and each bypass bin, and seven
for a terminate bin of 1. A block retires when its last bin has been coded, and
its retire event carries the bit position after that bin.

Decoder
~~~~~~~

The decoder reads the substream bit by bit. It starts with ``range = 510`` and
``offset`` equal to the first 9 bits.

::

  context bin: range -= rlps
    if offset >= range: b = !mps; offset -= range; range = rlps
    else: b = mps
    while range < 256: range <<= 1; offset = (offset << 1) | next_bit
  bypass bin: offset = (offset << 1) | next_bit
    if offset >= range: b = 1; offset -= range else b = 0
  terminate bin: range -= 2
    if offset >= range: b = 1 (no renormalization)
    else: b = 0; while range < 256: range <<= 1; offset = (offset << 1) | next_bit

After a terminate bin of 1 the decoder has read exactly up to and including the
stop bit. Raw headers begin at the next byte boundary.

Quantizer
---------

The quantizer maps each stored coefficient ``c`` (signed 16 bits) to a level. Let
``B`` be the bit depth, ``QP`` the block QP, ``w`` the scaling weight of the
position, ``beta = ceil((lw + lh) / 2)``, ``gamma = 2 beta - lw - lh``,
``p = QP div 6`` and ``m = QP mod 6``. The scaling weight of ``(x, y)`` for component
``c`` is ``M_c[(y << 3) >> lh][(x << 3) >> lw]`` from the 8x8 matrix, or 16 with
scaling lists off.

::

  Qs    = {{26214, 23302, 20560, 18396, 16384, 14564},
           {18396, 16384, 14564, 13107, 11651, 10280}}   (round(2^20 / a))
  recip = (131072 + w) div (2 w)                           (round(2^16 / w))
  shift = 41 + p - B - beta                                (19 to 41)
  A     = |c| * Qs[gamma][m] * recip
  mag   = (A + (171 << (shift - 9))) >> shift
  q     = c >= 0 ? min(mag, 32767) : -min(mag, 32768)
  r     = clamp((A - (|q| << shift)) >> (shift - 8), -512, 511)

``r`` is the rounding residual in 1/256 of a step, used by sign hiding. The
clamp to signed 16 bits is applied before sign hiding and the trellis.

A group whose ``max(|c| * recip)`` times ``Qs`` is below ``2^shift - (171 <<
(shift - 9))`` quantizes to zero. The quantizer may use this to skip groups; it
never changes a level.

A transform-skip block is quantized in this way whatever the frame's quantizer
mode, with the flat weight ``w = 16`` (``recip = 4096``), ``gamma = 0``, and
``shift = 26 + p``, where ``p`` and ``m`` are taken from ``QP' = max(QP, 4)``.
This is the inverse of equation (5) of the VVC paper, so the shift depends on
neither the bit depth nor the block size, and the step is at least 1. A level
therefore never exceeds the sample it came from, so the clamp never acts on a
transform-skip block at bit depths up to 15. No sign hiding and no trellis
apply to it, and in a TCQ frame it keeps its place in block order. Its group
maxima are taken with ``w = 16``. The coded QP of the block is ``QP``, not
``QP'``.

Sign hiding
-----------

With the sign-hiding quantizer, every group whose ``l - f > 3`` must satisfy the
hiding rule: the parity of the sum of ``|q|`` over the group equals the sign of
the level at ``f`` (odd for negative). For a group that breaks it, exactly one
level changes by one. The candidates, tried for ``n`` from 15 down to 0, up
before down, are:

- up: ``|q_n| + 1``, when it stays within 32767 for a non-negative ``c_n`` and
  32768 for a negative one, and ``n`` is not beyond the block's last position.
  Cost ``128 - r_n``, plus 256 when ``q_n = 0``. The new level takes the sign of
  ``c_n``.
- down: ``|q_n| - 1``, when ``|q_n| >= 1`` and not (``n`` is the block's last
  position and ``|q_n| = 1``). Cost ``128 + r_n``.

A candidate is valid when, after it, the group's new ``f`` and ``l`` still have
``l - f > 3`` and the parity matches the sign at the new ``f``. The valid candidate
of least cost is taken, the first in the order above on a tie. Raising the
level at ``f`` is always valid, and when that level is at its limit, lowering it
is valid, so a change always exists. The last position and the coded-group
flags never change.

Block bit bound
---------------

For the cap check every block carries a bound ``W`` on its coded bits:

::

  W = 7 (32 + G + min(rem0, 4 P)) + 40 + sum over S <= S_last of byp(|q|)
  byp(0) = 6;  byp(a) = 12 + 2 bitlen(a) for a >= 1

``G = L + 1`` is the number of groups coded, ``P = S_last + 1``, ``rem0`` the block's
budget and ``bitlen(a)`` the number of bits of ``a``. A block with ``cbf = 0`` has
``W = 264``.

A transform-skip block has no last position, and its bound counts bins only
where they can be coded:

::

  W = 7 (32 + N / 16 + min(rem0, sum over coded positions of ctx(|q|))) + 40
      + sum over coded positions of bypt(|q|)
  ctx(0) = 1;  ctx(1) = 3;  ctx(a) = 5 + min(3, (a - 2) >> 1) for a >= 2
  bypt(0) = 5 + mt;  bypt(a) = 12 + 2 bitlen(a) for a >= 1

The coded positions are the 16 positions of every group that holds a nonzero
level. Every coded-group flag counts, coded or inferred, and ``ts_flag`` is one
of the 32 header bins. ``ctx(a)`` is the number of context-coded bins that a
level ``a`` takes in passes 1 and 2 (``sig``, then ``sign``, ``gt1`` and
``par``, then ``gt3`` to ``gt9``). Every one of them counts against the
budget, so a block codes at most ``rem0`` of them. ``bypt(a)`` covers the
bypass bins of a position in either pass: the pass-3 remainder, or ``|q|`` and
its sign once the budget has run out, in the middle of a group too. With the
block's Rice parameter ``mt`` (1 outside lossless frames, so ``bypt`` equals
``byp`` there) a zero takes ``mt + 1`` bins. A nonzero value ``v <= a`` takes
``mt + 2`` bins with its sign when ``v < 2^mt``, at most ``7 + mt`` with
``bitlen(a) > mt`` below the escape, and at most ``7 + 2 bitlen(a) - mt``
above it, all within ``12 + 2 bitlen(a)``. A group with flag 0
codes nothing but its flag. A context-coded bin takes at most 7 bits because
``rLPS`` is at least 4.

A 32x32 transform-skip block with one level of 1 is bounded by 942 bits. The
earlier bound, over all ``N`` positions with ``min(rem0, 4 N) = rem0``, gave it
19,408. The bound belongs to the encoder: the stream syntax and the decoder do
not depend on it, and streams decode as before. A stream coded under the
earlier bound differs from one coded now only where the cap check or the rate
control's reserve came out differently.

Dequantizer
-----------

Each level is reconstructed by equation (4) of the VVC paper:

::

  t = (w * (a[gamma][m] << p) * q + ((1 << b) >> 1)) >> b
  a = {{40, 45, 51, 57, 64, 72}, {57, 64, 72, 80, 90, 102}}

With the uniform and sign-hiding quantizers ``b = B + beta - 5``, ``p = QP div 6``
and ``m = QP mod 6``. With TCQ, ``q`` is replaced by ``q* = 2 q - (s >> 1) sgn(q)``
where ``s`` is the TCQ state at the position, ``b = B + beta - 4``,
``p = (QP + 1) div 6`` and ``m = (QP + 1) mod 6`` (the VVC paper, section II-B).
A transform-skip block is reconstructed by equation (5) of the VVC paper,
``t = ((a[0][m] << (p + 4)) * q + 512) >> 10`` with ``p`` and ``m`` of
``QP' = max(QP, 4)``, which is equation (4) with ``w = 16``, ``gamma = 0`` and
``b = 10``, and with no TCQ in any frame.
The result is clipped to -32768 to 32767. Positions outside the stored region
are not written. Positions of the stored region without a nonzero level are 0.

Decoder errors
--------------

The decoder stops a tile with a decode error at the first of:

- a level outside the signed 16-bit range (``|q| > 32768``, or 32768 with a
  positive sign);
- ``lw - 2`` or ``lh - 2`` above 4, a raw shape above 24, or a component that is
  3 or, in a 4:0:0 frame, not 0;
- in a lossless frame, ``lw - 2`` or ``lh - 2`` of 4 in a coded or raw header;
- a block whose ``8 + 2 N`` bytes exceed the tile's remaining decoded bytes;
- a bit needed past the tile's bytes;
- a QP change prefix with 6 ones, 15 ones in the Exp-Golomb part of a Rice
  escape (after its six leading ones), transform-skip levels included, or a
  block QP outside 0 to 63;
- an end-of-tile bin of 0;
- decoded bytes at the end of the tile that differ from the index.

Blocks completed before the error are written. The block in progress is not.
A read error on the substream stops the tile at the first bit that the decoder
needs from a beat with a read error, as a bit needed past the tile's bytes
does, with the read error status instead of the decode error.

Each decode error is taken at the last bin that decides it, and a read error
or a bit needed past the tile's bytes at the first bit that the decoder needs
from the bad beat or past the bytes. Whichever comes first in the substream
stops the tile. The deciding bins are:

- the sign bin of a level of magnitude 32768 with a positive sign, or the
  group's last coded bin where its sign is hidden;
- the last bin of the remainder or absolute-level field of a level above
  32768, in transform-skip blocks as well;
- the third bin of ``lw - 2`` above 4, or of 4 in a lossless frame, and the
  same for ``lh - 2``;
- the third bin of ``lh - 2`` for a block whose ``8 + 2 N`` bytes exceed the
  tile's remaining decoded bytes, since that size depends on ``lw`` and ``lh``
  only;
- the second bin of a component of 3, or of one other than 0 in a 4:0:0 frame;
- the sixth one of a QP change prefix, the last bin of a QP change value that
  takes the block QP outside 0 to 63, and the fifteenth one of an Exp-Golomb
  part;
- the byte of a raw header after a tail escape, which is byte-aligned and so
  never split by a beat or by the tile's end;
- the end-of-tile bin, for a bin of 0 and for decoded bytes that differ from
  the index.

A decode error whose deciding bin you can read therefore stops the tile with
the decode error even when a later bin of the same block, or of the same
step of the decoder, lies in a beat with a read error.

Retirement lag and rate shadow
------------------------------

Two encoder decisions for block ``k`` use the state at the retirement of block
``j = k - d(k)``: the trellis rates and the rate controller's QP. For ``j < 0``
that state is the tile's start (bit position 0, initial contexts). The cap check
keeps a fixed lag of four blocks (Cap check and tail escape).
The lag ``d(k)`` depends only on the stored coefficient counts ``N`` of the
tile's blocks:

- ``d*(k)`` is the smallest ``d`` from 4 to 8 for which blocks ``k - d + 1`` to
  ``k`` hold at least 128 stored coefficients, ``N(k - d + 1) + ... + N(k) >=
  128``, where a block position below 0 counts 128; it is 8 when no ``d`` gives
  128;
- ``d(k) = max(d*(k), d(k - 1) - 1)``, with ``d(-1) = 4``.

The result therefore depends only on the input, never on lane timing. ``j``
never moves back and moves on by at most two blocks from one block to the
next. A tile whose blocks all hold 32 or more coefficients has ``d(k) = 4``
throughout. Runs of 4x4 blocks reach ``d = 8``, so that the blocks in flight
between a retirement and the blocks that use it hold 128 coefficients. The rule
belongs to the encoder alone: the stream syntax and the decoder do not depend
on it, and a stream coded under another lag decodes the same. Streams coded
under the earlier fixed lag of four blocks differ from the ones coded now only
in tiles with four consecutive blocks of fewer than 128 coefficients in all,
and both decode.

Cap check and tail escape
-------------------------

Let ``C = 8 (cap - 4)`` be the tile's bit capacity and ``P(k-4)`` the bit position
at the retirement of block ``k - 4``. For ``k < 4`` that position is 0. Before
coding block ``k`` the encoder checks

::

  P(k-4) + W(k-3) + W(k-2) + W(k-1) + W(k) + 32 + 8 (K - 1 - k) <= C

with terms of blocks below 0 left out. When it fails in a frame that is not
lossless, block ``k`` starts the tail escape. The setup budget check guarantees
that block 0 can always escape.

In a lossless frame a failure does not start the escape at once. Block ``k``
waits until block ``k - 1`` has retired and is checked again over its own
bound:

::

  P(k-1) + W(k) + 32 + 8 (K - 1 - k) <= C

Only a failure of this second form starts the tail escape. Since ``P(k-1)`` is
at most ``P(k-4) + W(k-3) + W(k-2) + W(k-1)``, the second form passes
whenever the first does, so the outcome is that of the second form alone and
depends only on the input. The wait costs time only in tiles near their cap,
and lossless blocks are coded at a fraction of the transform rate, so a wait
for one block's retirement is short beside the block. A lossless block's bound
is several times its bits, and with four bounds in the check a small lossless
tile would escape or go lossy long before its cap.

The check adds a bound for every block between the retirement it reads and
block ``k``, and a bound is far above the bits of a small block. With the lag of
the quantizer's decisions, eight 4x4 blocks would be bounded at once, and tiles
of 4x4 blocks at the example's bits a sample would escape early in the tile.
The cap check therefore reads the retirement of block ``k - 4`` whatever
``d(k)``. It is made where block ``k`` enters the coder, after the quantizer, so
the wait for block ``k - 4`` holds only the binarizer and the coder.

Rate control
------------

The QP of a block is the previous block's QP, changed only at blocks with
``row_start`` set, and then by one step at most. At such a block ``k`` with
``j = k - d(k) >= 0``, with ``D`` the stored coefficients of blocks 0 to ``j``,
``Ctile`` those of the tile, ``R`` the reserve and ``T = C - 32 - R``:

- when ``P(j) * Ctile > T * D``, the QP rises by one, but from a QP of 4 or
  below only when ``P(j) * Ctile * 16 > T * (16 D + Ctile)``;
- when ``P(j) * Ctile * 8 < T * D * 7``, the QP falls by one;
- when ``P(j) > T``, or when ``P(j) * Ctile * 8 > T * (D * 9 + Ctile)`` and
  the QP rose at none of blocks ``j + 1`` to ``k - 1`` (the high-water mark),
  the QP rises by one at every block with ``j >= 0``, not only at row starts.

The reserve ``R`` is four times the largest ``W`` of blocks ``j - 3`` to
``j``, leaving out blocks below 0, so the target follows the blocks in flight
and not the largest block of the whole tile. When block ``j`` was coded at QP 4
or below, ``R`` is the sum of ``W`` over blocks ``j - 3`` to ``j``, the bounds
that the cap check of block ``j`` added to ``P(j - 4)``. In a lossless frame
``R`` is ``W(j)`` alone at every QP, the bound that the second form of the
check adds to ``P(j - 1)``. A bound of a transform-skip block of text is
several times its bits, and four times the largest of them can take most of
the capacity after one line of text. Every input of
the decision is known when block ``j`` retires. ``R`` is below ``2^26``, and
``T`` can be negative. The reserve is no guarantee. A tile that runs at its
target when larger blocks enter the window can still fail the cap check, and the
cap check alone keeps a tile inside its slot.

A tile at QP 4 or below must run a sixteenth of its target ahead of the
trajectory before a row start raises its QP. Transform-skip and lossless blocks
are exact at QP 4, and content such as lines of text runs well ahead of the
trajectory for a few rows of a tile that ends far below its cap. The
high-water mark and the target still raise the QP of such a tile.

A block's QP moves one step at most, and a rise takes precedence over a fall.
``Ctile`` is the directory's coefficient count of the tile. A rise of any
cause, at a row start or at the high-water mark, counts as a rise of its block.
A block rose when its QP is above the QP of the block before, so a decision to
rise at QP 63 is no rise.

The high-water mark lies one eighth above the trajectory plus one eighth of
the target, and at the target itself once the tile has used it up. A tile that
follows its trajectory never meets the mark. The eighth of the target keeps the
first blocks of a tile, which cost more than the average because their contexts
start from the table, from meeting it. Below the target the mark raises the QP
at most once in ``d(k)`` blocks, because a rise shows in ``P`` only when its
block retires, ``d`` blocks later. A tile past its target rises at every block. The
products are exact integers.

The QP stays within 0 to 63.

The reserve, the margin at QP 4 and the second form of the cap check belong to
the encoder. Streams coded under the earlier rules (a reserve of four times the
largest bound of blocks ``j - 3`` to ``j``, no margin and no second form)
differ only in block QPs and escapes, and decode as before.

In a lossless frame every rule above applies with QP 4 as the floor instead
of 0: the tile starts at the frame's initial QP, which is 4, and a fall never
takes the QP below 4. A tile that follows its trajectory therefore stays at
QP 4 and is lossless, and a tile that ran ahead early falls back to QP 4 at
later row starts. ``C`` is the tile's own cap when the frame has a cap table.

Trellis quantizer
-----------------

With the TCQ quantizer every block runs an integer four-state trellis over its
positions in coding order. The trellis below is exact: every rule, width and
tie-break is part of the format's encoder definition, and the C model
reproduces it bit for bit. Its rates are estimates only. The bits of the
chosen levels are always coded by the syntax above.

Start group and steps
~~~~~~~~~~~~~~~~~~~~~

The start group ``Ls`` is the highest group flagged by the group-maxima rule
of the quantizer section with the uniform parameters of the block QP (``p``,
``m`` and ``shift`` of ``QP``, not ``QP + 1``): group ``g`` is flagged when
``max(|c| * recip(w)) * Qs[gamma][m] >= 2^shift - (171 << (shift - 9))`` over its
positions.
When no group is flagged the block has ``cbf = 0`` and no trellis is run.
Otherwise the trellis covers every position from ``S = 16 Ls + 15`` down to
``S = 0``, including groups that are not flagged. Groups above ``Ls`` are zero.

A step is the pair of positions ``n = 2j + 1`` and ``n = 2j`` of one group, in
that order (the first and the second position of the step). Steps are
numbered ``t = 0, 1, ...`` in coding order from the step of ``n = 15, 14`` of
``Ls``. A group has eight steps. Its first step holds ``n = 15, 14`` and its last
step ``n = 1, 0``.

Candidates
~~~~~~~~~~

With ``QP' = QP + 1``, ``p' = QP' div 6``, ``m' = QP' mod 6`` and the other symbols of
the quantizer section:

::

  shift' = 41 + p' - B - beta                    (19 to 41)
  A'     = |c| * Qs[gamma][m'] * recip(w)
  z      = (2 A') >> shift'
  lim    = c >= 0 ? 32767 : 32768
  qa(k)  = min((z + k) >> 1, lim - 1)
  qb(k)  = qa(k) + 1

Quantizer ``Q0`` (``k = 0``) serves states 0 and 1, ``Q1`` (``k = 1``) states 2 and
3. The nonzero candidate of parity ``r`` for quantizer ``k`` is ``v(k, r) = qa(k)``
when ``qa(k) & 1 = r``, else ``qb(k)``. A level of parity 1 is always ``v(k, 1)``.
A level of parity 0 is 0 or ``v(k, 0)``, and when ``qa(k) = 0`` only 0 exists
(``v(k, 0) = 0``). Every level takes the sign of ``c`` (``c = 0`` is positive).

Distortion
~~~~~~~~~~

For a level ``a`` (with sign) at a position in state ``s``, ``t(a)`` is the
dequantizer's output for it: equation (4) with ``q* = 2 a - (s >> 1) sgn(a)``,
``b = B + beta - 4``, ``p'``, ``m'`` and the weight ``w`` of the position, clipped to
-32768 to 32767. The distortion is ``D(a) = (c - t(a))^2``, so ``D(0) = c^2``.
Every ``D`` is at most ``2^30``.

Rates and costs
~~~~~~~~~~~~~~~

Rates are integers in 1/32 bit. A context-coded bin of value ``x`` with context
``ctx`` costs ``cost_x[pq(ctx)]`` from the table below. A bypass bin costs 32.
``pq(ctx)`` is the rate shadow's quantized probability of a 1 for the block,
defined under *Rate shadow* below.

The table is written by ``scripts/gen_costs.py``, which also writes the RTL ROM
and the model's header. With ``p = (512 pq + 256) / 32768`` and
``pt = 0.75 p + 0.125``, ``cost1[pq] = floor(0.5 - 24 log2(pt))`` and
``cost0[pq] = floor(0.5 - 24 log2(1 - pt))``.

The table is flatter and lower than the code length itself (``32 log2``). The
shadow is four to eight blocks old and the contexts keep adapting inside the
block, so the code length overstates the rarer bin value and the share of
context-coded bins against bypass bins. Against the plain code length, this
table lowered the average cost excess over the floating-point reference from
0.38% to 0.11% and raised the share of blocks at or below sign hiding from
78.0% to 81.0% on the synthetic set, measured with integer bit positions
before ``make rd`` took fractional rates and the transform set.

::

   pq     cost0 for pq, pq+1, ... pq+7       cost1 for pq, pq+1, ... pq+7
   0- 7     5   5   6   6   7   7   8   8     70  67  65  62  60  58  56  54
   8-15     9   9  10  10  11  12  12  13     52  50  48  47  45  44  42  41
  16-23    13  14  14  15  16  16  17  18     40  38  37  36  35  34  33  32
  24-31    18  19  20  21  21  22  23  24     31  30  29  28  27  26  25  24
  32-39    24  25  26  27  28  29  30  31     24  23  22  21  21  20  19  18
  40-47    32  33  34  35  36  37  38  40     18  17  16  16  15  14  14  13
  48-55    41  42  44  45  47  48  50  52     13  12  12  11  10  10   9   9
  56-63    54  56  58  60  62  65  67  70      8   8   7   7   6   6   5   5

``Lambda`` is an integer per block. With ``a2 = a[gamma][m']^2``,
``b = B + beta - 4`` and ``e = 2 p' + 12 - 2 b`` (-22 to 20):

::

  Lambda = a2 << e                                  when e >= 0
  Lambda = (a2 + (1 << (-e - 1))) >> (-e)           when e < 0
  cost(R) = (Lambda * R) >> 10

This is ``Delta^2 / 8`` per bit with ``Delta`` the uniform-equivalent step
(twice the ``q*`` step), scaled by 2^10 and taken per 1/32 bit.

Template sums with lag
~~~~~~~~~~~~~~~~~~~~~~

A rated position uses template sums ``P``, ``Z`` and ``A`` that lag the trellis.
For a branch of step ``t`` that leaves state ``u`` (a coded state or ``U``), let
``Pi`` be the survivor that ended in ``u`` after step ``t - 2``. When ``t < 2``, when
``u`` is ``U``, or when ``u`` had no survivor after step ``t - 2``, ``Pi`` is the
all-zero path with ``rem = rem0``. A template position of either position of
the step counts only when it lies in the current group and in a step at or
before ``t - 2``, and then with the level ``a`` of ``Pi`` there. Every other
template position counts 0 (positions of steps ``t - 1`` and ``t``, of other
groups and outside the stored region). With ``p1(a)`` the partial level of the
syntax (``a`` for ``a <= 3``, ``4 + (a & 1)`` for ``a >= 4``):

::

  P = sum of p1(a),   Z = count of p1(a) > 0,   A = sum of min(a, 15)

Budget with lag
~~~~~~~~~~~~~~~

Every path carries a budget ``rem``, starting at ``rem0 = (7 N) >> 2``. A position
of a path uses bins when ``rem >= 4`` at its start on that path: 1 for ``sig``
unless it is the last position, plus 1 when ``a >= 1``, plus 2 when ``a >= 2``,
and ``rem`` drops by that count. The ``sig`` bin that the syntax infers at
``n = 0`` is counted too. Positions before the last position and positions of a
group-zero decision use none.

A branch of step ``t`` leaving ``u`` is rated with ``base = rem(Pi) - 8``. Its first
position is rated in pass 3 when ``base < 4`` and its second position when
``base - 4 < 4``. All other positions are rated in pass 1.

Level rate
~~~~~~~~~~

For a position at block coordinates ``(x, y)``, ``d = x + y``, state ``s`` at the
position and level magnitude ``a``, the contexts are those of the syntax with
the template sums above: ``sig`` with ``fs = min(3, (1 + P) >> 1)`` and
``t = max(0, s - 1)``, and ``gt1``, ``par`` and ``gt3`` with ``o`` from
``fg = min(4, P - Z)`` and ``d``, or ``o = 0`` at the last position.

Pass 1 at a position that is not the last position:

::

  a = 0:   cost0(sig)
  a >= 1:  cost1(sig) + cost_[a > 1](gt1) + 32
           + (a > 1 ? cost_[(a - 2) & 1](par) + cost_[a > 3](gt3) : 0)
           + (a > 3 ? 32 * riceLength((a - 4) >> 1, R(A - 20)) : 0)

At the last position the ``sig`` term is left out and ``o = 0``. Pass 3:

::

  32 * riceLength(dec(a), R(A)) + (a > 0 ? 32 : 0)
  dec(a) = pos0 for a = 0, a - 1 for 0 < a <= pos0, a otherwise
  pos0   = (s < 2 ? 1 : 2) << R(A)

``riceLength(v, m)`` is the number of bins of the Rice binarization of ``v`` with
parameter ``m`` (its ones limit never binds inside the 16-bit level range).
``R`` of a negative value is 0.

The last-position rate of a position is the rate of its ``last_x`` and ``last_y``
prefixes (their context bins) and suffixes (32 a bin), plus ``cost1`` of the
block's ``CBF`` context. The coded-group rate of group ``g`` uses the context
``CGF + 2 (component != 0) + (f(right) | f(below))``, where ``f`` is the
group-maxima flag of the neighbour group (0 outside the array and above
``Ls``), so it does not depend on the path.

States and branches
~~~~~~~~~~~~~~~~~~~

The trellis has the uncoded state ``U`` (every level so far is 0 and the last
position is not yet placed) and the coded states 0 to 3, stepped once per
position with ``s = trans[s][a & 1]``. Before step 0 only ``U`` is live, with
metric 0. A state is live after a step when it has at least one valid
candidate. Every candidate of end state ``e`` at step ``t`` is a metric plus a
cost, and the following candidates exist, in this order:

1. Coded predecessors ``s = 0, 1, 2, 3``, each valid when ``s`` is live after
   step ``t - 1``. Exactly one parity pair ``(r1, r2)`` leads from ``s`` to ``e``,
   with ``trans[trans[s][r1]][r2] = e``. The first position takes quantizer
   ``Q(s)`` and the second ``Q(trans[s][r1])``. A parity of 1 takes its nonzero
   level. For a parity of 0 the level is chosen per position, before the
   add-compare-select, as the one of 0 and ``v(k, 0)`` with the lower
   ``D + cost(R)``, 0 on a tie (``R`` rated with the lagged sums and budget of
   ``s``). The value is ``M(s) + D1 + cost(R1) + D2 + cost(R2)``, plus
   ``cost(cost1(CGF))`` when the step is the first of a group ``g > 0``.
2. ``U`` at the first position, valid when ``U`` is live. The first position
   becomes the last position with level ``v(0, r1)``, which must be nonzero,
   and the state there is 0. The second position is a coded position of state
   ``trans[0][r1]`` with parity ``r2`` (chosen as in 1, lagged from ``U``), where
   ``trans[trans[0][r1]][r2] = e``. The value is ``M(U) + D1 + cost(R1) +
   cost(RL1) + D2 + cost(R2)``, where ``R1`` is the level rate of the last position
   and ``RL1`` its last-position rate.
3. ``U`` at the second position, only for ``e = 0`` and ``e = 2``. The first
   position stays 0 in ``U``, and the second position becomes the last position
   with level ``v(0, e >> 1)``, which must be nonzero. The value is
   ``M(U) + D1(0) + D2 + cost(R2) + cost(RL2)``.
4. Group zero, only at the last step of a group ``g > 0``, valid when ``e`` was
   live after the last step of group ``g + 1`` (at the start of ``g``). The value
   is that metric of ``e`` plus the sum of ``D(0)`` over the 16 positions of ``g``
   plus ``cost(cost0(CGF))``. Sixteen zero levels leave every state unchanged,
   because ``trans[s][0]`` is 0 for 0, 3 for 3, and alternates 1 and 2. The
   survivor keeps the ``rem`` it had at the start of the group.

``M(e)`` after the step is the first candidate of least value, in the order
above, and its survivor and ``rem`` follow that candidate. ``U`` stays live with
``M(U) + D(0)`` of both positions. A path that leaves ``U`` in group ``g`` has
``g`` as its last group and pays no coded-group rate there. Group 0 has no
coded-group rate and no group-zero candidate.

Metrics are exact non-negative integers. Every ``D`` is at most ``2^30``, every
rate of a step below ``2^14`` and ``Lambda`` at most ``2^32`` (QP 63, bit depth 8,
4x4), so one step's cost is below ``2^36``. The uncoded metric is at most
``1024 * 2^30 = 2^40``, every live coded metric exceeds the uncoded metric of two
steps before by less than two step costs, because state 1 or 3 can always be
reached from ``U`` in one step and every state from state 1 in one more, and a
group-zero candidate adds at most ``2^34`` plus one step cost. Every candidate
is therefore below ``2^41``. The hardware keeps metrics in 42 bits and compares
by the sign of the 42-bit difference, which is exact, so a model with 64-bit
integers and plain compares agrees.

Block end and traceback
~~~~~~~~~~~~~~~~~~~~~~~

After the step that holds ``S = 0`` the candidates are the coded states 0, 1, 2
and 3, where live, and then the all-zero block with ``M(U) + cost(cost0(CBF))``.
The first of least value wins. The all-zero block gives ``cbf = 0``. Otherwise
the levels are read back along the winner's survivor: the level of every
position, the last position where the path left ``U``, and the coded-group flag
of each group (1 exactly when the group holds a nonzero level, so a group-zero
decision gives 0). The block then continues exactly as a uniform block into
the syntax, with these levels and no sign hiding.

Rate shadow
~~~~~~~~~~~

Contexts 0 to 59, 128 to 223 and 256 to 307 have a shadow entry. For block
``k``, ``pq(ctx) = ((p0 + p1) >> 1) >> 9`` of the context's estimates after the
last bin of block ``j = k - d(k)`` (Retirement lag and rate shadow), and of its
initial table entry for ``j < 0``. Blocks
are numbered from 0 in the tile, and every block counts, whether or not it has
a residual. The trellis never reads the live contexts.

Floating-point reference
~~~~~~~~~~~~~~~~~~~~~~~~

The rate-distortion target compares the integer trellis with a floating-point
trellis of the C model. It has the same start group, states, candidates,
reconstruction and tie order, with real-valued distortion, rates of
``-log2(((p0 + p1) / 2) / 32768)`` bits (of ``1 -`` that for a 0) from the same
shadow estimates, exact per-survivor template sums over all five template
positions (no lag, positions of other groups taken from the survivor), the
exact ``rem`` of each survivor, and ``lambda = Delta^2 / 8`` as a real number.
It is used only for that target.

Synthetic test frames
---------------------

Test frames are made by a 32-bit xorshift generator (``x ^= x << 13;
x ^= x >> 17; x ^= x << 5``) seeded from the test's seed, never 0. A dense
frame uses bit depth 10, QP 4, 4:2:2 and the uniform quantizer. Its block
shapes are drawn per block from this mix, in this order: 4x4 10%, 8x8 20%,
16x16 25%, 32x32 20%, 64x64 5%, 8x4 5%, 4x8 5%, 16x8 5% and 8x16 5% (drawn as
``next() mod 100`` against the running sum). The component cycles Y, Y, Cb, Cr. A coefficient at
``(x, y)`` is ``sign * (next() mod (amp + 1))`` with
``amp = 4095 >> min(8, (x + y) >> 3)`` and the sign from bit 0 of the next
draw (1 for negative).

Overlay tiles
~~~~~~~~~~~~~

Overlay tiles stand for the titles, guides and menus that the camera burns
into its picture. They mix transform-skip blocks, whose samples hold flat
areas, sharp edges and few distinct levels, with transform blocks. Every draw
below comes from the frame's generator in the order given, and ``A`` is the
test's amplitude (4095 unless the test sets one).

Each block first draws ``next() mod 100`` and is a transform-skip block when
the draw is below the test's share (50 unless set). A transform-skip block then
draws ``lw = 2 + next() mod 4`` and ``lh = 2 + next() mod 4``, so every shape
from 4x4 to 32x32 occurs, unless the test pins a dimension, which then takes no
draw. A transform block draws ``lw = 2 + next() mod 5`` and then
``lh = 2 + next() mod 5``. The component cycles as in the dense frame. The
header of a transform-skip block sets flags bit 1 only when the frame enables
transform skip, so the same tiles without the enable code every block with
the transform.

A transform block holds coefficients drawn as in the dense frame, with ``A``
in place of 4095. A transform-skip block draws its kind from
``1 + next() mod 4`` (1 flat, 2 edge, 3 box, 4 glyph) unless the test fixes
it, then the number of palette levels ``L`` (1 for flat, 2 for edge and box,
``2 + next() mod 3`` for glyph, which takes the draw), and then the ``L``
levels. A level draws ``e = next() mod 16`` and is 0 when ``e >= 12``.
Otherwise its magnitude is ``next() mod ((A >> e) + 1)``, and bit 0 of the
next draw gives its sign (1 for negative). Its samples, in raster order, are
then:

===== ==========================================================================
Kind  Samples
===== ==========================================================================
flat  level 0 everywhere
edge  ``next() & 1`` picks a vertical edge (0) or a horizontal edge (1), and
      ``c = 1 + next() mod (D - 1)`` places it, with ``D`` the width or the
      height. Columns (or rows) below ``c`` take level 0 and the others level 1.
box   ``x0 = next() mod W``, ``x1 = x0 + next() mod (W - x0)``, then ``y0`` and
      ``y1`` in the same way over ``H``. Samples with ``x0 <= x <= x1`` and
      ``y0 <= y <= y1`` take level 1 and the others level 0.
glyph each 2x2 cell, in raster order of the cells, takes level
      ``next() mod L``
===== ==========================================================================

A flat block of level 0 quantizes to ``cbf = 0`` and is coded without
``ts_flag``, and a zero background leaves whole groups empty.

The dense transform-skip frame has the enable and the settings of the dense
frame (bit depth 10, QP 4, 4:2:2, uniform quantizer), and every block is a
transform-skip block. Its shapes are drawn as for the dense frame from this
mix: 4x4 10%, 8x8 20%, 16x16 25%, 32x32 25%, 8x4 5%, 4x8 5%, 16x8 5% and
8x16 5%. Each block then draws ``a = A >> (next() mod 12)``, and each sample in
raster order is ``sign * (next() mod (a + 1))`` with the sign from bit 0 of
the next draw. At QP 4 the step is 1, so the levels equal the samples, and
the blocks range from context-coded small levels to long bypass codes.

Throughput is counted per lane on dense frames read and written with an AXI
latency of 150 cycles, the latency at which the requirements state their
targets. A cycle in which a unit waits for memory therefore counts against it.
Each rate is the unit's work divided by the cycles counted below.

=============== ========================== ==========================================
Unit            Work                       Cycles counted
=============== ========================== ==========================================
``scp_tcq``     stored coefficients taken  every cycle from the tile's first read
                                           request to its last coefficient, less the
                                           cycles in which its output is full or the
                                           retirement wait of its block holds it
``scp_bace``    bins coded                 every cycle from its first packet of the
                                           tile to the tile's flush, less the cycles
                                           in which its byte output is stalled
``scp_bacd``    bins decoded               every cycle from the substream's first read
                                           request to its last bin, less the cycles in
                                           which its output to ``scp_deq`` is full
=============== ========================== ==========================================

The targets are 1.8 coefficients, 1.5 bins and 1.2 bins a cycle, in that
order. Throughput with transform skip is counted in the same way on dense
transform-skip frames, and the C model gives the context-coded and bypass
bins of every tile and frame, so that you can report both kinds. Each lane marks the counted cycles on ``perf_q_counted``,
``perf_c_counted`` and ``perf_d_counted`` at the top level. Beside them,
``perf_q_eligible``, ``perf_c_eligible`` and ``perf_d_eligible`` mark the
cycles in which the unit holds input and may take it. That second count leaves
input starvation out and is kept as a diagnostic.

Lossless tiles
~~~~~~~~~~~~~~

Lossless tiles hold the residual samples of a lossless frame of bit depth
``B`` (8 to 15), so that each level equals its sample. Every draw comes from
the frame's generator in the order given. Let ``M = 2^B - 1`` and
``s = 2^(B - 5)``. Each block draws ``lw = 2 + next() mod 4`` and then
``lh = 2 + next() mod 4``, the component cycles as in the dense frame, and
every block header sets flags bit 1. The samples of a block, in raster order,
depend on the content of its tile:

========= ====================================================================
Content   Samples
========= ====================================================================
residual  each sample draws ``u = next() mod (2 s + 1)`` and
          ``v = next() mod (2 s + 1)``, and takes the magnitude ``min(u, v)``
          with the sign from bit 0 of the next draw (1 for negative)
overlay   the samples of a transform-skip block of the overlay tiles, with
          ``A = M``, drawn from its kind onward
full      ``M`` where ``x + y`` is even and ``-M`` where it is odd, without
          draws
uneven    residual with ``s = 2`` in tiles ``t < T div 2`` and ``s = 160`` in
          the others, about 3 and 9 bits a sample
burst     residual with ``10 s`` in blocks 0 to 5 of the tile and ``s`` in the
          rest
near 512  magnitude ``min(M, 448 + next() mod 129)``, with the sign from bit 0
          of the next draw
mixed     one draw ``next() mod 3`` at the start of the tile picks residual,
          overlay or burst
========= ====================================================================

A residual spread ``s`` above ``M div 2`` is taken as ``M div 2``.
``make lossless-k`` measures the residual and overlay tiles of 4:2:2 frames
of 2x2 tiles of 32 blocks, with a row start every four blocks, four frames of
each for every bit depth.
