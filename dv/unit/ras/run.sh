#!/usr/bin/env bash
# Lifecycle unit testbench, on every build unless BUILDS names some
set -u
cd "$(dirname "$0")/../../.."

# Name the sources relative to the tree, because Verilator writes each source path
# into the generated C++ and a path that differs per copy defeats the compiler cache
rtl=(
  "rtl/pkg/abx_cfg_pkg.sv"
  "rtl/pkg/abx_pkg.sv"
  "rtl/lib/abx_prio_enc.sv"
  "rtl/lib/abx_rr_arb.sv"
  "rtl/lib/abx_fifo.sv"
  "rtl/lib/abx_ram_1r1w.sv"
  "rtl/ras/abx_ras_ctx.sv"
  "rtl/ras/abx_ras_final.sv"
  "rtl/ras/abx_ras_queue.sv"
  "rtl/ras/abx_ras_log.sv"
  "rtl/ras/abx_ras.sv"
)

exec dv/unit/run_unit.sh -u ras -e '^DONE tb_ras$' -f -Idv/unit/ras "${1:-build/ras}" \
  -- tb_ras "${rtl[@]}" dv/unit/ras/tb_ras.sv
