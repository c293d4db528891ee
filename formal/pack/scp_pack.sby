[tasks]
order
content
cover

[options]
# order and content are unbounded proofs by induction of depth 4, at one lane, a 128-bit bus
# and four index entries
order: mode prove
order: depth 4
content: mode prove
content: depth 4
cover: mode cover
cover: depth 90
multiclock off

[engines]
order: smtbmc yices
content: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_formal.sv --top scp_pack_formal
content: read_slang -DSYNTHESIS -DFORMAL -DCHECK_ORDER -DCHECK_CONTENT scp_pkg.sv scp_fifo.sv scp_ram_1r1w.sv scp_pack_burst.sv scp_pack_lane_writer.sv scp_pack_ctl.sv scp_pack.sv scp_pack_formal.sv --top scp_pack_formal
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
scp_pack_formal.sv
