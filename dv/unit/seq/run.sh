#!/usr/bin/env bash
# Tile sequencer unit tests on the small and server builds, or on the builds
# that BUILDS names; TESTS picks entries by test name
set -u
cd "$(dirname "$0")/../../.."
out=${1:-build/seq}
mkdir -p "$out"

sources=(
  rtl/pkg/abx_cfg_pkg.sv
  rtl/pkg/abx_pkg.sv
  rtl/lib/abx_prio_enc.sv
  rtl/lib/abx_rr_arb.sv
  rtl/seq/abx_seq_pkg.sv
  rtl/seq/abx_seq_load.sv
  rtl/seq/abx_seq_issue.sv
  rtl/seq/abx_seq.sv
  dv/unit/seq/tb_seq.sv
)

tests=(
  "random 1" "random 2" "random 3" "retry 4" "abort 5" "abort 6"
  "ordered 7" "stress 8" "vector 9" "vector 10" "retry 11" "mx_full 12" "perf_gemm 1"
  "perf_queue 1"
)
if [ -n "${TESTS:-}" ]; then
  chosen=()
  for entry in "${tests[@]}"; do
    for name in $TESTS; do
      [ "${entry%% *}" = "$name" ] && chosen+=("$entry")
    done
  done
  if [ ${#chosen[@]} -eq 0 ]; then
    echo "no test of tb_seq matches TESTS=$TESTS"
    echo "0 passed, 1 failed"
    exit 1
  fi
  tests=("${chosen[@]}")
fi

passed=0
failed=0
for build in ${BUILDS:-small server}; do
  define=""
  [ "$build" = small ] && define="+define+ABX_BUILD_SMALL"
  dir="$out/$build"
  echo "build: $build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 --build-jobs 2 \
      $define ${ABX_VFLAGS:-} --top-module tb_seq -Mdir "$dir" -o tb_seq "${sources[@]}" > "$dir.build.log" 2>&1; then
    echo "FAIL build $build (see $dir.build.log)"
    failed=$((failed + ${#tests[@]}))
    continue
  fi
  for entry in "${tests[@]}"; do
    set -- $entry
    log="$dir/$1_$2.log"
    echo "run: $build $1 seed $2"
    timeout 1200 "$dir/tb_seq" +test="$1" +seed="$2" \
      ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/seq_${build}_$1_$2.dat"} > "$log" 2>&1
    if grep -q "^PASS tb_seq" "$log"; then
      passed=$((passed + 1))
      grep "^tb_seq: array\|^tb_seq: feeder\|inside its band\|^PASS" "$log"
    else
      failed=$((failed + 1))
      echo "FAIL $build $1 seed $2 (see $log)"
      grep -m 5 "ERROR\|FAIL\|Assertion\|%Error" "$log"
    fi
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
