Design review
=============

The plan was reviewed twice before and during design, and its transform-skip
and lossless sections once more each, by reviewers who had no part in it, working concrete cases
through it. This table keeps every finding,
its severity, the fix now in the specification or the reason there is none, and
the test or run that covers it. A row whose test does not exist yet says so.
Top-level tests are named as in ``dv/tests/cases/regression.txt``, and unit
tests as in ``dv/tests/cases/unit.txt``, which ``make unit`` runs.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 30 30 17

   * - #
     - Finding
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - 1
     - A sign-hiding change can move the hidden sign
     - high
     - Levels +1, -1 and +1 at scan 0, 1 and 6. The sum is odd but the hidden
       sign is positive. Dropping scan 0 to zero hides the sign of scan 1
       (negative) behind an even sum.
     - ``scp_sdh`` only takes a change after which the hiding rule holds and
       the parity matches the sign then hidden.
     - ``enc_cases`` (the +1, -1, +1 case), unit test ``tcq``
   * - 2
     - Levels overflow 16 bits at low QP and small weights
     - high
     - Bit depth 16, QP 0, weight 1, 4x4 block, coefficient 32767 gives a
       level near 6.7 million.
     - Levels are clamped to signed 16 bits in the quantizer. The escape code
       is bounded and the decoder treats a larger level as a decode error.
     - ``enc_cases`` (clamp at bit depth 16, QP 0, weight 1), ``dec_cases`` (clip),
       ``dec_stream_errors`` (levels 32,769 and +32,768 stop the tile, -32,768
       decodes), unit test ``bacd``
   * - 3
     - A malformed decode stream writes outside its tile and buffer
     - high
     - The index gives one 4x4 block in tile 63, a corrupt shape decodes as
       64x64 and 2,056 bytes land past the buffer.
     - Decode descriptors carry both buffer sizes, setup checks header, slots
       and decoded bytes (their sum, and each a multiple of 8), and each
       block's size is checked against the tile's remaining bytes.
     - ``dec_shape_overrun`` (the failing case: the last of 64 tiles of one
       4x4 block decodes a 64x64 header, coded or raw after a tail escape, at
       the end of a buffer of exactly the directory and the decoded bytes),
       ``dec_stream_errors`` (a second block, or a raw block after the escape,
       past the tile's remaining decoded bytes), ``dec_corrupt``,
       ``dec_setup``, ``dec_cases`` with the memory model's check of writes outside the expected regions, unit test ``bacd``, ``dec_byte_count`` (decoded bytes in the index above what the tile's blocks fill), ``dec_index_unaligned`` (decoded bytes that are not a multiple of 8, refused by the field range setup check), ``dec_escape_byte_count`` (decoded bytes 8 above what a tile ending through the tail escape fills)
   * - 4
     - Prefetched reads of an aborted tile feed the next tile
     - high
     - A decoder lane holds four slots for tile 3, the first slot's data is
       bad, and the lane drains the other slots into tile 11.
     - Slots of an aborted tile are discarded at their last beat, the landing
       buffer is flushed, and a lane is free only with no read outstanding.
     - ``dec_abort_in_flight`` (the failing case: the first tile on every lane
       has an illegal first block and spans at least four bursts, reads take
       150 cycles for every lane of the build, and the test fails unless every
       decoder lane stops a tile with reads outstanding), ``dec_corrupt`` (next tile checked after an
       abort), ``tile_start_read_error`` (decoder tiles stopped by a read error on their first bytes, with later tiles on the same lanes checked), unit test ``dma`` (read ranges aborted at random in mixed traffic)
   * - 5
     - The decoder cannot tell which context table a stream used
     - medium
     - A clip encoded with table A in bank 0 is played back after bank 0 was
       reloaded with table B, and decodes wrong levels without an error.
     - Banks carry firmware-written identifiers, the frame header stores the
       identifier, decode setup compares them, and a bank named by a pending
       descriptor is busy.
     - ``dec_setup`` (check code 3), ``busy_bank``
   * - 6
     - Rate-shadow pending arrays carry one tile into the next
     - high
     - Lane 0 ends tile 0 with pending writes unmerged and merges them into
       the rates of tile 8.
     - Pending arrays and shadow are reset from the table during the
       tile-start copy.
     - unit test ``ctx`` (two tiles on one table and on two tables),
       unit test ``tcq_trellis`` (random tiles that alternate two tables, so each tile
       start reloads another shadow), ``enc_tcq_frames`` (16 tiles of 9
       blocks, so every lane codes several tiles in turn)
   * - 7
     - Per-group nonzero flag computed with a QP that is not yet known
     - high
     - Block k lands before QP(k) exists and a group between two thresholds is
       skipped or not depending on AXI latency.
     - The input pool keeps a QP-independent weighted maximum per group,
       compared with QP(k)'s threshold when block k starts. The comparison is
       exact, so it never changes a level.
     - ``enc_frames`` and ``enc_sweep`` (bytes equal to the model under random latency up to 150 cycles), unit test ``tcq``, ``enc_tcq_sweep_qps`` (every QP), ``rate_random`` and ``enc_tcq_rate`` (block QPs from rate control)
   * - 8
     - The decoder's two-bank read meets pairs in one bank
     - medium
     - The top-left position of a group after gt3, an inferred last sig and
       last-position prefix bins have both candidates in one bank.
     - These cases take one planned extra cycle, counted in the 1.2 bins a
       cycle target.
     - unit test ``bacd`` (dense streams), ``throughput`` (decoder bins a cycle)
   * - 9
     - The zero-block reserve refuses the requirement's example frame
     - high
     - 8K, 50,000,000 bits, 64 tiles of 4x4 blocks need more reserve than the
       781 kbit cap.
     - A terminate-coded tail flag and raw 8-bit headers after the escape
       bring the reserve to 32 + 8 bits a block, and the frame is accepted.
     - ``desc_errors`` (budget error at setup), ``rate_escape_first`` (the
       smallest cap that the reserve of 32 bits and 8 bits a block allows is
       accepted), ``throughput_small`` (tiles of 1,024 4x4 blocks at the
       example's bits a sample are accepted), ``rate_escape_mid``, ``rate_cap_edge``, ``enc_rate``
   * - 10
     - A retirement lag of two blocks serializes small blocks
     - high
     - 8K60 with 4x4 blocks costs 28 cycles a block pair against 23.2
       available.
     - The quantizer's decisions for block ``k`` (trellis rates and QP) use
       the state at the retirement of block ``k - d(k)``, where the lag
       ``d(k)`` of four to eight blocks keeps 128 coefficients in flight, so
       runs of 4x4 blocks reach eight blocks. The pools and the block queue of
       ``scp_bin`` hold eight blocks, the rate shadow eight pending arrays. The
       cap check keeps the fixed lag of four, because eight bounds of small
       blocks made tiles at the example's budget escape early (1,207 of 2,048
       blocks of ``throughput_small``), and waits in ``scp_bin`` for block
       ``k - 4``, a loop through ``scp_bin`` and ``scp_bace`` alone. Earlier
       the lag was four blocks for all three decisions, and the loop through
       the quantizer, ``scp_sdh``, ``scp_bin`` and ``scp_bace`` (43 to 46
       cycles for four blocks with the uniform quantizer, 48 to 61 with TCQ)
       had to fit in 46. ``throughput_small`` now gives 1.572 to 1.995
       coefficients a cycle on the small build (``make regression``, Results).
     - ``throughput_small`` (one tile of 1,024 4x4 blocks a lane at QP 24 and
       the example's bits a sample, each lane's rate taken from its first
       coefficient to its last and held to the 8K60 rate of 1.384
       coefficients a cycle in all three quantizer modes), ``lag_cap_edge``
       (tiles of 4x4 runs that reach a lag of eight and escape, with the cap
       check at block ``k - 4``), ``lag_rate_mixed`` (every lag from four to
       eight, a lag held by its floor and QP decisions against the rate
       rule), ``throughput`` and ``throughput_tcq`` (quantizer coefficients a
       cycle on every lane, whose counted cycles leave out the retirement
       waits), unit test ``tcq_trellis`` (a tile whose retirements come 400
       cycles late, and a check at every block that block ``k`` starts only
       after block ``k - d(k)`` retired), unit test ``bin`` (the cap check's
       room against block ``k - 4`` at every check)
   * - 11
     - The radix-4 add-compare-select misses the clock
     - medium
     - Six candidates an end state and 40-bit metrics take about 3.0 ns.
     - Carry-save compares in parallel with the adds, worst-case metric
       width, uncoded state outside the modular ring, and a synthesis run of
       the trellis on its own.
     - ``make synth-unit UNIT=scp_tcq_trellis`` (the trellis alone meets
       2.78 ns with 40 ps to spare by the layout estimate, commit ``a142b78``,
       RTL of commit ``41bcecd``), unit test ``tcq_trellis`` (wide metrics at QP 63 and bit depth 16, 64-wide blocks at QP 0, an exact tie), ``enc_tcq_sweep_depth16`` (64-wide blocks at bit depth 16 and QP 0 to 4)
   * - 12
     - Read slots sized for latency only, and headers left out of bandwidth
     - medium
     - 4x4 blocks at 8K60 need 16.1 slots when slots drain at the
       quantizer's pace.
     - Reads are issued only against free landing space, so slots drain at
       bus rate, and the budget table counts header bytes.
     - ``throughput`` (rate with starvation counted), unit test ``dma`` (delivery rate of one client)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 30 30 17

   * - #
     - Finding
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - 1
     - A tile that lands on its budget has its last blocks escaped
     - high
     - A tile of 1,036,800 coefficients and a 781 kbit cap with 771-bit 32x32
       blocks fails the cap check 17 blocks before its end, because the
       trajectory aims at the full cap.
     - Rate control steers to the cap less the escape cost and four times the
       largest bound of blocks ``k - 7`` to ``k - 4``, the four that the cap
       check of block ``k - 4`` summed. A tile whose blocks grow at its end can
       still escape, so the example frames are checked for escapes. The
       high-water mark lies one eighth above the trajectory plus one eighth of
       that target, or at the target
       once it is passed. Below the target the mark raises the QP only when it
       rose at none of the three blocks before, so a tile on its trajectory
       keeps its QP and a costly first block does not lift a whole tile
       (coding specification, Rate control).
     - ``rate_random``, ``rate_example`` (no block escapes at the example's bits a sample, and no tile climbs to QP 63), ``rate_on_track`` (no high-water rise in the second half of a tile below its trajectory), ``rate_high_water``, ``enc_rate``, unit test ``rc`` (every QP against the rule under random lane timing), ``make example`` (the full-size example frame, outside CI)
   * - 2
     - After a bad block header the encoder cannot code the tail escape
     - high
     - Block 500 of 1,000 has an illegal width, so the shapes of blocks 501
       to 999 cannot be known for the raw headers.
     - An input error ends the substream normally after the last good block.
       The index gives the blocks and decoded bytes actually coded, with the
       status. The escape serves the budget only.
     - ``enc_cases`` (bad block header in mid-tile, tile data ending inside a block), ``escape_read_error`` (read error on the input after a tail escape)
   * - 3
     - The decode size check omits the tile directory
     - high
     - 64 tiles whose decoded bytes sum to exactly the buffer size overrun it
       by the 1,024-byte directory.
     - Setup check 5 compares ``16 T`` plus the 40-bit sum of decoded bytes with
       the buffer size.
     - ``dec_cases`` (buffer equal to the decoded bytes is refused with code 5)
   * - 4
     - Sign hiding can push a clamped level out of range
     - high
     - QP 0, weight 1: a level clamped to 32,767 is raised to 32,768 by a
       parity fix and wraps to -32,768.
     - An up change never leaves 32,767 (or 32,768 for a negative level). A
       hidden level at the limit can always be lowered.
     - ``enc_cases`` (hidden level at the 16-bit limit), unit test ``tcq``
   * - 5
     - The landing buffer is too small for 150 cycles of latency
     - high
     - With 512 bytes in the small build a lane holds two 256-byte bursts in
       flight and reaches 3.1 bytes a cycle against 3.6 needed.
     - Every lane's landing buffer is 2 KB in both builds, matching four
       512-byte or eight 256-byte bursts. Throughput is also reported with
       input starvation counted.
     - unit test ``dma`` (2 KB landing buffers in both builds), ``throughput`` (both rates printed)
   * - 6
     - Reads and writes abandoned by a reset corrupt the next frame
     - high
     - A read with ARID 0 returns after reset and is taken as the next frame's
       directory, and a half-sent burst is completed by the next frame's beats.
     - The AXI subordinate must be reset with the block and drop every
       outstanding transaction. The testbench memory does so and asserts that
       no stale response arrives.
     - ``reset_mid`` (the memory model drops transactions in flight at reset and the monitor refuses a stale response)

Transform-skip review
---------------------

The transform-skip part of the plan was reviewed in the same way before its
design work began. Every test named below runs in the regression on both
builds.

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 30 30 17

   * - #
     - Finding
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - 13
     - Transform-skip residuals overflow 16 bits at bit depths 15 and 16
     - high
     - At bit depth 16 a residual edge of 65,535 cannot be stored as signed
       16 bits. At bit depth 15 and QP 0 the step of equation (5) is 0.625,
       so a sample of 30,000 gives a level near 48,000, which is clamped to
       32,767 and reconstructs to 20,479.
     - The transform-skip QP is at least 4, so the step is at least 1 and a
       level never exceeds its sample, and the enable is a descriptor error at
       bit depth 16.
     - ``ts_depth15`` (the failing case: edges of +32,767 and -32,767 at bit
       depth 15 and QP 0 to 4, where every sample must decode back to itself,
       and at QP 63, where the reconstruction clips), ``ts_desc_errors`` (the
       enable at bit depth 16 refused), ``ts_dec_version`` (bit depth 16 in a
       version 2 header refused with code 2)
   * - 14
     - Streams and tables from before and after the change cannot be told
       apart
     - high
     - Default tables regenerated over overlay frames change existing entries
       under the same identifier, so an older stream decodes with other
       estimates and wrong levels. A new stream on an older decoder reads the
       transform-skip flag as a last-position bin.
     - Existing default entries stay bit for bit and only the new entries are
       trained, identifiers carry a content version in bits [11:8], and a frame
       with the enable writes header version 2.
     - ``ts_dec_version`` (the failing case: a version 2 stream decoded with a
       bank whose identifier has content version 0 is refused with code 3, and
       an enable byte that disagrees with the version and version 3 are
       refused with codes 2 and 1), ``ts_desc_errors`` (the enable on a bank
       of content version 0 refused), ``ts_enc_frames`` (version 2 and byte 36
       in every header with the enable), ``enc_frames`` and ``dec_frames``
       (frames without the enable as before)
   * - 15
     - A row buffer alone loses the left neighbour
     - medium
     - In an 8x8 transform-skip block the groups come in the order (0,0),
       (0,1), (1,0), (1,1). Position (4,5) needs (3,5) of group (0,1), two
       groups back, which a buffer indexed by column has overwritten with
       (3,7), so the decoder's contexts differ from the encoder's.
     - A second buffer indexed by row holds the right column of the latest
       group of each group row.
     - ``ts_left_neighbour`` (the failing case: 8x8 and 32x32 blocks with
       levels only on the columns either side of each group edge, encoded
       against the model and decoded back on the design), ``ts_dec_crafted``
       (streams of the testbench's own coder, every shape)
   * - 16
     - The plan's error rule differs from the interface specification
     - low
     - Block 5 of 10 carries the flag in a frame without the enable. The plan
       coded the tail escape for blocks 5 to 9, and the specification ends the
       tile after block 4 with no escape.
     - The plan follows the specification: the tile ends after its last good
       block, terminated normally, with no tail escape.
     - ``ts_bad_header`` (the failing case: a flagged block in tile 0 of a
       frame without the enable, and flagged blocks with a dimension of 64,
       end tile 0 after the last good block with the bad header status and no
       escaped block, while tile 1 codes all its blocks)

Lossless-mode review
--------------------

The lossless part of the plan was reviewed in the same way. Finding 18 concerns
transform skip, which lossless makes universal, and its fix applies to every
transform-skip block.

.. list-table::
   :header-rows: 1
   :widths: 4 22 7 30 30 17

   * - #
     - Finding
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - 17
     - Equal tile caps make uneven frames lossy far under budget
     - high
     - A 4K 4:2:2 10-bit frame of 8x8 tiles, the upper 32 tiles at about 3
       bits a sample and the lower 32 at about 9, with a budget of 1.3 times
       the content. Each lower tile fails the cap check at about 81% and
       escapes its last fifth, while each upper tile leaves 1.24 Mbit unused.
     - An optional per-tile cap table in the descriptor (words 14 and 15), in
       every quantizer mode. Setup checks each cap and their sum and places
       the slots at the prefix sums. The decoder does not change.
     - ``ll_uneven`` (the failing case: lossless with a sized table, lower
       tiles lossy with equal caps), ``cap_table_lossy``, ``ll_caps_lossy``,
       ``cap_table_bad``, ``ll_cap_table_bad``
   * - 18
     - The transform-skip bit bound reserves about 78 kbit a tile whatever the
       content
     - high
     - A 1080p title card, lossless, 32x32 blocks and a cap of 64,480 bits.
       One 32x32 block with a single nonzero sample bounds to 19,408 bits, so
       after the first text block the four bounds in flight exceed the cap and
       the tile escapes.
     - The bound counts every coded-group flag, but context-coded and bypass
       bins only for the positions of coded groups, the context-coded ones
       limited by the budget. The block above bounds to 942 bits.
     - ``ts_title_card`` (the failing case: sparse title-card tiles at about
       half a bit a sample with a cap of one bit a sample escape in the model
       under the bound over all groups, and code every block on the design
       under the new bound), the model self-test (coded bits of every
       transform-skip block of synthetic overlay tiles, full-scale bit-depth-15
       blocks and overlay frames within the bound), ``ts_enc_frames``,
       ``ts_depth15``, ``tcq`` and ``tcq_trellis`` (the bound of every
       transform-skip block against the reference), and for lossless blocks
       with Rice parameters up to 8 the model self-test (largest bits over
       ``W`` 0.611), ``ll_full_depth`` and ``ll_rice_escape``
   * - 19
     - With no row-start fall, one early burst leaves a tile lossy to its end
     - medium
     - 63 equal blocks, blocks 0 to 5 ten times the rest. The high-water rule
       raises the QP to 6 by block 12 and it holds for 81% of a tile that ends
       at 60% of its target.
     - ``scp_rc`` keeps every rule in a lossless frame, with QP 4 as the floor
       and the start.
     - ``ll_fallback`` (the failing case: block QPs rise above 4 and come back
       to 4), ``ll_lossy_escape``, unit test ``rc``
   * - 20
     - A Rice parameter fixed per frame makes the QP fallback nearly useless at
       high bit depth
     - medium
     - 15-bit content with ``k = 8`` and levels near 512. At QP 28 the levels
       drop 16 times, but a bypass position still costs at least 9 bits, so
       the tile saves about 13% and escapes before the raise catches up.
     - Each block uses ``max(1, k - (QP - 4) div 6)``, known at both ends.
     - ``ll_degrade`` (the failing case, blocks at QP 10 and above coded with
       Rice parameters below 8), ``ll_rice_escape``, unit tests ``bin`` and
       ``bacd``
   * - 21
     - A decoded lossless frame cannot be encoded losslessly again, and the
       exact-match check is gated on the design's own bit
     - low
     - Decoding writes zero and escaped blocks with the flag clear, which a
       lossless encode refuses as a bad header. A tile cut short by a bad
       header has its lossy bit clear and is not exact.
     - In a lossless frame the decoder writes the flag on every block. The
       tests gate their exact check on the model's lossy and error bits and
       compare the design's bits with the model's.
     - ``ll_reencode`` (the failing case), ``ll_bad_block`` (tiles after a
       bad header), every lossless test's exact check, unit test ``deq``
