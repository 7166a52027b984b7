# Queue reset: contexts aborted and finalized once, small build, four queues, eight contexts
# make formal runs the prove task. It closes unbounded by PDR.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 900
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_ras abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_fifo.sv abx_ram_1r1w.sv abx_ras_ctx.sv abx_ras_final.sv abx_ras_queue.sv abx_ras_log.sv abx_ras.sv abx_fv_pkg.sv abx_fv_ras.sv
proc -norom
prep -top abx_fv_ras

[files]
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_rr_arb.sv
rtl/lib/abx_fifo.sv
rtl/lib/abx_ram_1r1w.sv
rtl/ras/abx_ras_ctx.sv
rtl/ras/abx_ras_final.sv
rtl/ras/abx_ras_queue.sv
rtl/ras/abx_ras_log.sv
rtl/ras/abx_ras.sv
formal/abx_fv_pkg.sv
formal/abx_fv_ras.sv
