# Tile order and completeness of scp_sched_dispatch
# The proof is unbounded, with two lanes of each direction and at most five tiles a frame

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. scp_pkg.sv scp_sched_dispatch.sv scp_sched_dispatch_fv.sv --top scp_sched_dispatch_fv
prep -top scp_sched_dispatch_fv

[files]
../../rtl/pkg/scp_pkg.sv
../../rtl/common/scp_assert.svh
../../rtl/sched/scp_sched_dispatch.sv
scp_sched_dispatch_fv.sv
