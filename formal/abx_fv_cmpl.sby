# Completion ordering of the used-ring writer, small build, four queues
# make formal runs the prove task. It closes unbounded by k-induction at depth 1,
# strengthened by the harness's induction invariants, in about four minutes of
# solver time. Its limit is 40 minutes, because in CI it shares the cores with
# every other target.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 2400
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_cmpl abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_fifo.sv abx_cmpl_queue.sv abx_cmpl.sv abx_fv_pkg.sv abx_fv_cmpl.sv
proc -norom
prep -top abx_fv_cmpl

[files]
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_rr_arb.sv
rtl/lib/abx_fifo.sv
rtl/cmpl/abx_cmpl_queue.sv
rtl/cmpl/abx_cmpl.sv
formal/abx_fv_pkg.sv
formal/abx_fv_cmpl.sv
