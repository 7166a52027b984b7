#!/usr/bin/env bash
# Unit testbench runner

set -u

usage() {
  cat <<'USAGE'
usage: dv/unit/run_unit.sh [options] OUT -- TOP FILE... [-- TOP FILE...]

Builds every testbench (TOP with its files and Verilator arguments) once per
build and runs it. A test is a PASS or FAIL line of a run. A testbench that
does not build, and a run that exits with an error, times out or does not
print its last line, counts as one more failure.

  -u UNIT    unit name, which begins the name of each coverage file
  -b BUILDS  builds, default "server edge small" (the BUILDS variable wins);
             "none" builds once without a build define
  -f ARG     Verilator argument for every testbench (repeatable)
  -w ARGS    warning arguments, default "-Wno-fatal -Wno-lint -Wno-style"
  -r ARGS    one run with these plusargs (repeatable), default one plain run
  -e REGEX   last line of a complete run, default "DONE TOP" or "N passed, N failed"
  -c CMD     a check command counted as one test before the testbenches
  -C FLAGS   C++ compiler flags of every build (ABX_UNIT_CFLAGS wins)
  -n PATTERN generated objects matching this make pattern compile without
             optimization (repeatable; needs --output-groups 0)
  -T SEC     wall-clock limit per run (default 1200)
  -L B=SEC   wall-clock limit per run of build B (repeatable)

ABX_VFLAGS adds Verilator arguments to every build, ABX_UNIT_PLUSARGS adds
plusargs to every run, and ABX_COV_DIR names a folder for the coverage data of
each run. ABX_COV_BUILD names one build that is instrumented for line and
cover-point coverage and compiled without C++ optimization, and whose runs leave
their data in ABX_COV_DIR or else OUT/coverage, so that make coverage can read
the data of a make test run. SEED sets the seed (default 1).
USAGE
}

unit=unit
builds_default="server edge small"
common=()
warnings="-Wno-fatal -Wno-lint -Wno-style"
runs=()
end_regex=""
checks=()
cflags=""
unoptimized=()
limit=1200
declare -A build_limit=()
while getopts "u:b:f:w:r:e:c:C:n:T:L:h" opt; do
  case $opt in
    u) unit=$OPTARG ;;
    b) builds_default=$OPTARG ;;
    f) common+=("$OPTARG") ;;
    w) warnings=$OPTARG ;;
    r) runs+=("$OPTARG") ;;
    e) end_regex=$OPTARG ;;
    c) checks+=("$OPTARG") ;;
    C) cflags=$OPTARG ;;
    n) unoptimized+=("$OPTARG") ;;
    T) limit=$OPTARG ;;
    L) build_limit[${OPTARG%%=*}]=${OPTARG#*=} ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ $# -lt 3 ] || [ "$2" != "--" ]; then
  usage
  echo "0 passed, 1 failed"
  exit 2
fi
out=$1
shift 2
[ ${#runs[@]} -gt 0 ] || runs=("")

seed=${SEED:-1}
jobs=${ABX_JOBS:-2}
builds=${BUILDS:-$builds_default}
cflags=${ABX_UNIT_CFLAGS:-$cflags}
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
cd "$root" || exit 1
cov_build=${ABX_COV_BUILD:-}
passed=0
failed=0

# Set cpu to the CPU seconds, user and system, of the finished children of this
# shell. The times builtin runs here and not in a subshell, which would report none.
children_cpu() {
  times > "$out/.times"
  cpu=$(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d", total }' "$out/.times")
}

# Split the arguments into testbenches at each --
tops=()
top_args=()
current=""
for arg in "$@"; do
  if [ "$arg" = "--" ]; then
    current=""
  elif [ -z "$current" ]; then
    current=$arg
    tops+=("$arg")
    top_args+=("")
  else
    top_args[${#tops[@]}-1]+=" $arg"
  fi
done

# Run the checks that stand beside the testbenches
for check in "${checks[@]}"; do
  echo "Checking: $check"
  if bash -c "$check"; then
    echo "PASS $check"
    passed=$((passed + 1))
  else
    echo "FAIL $check"
    failed=$((failed + 1))
  fi
done

# Checks of this unit that fail for a known reason, from lines "unit:UNIT NAME | REASON"
# of the known-failure list, where NAME is the text that follows FAIL up to the error count
known_names=()
known_total=0
if [ -f dv/tests/known_failures.list ]; then
  while IFS= read -r line; do
    case $line in
      "unit:$unit "*)
        entry=${line#"unit:$unit "}
        known_names+=("${entry%% | *}")
        ;;
    esac
  done < dv/tests/known_failures.list
fi

# Count the FAIL lines of a log that the known-failure list names
count_known() {
  local log=$1 name count=0
  for name in "${known_names[@]}"; do
    count=$((count + $(grep -c -F -x -e "FAIL $name" "$log") + $(grep -c -F -e "FAIL $name (" "$log")))
  done
  echo "$count"
}

# Build one testbench for one build, then run each of its runs
for build in $builds; do
  # Instrument the coverage build, and compile it without optimization because the
  # unit runs are short, so that one build serves make test and make coverage
  build_flags=()
  cov_dir=${ABX_COV_DIR:-}
  if [ "$build" = "$cov_build" ]; then
    build_flags=(--coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0
      -MAKEFLAGS OPT_GLOBAL=-O0)
    cov_dir=${ABX_COV_DIR:-$out/coverage}
    mkdir -p "$cov_dir"
  fi
  build_cflags=$cflags
  [ "$build" = "$cov_build" ] && build_cflags=-O0
  case $build in
    server | none) define=() ;;
    edge) define=(+define+ABX_BUILD_EDGE) ;;
    small) define=(+define+ABX_BUILD_SMALL) ;;
    *)
      echo "FAIL unknown build $build"
      failed=$((failed + 1))
      continue
      ;;
  esac
  for index in "${!tops[@]}"; do
    top=${tops[$index]}
    label=$top
    dir=$out/$top
    if [ "$build" != none ]; then
      label="$top ($build)"
      dir=$out/$build/$top
    fi
    mkdir -p "$dir"

    # Give make the objects to compile without optimization. The -O0 comes after
    # the flags of the build so that it wins, and these objects read the plain
    # header, because gcc rejects a precompiled header built at another level.
    makeflags=()
    if [ ${#unoptimized[@]} -gt 0 ]; then
      for pattern in "${unoptimized[@]}"; do
        printf '%s.o: private CPPFLAGS += -O0\n' "$pattern"
        printf '%s.o: private VK_PCH_I_FAST = -include V%s__pch.h\n' "$pattern" "$top"
        printf '%s.o: private VK_PCH_I_SLOW = -include V%s__pch.h\n' "$pattern" "$top"
      done > "$dir/unoptimized.mk"
      makeflags=(-MAKEFLAGS "-f $dir/unoptimized.mk")
    fi

    # Drop the data of an earlier run, so that a build that fails leaves none
    [ -n "$cov_dir" ] && rm -f "$cov_dir/${unit}_${build}_${top}_"*.dat
    echo "Building $label${build_flags:+ with coverage}"
    begin=$SECONDS
    children_cpu
    start_cpu=$cpu
    # shellcheck disable=SC2086
    if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
        -j "$jobs" --build-jobs "$jobs" $warnings "${define[@]}" "${common[@]}" \
        ${build_cflags:+-CFLAGS "$build_cflags"} "${makeflags[@]}" "${build_flags[@]}" ${ABX_VFLAGS:-} \
        --top-module "$top" -Mdir "$dir/obj" -o sim ${top_args[$index]} \
        > "$dir/build.log" 2>&1; then
      tail -n 30 "$dir/build.log"
      echo "FAIL $label does not build"
      failed=$((failed + 1))
      continue
    fi
    children_cpu
    echo "Built $label in $((SECONDS - begin)) s, $((cpu - start_cpu)) s of CPU"

    regex=${end_regex:-"^DONE $top\$|^[0-9]+ passed, [0-9]+ failed\$"}
    for run in "${!runs[@]}"; do
      log=$dir/run$run.log
      coverage=$cov_dir/${unit}_${build}_${top}_$run.dat
      run_limit=${build_limit[$build]:-$limit}
      echo "Running $label${runs[$run]:+ with ${runs[$run]}}, seed $seed"
      begin=$SECONDS
      children_cpu
      start_cpu=$cpu
      # shellcheck disable=SC2086
      timeout "$run_limit" stdbuf -oL -eL "$dir/obj/sim" ${runs[$run]} ${ABX_UNIT_PLUSARGS:-} +verilator+seed+$seed \
        +verilator+rand+reset+2 ${cov_dir:+"+verilator+coverage+file+$coverage"} > "$log" 2>&1
      status=$?
      children_cpu
      echo "Ran $label in $((SECONDS - begin)) s, $((cpu - start_cpu)) s of CPU"
      if [ "$build" = none ]; then
        grep -E '^(PASS|FAIL) ' "$log"
      else
        grep -E '^(PASS|FAIL) ' "$log" | sed "s/^\(PASS\|FAIL\) /\1 $build /"
      fi
      grep -m 20 -E '^ERROR|%Error|Assertion' "$log"
      known=$(count_known "$log")
      passed=$((passed + $(grep -c '^PASS ' "$log")))
      failed=$((failed + $(grep -c '^FAIL ' "$log") - known))
      known_total=$((known_total + known))
      [ "$known" -gt 0 ] && echo "known failures in $label: $known, listed in dv/tests/known_failures.list"
      if [ $status -ne 0 ] || ! grep -q -E "$regex" "$log"; then
        [ $status -eq 124 ] && echo "$label timed out after $run_limit s"
        echo "FAIL $label stopped early (exit status $status, see $log)"
        failed=$((failed + 1))
      fi
    done
  done
done

echo "known failures: $known_total"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
