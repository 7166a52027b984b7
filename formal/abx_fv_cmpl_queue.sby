# Completion ordering of one queue's completion engine, small build
# make formal runs the prove task. It closes unbounded by k-induction at depth 1,
# strengthened by the harness's induction invariants.
[tasks]
prove
joint
bmc
cover

[options]
prove: mode prove
prove: timeout 900
prove: depth 1
joint: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
joint: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
~joint: read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_cmpl_queue abx_cfg_pkg.sv abx_pkg.sv abx_fifo.sv abx_cmpl_queue.sv abx_fv_pkg.sv abx_fv_cmpl_queue.sv
joint: read_slang --no-proc -D ABX_FV_JOINT -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_cmpl_queue abx_cfg_pkg.sv abx_pkg.sv abx_fifo.sv abx_cmpl_queue.sv abx_fv_pkg.sv abx_fv_cmpl_queue.sv
proc -norom
prep -top abx_fv_cmpl_queue

[files]
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_fifo.sv
rtl/cmpl/abx_cmpl_queue.sv
formal/abx_fv_pkg.sv
formal/abx_fv_cmpl_queue.sv
