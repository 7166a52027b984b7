#!/usr/bin/env bash
# Regression: runs every suite and sums their results
set -u
out=${1:-build/test}
mkdir -p "$out"
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

# Suites, each a command that ends with "N passed, N failed"
suites=()
while IFS= read -r line; do
  case "$line" in ''|'#'*) continue ;; esac
  suites+=("$line")
done < dv/suites.list

total_pass=0
total_fail=0
for suite in "${suites[@]}"; do
  name=${suite%% *}
  cmd=${suite#* }
  log="$out/$name.log"
  echo "suite $name: running"
  # The suite's build folder replaces {out}, or is appended
  if [[ $cmd == *"{out}"* ]]; then
    cmd=${cmd//\{out\}/$out/$name}
  else
    cmd="$cmd $out/$name"
  fi
  bash -c "$cmd" > "$log" 2>&1
  rc=$?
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
  grep -E '^(TEST|KNOWN|known)' "$log" | sed 's/^/  /'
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
