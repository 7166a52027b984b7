# Completion ordering of the used-ring writer, small build, four queues
# Not run by make formal, because no task closes. k-induction at depth 3 did not
# close in 20 minutes, and at depth 1 (kind1) its induction step fails on
# a_target, the check of the write in the arbiter's output register, which no
# harness invariant covers. PDR proved none of the separate assertions in 5 minutes
# and reached frame 2 of the joint one in 2 minutes, both stopped by hand. The
# one-queue harness carries the ordering proof, and this harness runs in a
# random Verilator run.
[tasks]
prove
kind1
pdr
joint
bmc
cover

[options]
prove: mode prove
prove: depth 3
kind1: mode prove
kind1: depth 1
kind1: timeout 600
pdr: mode prove
joint: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
kind1: smtbmc bitwuzla
pdr: abc pdr
joint: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
~joint: read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_cmpl abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_fifo.sv abx_cmpl_queue.sv abx_cmpl.sv abx_fv_pkg.sv abx_fv_cmpl.sv
joint: read_slang --no-proc -D ABX_FV_JOINT -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_cmpl abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_fifo.sv abx_cmpl_queue.sv abx_cmpl.sv abx_fv_pkg.sv abx_fv_cmpl.sv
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
