#!/usr/bin/env bash
# Run the mutant table against its tests

set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
table=dv/mutants/mutants.tsv
known_units="csr ras ring cmpl seq rdma wdma spad feed array acc post"
parallel=1
limit=1800
baseline_run=1
check_only=0
outdir=build/mutants
ids=()

usage() {
  cat <<'USAGE'
usage: dv/mutants/run.sh [-j N] [-T SEC] [-i ID]... [-o DIR] [-B] [-c] [UNIT...]

  -j N    mutants run at a time (default 1)
  -T SEC  wall-clock limit of one test command (default 1800)
  -i ID   run only this row (repeatable)
  -o DIR  build folder (default build/mutants)
  -B      skip the unmutated runs, for a rerun right after they passed
  -c      only check that every row's line is found in the tree
  UNIT    run only the rows of these units (default every unit)

Every row is applied to its own copy of the tree under the build folder, never
to the tree itself. Each test command first runs unmutated, and a row whose test
fails there gets no verdict. A mutant is killed when its test fails, a cycle
watchdog included. A build failure or a wall-clock time-out is no kill. A
passed mutant is a killed one, or a survivor that the table waives. A copy's
build folder is deleted when its test ends, unless MUTANT_KEEP_BUILDS is set.
USAGE
}

while getopts "j:T:i:o:Bch" opt; do
  case $opt in
    j) parallel=$OPTARG ;;
    T) limit=$OPTARG ;;
    i) ids+=("$OPTARG") ;;
    o) outdir=$OPTARG ;;
    B) baseline_run=0 ;;
    c) check_only=1 ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
units=("$@")

if [ ! -f "$table" ]; then
  echo "mutant table $table not found"
  echo "0 passed, 1 failed"
  exit 1
fi
for unit in "${units[@]}"; do
  if ! grep -qw -- "$unit" <<< "$known_units"; then
    echo "unknown unit $unit"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$outdir"
outdir=$(cd "$outdir" && pwd)

# Keep each build of the top-level testbench to two compile jobs
export ABX_JOBS=${ABX_JOBS:-2}

# Compile each generated C++ file on its own, so that with a compiler cache a row
# recompiles only the files that its line changes. Verilator otherwise joins them
# into one file per compile job, and a one-line change rebuilds half a testbench.
export ABX_VFLAGS="${ABX_VFLAGS:-} --output-groups 0"

# Set the C++ optimisation of every testbench build, for example -O0 for rows
# whose test is short. Keep it when a mutant can hang, because only the
# testbench's cycle watchdog turns a hang into a kill.
if [ -n "${MUTANT_CXXFLAGS:-}" ]; then
  export CXXFLAGS=$MUTANT_CXXFLAGS
  export ABX_UNIT_CFLAGS=$MUTANT_CXXFLAGS
fi

# Read the selected rows
rows=()
waivers=0
while IFS= read -r row; do
  IFS=$'\t' read -r id unit _ _ _ _ _ _ _ waiver <<< "$row"
  [ -n "$waiver" ] && waivers=$((waivers + 1))
  if [ ${#units[@]} -gt 0 ] && ! printf '%s\n' "${units[@]}" | grep -qx -- "$unit"; then
    continue
  fi
  if [ ${#ids[@]} -gt 0 ] && ! printf '%s\n' "${ids[@]}" | grep -qx -- "$id"; then
    continue
  fi
  rows+=("$row")
done < <(grep -E '^m[0-9]+'$'\t' "$table")
if [ "$waivers" -gt 2 ]; then
  echo "the table waives $waivers survivors, at most two are allowed"
  echo "0 passed, 1 failed"
  exit 1
fi
total=${#rows[@]}
if [ "$total" -eq 0 ]; then
  echo "no mutants selected from $table"
  echo "0 passed, 0 failed"
  exit 0
fi

# Order the rows: the testbenches whose rows ran longest in the recorded verdicts
# first, then the others in table order
slow_first=(post acc ring)
testbench_of() {
  if [[ $1 =~ dv/unit/([a-z]+)/run\.sh ]]; then
    echo "${BASH_REMATCH[1]}"
  else
    echo "${1##* }"
  fi
}
ordered=()
for bench in "${slow_first[@]}" ""; do
  for row in "${rows[@]}"; do
    row_bench=$(testbench_of "$(cut -f9 <<< "$row")")
    if [ -n "$bench" ]; then
      [ "$row_bench" = "$bench" ] && ordered+=("$row")
    elif ! printf '%s\n' "${slow_first[@]}" | grep -qx -- "$row_bench"; then
      ordered+=("$row")
    fi
  done
done
rows=("${ordered[@]}")

# Copy the tree without build products or history
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# CPU seconds, user and system, of the finished children of a shell, from the
# output of its times builtin
cpu_seconds() {
  awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d", total }' "$1"
}

# Run a test command in a copy, leaving its log, exit status and CPU seconds. The
# command runs in a subshell of its own, so that its times hold only the test.
run_test() {
  local dir=$1 command=$2
  (
    cd "$dir" && timeout --kill-after=30 "$limit" bash -c "$command"
    status=$?
    times > "$dir.times"
    exit $status
  ) > "$dir.log" 2>&1
  echo $? > "$dir.status.part"
  cpu_seconds "$dir.times" > "$dir.cpu"

  # Drop the copy's build products to keep a whole run within a few GB of disk
  # (MUTANT_KEEP_BUILDS=1 keeps them). Ccache still holds the objects.
  [ -n "${MUTANT_KEEP_BUILDS:-}" ] || rm -rf "$dir/build"
  mv "$dir.status.part" "$dir.status"
}

# Sort a finished run into a verdict: PASS, FAIL, NO-BUILD, TIMEOUT or NO-VERDICT.
# A make target prints no count, so its exit status alone decides.
verdict_of() {
  local dir=$1 command=$2 status summary
  status=$(cat "$dir.status")
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "TIMEOUT"
  elif grep -qE 'does not build|build failed|FAIL build |^build of .* failed' "$dir.log"; then
    echo "NO-BUILD"
  elif grep -qE 'timed out after|exit status 124' "$dir.log"; then
    echo "TIMEOUT"
  elif [ "$status" -ne 0 ]; then
    echo "FAIL"
  elif [ "${command%% *}" = make ]; then
    echo "PASS"
  else
    summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir.log" | tail -n 1)
    if [ -n "$summary" ] && [ "${summary%% *}" -gt 0 ] && [ "${summary#*, }" = "0 failed" ]; then
      echo "PASS"
    else
      echo "NO-VERDICT"
    fi
  fi
}

# Apply one row to its copy: the exact old text on the row's line, or, if the
# line has moved, on the line nearest to it that holds the text
apply_row() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5
  OLD=$old NEW=$new LINE=$line perl -e '
    my ($path) = @ARGV;
    open(my $in, "<", $path) or do { print "file gone\n"; exit 1 };
    my @lines = <$in>;
    close($in);
    my $strip = sub { my $t = shift; $t =~ s/^\s+//; $t =~ s/\s+$//; return $t };
    my $at = $ENV{LINE} - 1;
    if ($at > $#lines || $strip->($lines[$at]) ne $ENV{OLD}) {
      my @hits = grep { $strip->($lines[$_]) eq $ENV{OLD} } 0 .. $#lines;
      if (!@hits) {
        print "line gone\n";
        exit 1;
      }

      # Take the nearest copy of the text; a tie leaves the line unknown
      @hits = sort { abs($a - $at) <=> abs($b - $at) } @hits;
      if (@hits > 1 && abs($hits[0] - $at) == abs($hits[1] - $at)) {
        print "old text on lines ", $hits[0] + 1, " and ", $hits[1] + 1, ", equally near\n";
        exit 1;
      }
      $at = $hits[0];
      print "moved to line ", $at + 1, "\n";
    }
    my ($indent) = $lines[$at] =~ /^(\s*)/;
    $lines[$at] = "$indent$ENV{NEW}\n";
    open(my $out, ">", $path) or die "cannot write $path\n";
    print $out @lines;
    close($out);
  ' "$dir/$file"
}

# Find every row's line, on a scratch copy of its file, and run nothing
if [ $check_only -eq 1 ]; then
  passed=0
  failed=0
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r id _ file line _ _ old new _ _ <<< "$row"
    scratch=$outdir/check/$id
    rm -rf "$scratch"
    mkdir -p "$scratch/$(dirname "$file")"
    cp "$file" "$scratch/$file" 2> /dev/null
    if note=$(apply_row "$scratch" "$file" "$line" "$old" "$new"); then
      passed=$((passed + 1))
      echo "$id $file:$line found${note:+, $note}"
    else
      failed=$((failed + 1))
      echo "$id $file:$line $note"
    fi
  done
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

# Baseline: every test command of the selection runs unmutated. The first command
# of each testbench goes before the second command of any, so that two cold builds
# of one testbench never run side by side.
commands=()
later=()
declare -A command_index=() bench_seen=()
for row in "${rows[@]}"; do
  command=$(cut -f9 <<< "$row")
  [ -n "${command_index[$command]+x}" ] && continue
  command_index[$command]=0
  bench=$(testbench_of "$command")
  if [ -n "${bench_seen[$bench]+x}" ]; then
    later+=("$command")
  else
    bench_seen[$bench]=1
    commands+=("$command")
  fi
done
commands+=("${later[@]}")
for index in "${!commands[@]}"; do
  command_index[${commands[$index]}]=$index
done
declare -A baseline=()
next_base=0
if [ $baseline_run -eq 0 ]; then
  echo "skipping the unmutated runs of ${#commands[@]} test commands"
  for command in "${commands[@]}"; do baseline[$command]=PASS; done
  next_base=${#commands[@]}
else
  echo "running ${#commands[@]} test commands unmutated"
fi

# Take the verdict of a finished unmutated run, and print it once
baseline_done() {
  local command=$1 dir
  [ -n "${baseline[$command]+x}" ] && return 0
  dir=$outdir/base_${command_index[$command]}
  [ -f "$dir.status" ] || return 1
  baseline[$command]=$(verdict_of "$dir" "$command")
  printf 'baseline %-10s %5s s of CPU %s (log %s.log)\n' "${baseline[$command]}" \
    "$(cat "$dir.cpu" 2> /dev/null || echo 0)" "$command" "$dir"
}

# Leave a row's verdict in one step, because the main loop reads it as soon as it exists
set_verdict() {
  echo "$2" > "$1.verdict.part"
  mv "$1.verdict.part" "$1.verdict"
}

# Mutants: copy, apply, run
run_row() {
  local index=$1 base=$2 id unit file line class fault old new command waiver dir note start
  IFS=$'\t' read -r id unit file line class fault old new command waiver <<< "${rows[$index]}"
  dir=$outdir/$id
  copy_tree "$dir"
  if ! note=$(apply_row "$dir" "$file" "$line" "$old" "$new"); then
    echo "$note" > "$dir.note"
    set_verdict "$dir" LINE-GONE
    return
  fi
  echo "$note" > "$dir.note"
  if [ "$base" != "PASS" ]; then
    set_verdict "$dir" NO-BASELINE
    return
  fi
  start=$(date +%s)
  run_test "$dir" "$command"
  echo $(($(date +%s) - start)) > "$dir.seconds"
  set_verdict "$dir" "$(verdict_of "$dir" "$command")"
}

passed=0
failed=0
declare -A reported=()

# Print and count one finished row
report() {
  local index=$1 id unit file line class fault old new command waiver dir verdict result
  local seconds cpu evidence note
  IFS=$'\t' read -r id unit file line class fault old new command waiver <<< "${rows[$index]}"
  dir=$outdir/$id
  verdict=$(cat "$dir.verdict" 2> /dev/null || echo "NO-VERDICT")
  seconds=$(cat "$dir.seconds" 2> /dev/null || echo 0)
  cpu=$(cat "$dir.cpu" 2> /dev/null || echo 0)
  note=$(cat "$dir.note" 2> /dev/null)
  evidence=""
  case $verdict in
    FAIL)
      result="KILLED"
      evidence=$(grep -m 1 -E 'FAIL|ERROR|Error|Assertion|watchdog' "$dir.log" | cut -c1-100)
      passed=$((passed + 1)) ;;
    PASS)
      if [ -n "$waiver" ]; then
        result="SURVIVED"
        evidence="waived: $waiver"
        passed=$((passed + 1))
      else
        result="SURVIVED"
        failed=$((failed + 1))
      fi ;;
    NO-BUILD)
      result="NO-BUILD"
      evidence="see $dir.log"
      failed=$((failed + 1)) ;;
    TIMEOUT)
      result="TIMEOUT"
      evidence="wall-clock limit, no kill"
      failed=$((failed + 1)) ;;
    LINE-GONE)
      result="LINE-GONE"
      evidence=$note
      note=""
      failed=$((failed + 1)) ;;
    NO-BASELINE)
      result="NO-BASELINE"
      evidence="the test fails unmutated: $command"
      failed=$((failed + 1)) ;;
    *)
      result="NO-VERDICT"
      evidence="no summary line, see $dir.log"
      failed=$((failed + 1)) ;;
  esac
  [ -n "$note" ] && evidence="$note${evidence:+, $evidence}"
  printf '[%2d/%d] %s %-5s %-7s %-10s %-11s %4s s %4s s CPU %s:%s %s\n' $((index + 1)) "$total" \
    "$id" "$unit" "$class" "$fault" "$result" "$seconds" "$cpu" "$file" "$line" "$evidence"
  reported[$index]=1
}

# Start the unmutated runs, and each row once its command has passed unmutated, so
# that the row's build takes what the unmutated build left in the compiler cache
echo "running $total mutants, $parallel at a time, $limit s each"
declare -A started=()
running=0
while [ "$next_base" -lt "${#commands[@]}" ] || [ ${#started[@]} -lt "$total" ]; do
  launched=0
  if [ "$running" -lt "$parallel" ] && [ "$next_base" -lt "${#commands[@]}" ]; then
    dir=$outdir/base_$next_base
    rm -f "$dir".{status,log,times,cpu}
    copy_tree "$dir"
    run_test "$dir" "${commands[$next_base]}" &
    next_base=$((next_base + 1))
    launched=1
  elif [ "$running" -lt "$parallel" ]; then
    for index in "${!rows[@]}"; do
      [ -n "${started[$index]+x}" ] && continue
      command=$(cut -f9 <<< "${rows[$index]}")
      baseline_done "$command" || continue
      id=$(cut -f1 <<< "${rows[$index]}")
      rm -f "$outdir/$id".{verdict,seconds,note,log,status,times,cpu}
      run_row "$index" "${baseline[$command]}" &
      started[$index]=1
      launched=1
      break
    done
  fi
  if [ $launched -eq 1 ]; then
    running=$((running + 1))
    continue
  fi
  [ "$running" -gt 0 ] || break
  wait -n
  running=$((running - 1))

  # Report rows whose verdict is in, in run order
  for done_index in "${!rows[@]}"; do
    [ -n "${reported[$done_index]+x}" ] && continue
    done_id=$(cut -f1 <<< "${rows[$done_index]}")
    [ -f "$outdir/$done_id.verdict" ] || break
    report "$done_index"
  done
done
wait
for index in "${!rows[@]}"; do
  [ -n "${reported[$index]+x}" ] || report "$index"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
