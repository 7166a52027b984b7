#!/usr/bin/env bash
# Build and run the post-processing unit testbench on every build
#
# Usage: run.sh [build folder], default build/post. The testbench checks the
# FP32 adder and multiplier and the whole unit against the reference model
# through DPI. A build that does not compile or a run that does not print its
# DONE line counts as one more failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/post}
seed=${SEED:-1}
passed=0
failed=0

mkdir -p "$build"
build=$(cd "$build" && pwd)

# Name the sources relative to the tree, because Verilator writes each source path
# into the generated C++ and a path that differs per copy defeats the compiler cache
cd "$root" || exit 1

sources=(
  "rtl/pkg/abx_cfg_pkg.sv"
  "rtl/pkg/abx_pkg.sv"
  "rtl/lib/abx_fifo.sv"
  "rtl/lib/abx_pipe.sv"
  "rtl/lib/abx_vote.sv"
  "rtl/acc/abx_acc_fp_pkg.sv"
  "rtl/acc/abx_acc_fp_add.sv"
  "rtl/post/abx_post_fp_mul.sv"
  "rtl/post/abx_post_lane.sv"
  "rtl/post/abx_post.sv"
  "dv/unit/post/tb_post.sv"
)
csources=(
  "dv/model/abx_model.c"
  "dv/unit/post/post_ref.c"
)

for config in ${CONFIGS:-small edge server}; do
  case $config in
    small) define=+define+ABX_BUILD_SMALL ;;
    edge) define=+define+ABX_BUILD_EDGE ;;
    *) define= ;;
  esac
  dir=$build/$config
  mkdir -p "$dir"
  echo "Building tb_post ($config)"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j 2 --build-jobs 2 $define ${ABX_VFLAGS:-} \
      -CFLAGS "${ABX_UNIT_CFLAGS:--O1} -I$root/dv/model" --top-module tb_post -Mdir "$dir/obj" -o sim \
      "${sources[@]}" "${csources[@]}" > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL tb_post ($config) does not build"
    failed=$((failed + 1))
    continue
  fi

  echo "Running tb_post ($config), seed $seed"
  timeout 1200 "$dir/obj/sim" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 \
      ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/post_$config.dat"} > "$dir/run.log" 2>&1
  status=$?
  sed "s/^\(PASS\|FAIL\) /\1 $config /" "$dir/run.log" | grep -v '^ERROR' | head -n 60
  grep -m 20 '^ERROR\|%Error\|Assertion' "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS ' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$dir/run.log")))
  if [ $status -ne 0 ] || ! grep -q '^DONE tb_post$' "$dir/run.log"; then
    echo "FAIL tb_post ($config) stopped early (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
