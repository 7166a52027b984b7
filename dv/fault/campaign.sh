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
  -S        only summarize the logs in OUT_DIR, also of a campaign still running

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
summary_only=0
while getopts "b:n:j:s:T:a:rSh" opt; do
  case $opt in
    b) build=$OPTARG ;;
    n) upsets=$OPTARG ;;
    j) procs=$OPTARG ;;
    s) seed=$OPTARG ;;
    T) limit=$OPTARG ;;
    a) also=$OPTARG ;;
    r) reuse=(-n) ;;
    S) summary_only=1 ;;
    h) usage; exit 0 ;;
    *) usage; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
out=${1:-build/campaign/$build}
list="$out/campaign.list"
upset_line='^\[[0-9]+\] upset [0-9]+ .* UPSET_[A-Z_]+ code '

run_campaign() {
  mkdir -p "$out"

  # Split the upsets into one range per simulation
  : > "$list"
  local per first count p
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
  return "${PIPESTATUS[0]}"
}

# Report each range: upsets asked, upsets finished and how its simulation ended.
# A range without its closing summary line did not finish, whatever the test list
# says about the test. The upset that such a range had started when its
# simulation ended has no verdict, and it is listed rather than left out.
summarize_ranges() {
  local index=0 name rest tag log verdict first count done_count low high state reason next
  asked=0
  finished=0
  unfinished=0
  no_verdict=0
  range_logs=()
  no_verdict_lines=""
  while read -r name rest; do
    tag=$(printf '%03d_%s' "$index" "$name")
    index=$((index + 1))
    [ "$name" = fault_campaign ] || continue
    first=$(sed -n -E 's/.*[+]FAULT_FIRST=([0-9]+).*/\1/p' <<< "$rest")
    count=$(sed -n -E 's/.*[+]FAULT_COUNT=([0-9]+).*/\1/p' <<< "$rest")
    log="$out/logs/$tag.log"
    verdict="$out/logs/$tag.verdict"
    asked=$((asked + count))
    read -r done_count low high < <(grep -h -E "$upset_line" "$log" 2> /dev/null |
      awk '{ n++; if (n == 1 || $3 < low) low = $3; if ($3 > high) high = $3 }
           END { print n + 0, low + 0, high + 0 }')
    finished=$((finished + done_count))
    [ -f "$log" ] && range_logs+=("$log")
    next=$first
    [ "$done_count" -gt 0 ] && next=$((high + 1))
    if grep -q '^CAMPAIGN upsets' "$log" 2> /dev/null && [ "$done_count" -eq "$count" ]; then
      state="complete"
    elif grep -q '^CAMPAIGN upsets' "$log" 2> /dev/null; then
      state="summary line present, but $((count - done_count)) upset lines missing"
      unfinished=$((unfinished + 1))
    elif [ -f "$verdict" ]; then
      IFS=$'\t' read -r _ _ reason < "$verdict"
      reason=${reason:-ended without its summary}
      state="stopped: $reason"
      unfinished=$((unfinished + 1))
      # A stop by the wall-clock limit or by a signal leaves the upset unrun
      if [ "$done_count" -lt "$count" ]; then
        case $reason in
          "timed out after"* | "no verdict, exit code 130:"* | "no verdict, exit code 137:"* | \
            "no verdict, exit code 143:"*)
            no_verdict_lines+="UNFINISHED upset $next: stopped ($reason)"$'\n'
            ;;
          *)
            no_verdict=$((no_verdict + 1))
            no_verdict_lines+="NO VERDICT upset $next: its log ends without a result line ($reason)"$'\n'
            ;;
        esac
      fi
    elif [ -f "$log" ]; then
      state="still running, or stopped without a verdict, at upset $next"
      unfinished=$((unfinished + 1))
    else
      state="not started"
      unfinished=$((unfinished + 1))
    fi
    if [ "$done_count" -gt 0 ]; then
      echo "campaign: range $first to $((first + count - 1)): $done_count of $count finished (upsets $low to $high), $state"
    else
      echo "campaign: range $first to $((first + count - 1)): none of $count finished, $state"
    fi
  done < "$list"
  echo "campaign: $finished of $asked upsets finished"
  if [ "$no_verdict" -gt 0 ]; then
    echo "campaign: $no_verdict upsets without a verdict, counted neither as caught nor as without effect"
  fi
  printf '%s' "$no_verdict_lines"
  if [ "$unfinished" -gt 0 ]; then
    echo "campaign: INCOMPLETE, $unfinished of the ranges did not finish, so every figure below is of a partial run"
  fi
}

# Sum the finished upsets and print every miss with the first upset since the
# block was last reset. Logs of older testbenches say "no reset since upset N"
# only where an earlier upset shares the block, and nothing after a reset.
summarize_upsets() {
  if [ ${#range_logs[@]} -eq 0 ]; then
    echo "campaign: no upset finished"
    return 1
  fi
  grep -h -E "$upset_line" "${range_logs[@]}" | awk -v no_verdict="$no_verdict" '
    {
      for (i = 1; i <= NF; i++) if ($i ~ /^UPSET_/) kind = $i
      count[kind]++
      n++
      if ($0 ~ / after the job returned/) late++
      if (kind ~ /MISSED/) {
        since = $3
        if (match($0, /(first upset since reset|no reset since upset) [0-9]+/)) {
          since = substr($0, RSTART, RLENGTH)
          sub(/.* /, "", since)
        }
        misses = misses sprintf("MISS upset %d: %s bit %d, %s, first upset since reset %d\n", $3, $4, $6, kind, since)
      }
      if (kind == "UPSET_FAILED_OTHER" && match($0, /code [0-9a-f]+ detail [0-9a-f]+/))
        others = others sprintf("OTHER upset %d: %s bit %d, status %s\n", $3, $4, $6, substr($0, RSTART, RLENGTH))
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
      if (no_verdict)
        printf "campaign: with the %d upsets without a verdict counted as missed, %.2f %% of %d upsets with an effect\n",
          no_verdict, 100 * caught / (effect + no_verdict), effect + no_verdict
      printf "campaign: %d missed\n%s", missed, misses
      if (count["UPSET_FAILED_OTHER"]) printf "campaign: %d failed with another status, counted as detected\n%s", count["UPSET_FAILED_OTHER"], others
    }'
}

# Count the assertion failures in the range logs, by assertion, and name
# each upset whose run shows one. A failure before a "campaign window" line
# belongs to the clean job that measured the window, one after the last result
# line to the upset still running or stopped.
summarize_assertions() {
  awk '
    function flush(owner,   key) {
      for (key in now) {
        if (owner == "window") {
          if (!(key in window_fail)) window_keys++
          window_fail[key]++
        } else {
          if (owner ~ /^[0-9]+$/) upsets[key]++
          who[key] = who[key] ", " owner
        }
      }
      delete now
    }
    FNR == 1 { flush(pending); pending = "the unfinished first upset of " FILENAME }
    /Assertion failed in|%Error: [^ ]+\.s?vh?:[0-9]+:/ {
      key = "unparsed"
      if (match($0, /[A-Za-z0-9_]+\.s?vh?:[0-9]+/)) key = substr($0, RSTART, RLENGTH)
      text = $0
      sub(/^[^%]*%Error: /, "", text)
      if (!(key in message)) message[key] = text
      lines++
      now[key] = 1
    }
    / campaign window / { flush("window") }
    /^\[[0-9]+\] upset [0-9]+ .* UPSET_[A-Z_]+ code / {
      n = 0
      for (key in now) n++
      if (n) {
        kind = ""
        for (i = 1; i <= NF; i++) if ($i ~ /^UPSET_/) kind = $i
        sub(/:$/, "", kind)
        cases = cases sprintf("ASSERT upset %d: %s bit %d, %s:", $3, $4, $6, kind)
        for (key in now) cases = cases " " key
        cases = cases "\n"
        with_failure++
      }
      flush($3)
      pending = "the unfinished upset after " $3
    }
    END {
      flush(pending)
      printf "campaign: %d assertion failure lines, %d finished upsets with one\n", lines + 0, with_failure + 0
      printf "%s", cases
      for (key in who) printf "ASSERTION %s: %d finished upsets (%s), first message: %s\n", key, upsets[key], substr(who[key], 3), message[key]
      for (key in window_fail) printf "ASSERTION %s in %d clean window jobs: %s\n", key, window_fail[key], message[key]
      if (window_keys) exit 1
    }' "${range_logs[@]}"
}

if [ "$summary_only" -eq 1 ]; then
  if [ ! -f "$list" ]; then
    echo "campaign: no $list to summarize"
    exit 1
  fi
  status=0
else
  run_campaign
  status=$?
fi

# Summarize, and fail a campaign that did not finish
(
  summarize_ranges
  # Leave out the upset summary when only the tests of -a were asked for
  if [ "$asked" -gt 0 ]; then
    summarize_upsets || status=1
    summarize_assertions || status=1
  fi
  [ "$no_verdict" -eq 0 ] || status=1
  [ "$unfinished" -eq 0 ] || status=1
  exit "$status"
) | tee "$out/summary.txt"
exit "${PIPESTATUS[0]}"
