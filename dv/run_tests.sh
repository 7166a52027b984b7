#!/usr/bin/env bash
# Build the top-level testbench for one build and run its test list

set -u

usage() {
  cat <<'USAGE'
usage: dv/run_tests.sh [options] BUILD

BUILD is small, wide, server or edge.

  -f FILE   RTL file list (default rtl/abx_BUILD.f)
  -o DIR    build folder (default build/tb/BUILD)
  -l FILE   test list (default dv/tests/BUILD.list)
  -k FILE   known failures (default dv/tests/known_failures.list)
  -r FILE   register header (default sw/include/abx_regs.h)
  -t NAME   run only this test of the list (repeatable)
  -p N      run N tests at a time (default 1)
  -T SEC    wall-clock limit per test (default 900)
  -n        skip the build and reuse the folder's binary

ABX_VFLAGS adds Verilator arguments to the build (a -MAKEFLAGS pair in it goes
to make), ABX_JOBS sets its compile jobs (default every core), ABX_OPT_FAST,
ABX_OPT_SLOW and ABX_OPT_GLOBAL set the C++ optimization of the design, of the
tests and run-once code, and of the Verilator runtime, ABX_COV_DIR names a
folder for each test's coverage data, ABX_HIER=1 builds the repeated cells as
hierarchical blocks (dv/tb/abx_tb.vlt), ABX_SERVER_LOCK names a lock file that
a server build holds, and ABX_BUILD_LOCK one that a small or edge build holds.
USAGE
}

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

filelist=""
outdir=""
testlist=""
known="dv/tests/known_failures.list"
header="sw/include/abx_regs.h"
only=()
parallel=1
limit=900
skip_build=0
jobs=${ABX_JOBS:-$(nproc)}
# Extra Verilator arguments, for example the fault-injection build
read -r -a extra_args <<< "${ABX_TB_EXTRA:-}"

while getopts "f:o:l:k:r:t:p:T:nh" opt; do
  case $opt in
    f) filelist=$OPTARG ;;
    o) outdir=$OPTARG ;;
    l) testlist=$OPTARG ;;
    k) known=$OPTARG ;;
    r) header=$OPTARG ;;
    t) only+=("$OPTARG") ;;
    p) parallel=$OPTARG ;;
    T) limit=$OPTARG ;;
    n) skip_build=1 ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [ $# -ne 1 ]; then
  usage
  exit 2
fi
build=$1

case $build in
  small) defines=(+define+ABX_BUILD_SMALL) ;;
  wide) defines=(+define+ABX_BUILD_WIDE) ;;
  server) defines=() ;;
  edge) defines=(+define+ABX_BUILD_EDGE) ;;
  *) echo "unknown build $build"; exit 2 ;;
esac
filelist=${filelist:-rtl/abx_$build.f}
outdir=${outdir:-build/tb/$build}
testlist=${testlist:-dv/tests/$build.list}

# Read the test list: name, then optional plusargs
names=()
args=()
if [ ! -f "$testlist" ]; then
  echo "test list $testlist not found"
  echo "0 passed, 1 failed"
  exit 1
fi
while read -r name rest; do
  case $name in ''|'#'*) continue ;; esac
  if [ ${#only[@]} -gt 0 ]; then
    keep=0
    for wanted in "${only[@]}"; do [ "$wanted" = "$name" ] && keep=1; done
    [ $keep -eq 1 ] || continue
  fi
  names+=("$name")
  args+=("$rest")
done < "$testlist"
total=${#names[@]}
if [ "$total" -eq 0 ]; then
  echo "no tests selected from $testlist"
  echo "0 passed, 1 failed"
  exit 1
fi

# Known failures: name and reason
declare -A known_reason=()
if [ -f "$known" ]; then
  while read -r name reason; do
    case $name in ''|'#'*) continue ;; esac
    known_reason[$name]=$reason
  done < "$known"
fi

mkdir -p "$outdir/gen" "$outdir/logs"
binary="$outdir/obj/abx_tb"

# Fail every test when the testbench cannot be built
fail_all() {
  local name unknown=0 known_count=0
  echo "$1"
  for name in "${names[@]}"; do
    if [ -n "${known_reason[$name]+x}" ]; then
      known_count=$((known_count + 1))
    else
      unknown=$((unknown + 1))
    fi
  done
  echo "known failures: $known_count"
  echo "0 passed, $unknown failed"
  [ "$unknown" -eq 0 ] && exit 0
  exit 1
}

# Move the files that hold only the tests' initial processes from the optimized
# list of the generated makefile to the unoptimized one. In the wide build they
# are about a quarter of the C++ but took more than half of its compile time at
# -O1, because each test is one large coroutine, and they run for a small share
# of the simulation time. Verilator's file groups are kept, and the tests get
# groups of their own.
slow_test_code() {
  local dir=$1 stem include count
  local classes="$dir/Vabx_tb_top_classes.mk"
  local moved=() groups=() kept=() fast
  fast=$(sed -n '/^VM_CLASSES_FAST += /,/^$/ s/^  \([A-Za-z0-9_]*\) \\$/\1/p' "$classes")
  for stem in $fast; do
    if [[ $stem == *_vm_classes_[0-9]* ]]; then
      # Take the test files out of a group
      groups+=("$stem")
      while read -r include; do
        if is_test_file "$dir/$include"; then
          moved+=("$include")
        else
          kept+=("$include")
        fi
      done < <(sed -n 's/^#include "\(.*\)"$/\1/p' "$dir/$stem.cpp")
    elif is_test_file "$dir/$stem.cpp"; then
      moved+=("$stem.cpp")
      sed -i "/^  $stem \\\\\$/d" "$classes"
    fi
  done
  # Share the other files among the optimized groups again, so that they stay even
  if [ ${#groups[@]} -gt 0 ]; then
    for stem in "${groups[@]}"; do echo "// Verilated -*- C++ -*-" > "$dir/$stem.cpp"; done
    spread_files "$dir" "${groups[*]}" "${kept[@]}"
  fi
  echo "compiling ${#moved[@]} test files without optimization"
  [ ${#moved[@]} -gt 0 ] || return 0
  if [ ${#groups[@]} -eq 0 ]; then
    for include in "${moved[@]}"; do
      sed -i "/^VM_CLASSES_SLOW += \\\\\$/a\\  ${include%.cpp} \\\\" "$classes"
    done
    return 0
  fi

  # Give the test files as many groups of their own as there are jobs
  rm -f "$dir"/Vabx_tb_top_tests_*.cpp
  groups=()
  for ((count = 0; count < jobs && count < ${#moved[@]}; count++)); do
    groups+=("Vabx_tb_top_tests_$count")
    echo "// Test processes" > "$dir/Vabx_tb_top_tests_$count.cpp"
    sed -i "/^VM_CLASSES_SLOW += \\\\\$/a\\  Vabx_tb_top_tests_$count \\\\" "$classes"
  done
  spread_files "$dir" "${groups[*]}" "${moved[@]}"
}

# Append the included files to the group files, largest first to the least loaded
spread_files() {
  local dir=$1 groups=$2 include
  shift 2
  for include in "$@"; do
    echo "$(stat -c %s "$dir/$include") $include"
  done | sort -rn | awk -v groups="$groups" -v dir="$dir" '
    BEGIN { count = split(groups, group, " ") }
    {
      best = 1
      for (g = 2; g <= count; g++) if (load[g] < load[best]) best = g
      load[best] += $1
      print "#include \"" $2 "\"" >> (dir "/" group[best] ".cpp")
    }'
}

# A generated file holds only tests when every function it defines is an initial
# process of the testbench
is_test_file() {
  local defined
  defined=$(grep -E '^[A-Za-z].*\) \{$' "$1")
  [ -n "$defined" ] && ! grep -q -v '___eval_initial__TOP__[A-Za-z0-9_]*__Vtiming__' <<< "$defined"
}

if [ $skip_build -eq 0 ]; then
  # Convert the register header into a package
  if [ ! -f "$header" ]; then
    fail_all "register header $header not found"
  fi
  echo "converting $header"
  {
    echo "// Register constants converted from the C register header"
    echo "package abx_tb_regs_pkg;"
    sed -n -E 's/^[[:space:]]*#[[:space:]]*define[[:space:]]+([A-Za-z_][A-Za-z0-9_]*)[[:space:]]+(.+)$/\1 \2/p' "$header" |
      sed -E 's#/\*.*\*/##; s#//.*$##; s/[[:space:]]+$//' |
      grep -Ev '^[A-Za-z0-9_]+ *$' |
      grep -Ev '^[A-Za-z0-9_]+ .*["{]' |
      sed -E 's/\((u?int(8|16|32|64)_t)\)//g' |
      sed -E 's/\b0[xX]([0-9a-fA-F]+)[uUlL]*\b/64'"'"'h\1/g; s/\b([0-9]+)[uUlL]+\b/\1/g' |
      sed -E 's/^([A-Za-z0-9_]+) (.*)$/  localparam longint unsigned \1 = \2;/'
    echo "endpackage"
  } > "$outdir/gen/abx_tb_regs_pkg.sv"

  # Pick up the reference model when it is in the tree
  model_define=()
  model_sources=()
  if [ -f dv/model/abx_model_pkg.sv ]; then
    model_define=(+define+ABX_TB_MODEL)
    model_sources=(dv/model/abx_model_pkg.sv)
    for source in dv/model/abx_model*.c; do [ -f "$source" ] && model_sources+=("$root/$source"); done
  else
    echo "reference model not found, tests that need it will fail"
  fi

  if [ ! -f "$filelist" ]; then
    fail_all "RTL file list $filelist not found"
  fi
  # Split the generated C++ into functions and files that compile in parallel, and
  # optimize only the code that runs every cycle. X values are left to the
  # +verilator+rand+reset plusarg so that tests can start from random state.
  speed_flags="--output-split ${ABX_SPLIT:-5000} --output-split-cfuncs ${ABX_SPLIT_FUNCS:-1000}"
  speed_flags+=" --x-assign unique --x-initial unique"
  make_vars=("OPT_FAST=${ABX_OPT_FAST:--O1}" "OPT_SLOW=${ABX_OPT_SLOW:--O0}"
    "OPT_GLOBAL=${ABX_OPT_GLOBAL:--O2}")
  # Hand the -MAKEFLAGS of ABX_VFLAGS to make, which this script runs itself
  vflags=()
  read -r -a words <<< "${ABX_VFLAGS:-}"
  for ((i = 0; i < ${#words[@]}; i++)); do
    if [ "${words[$i]}" = -MAKEFLAGS ] && [ $((i + 1)) -lt ${#words[@]} ]; then
      i=$((i + 1))
      make_vars+=("${words[$i]}")
    else
      vflags+=("${words[$i]}")
    fi
  done
  # Verilate the repeated cells as hierarchical blocks (dv/tb/abx_tb.vlt) only when
  # ABX_HIER=1 asks for it, because its parallel make can enter a block's folder
  # before the block's makefile exists ("No targets"). The fault-injection build
  # reaches their registers by name, so it always stays flat.
  hier_args=()
  [ "${ABX_HIER:-0}" = 1 ] && hier_args=(--hierarchical dv/tb/abx_tb.vlt)
  [[ " ${extra_args[*]} " == *" +define+ABX_TB_FAULT "* ]] && hier_args=()
  # Build the server testbench under a lock when asked, because two of its builds
  # side by side can exhaust a shared machine's memory. The small and edge builds can
  # take turns under a lock of their own.
  lock_file=""
  [ "$build" = server ] && lock_file=${ABX_SERVER_LOCK:-}
  [ "$build" != server ] && lock_file=${ABX_BUILD_LOCK:-}
  if [ -n "$lock_file" ]; then
    exec {lock_fd}> "$lock_file"
    flock "$lock_fd"
  fi
  echo "building $build testbench from $filelist into $outdir"
  start=$(date +%s)
  # Verilate, then compile the model. The testbench is behavioural code outside
  # the RTL lint rules, so its lint and style warnings are off here; the lint
  # target covers the RTL.
  mode=(--cc --exe --main --timing)
  make_flags=()
  if [ ${#hier_args[@]} -gt 0 ]; then
    mode=(--binary --timing)
    for var in "${make_vars[@]}"; do make_flags+=(-MAKEFLAGS "$var"); done
  fi
  status=0
  verilator "${mode[@]}" --assert -j "$jobs" --build-jobs "$jobs" \
    $speed_flags "${vflags[@]}" "${make_flags[@]}" \
    -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    --top-module abx_tb_top -Mdir "$outdir/obj" -o abx_tb \
    -CFLAGS "-I$root/dv/model" \
    +incdir+dv/tb "${defines[@]}" "${model_define[@]}" "${extra_args[@]}" \
    "${hier_args[@]}" "$outdir/gen/abx_tb_regs_pkg.sv" -f "$filelist" \
    dv/tb/abx_tb_cfg_pkg.sv "${model_sources[@]}" dv/tb/abx_tb_pkg.sv \
    dv/tb/abx_axil_if.sv dv/tb/abx_tb_irq_if.sv dv/tb/abx_axi_mem.sv dv/tb/abx_tb_axi_mgr.sv \
    dv/tb/abx_tb_top.sv > "$outdir/build.log" 2>&1 || status=1
  if [ $status -eq 0 ] && [ ${#hier_args[@]} -eq 0 ]; then
    slow_test_code "$outdir/obj" 2>> "$outdir/build.log" &&
      make -C "$outdir/obj" -f Vabx_tb_top.mk -j "$jobs" "${make_vars[@]}" \
        >> "$outdir/build.log" 2>&1 || status=1
  fi
  [ -n "$lock_file" ] && exec {lock_fd}>&-
  if [ $status -ne 0 ]; then
    grep -m 10 -E '%Error|error:' "$outdir/build.log"
    fail_all "testbench build failed, see $outdir/build.log"
  fi
  # Count the CPU time of the build, which is nearly all that this shell has waited for
  times > "$outdir/build.times"
  echo "built in $(( $(date +%s) - start )) s, $(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d", total }' "$outdir/build.times") s of CPU"
fi
if [ ! -x "$binary" ]; then
  fail_all "no testbench binary at $binary"
fi

# Run one test and leave its verdict in a file
run_one() {
  local index=$1 name=$2 plusargs=$3
  local tag
  tag=$(printf '%03d_%s' "$index" "$name")
  local log="$outdir/logs/$tag.log" verdict="$outdir/logs/$tag.verdict"
  local start status line reason
  start=$(date +%s)
  # Buffer the output by line, so that a stopped test keeps its progress lines
  # shellcheck disable=SC2086
  timeout "$limit" stdbuf -oL -eL "$binary" +TEST="$name" $plusargs \
    ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/$tag.dat"} > "$log" 2>&1
  status=$?
  line=$(grep -m 1 -E "^TEST $name (PASS|FAIL)" "$log")
  if [ "$line" = "TEST $name PASS" ] && [ $status -eq 0 ]; then
    reason=""
  elif [ -n "$line" ] && [ "${line#TEST $name FAIL}" != "$line" ]; then
    reason=${line#TEST $name FAIL: }
  elif [ $status -eq 124 ]; then
    reason="timed out after $limit s"
  else
    reason="no verdict, exit code $status: $(grep -m 1 -E '%Error|Assertion|ERROR' "$log")"
  fi
  printf '%s\t%s\t%s\n' "$name" "$(( $(date +%s) - start ))" "$reason" > "$verdict"
}

passed=0
failed=0
expected=0
expected_names=()
declare -A reported=()

# Print and count one finished test
report() {
  local index=$1 name=${names[$1]} verdict seconds reason note
  verdict="$outdir/logs/$(printf '%03d_%s' "$index" "$name").verdict"
  if [ ! -f "$verdict" ]; then
    seconds=0
    reason="did not run"
  else
    IFS=$'\t' read -r _ seconds reason < "$verdict"
  fi
  reported[$index]=1
  # Show the figures a test measured
  grep -h -o 'perf: .*' "$outdir/logs/$(printf '%03d_%s' "$index" "$name").log" 2> /dev/null |
    sed 's/^/      /'
  if [ -z "$reason" ]; then
    passed=$((passed + 1))
    note=""
    [ -n "${known_reason[$name]+x}" ] && note=" (listed as a known failure, now passes)"
    printf '[%2d/%d] %-28s PASS %5s s%s\n' $((index + 1)) "$total" "$name" "$seconds" "$note"
  elif [ -n "${known_reason[$name]+x}" ]; then
    expected=$((expected + 1))
    expected_names+=("$name")
    printf '[%2d/%d] %-28s KNOWN FAILURE %5s s: %s (%s)\n' $((index + 1)) "$total" "$name" \
      "$seconds" "$reason" "${known_reason[$name]}"
  else
    failed=$((failed + 1))
    printf '[%2d/%d] %-28s FAIL %5s s: %s\n' $((index + 1)) "$total" "$name" "$seconds" "$reason"
  fi
}

# Report every launched test whose verdict is in
report_finished() {
  local index
  for index in "${!names[@]}"; do
    [ "$index" -lt "$launched" ] || break
    [ -n "${reported[$index]+x}" ] && continue
    [ -f "$outdir/logs/$(printf '%03d_%s' "$index" "${names[$index]}").verdict" ] && report "$index"
  done
}

rm -f "$outdir"/logs/*.verdict "$outdir"/logs/*.log
echo "running $total tests from $testlist"
running=0
launched=0
for index in "${!names[@]}"; do
  run_one "$index" "${names[$index]}" "${args[$index]}" &
  launched=$((index + 1))
  running=$((running + 1))
  if [ "$running" -ge "$parallel" ]; then
    wait -n
    running=$((running - 1))
    report_finished
  fi
done
wait
report_finished
for index in "${!names[@]}"; do
  [ -n "${reported[$index]+x}" ] || report "$index"
done

echo "known failures: $expected${expected_names[*]:+ (${expected_names[*]})}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
