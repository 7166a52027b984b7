#!/usr/bin/env bash
# Build and run the register block unit testbench on every build
#
# Usage: run.sh [build folder], default build/csr. The testbench runs once per
# build on a fixed seed and prints one PASS or FAIL line per test. A build that
# does not compile, or a run that stops before its DONE line, counts as a
# failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/csr}
seed=${SEED:-1}
builds=${BUILDS:-server edge small}
passed=0
failed=0

mkdir -p "$build"
build=$(cd "$build" && pwd)

rtl=(
  "$root/rtl/pkg/abx_cfg_pkg.sv"
  "$root/rtl/pkg/abx_pkg.sv"
  "$root/rtl/lib/abx_fifo.sv"
  "$root/rtl/csr/abx_csr_counter.sv"
  "$root/rtl/csr/abx_csr_log.sv"
  "$root/rtl/csr/abx_csr_queue.sv"
  "$root/rtl/csr/abx_csr.sv"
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
  echo "Building tb_csr ($b)"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j 2 --build-jobs 2 $define ${ABX_VFLAGS:-} \
      --top-module tb_csr -Mdir "$dir/obj" -o sim -I"$here" \
      "${rtl[@]}" "$here/tb_csr.sv" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL tb_csr ($b) does not build"
    failed=$((failed + 1))
    continue
  fi

  echo "Running tb_csr ($b)"
  timeout 1200 "$dir/obj/sim" +verilator+seed+$seed +verilator+rand+reset+2 \
    ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/csr_$b.dat"} > "$dir/run.log" 2>&1
  status=$?
  sed "s/^\(PASS\|FAIL\) /\1 $b /" "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS ' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$dir/run.log")))
  if [ $status -ne 0 ] || ! grep -q '^DONE tb_csr$' "$dir/run.log"; then
    echo "FAIL tb_csr ($b) stopped early (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
