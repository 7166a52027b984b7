+define+ABX_BUILD_SMALL
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_rr_arb.sv
rtl/ring/abx_ring_cmd_check.sv
rtl/ring/abx_ring_walk.sv
rtl/ring/abx_ring_rows.sv
formal/abx_fv_pkg.sv
formal/abx_fv_walk.sv
