#!/usr/bin/env bash
# Tile sequencer unit testbench, one run per test and seed
set -u
cd "$(dirname "$0")/../../.."

# Pick the runs, all of them unless TESTS names some tests, each with every seed
# (random) or with one seed (random:2)
runs=()
for entry in "random 1" "random 2" "random 3" "retry 4" "abort 5" "abort 6" \
    "ordered 7" "stress 8" "vector 9" "vector 10" "retry 11" "mx_full 12" \
    "perf_gemm 1" "perf_queue 1"; do
  read -r test seed <<< "$entry"
  if [ -n "${TESTS:-}" ] && ! tr ' ' '\n' <<< "$TESTS" | grep -qx -- "$test\|$test:$seed"; then
    continue
  fi
  runs+=(-r "+test=$test +seed=$seed")
done
if [ ${#runs[@]} -eq 0 ]; then
  echo "no sequencer test is named $TESTS"
  echo "0 passed, 1 failed"
  exit 1
fi

exec dv/unit/run_unit.sh -u seq -b "small server" -e '^(PASS|FAIL) tb_seq ' "${runs[@]}" \
  "${1:-build/unit/seq}" \
  -- tb_seq rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_prio_enc.sv \
  rtl/lib/abx_rr_arb.sv rtl/seq/abx_seq_pkg.sv rtl/seq/abx_seq_load.sv \
  rtl/seq/abx_seq_issue.sv rtl/seq/abx_seq.sv dv/unit/seq/tb_seq.sv
