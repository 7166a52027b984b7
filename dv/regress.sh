#!/usr/bin/env bash
# Regression: runs the suites of one group of dv/suites.list and sums their results
set -u
group="test"
while getopts "g:" opt; do
  case $opt in
    g) group=$OPTARG ;;
    *) echo "usage: dv/regress.sh [-g GROUP] [OUT]"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
out=${1:-build/$group}
jobs=${ABX_SUITE_JOBS:-3}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
mkdir -p "$out"

# Suites of the group, each a command that ends with "N passed, N failed"
names=()
cmds=()
while read -r line_group name cmd; do
  case "$line_group" in '' | '#'*) continue ;; esac
  [ "$line_group" = "$group" ] || continue
  names+=("$name")
  cmds+=("$cmd")
done < dv/suites.list
if [ ${#names[@]} -eq 0 ]; then
  echo "no suites in group $group"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run one suite; its build folder replaces {out}, or is appended
run_suite() {
  local name=$1 cmd=$2
  if [[ $cmd == *"{out}"* ]]; then
    cmd=${cmd//\{out\}/$out/$name}
  else
    cmd="$cmd $out/$name"
  fi
  local start=$SECONDS
  bash -c "$cmd" > "$out/$name.log" 2>&1
  echo $? > "$out/$name.rc"
  times > "$out/$name.times"
  echo "suite $name: finished in $((SECONDS - start)) s, $(cpu_seconds "$out/$name.times") s of CPU"
}

# CPU seconds, user and system, of the finished children of a shell, from the
# output of its times builtin
cpu_seconds() {
  awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d", total }' "$1"
}

# Start the suites a few at a time
for i in "${!names[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "suite ${names[$i]}: started"
  rm -f "$out/${names[$i]}.rc"
  run_suite "${names[$i]}" "${cmds[$i]}" &
done
wait

# Sum the results in list order
total_pass=0
total_fail=0
for name in "${names[@]}"; do
  log="$out/$name.log"
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo 1)
  last=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -z "$last" ]; then
    echo "suite $name: FAIL (no result line, exit $rc, see $log)"
    tail -n 20 "$log"
    total_fail=$((total_fail + 1))
    continue
  fi
  p=${last%% passed*}
  f=${last#*, }
  f=${f%% failed}
  grep -E '^(\[ *[0-9]+/[0-9]+\]|known failures| +perf: )' "$log" | sed 's/^/  /'
  if [ "$rc" -ne 0 ] && [ "$f" -eq 0 ]; then
    echo "suite $name: FAIL (exit $rc with no failed test, see $log)"
    f=1
  fi
  echo "suite $name: $p passed, $f failed"
  total_pass=$((total_pass + p))
  total_fail=$((total_fail + f))
done
echo "$total_pass passed, $total_fail failed"
[ "$total_fail" -eq 0 ]
