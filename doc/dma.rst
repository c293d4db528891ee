DMA
===

``scp_dma`` is the only AXI4 manager of the block. Its read engine serves
``NUM_RD = 1 + 2 NUM_LANES`` read clients (client 0 is ``scp_sched``, then the
encoder lanes, then the decoder lanes) and its write engine serves the
``NUM_LANES + 1`` burst clients of ``scp_pack`` and one block writer per decoder
lane. A stalled write never holds up a read, because the two engines share
nothing but the clock and reset.

============================ =========== =========== =====================================
Item                         Large build Small build Notes
============================ =========== =========== =====================================
Landing buffer per client    2 KB        2 KB        64 or 128 beats, one ``scp_ram_1r1w``
Slot cap per client          4           8           one landing buffer of full bursts
Read slots (ARID 0 to 15)    16          16          shared by all clients
Client output queue          2 items     2 items     flops, one per client
Block writer staging         32 beats    32 beats    one ``scp_ram_1r1w`` per writer
Write responses outstanding  16          16          shared by all write clients
============================ =========== =========== =====================================

Read engine
-----------

The read path is split into four modules. ``scp_dma_rd_issue`` turns each
client's range into bursts and arbitrates between clients. ``scp_dma_rd_slots``
keeps the slot table and steers returned beats. ``scp_dma_landing`` holds one
client's landing buffer, and ``scp_dma_block_parse`` turns that client's words
into ``rd_item_t`` and checks block headers. There is one landing buffer and one
parser per client.

Requests and bursts
~~~~~~~~~~~~~~~~~~~

A client can hand over a range when ``rd_busy`` is low, which is also when
``rd_req_ready`` is high. The DMA takes one range per client at a time. You
must wait for the ``RD_ITEM_END`` or error item, and for ``rd_busy`` to fall,
before sending the next one.

The range is cut into INCR bursts of the full bus width. The first burst runs
from the beat holding ``addr`` to the next 16-beat boundary, the following
bursts are 16 beats, and the last one ends at the beat holding the last byte.
The first burst is offered three cycles after the range is accepted, because
the end address, the beat count and the first burst length are each computed
in a cycle of their own.

A client's burst is offered to the round-robin arbiter only when all of these
hold:

- its landing buffer has free space for every beat of the burst,
- it holds fewer slots than its cap,
- a read slot is free,
- the read address register is empty.

The winner gets the lowest free slot, whose number becomes ``ARID``, and
reserves the next beats of its landing buffer. The reservation is what makes
``RREADY`` safe to keep high. Every beat that can come back already has a place
to land. No client can block another, and no beat is ever refused. The AR
register is refilled only after it empties, which limits issue to one burst
every two cycles. That keeps ``ARREADY`` off the arbitration path and is
enough for 16-beat bursts.

The allocation is registered in ``scp_dma_rd_issue``, so the slot table and
the landing buffer take it one cycle after the issue, in the cycle in which
``ARVALID`` first shows the burst. The slot is busy and the landing space is
reserved from the second cycle after the issue. This adds one cycle between
the issue and the reservation, but no cycle to the AR channel or the issue
rate. No second issue can be decided on the old landing space and slot
counts, because the AR register is full in the cycle between, which blocks
every issue. A range that is closed or aborted in that cycle still gets its
slot, marked to discard, and ``rd_busy`` stays high until the slot is freed.
The top-level ``throughput`` test of the small build (``make build/small/Vtb``,
seed 1, commit ``3537dcd``) gave the quantizers 1.868 and 1.898 coefficients a
counted cycle against the target of 1.8, the same as before the change.

Returned data and ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~

The landing buffers are the reorder buffer, and the slots are only tags. Each
slot records its client and the landing place of its next beat. The R channel
is registered, and in the next cycle the beat is written to that place and the
slot's pointer advances. The slot is freed at ``RLAST``, while its data may
still wait in the landing buffer. Beats of different IDs may arrive in any
order and interleaved. Beats of one ID arrive in order, which is all the slot
pointer needs.

Each landing place has a filled flag. The client drains its buffer from the
oldest reserved place and stops at the first place that is not yet filled. The
client therefore sees its data in issue order, however the bursts returned. A
beat is read into the buffer's output register as the previous beat's last
word is taken, and a client receives one 8-byte word per cycle without a gap.
All clients drain in parallel.

An ``RRESP`` other than OKAY marks the beat. When the parser reaches a marked
beat it sends ``RD_ITEM_RERR`` in place of the beat's first word in the range,
and the range ends there.

Raw and block ranges
~~~~~~~~~~~~~~~~~~~~

In ``RD_MODE_RAW`` every word from ``addr & ~7`` to the word holding the last
byte is sent as ``RD_ITEM_DATA``, followed by ``RD_ITEM_END``. A range of zero
bytes gives ``RD_ITEM_END`` alone.

In ``RD_MODE_BLOCK`` the address must be a multiple of 8. The parser keeps the
bytes left in the range and the blocks left from ``block_count``. Each time a
header is due, it decides in this order:

======================================================= ==================================
Condition                                               Item sent
======================================================= ==================================
no blocks left and no bytes left                        ``RD_ITEM_END``
no blocks left and bytes left                           ``RD_ITEM_DIRERR``
blocks left and fewer than 8 bytes left                 ``RD_ITEM_DIRERR``
the word came from a beat with a read error             ``RD_ITEM_RERR``
the header is bad                                       ``RD_ITEM_BADHDR``
``8 + 2 * stored`` is larger than the bytes left        ``RD_ITEM_DIRERR``
otherwise                                               ``RD_ITEM_HEADER``, then
                                                        ``stored / 4`` ``RD_ITEM_DATA``
======================================================= ==================================

A header is bad under the rule of the interface specification (section
Coefficient buffer), checked against ``chroma_i``. Bytes 6 and 7 are not checked.
Note that a range whose bytes run out exactly at a block boundary before
``block_count`` blocks is reported as ``RD_ITEM_DIRERR``. The data word of the
error items is zero.

Every item that ends a range early, and ``RD_ITEM_END``, closes the range. One
cycle later the DMA drops the rest of the range, marks the client's slots to
discard and empties its landing buffer. Items already in the client's output
queue are kept, so you still receive the closing item.

Abort
~~~~~

``rd_abort`` can be raised in any cycle. In that cycle the range is closed, the
client's output queue and landing buffer are emptied, no further burst is
issued, and every slot the client holds is marked to discard. A discarded slot
writes nothing and is freed at its last beat. ``rd_busy`` stays high until the
last of those slots has been freed, so a new range never sees data of the old
one.

Write engine
------------

``scp_dma_wr`` arbitrates round robin between the burst clients (indexes 0 to
``NUM_LANES``) and the block writers (the indexes after them). A command is
taken only while the AW register is empty and there is room to track its data
and its response. ``AWID`` is 0 for every burst.

When ``AWREADY`` accepts the address, the burst joins a data queue and a
response queue. The W channel serves the head of the data queue until its last
beat, so bursts never interleave and ``WVALID`` for a burst never comes before
its address. ``WLAST`` is generated from the burst length. A burst client must
still mark its last beat with ``wr_last``, and an assertion checks that the two
agree. The W channel leaves through a two-entry queue, so ``WREADY`` does not
reach the clients' ready signals.

Write responses come back in order because every burst uses ID 0. Each
response is matched to the head of the response queue. One cycle later every
response pulses ``wr_resp`` or ``bw_resp`` of the owning client, and a ``BRESP``
other than OKAY also pulses its ``wr_err`` or ``bw_err``. ``scp_pack`` keeps the
tile of each burst of a lane awaiting its response (at most 16), so that a
lane's write error sets the write-error status of the tile that owns the
burst even after the lane has moved on.

``wr_idle`` is high when the AW register is empty, no burst is waiting for its
response and every block writer is idle. A command that a client offers but
the DMA has not yet taken is not counted.

Block writers
~~~~~~~~~~~~~

``scp_dma_block_writer`` takes the start address on ``bw_base`` (a multiple of
8) and then one ``bw_item_t`` per cycle. Header and data items are placed at
consecutive 8-byte addresses into a beat being assembled. A full beat goes
into the staging buffer. A burst is closed when its beat at a 16-beat boundary
is staged, or on ``BW_ITEM_END``, which also stages a partial beat. ``WSTRB``
enables only the words written, so a base or an end in the middle of a beat
leaves the rest of that beat untouched.

The burst command is offered only once all its beats are staged, so its W
beats follow its address without gaps unless ``WREADY`` is low. You must send
``bw_base`` only when nothing is being assembled, which is the case before the
first item and after ``BW_ITEM_END``. After ``BW_ITEM_END`` without a new base,
words continue at the next address.

``bw_idle`` is high when nothing is assembled or staged and every burst of the
writer has its response. A decoder lane can therefore wait for ``bw_idle``
before it reports a tile, and it has seen any ``bw_err`` of the tile by then.

Reset
-----

Every AXI valid output is low while ``rst_ni`` is low. ``RREADY`` and
``BREADY`` are registered and rise at the first clock edge after the reset is
released, so they are low for that one cycle. No transaction can be
outstanding then, because reset abandons all of them.

Timing
------

The longest path of the read engine runs from the landing buffer's output
register through the word select, the header check and the 33-bit compare of
the block size against the bytes left, into the read enable of the same
buffer. Closing a range is registered for this reason, so the header check
does not also drive the slot table and the burst state. Both AXI address
channels are driven from registers, and so are the allocation outputs of
``scp_dma_rd_issue``, which would otherwise run from the landing space through
the arbiter to the slot table and the landing buffers.

Checks
------

Each module carries its own concurrent assertions. These are the ones that
guard the DMA's promises:

=============================== ======================================================
Assertion                       Property
=============================== ======================================================
``ar_hs``, ``aw_hs``, ``w_hs``  a valid AXI request holds with its payload until taken
``ar_within_burst_window``      no read burst crosses a 16-beat boundary
``aw_within_burst_window``      no write burst crosses a 16-beat boundary
``landing_no_overflow``         the reserved beats never exceed the landing buffer
``write_in_reserved_window``    a returned beat lands only inside its reservation
``write_once``                  a landing place is written once per reservation
``slot_ownership_exclusive``    busy slots equal the sum of the clients' slot counts
``alloc_free_slot``             a slot is given out only when free
``no_issue_behind_alloc``       no burst is issued while a registered allocation
                                is still to reach the slot table and the landing
                                buffer
``alloc_follows_ar``            the allocation follows each issue by one cycle,
                                with the slot that ``ARID`` names
``alloc_in_flush_discards``     a slot allocated while its client's range closes
                                is marked to discard
``reserve_fits``                a reservation never exceeds the free landing space
``last_beat_matches_len``       ``RLAST`` comes exactly with the burst's last beat
``outstanding_no_underflow``    a client's slot count never drops below zero
``pending_no_underflow``        a block writer's response count never drops below zero
``w_after_aw``                  W beats start only after their address was taken
``b_expected``                  every write response has an issued burst
``granted_within_one_round``    a requester that keeps asking is granted within one
                                round of all requesters
=============================== ======================================================

Unit testbench
--------------

``dv/unit/dma/tb_scp_dma.sv`` runs the DMA alone against a memory model that
returns read beats with random latency, out of order and interleaved across
IDs, and applies random ready on AR, AW and W. Every read client sends random
raw and block ranges, among them bad headers, wrong block counts, byte counts
that end inside a block, read errors and aborts. Each item is compared with an
expected list built from the rules above. Burst clients and block writers
write random data, and the memory is compared byte for byte at the end of each
phase. ``dv/unit/dma/run.sh`` builds it under Verilator for both builds and
takes ``SEED``. ``UNIT_BUILDS`` limits it to one build and ``RTL_DIR`` points it
at another copy of ``rtl/``, which the mutant runs use.

========================================= ===========================================
Phase                                     Checks
========================================= ===========================================
0 delivery rate                           a 16 KB raw range reaches at least 0.95
                                          words a cycle with an always-ready client
1 mixed traffic                           every item, every written byte
2 slow memory, write errors               latency up to 150 cycles, 40 % read data
                                          rate, 10 % ``BRESP`` errors matched to
                                          ``wr_err`` and ``bw_err``, 4:0:0 headers
3 reset in mid-traffic                    reset with reads and writes in flight,
                                          then a clean run that must pass in full
4 full buffers                            a client holds its ready low until its
                                          landing buffer stops taking bursts, within
                                          16 beats of 2 KB, and every block writer
                                          sends words without a gap while ``AWREADY``
                                          and ``WREADY`` are held low until it has
                                          staged at least 32 beats; then every word
                                          and every written byte is checked
========================================= ===========================================

Seeds 1 to 10 passed on both builds in the simulator, and seeds 1 and 3 under
Verilator, before the allocation was registered. With the registered
allocation (commit ``3537dcd``) seed 1 passed on both builds under Verilator,
as the regression's unit line ``dma 1`` runs it (``make test``). The small
build delivers 0.956 to 0.978 words a cycle in phase 0 (0.977 for seed 1 at
that commit), because the memory model shares its bus between the client's
bursts at random, and the large build delivers 1.0.
