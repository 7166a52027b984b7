#!/bin/bash
# Layout of one unit

# Usage: pnr/run.sh UNIT WORK_HOME CORES
#
# The unit is handed to the flow only when the hash of its inputs differs from
# the one that its last finished run left. The flow's own targets compare file
# times, and its finish target merges the GDS again on every call, so it is not
# called for a finished unit. A stopped run with the same inputs resumes where
# it stopped. One with other inputs starts from empty folders, because the flow
# does not see a changed setting of the config.

set -u -o pipefail

unit=$1
work=$2
cores=$3
root=$(cd "$(dirname "$0")/.." && pwd)
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/config.mk"
      WORK_HOME="$work" NUM_CORES="$cores" UNIT="$unit")
log=$work/$unit.log
done_hash=$work/$unit.inputs
run_hash=$work/$unit.inputs.run

# Read the settings that the config exports, the sources and the tools as the
# flow sees them for this unit
names=$(sed -n 's/^export *\([A-Z0-9_]*\).*/\1/p' "$root/pnr/config.mk")
vars=$("${flow[@]}" -s $(printf 'print-%s ' $names OPENROAD_EXE YOSYS_EXE RESULTS_DIR LOG_DIR \
       REPORTS_DIR OBJECTS_DIR)) || {
  echo "pnr: $unit: the flow does not list its inputs"
  exit 1
}
value() { sed -n "s|^$1: ||p" <<< "$vars"; }
report=$(value REPORTS_DIR)/abx_pnr.rpt

# Hash the settings, the tool versions, the SDC, the report script and the
# preprocessed sources. Preprocessing drops the comments and the branches of
# other builds, so an edit there does not lay the unit out again.
hash=$(
  (
    set -e
    for name in $names; do
      [ "$name" = VERILOG_FILES ] || grep "^$name: " <<< "$vars" | sed "s|$root/||g"
    done
    "$(value OPENROAD_EXE)" -version
    "$(value YOSYS_EXE)" -V
    cd "$root"
    sha256sum pnr/abx.sdc pnr/report.tcl
    slang -E $(value VERILOG_DEFINES) $(value VERILOG_FILES) | grep -v '^[[:space:]]*$'
  ) | sha256sum | cut -d ' ' -f 1
) || {
  echo "pnr: $unit: cannot hash the inputs"
  exit 1
}

# Skip a finished unit with the same inputs
if [ "$(cat "$done_hash" 2>/dev/null)" = "$hash" ] && [ -f "$report" ]; then
  echo "pnr: $unit is up to date"
  exit 0
fi

# Clear the folders of a run with other inputs
known=$(cat "$run_hash" 2>/dev/null || cat "$done_hash" 2>/dev/null)
if [ -n "$known" ] && [ "$known" != "$hash" ]; then
  echo "pnr: $unit inputs changed, starting from empty folders"
  rm -rf "$(value RESULTS_DIR)" "$(value LOG_DIR)" "$(value REPORTS_DIR)" "$(value OBJECTS_DIR)"
  rm -f "$log"
fi
rm -f "$done_hash"
echo "$hash" > "$run_hash"

# A run with the same inputs resumes. Its sources can be newer on disk than its
# results (a checkout, an edit of another build's branch), so the flow is told
# to take them as old.
resume=()
if [ "$known" = "$hash" ]; then
  for file in $(value VERILOG_FILES) $(value SDC_FILE); do
    resume+=(-o "$file")
  done
fi

# Run the flow, then the corner report
echo "pnr: $unit ($(value VERILOG_DEFINES))"
"${flow[@]}" "${resume[@]}" finish >> "$log" 2>&1 || {
  tail -5 "$log"
  echo "pnr: $unit flow failed"
  exit 1
}
rm -f "$report"
"${flow[@]}" run RUN_SCRIPT="$root/pnr/report.tcl" RUN_LOG_NAME_STEM=abx_report >> "$log" 2>&1 || {
  echo "pnr: $unit report failed"
  exit 1
}
mv "$run_hash" "$done_hash"
echo "pnr: $unit finished"
