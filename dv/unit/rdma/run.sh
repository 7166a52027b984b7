#!/usr/bin/env bash
# Read engine unit tests on the server, edge and small builds
set -u
cd "$(dirname "$0")/../../.."
ROOT=$(pwd)
OUT=${1:-$ROOT/build/dma/rdma}
BUILDS=${BUILDS:-"server edge small"}
mkdir -p "$OUT"

RTL="rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_prio_enc.sv rtl/lib/abx_fifo.sv
     rtl/lib/abx_fifo_ram.sv rtl/lib/abx_ram_1r1w.sv rtl/lib/abx_reg_slice.sv rtl/lib/abx_rr_arb.sv
     rtl/rdma/abx_rdma_pkg.sv rtl/rdma/abx_rdma_slots.sv rtl/rdma/abx_rdma_gen.sv
     rtl/rdma/abx_rdma_track.sv rtl/rdma/abx_rdma_resp.sv rtl/rdma/abx_rdma.sv"
TB="dv/unit/rdma/tb_rdma_pkg.sv dv/unit/rdma/rdma_axi_sub.sv dv/unit/rdma/tb_rdma.sv"

passed=0
failed=0
for build in $BUILDS; do
  case $build in
    server) define="" ;;
    edge) define="+define+ABX_BUILD_EDGE" ;;
    small) define="+define+ABX_BUILD_SMALL" ;;
  esac
  echo "== rdma $build: building"
  dir=$OUT/$build
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
      -j 2 --build-jobs 2 $define ${ABX_VFLAGS:-} -Idv/unit/rdma --top-module tb_rdma \
      --Mdir "$dir" -o tb_rdma $RTL $TB > "$dir.build.log" 2>&1; then
    echo "FAIL rdma $build: build failed, see $dir.build.log"
    failed=$((failed + 1))
    continue
  fi
  echo "== rdma $build: running"
  "$dir/tb_rdma" ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/rdma_$build.dat"} > "$dir.run.log" 2>&1
  status=$?
  grep -E "^(TEST|PASS|FAIL|ERROR|  )|rdma testbench|%Error|Assertion" "$dir.run.log" \
    | head -120
  summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$dir.run.log" | tail -1)
  if [ -z "$summary" ] || [ $status -ne 0 ]; then
    echo "FAIL rdma $build: simulation did not finish cleanly (status $status)"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$summary" | cut -d' ' -f1)
  f=$(echo "$summary" | cut -d' ' -f3)
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
