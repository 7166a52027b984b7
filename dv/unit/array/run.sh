#!/bin/bash
# Array unit tests, on the small and edge builds unless BUILDS names others
set -u
cd "$(dirname "$0")/../../.."
# Build in the folder given, so that runs side by side never share one
BUILD_DIR=${1:-${BUILD_DIR:-build/unit/array}}
SEED=${SEED:-1}
BUILDS=${BUILDS:-"small edge"}
total_pass=0
total_fail=0
for build in $BUILDS; do
  case $build in
    small) define=+define+ABX_BUILD_SMALL ;;
    edge) define=+define+ABX_BUILD_EDGE ;;
    server) define= ;;
  esac
  out=$BUILD_DIR/$build
  mkdir -p "$out"
  echo "building tb_array ($build)"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --build-jobs 2 \
      $define ${ABX_VFLAGS:-} -Mdir "$out" --top-module tb_array \
      rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv \
      rtl/array/abx_array_pkg.sv rtl/array/abx_array_cell.sv rtl/array/abx_array_chk.sv \
      rtl/array/abx_array_drain.sv rtl/array/abx_array.sv \
      dv/unit/array/tb_array.sv > "$out/build.log" 2>&1; then
    tail -20 "$out/build.log"
    echo "build of tb_array ($build) failed"
    total_fail=$((total_fail + 1))
    continue
  fi
  echo "running tb_array ($build)"
  "$out/Vtb_array" +verilator+seed+$SEED +verilator+rand+reset+2 \
    ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/array_$build.dat"} | tee "$out/run.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/run.log" | tail -1)
  if [ -z "$line" ]; then
    echo "tb_array ($build) ended without a result"
    total_fail=$((total_fail + 1))
    continue
  fi
  total_pass=$((total_pass + $(echo "$line" | cut -d' ' -f1)))
  total_fail=$((total_fail + $(echo "$line" | cut -d' ' -f3)))
done
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
