#!/usr/bin/env bash
# Line, branch and cover-point coverage of the RTL on the small build

set -u

usage() {
  cat <<'USAGE'
usage: dv/cov/run.sh [-j N] [-n] [-r] [-t] [-u DIR [-w FILE]] [-U DIR] [OUT_DIR]

  -j N     simulations and compile jobs at a time (default 2)
  -n       reuse the top-level testbench already built in OUT_DIR/top
  -r       report only, from the data already in OUT_DIR
  -t       run only the top-level tests into OUT_DIR and print their results
  -u DIR   take the top-level tests' data from DIR, a folder that -t filled
  -w FILE  with -u, wait for FILE before reading DIR (at most ABX_COV_WAIT s)
  -U DIR   take the unit testbenches' data from DIR, the folder of make test,
           where each unit's suite ran with ABX_COV_BUILD and left UNIT.log,
           UNIT.rc and UNIT/coverage; waits for each UNIT.rc (at most
           ABX_COV_WAIT s)

The top-level tests are the small list and the upset tests with 50 campaign
upsets, on one fault-injection testbench with the cover properties and coverage
instrumentation, so that make test and make coverage share one build and run.
The unit testbenches are shared the same way with -U.
USAGE
}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
jobs=2
report_only=0
top_only=0
top_dir=""
unit_dir=""
wait_file=""
reuse=()
while getopts "j:nrtu:U:w:h" opt; do
  case $opt in
    j) jobs=$OPTARG ;;
    n) reuse=(-r) ;;
    r) report_only=1 ;;
    t) top_only=1 ;;
    u) top_dir=$OPTARG ;;
    U) unit_dir=$OPTARG ;;
    w) wait_file=$OPTARG ;;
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

# Run the top-level tests with coverage into one folder: the small list and the upset
# tests on the fault-injection testbench, which also carries the cover properties
run_top() {
  local dir=$1
  rm -rf "$dir/data"
  mkdir -p "$dir/data"
  cat dv/tests/small.list dv/tests/fault_small.list > "$dir/top.list"
  ABX_COV_DIR=$dir/data ABX_JOBS=$jobs \
    ABX_VFLAGS="${ABX_VFLAGS:-} --coverage-line --coverage-user" \
    ABX_FAULT_FLAGS="$root/dv/tb/abx_tb_cover.sv" \
    dv/fault/campaign.sh "${reuse[@]}" -b small -n 50 -j "$jobs" -T 1800 -a "$dir/top.list" "$dir"
}

# Run only the top-level tests, for the suite of make test
if [ $top_only -eq 1 ]; then
  run_top "$out"
  exit $?
fi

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
  if [ -z "$top_dir" ]; then
    echo "coverage: top-level tests, small build"
    run_top "$out/top" > "$out/top.log" 2>&1
    status=$?
    grep -E '^\[ *[0-9]+/[0-9]+\]|^known failures|passed, .* failed$|^built in' "$out/top.log" |
      grep -v ' PASS ' | sed 's/^/  /'
    [ $status -eq 0 ] || failures+=("top-level tests failed, see $out/top.log")
  fi
  # Run the unit testbenches one at a time, each compiling with its own jobs, on the
  # small build instrumented and without C++ optimization
  if [ -z "$unit_dir" ]; then
    for unit in "${units[@]}"; do
      echo "coverage: unit $unit"
      ABX_COV_DIR=$data ABX_COV_BUILD=small ABX_JOBS=$jobs BUILDS=small CONFIGS=small \
        dv/unit/$unit/run.sh "$out/unit/$unit" > "$out/unit_$unit.log" 2>&1
      status=$?
      tail -n 1 "$out/unit_$unit.log" | sed 's/^/  /'
      [ $status -eq 0 ] || failures+=("unit $unit failed, see $out/unit_$unit.log")
    done
  fi
  echo "coverage: simulations took $((SECONDS - start)) s"
fi

# Take the top-level tests' data from the folder that make test filled, once they end
top=$out/top
if [ -n "$top_dir" ]; then
  if [ -n "$wait_file" ]; then
    echo "coverage: waiting for $wait_file"
    waited=0
    while [ ! -e "$wait_file" ] && [ "$waited" -lt "${ABX_COV_WAIT:-7200}" ]; do
      sleep 10
      waited=$((waited + 10))
    done
    [ -e "$wait_file" ] || failures+=("$wait_file did not appear within $waited s")
    echo "coverage: waited $waited s for the top-level tests"
  fi
  top=$(cd "$top_dir" 2> /dev/null && pwd) || {
    echo "coverage: FAIL no top-level test folder $top_dir"
    exit 1
  }
  echo "coverage: top-level tests from $top_dir"
  grep -E '^\[ *[0-9]+/[0-9]+\]|^known failures|passed, .* failed$|^built in' "$top/run.log" 2> /dev/null |
    grep -v ' PASS ' | sed 's/^/  /'
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$top/run.log" 2> /dev/null | tail -n 1)
  case $result in
    *", 0 failed") ;;
    *) failures+=("top-level tests failed or gave no result, see $top/run.log") ;;
  esac
fi
top_data=$top/data

# Take the unit testbenches' data from the suites of make test, once they end. A unit
# that failed there fails coverage too, so that the instrumented run hides no failure.
unit_data=()
if [ -n "$unit_dir" ]; then
  unit_dir=$(cd "$unit_dir" 2> /dev/null && pwd) || {
    echo "coverage: FAIL no unit test folder"
    exit 1
  }
  echo "coverage: unit testbenches from $unit_dir"
  waited=0
  for unit in "${units[@]}"; do
    while [ ! -e "$unit_dir/$unit.rc" ] && [ "$waited" -lt "${ABX_COV_WAIT:-7200}" ]; do
      sleep 10
      waited=$((waited + 10))
    done
    if [ ! -e "$unit_dir/$unit.rc" ]; then
      failures+=("unit $unit did not end within $waited s")
      continue
    fi
    result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$unit_dir/$unit.log" 2> /dev/null | tail -n 1)
    echo "  $unit: ${result:-no result line}"
    if [ "$(cat "$unit_dir/$unit.rc")" != 0 ] || [[ $result != *", 0 failed" ]]; then
      failures+=("unit $unit failed or gave no result, see $unit_dir/$unit.log")
    fi
    unit_data+=("$unit_dir/$unit/coverage")
  done
  echo "coverage: waited $waited s for the unit testbenches"
else
  unit_data=("$data")
fi

# Expect data from every top-level test that ran, except known failures that stopped
while read -r log; do
  tag=$(basename "$log" .log)
  name=${tag#*_}
  if [ ! -s "$top_data/$tag.dat" ]; then
    if grep -q "^$name " dv/tests/known_failures.list; then
      echo "coverage: no data from known failure $name"
    else
      failures+=("no coverage data from top-level test $tag")
    fi
  fi
done < <(ls "$top"/logs/*.log 2> /dev/null)
[ -n "$(ls "$top"/logs/*.log 2> /dev/null)" ] || failures+=("no top-level test ran")
data_files=()
for unit in "${units[@]}"; do
  found=0
  for folder in "${unit_data[@]}"; do
    for file in "$folder/${unit}_"*.dat; do
      [ -s "$file" ] || continue
      data_files+=("$file")
      found=1
    done
  done
  [ $found -eq 1 ] || failures+=("no coverage data from unit $unit")
done
for file in "$top_data"/*.dat; do
  [ -s "$file" ] && data_files+=("$file")
done

# Merge the data and annotate the sources
echo "coverage: merging ${#data_files[@]} data files"
if ! verilator_coverage --write "$out/merged.dat" "${data_files[@]}" > "$out/merge.log" 2>&1; then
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
