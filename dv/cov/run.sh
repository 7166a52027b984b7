#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL on the small build

set -u

usage() {
  cat <<'USAGE'
usage: dv/cov/run.sh [-j N] [-n] [-r] [OUT_DIR]

  -j N   simulations and compile jobs at a time (default 2)
  -n     reuse the top-level testbench already built in OUT_DIR/top
  -r     report only, from the data already in OUT_DIR
USAGE
}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
jobs=2
report_only=0
reuse=()
while getopts "j:nrh" opt; do
  case $opt in
    j) jobs=$OPTARG ;;
    n) reuse=(-r) ;;
    r) report_only=1 ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
out=${1:-build/coverage}
mkdir -p "$out"
out=$(cd "$out" && pwd)
data=$out/data
units=(lib seq rdma wdma spad acc post ring feed array csr ras)
start=$SECONDS
failures=()

# Stop when a tool is missing, because a check that cannot run fails
for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "coverage: FAIL $tool not found"
    exit 1
  fi
done

if [ $report_only -eq 0 ]; then
  rm -rf "$data"
  mkdir -p "$data"
  export ABX_COV_DIR=$data ABX_JOBS=$jobs BUILDS=small CONFIGS=small
  export ABX_VFLAGS="${ABX_VFLAGS:-} --coverage-line --coverage-user"

  # Run the small top-level list and the upset tests on the fault-injection testbench,
  # which also carries the cover properties
  echo "coverage: top-level tests, small build"
  cat dv/tests/small.list dv/tests/fault_small.list > "$out/top.list"
  ABX_FAULT_FLAGS="$root/dv/tb/abx_tb_cover.sv" \
    dv/fault/campaign.sh "${reuse[@]}" -b small -n 50 -j "$jobs" -T 1800 -a "$out/top.list" \
    "$out/top" > "$out/top.log" 2>&1
  status=$?
  grep -E '^\[ *[0-9]+/[0-9]+\]|^known failures|passed, .* failed$|^built in' "$out/top.log" |
    grep -v ' PASS ' | sed 's/^/  /'
  [ $status -eq 0 ] || failures+=("top-level tests failed, see $out/top.log")

  # Run the unit testbenches one at a time, each compiling with its own jobs. Their
  # runs are short, so unoptimized C++ saves more build time than it costs.
  export ABX_VFLAGS="$ABX_VFLAGS -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"
  export ABX_UNIT_CFLAGS=-O0
  for unit in "${units[@]}"; do
    echo "coverage: unit $unit"
    dv/unit/$unit/run.sh "$out/unit/$unit" > "$out/unit_$unit.log" 2>&1
    status=$?
    tail -n 1 "$out/unit_$unit.log" | sed 's/^/  /'
    [ $status -eq 0 ] || failures+=("unit $unit failed, see $out/unit_$unit.log")
  done
  echo "coverage: simulations took $((SECONDS - start)) s"
fi

# Expect data from every top-level test that ran, except known failures that stopped
while read -r log; do
  tag=$(basename "$log" .log)
  name=${tag#*_}
  if [ ! -s "$data/$tag.dat" ]; then
    if grep -q "^$name " dv/tests/known_failures.list; then
      echo "coverage: no data from known failure $name"
    else
      failures+=("no coverage data from top-level test $tag")
    fi
  fi
done < <(ls "$out"/top/logs/*.log 2> /dev/null)
[ -n "$(ls "$out"/top/logs/*.log 2> /dev/null)" ] || failures+=("no top-level test ran")
for unit in "${units[@]}"; do
  ls "$data/${unit}_"*.dat > /dev/null 2>&1 || failures+=("no coverage data from unit $unit")
done

# Merge the data and annotate the sources
echo "coverage: merging $(ls "$data" | wc -l) data files"
if ! verilator_coverage --write "$out/merged.dat" "$data"/*.dat > "$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: FAIL merge failed"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" 2>&1 || failures+=("annotation failed, see $out/annotate.log")

python3 dv/cov/report.py --root "$root" --missed "$out/missed.txt" "$out/merged.dat" |
  tee "$out/report.txt"
status=${PIPESTATUS[0]}
for failure in "${failures[@]}"; do
  echo "coverage: FAIL $failure"
done
echo "coverage: finished in $((SECONDS - start)) s"
if [ $status -eq 0 ] && [ ${#failures[@]} -eq 0 ]; then
  echo "coverage: PASS"
  exit 0
fi
exit 1
