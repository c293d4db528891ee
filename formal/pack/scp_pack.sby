[tasks]
order
content
order_caps
content_caps
cover
cover_caps

[options]
# order and content are unbounded proofs by induction of depth 4, at one lane, a 128-bit bus
# and four index entries. order_caps (induction depth 2) and content_caps (depth 4) are unbounded
# proofs of frames with a cap table, at two lanes, a 128-bit bus and four index entries, where the
# header is 384 bytes instead of 2,304. order_caps checks lane 0 while lane 1 takes any share of
# the jobs. cover_caps is run by hand and reaches a second slot of its own cap, written and indexed.
order: mode prove
order: depth 4
content: mode prove
content: depth 4
order_caps: mode prove
order_caps: depth 2
content_caps: mode prove
content_caps: depth 4
cover: mode cover
cover: depth 90
cover_caps: mode cover
cover_caps: depth 100
multiclock off

[engines]
order: smtbmc yices
content: smtbmc bitwuzla
order_caps: smtbmc bitwuzla
content_caps: smtbmc bitwuzla
cover: smtbmc yices
cover_caps: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_formal.sv --top scp_pack_formal
content: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER -DCHECK_CONTENT scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_formal.sv --top scp_pack_formal
order_caps: read_slang -DSYNTHESIS -DFORMAL -DCAP_TABLE -DCHECK_SLOTS scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_lane_formal.sv scp_pack_formal.sv --top scp_pack_formal
content_caps: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER -DCHECK_CONTENT -DCAP_TABLE scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_formal.sv --top scp_pack_formal
cover_caps: read_slang -DSYNTHESIS -DFORMAL -DCAP_TABLE -DCHECK_SLOTS scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_lane_formal.sv scp_pack_formal.sv --top scp_pack_formal
cover: read_slang -DSYNTHESIS -DFORMAL scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_formal.sv --top scp_pack_formal
prep -top scp_pack_formal
flatten
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/scp_pkg.sv
../../rtl/common/scp_assert.svh
../../rtl/common/scp_fifo.sv
../../rtl/common/scp_ram_1r1w.sv
../../rtl/pack/scp_pack_burst.sv
../../rtl/pack/scp_pack_lane_writer.sv
../../rtl/pack/scp_pack_ctl.sv
../../rtl/pack/scp_pack.sv
scp_pack_lane_formal.sv
scp_pack_formal.sv
