+define+ABX_BUILD_SMALL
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
