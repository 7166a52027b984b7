#!/bin/bash
# Feeder unit tests with the array behind the feeder, on the small and edge
# builds unless BUILDS names others
set -u
cd "$(dirname "$0")/../../.."
# Build in the folder given, so that runs side by side never share one
BUILD_DIR=${1:-${BUILD_DIR:-build/unit/feed}}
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
  echo "building tb_feed ($build)"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --build-jobs 2 \
      $define ${ABX_VFLAGS:-} -Mdir "$out" --top-module tb_feed \
      rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_secded_pkg.sv \
      rtl/lib/abx_secded_enc.sv rtl/lib/abx_secded_dec.sv \
      rtl/array/abx_array_pkg.sv rtl/array/abx_array_cell.sv rtl/array/abx_array_chk.sv \
      rtl/array/abx_array_drain.sv rtl/array/abx_array.sv \
      rtl/feed/abx_feed_pkg.sv rtl/feed/abx_feed_port.sv rtl/feed/abx_feed_gen.sv \
      rtl/feed/abx_feed_xbuf.sv rtl/feed/abx_feed_bsum.sv rtl/feed/abx_feed_skew.sv \
      rtl/lib/abx_vote.sv rtl/feed/abx_feed_fifo.sv rtl/feed/abx_feed_ecc_enc.sv \
      rtl/feed/abx_feed_ecc_dec.sv \
      rtl/feed/abx_feed.sv dv/unit/feed/tb_feed.sv > "$out/build.log" 2>&1; then
    tail -20 "$out/build.log"
    echo "build of tb_feed ($build) failed"
    total_fail=$((total_fail + 1))
    continue
  fi
  echo "running tb_feed ($build)"
  "$out/Vtb_feed" +verilator+seed+$SEED +verilator+rand+reset+2 \
    ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/feed_$build.dat"} | tee "$out/run.log"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/run.log" | tail -1)
  if [ -z "$line" ]; then
    echo "tb_feed ($build) ended without a result"
    total_fail=$((total_fail + 1))
    continue
  fi
  total_pass=$((total_pass + $(echo "$line" | cut -d' ' -f1)))
  total_fail=$((total_fail + $(echo "$line" | cut -d' ' -f3)))
done
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
