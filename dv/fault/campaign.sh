#!/usr/bin/env bash
# Register upset campaign on the fault-injection testbench

set -u

usage() {
  cat <<'USAGE'
usage: dv/fault/campaign.sh [options] [OUT_DIR]

  -b BUILD  small, server or edge (default server)
  -n N      upsets (default 2000)
  -j N      simulations at a time, each with its own range of upsets (default 2)
  -s SEED   campaign seed (default 2026)
  -T SEC    wall-clock limit per simulation (default 86400)
  -a LIST   also run the tests of LIST on the same testbench
  -r        reuse the built testbench

ABX_FAULT_FLAGS adds Verilator arguments to the build.
USAGE
}

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=server
upsets=2000
procs=2
seed=2026
limit=86400
reuse=()
also=""
while getopts "b:n:j:s:T:a:rh" opt; do
  case $opt in
    b) build=$OPTARG ;;
    n) upsets=$OPTARG ;;
    j) procs=$OPTARG ;;
    s) seed=$OPTARG ;;
    T) limit=$OPTARG ;;
    a) also=$OPTARG ;;
    r) reuse=(-n) ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
out=${1:-build/campaign/$build}
mkdir -p "$out"

# Split the upsets into one range per simulation
list="$out/campaign.list"
: > "$list"
per=$(( (upsets + procs - 1) / procs ))
for ((p = 0; p < procs; p++)); do
  first=$((p * per))
  count=$per
  [ $((first + count)) -gt "$upsets" ] && count=$((upsets - first))
  [ "$count" -gt 0 ] || continue
  echo "fault_campaign +FAULT_SEED=$seed +FAULT_FIRST=$first +FAULT_COUNT=$count +WATCHDOG=4000000000 +verilator+error+limit+1000000" >> "$list"
done
echo "campaign: $upsets upsets on the $build build in $(wc -l < "$list") simulations, seed $seed"
if [ -n "$also" ]; then
  grep -Ev '^[[:space:]]*(#|$)' "$also" >> "$list" || true
fi

# Build with VPI access to the registers and run the ranges
ABX_TB_EXTRA="--vpi +define+ABX_TB_FAULT $root/dv/fault/abx_fault.vlt $root/dv/fault/abx_fault_vpi.cpp ${ABX_FAULT_FLAGS:-}" \
  dv/run_tests.sh "${reuse[@]}" -p "$procs" -T "$limit" -l "$list" -o "$out" "$build" |
  tee "$out/run.log"
status=${PIPESTATUS[0]}

# Sum the upsets that finished, also of ranges still running or stopped, and print every miss
cat "$out"/logs/*.log 2>/dev/null | awk '
  /^\[[0-9]+\] upset [0-9]+ .* UPSET_[A-Z_]+ code / {
    for (i = 1; i <= NF; i++) if ($i ~ /^UPSET_/) kind = $i
    count[kind]++
    n++
    if ($0 ~ / after the job returned/) late++
    if (kind ~ /MISSED/) { sub(/^\[[0-9]+\] /, ""); print "MISS " $0 }
  }
  END {
    if (n == 0) { print "campaign: no upset finished"; exit 1 }
    effect = n - count["UPSET_NO_EFFECT"]
    caught = count["UPSET_CORRECTED"] + count["UPSET_DETECTED"] + count["UPSET_FAILED_OTHER"]
    missed = count["UPSET_MISSED_WRONG"] + count["UPSET_MISSED_HANG"]
    printf "campaign: %d upsets finished: %d without effect, %d corrected, %d detected, %d failed with another status, %d missed with a wrong result, %d hung\n",
      n, count["UPSET_NO_EFFECT"], count["UPSET_CORRECTED"], count["UPSET_DETECTED"], count["UPSET_FAILED_OTHER"], count["UPSET_MISSED_WRONG"], count["UPSET_MISSED_HANG"]
    if (late) printf "campaign: %d upsets landed after their job had returned\n", late
    printf "campaign: detected or corrected %.2f %% of %d upsets with an effect and %.2f %% of all %d, not missed %.2f %% of all, target 99 %%\n",
      effect ? 100 * caught / effect : 100, effect, 100 * caught / n, n, 100 * (n - missed) / n
  }' | tee "$out/summary.txt"
exit "$status"
