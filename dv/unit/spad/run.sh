#!/usr/bin/env bash
# Build and run the scratchpad unit testbench
#
# Usage: run.sh [build folder], default build/unit/spad. The testbench is
# built once per build (small, edge, server) with Verilator, started from
# random register and RAM values on a fixed seed, and counted by its PASS and
# FAIL lines. A build that does not compile, does not finish or does not print
# its DONE line counts as one more failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/spad}
seed=${SEED:-1}
cycles=${CYCLES:-20000}
passed=0
failed=0

mkdir -p "$build"
build=$(cd "$build" && pwd)

sources="$root/rtl/pkg/abx_cfg_pkg.sv $root/rtl/pkg/abx_pkg.sv
  $root/rtl/lib/abx_secded_pkg.sv $root/rtl/lib/abx_secded_enc.sv
  $root/rtl/lib/abx_secded_dec.sv $root/rtl/lib/abx_ram_sp.sv
  $root/rtl/spad/abx_spad_pkg.sv $root/rtl/spad/abx_spad_enc.sv
  $root/rtl/spad/abx_spad_bank.sv $root/rtl/spad/abx_spad_arb.sv
  $root/rtl/spad/abx_spad_xbar.sv $root/rtl/spad/abx_spad_rsp.sv
  $root/rtl/spad/abx_spad_scrub.sv $root/rtl/spad/abx_spad_event.sv
  $root/rtl/spad/abx_spad.sv $here/tb_spad.sv"

for b in ${BUILDS:-small edge server}; do
  case $b in
    small) define=+define+ABX_BUILD_SMALL ;;
    edge) define=+define+ABX_BUILD_EDGE ;;
    *) define= ;;
  esac
  dir=$build/$b
  mkdir -p "$dir"
  echo "Building tb_spad ($b)"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --timescale 1ns/1ps -j 2 --build-jobs 2 $define ${ABX_VFLAGS:-} \
      --top-module tb_spad -Mdir "$dir/obj" -o sim $sources > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL tb_spad ($b) does not build"
    failed=$((failed + 1))
    continue
  fi

  echo "Running tb_spad ($b)"
  timeout 900 "$dir/obj/sim" +verilator+seed+$seed +verilator+rand+reset+2 \
    +cycles=$cycles ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/spad_$b.dat"} > "$dir/run.log" 2>&1
  status=$?
  cat "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS ' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$dir/run.log")))
  if [ $status -ne 0 ] || ! grep -q '^DONE tb_spad$' "$dir/run.log"; then
    echo "FAIL tb_spad ($b) stopped early (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
