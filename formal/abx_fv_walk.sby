# Chain walker bounded progress, small build, four queues, eight contexts
# make formal runs the bmc task, a bounded check to depth 16 from reset. PDR did
# not close in 27 minutes, nor k-induction at depth 8 in 15 minutes. Within 16
# cycles only the hold and failure-report bounds (3 and 10 cycles) can be
# exceeded, so the grant, read, rows and whole-walk bounds rest on the random
# Verilator run.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
bmc: timeout 900
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_walk abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_ring_cmd_check.sv abx_ring_walk.sv abx_ring_rows.sv abx_fv_pkg.sv abx_fv_walk.sv
proc -norom
prep -top abx_fv_walk

[files]
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_rr_arb.sv
rtl/ring/abx_ring_cmd_check.sv
rtl/ring/abx_ring_walk.sv
rtl/ring/abx_ring_rows.sv
formal/abx_fv_pkg.sv
formal/abx_fv_walk.sv
