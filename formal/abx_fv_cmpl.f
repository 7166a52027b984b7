+define+ABX_BUILD_SMALL
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_rr_arb.sv
rtl/lib/abx_fifo.sv
rtl/cmpl/abx_cmpl_queue.sv
rtl/cmpl/abx_cmpl.sv
formal/abx_fv_pkg.sv
formal/abx_fv_cmpl.sv
