#!/usr/bin/env bash
# Regression: runs every suite of dv/suites.list and sums their results
set -u
out=${1:-build/test}
jobs=${ABX_SUITE_JOBS:-3}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$out"

# Suites, each a command that ends with "N passed, N failed"
names=()
cmds=()
while IFS= read -r line; do
  case "$line" in '' | '#'*) continue ;; esac
  names+=("${line%% *}")
  cmds+=("${line#* }")
done < dv/suites.list

# Run one suite; its build folder replaces {out}, or is appended
run_suite() {
  local name=$1 cmd=$2
  if [[ $cmd == *"{out}"* ]]; then
    cmd=${cmd//\{out\}/$out/$name}
  else
    cmd="$cmd $out/$name"
  fi
  bash -c "$cmd" > "$out/$name.log" 2>&1
  echo $? > "$out/$name.rc"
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
  grep -E '^(\[ *[0-9]+/[0-9]+\]|known failures)' "$log" | sed 's/^/  /'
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
