#!/usr/bin/env bash
# Build and run the ring unit testbench on every build
#
# Usage: run.sh [build folder], default build/ring. The testbench runs once per
# build on a fixed seed, and its PASS and FAIL lines are counted. A build that
# does not compile, or a run that stops before its DONE line, counts as a
# failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/ring}
seed=${SEED:-1}
builds=${BUILDS:-server edge small}
passed=0
failed=0

mkdir -p "$build"
build=$(cd "$build" && pwd)

# Name the sources relative to the tree, because Verilator writes each source path
# into the generated C++ and a path that differs per copy defeats the compiler cache
cd "$root" || exit 1

rtl=(
  "rtl/pkg/abx_cfg_pkg.sv"
  "rtl/pkg/abx_pkg.sv"
  "rtl/lib/abx_prio_enc.sv"
  "rtl/lib/abx_onehot_to_idx.sv"
  "rtl/lib/abx_rr_arb.sv"
  "rtl/lib/abx_ram_1r1w.sv"
  "rtl/ring/abx_ring_cmd_check.sv"
  "rtl/ring/abx_ring_poll.sv"
  "rtl/ring/abx_ring_accept.sv"
  "rtl/ring/abx_ring_walk.sv"
  "rtl/ring/abx_ring_rows.sv"
  "rtl/ring/abx_ring_disp.sv"
  "rtl/ring/abx_ring.sv"
)

for b in $builds; do
  case $b in
    server) define="" ;;
    edge) define="+define+ABX_BUILD_EDGE" ;;
    small) define="+define+ABX_BUILD_SMALL" ;;
    *) echo "FAIL unknown build $b"; failed=$((failed + 1)); continue ;;
  esac
  dir=$build/$b
  mkdir -p "$dir"
  echo "Building tb_ring ($b)"
  # The testbench mixes int arithmetic with sized fields, drives a few signals from
  # both the port models and the test tasks, and leaves package constants unused,
  # so those warnings are off for the build. The RTL is linted on its own.
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wall -Wno-WIDTH -Wno-UNUSEDSIGNAL -Wno-BLKSEQ \
      -Wno-MULTIDRIVEN -Wno-UNUSEDPARAM \
      --x-assign unique --x-initial unique -j 2 --build-jobs 2 $define ${ABX_VFLAGS:-} \
      --top-module tb_ring -Mdir "$dir/obj" -o sim -Idv/unit/ring \
      "${rtl[@]}" "dv/unit/ring/tb_ring.sv" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL tb_ring ($b) does not build"
    failed=$((failed + 1))
    continue
  fi

  echo "Running tb_ring ($b)"
  timeout 1200 "$dir/obj/sim" +verilator+seed+$seed +verilator+rand+reset+2 \
    ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/ring_$b.dat"} > "$dir/run.log" 2>&1
  status=$?
  sed "s/^\(PASS\|FAIL\) /\1 $b /" "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS ' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$dir/run.log")))
  if [ $status -ne 0 ] || ! grep -q '^DONE tb_ring$' "$dir/run.log"; then
    echo "FAIL tb_ring ($b) stopped early (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
