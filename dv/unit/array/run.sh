#!/usr/bin/env bash
# Array unit tests, on the small and edge builds unless BUILDS names others
set -u
cd "$(dirname "$0")/../../.."

# Build in the folder given, so that runs side by side never share one
exec dv/unit/run_unit.sh -u array -b "small edge" -T 3600 "${1:-${BUILD_DIR:-build/unit/array}}" \
  -- tb_array rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv \
  rtl/array/abx_array_pkg.sv rtl/array/abx_array_cell.sv rtl/array/abx_array_chk.sv \
  rtl/array/abx_array_drain.sv rtl/array/abx_array.sv \
  dv/unit/array/tb_array.sv
