#!/usr/bin/env bash
# Build and run the accumulator unit testbench on every build
#
# Usage: run.sh [build folder], default build/acc. The testbench checks the
# block sum conversion and the whole unit against FP32 routines of the
# reference model through DPI. A build that does not compile or a run that
# does not print its DONE line counts as one more failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/acc}
seed=${SEED:-1}
passed=0
failed=0

mkdir -p "$build"
build=$(cd "$build" && pwd)

# Name sources relative to the tree, because Verilator writes each path into the generated
# C++ and absolute paths keep copies of the tree from sharing a compiler cache
cd "$root"
sources=(
  rtl/pkg/abx_cfg_pkg.sv
  rtl/pkg/abx_pkg.sv
  rtl/lib/abx_fifo.sv
  rtl/lib/abx_pipe.sv
  rtl/acc/abx_acc_fp_pkg.sv
  rtl/acc/abx_acc_pkg.sv
  rtl/lib/abx_vote.sv
  rtl/acc/abx_acc_fp_add.sv
  rtl/acc/abx_acc_cvt.sv
  rtl/acc/abx_acc_stash.sv
  rtl/acc/abx_acc_lane.sv
  rtl/acc/abx_acc.sv
  dv/unit/acc/tb_acc.sv
)
csources=(
  dv/model/abx_model.c
)

for config in ${CONFIGS:-small edge server}; do
  case $config in
    small) define=+define+ABX_BUILD_SMALL ;;
    edge) define=+define+ABX_BUILD_EDGE ;;
    *) define= ;;
  esac
  dir=$build/$config
  mkdir -p "$dir"
  echo "Building tb_acc ($config)"
  # Build without C++ optimization unless asked, because the test program becomes one
  # coroutine of about 200,000 lines that gcc takes over an hour to optimize
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j 2 --build-jobs 2 $define ${ABX_VFLAGS:-} \
      -CFLAGS "${ABX_UNIT_CFLAGS:--O0} -I$root/dv/model" -Idv/unit/acc --top-module tb_acc -Mdir "$dir/obj" -o sim \
      "${sources[@]}" "${csources[@]}" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL tb_acc ($config) does not build"
    failed=$((failed + 1))
    continue
  fi

  echo "Running tb_acc ($config), seed $seed"
  # Give the server configuration a guard of hours, because without C++ optimization its
  # run lasts far longer than the others; it runs in make long
  limit=1200
  [ "$config" = server ] && limit=14400
  # shellcheck disable=SC2086
  timeout "$limit" "$dir/obj/sim" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 ${ABX_UNIT_PLUSARGS:-} \
      ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/acc_$config.dat"} > "$dir/run.log" 2>&1
  status=$?
  sed "s/^\(PASS\|FAIL\) /\1 $config /" "$dir/run.log" | grep -v '^ERROR' | head -n 200
  grep -m 20 '^ERROR\|%Error\|Assertion' "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS ' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$dir/run.log")))
  if [ $status -ne 0 ] || ! grep -q '^DONE tb_acc$' "$dir/run.log"; then
    echo "FAIL tb_acc ($config) stopped early (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
