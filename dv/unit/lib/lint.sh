#!/usr/bin/env bash
# Lint every library module with Verilator and slang
#
# Each module is elaborated as the top level with its default parameters
# and with the corner sizes below. Any warning fails that run.

set -u

here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl/lib" && pwd)
passed=0
failed=0

# Module, its sources and the parameter sets to elaborate
checks=(
  "abx_fifo|abx_fifo.sv|-GDEPTH=2 -GDEPTH=3 -GDEPTH=5 -GDEPTH=16"
  "abx_fifo_ram|abx_fifo_ram.sv abx_fifo.sv abx_ram_1r1w.sv|-GDEPTH=2 -GDEPTH=3 -GDEPTH=37"
  "abx_reg_slice|abx_reg_slice.sv|-GWIDTH=1 -GWIDTH=512"
  "abx_rr_arb|abx_rr_arb.sv abx_prio_enc.sv|-GN=2 -GN=3 -GN=16"
  "abx_prio_enc|abx_prio_enc.sv|-GN=2 -GN=5 -GN=64"
  "abx_onehot_to_idx|abx_onehot_to_idx.sv|-GN=2 -GN=5 -GN=64"
  "abx_secded_enc|abx_secded_pkg.sv abx_secded_enc.sv|-GADDR_W=1 -GADDR_W=12"
  "abx_secded_dec|abx_secded_pkg.sv abx_secded_enc.sv abx_secded_dec.sv|-GADDR_W=1 -GADDR_W=12"
  "abx_ram_sp|abx_ram_sp.sv|-GDEPTH=2 -GDEPTH=13"
  "abx_ram_1r1w|abx_ram_1r1w.sv|-GDEPTH=2 -GDEPTH=13"
  "abx_pipe|abx_pipe.sv|-GSTAGES=0 -GSTAGES=1 -GSTAGES=4"
)

record() {
  if [ "$1" -eq 0 ]; then
    echo "PASS $2"
    passed=$((passed + 1))
  else
    echo "FAIL $2"
    failed=$((failed + 1))
  fi
}

for check in "${checks[@]}"; do
  IFS='|' read -r module files params <<< "$check"
  paths=()
  for file in $files; do
    paths+=("$rtl/$file")
  done
  for param in "" $params; do
    label="$module ${param:-defaults}"
    echo "Linting $label"
    # shellcheck disable=SC2086
    output=$(verilator --lint-only -Wall --timing --top-module "$module" $param "${paths[@]}" 2>&1)
    status=$?
    [ $status -ne 0 ] && echo "$output"
    record $status "verilator $label"

    # slang takes -G with a space and prints a summary line on success
    slang_param=${param/-G/-G }
    # shellcheck disable=SC2086
    output=$(slang --lint-only -Weverything --top "$module" $slang_param "${paths[@]}" 2>&1)
    status=$?
    if ! grep -q '0 errors, 0 warnings' <<< "$output"; then
      echo "$output"
      status=1
    fi
    record $status "slang $label"
  done
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
