#!/usr/bin/env bash
# Build and run the library unit testbenches
#
# Usage: run.sh [build folder], default build/lib. Every testbench is built
# with Verilator, started from random register values on a fixed seed, and
# counted by its PASS and FAIL lines. A testbench that does not build, does
# not finish or does not print its DONE line counts as one more failure.

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/lib}
rtl=$root/rtl/lib
seed=1
passed=0
failed=0

mkdir -p "$build"
build=$(cd "$build" && pwd)

declare -A sources
sources[tb_handshake]="$rtl/abx_fifo.sv $rtl/abx_ram_1r1w.sv $rtl/abx_fifo_ram.sv
  $rtl/abx_reg_slice.sv $here/handshake_harness.sv $here/tb_handshake.sv"
sources[tb_arb]="$rtl/abx_prio_enc.sv $rtl/abx_onehot_to_idx.sv $rtl/abx_rr_arb.sv
  $here/arb_harness.sv $here/encoder_harness.sv $here/tb_arb.sv"
sources[tb_secded]="$rtl/abx_secded_pkg.sv $rtl/abx_secded_enc.sv $rtl/abx_secded_dec.sv
  $here/secded_harness.sv $here/tb_secded.sv"
sources[tb_ram]="$rtl/abx_ram_sp.sv $rtl/abx_ram_1r1w.sv $rtl/abx_fifo.sv $rtl/abx_fifo_ram.sv
  $here/ram_harness.sv $here/ram_bank.sv $here/tb_ram.sv"
sources[tb_pipe]="$rtl/abx_pipe.sv $here/pipe_harness.sv $here/tb_pipe.sv"

# Check that the committed SECDED table matches its generator
echo "Checking the SECDED table against its generator"
if python3 "$here/secded_table.py" | diff -q - "$rtl/abx_secded_pkg.sv" > /dev/null; then
  echo "PASS abx_secded_pkg matches secded_table.py"
  passed=$((passed + 1))
else
  echo "FAIL abx_secded_pkg differs from secded_table.py output"
  failed=$((failed + 1))
fi

for tb in tb_handshake tb_arb tb_secded tb_ram tb_pipe; do
  dir=$build/$tb
  mkdir -p "$dir"
  echo "Building $tb"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique \
      -j 2 --build-jobs 2 ${ABX_VFLAGS:-} --top-module "$tb" -Mdir "$dir/obj" -o sim \
      ${sources[$tb]} > "$dir/build.log" 2>&1; then
    tail -n 30 "$dir/build.log"
    echo "FAIL $tb does not build"
    failed=$((failed + 1))
    continue
  fi

  echo "Running $tb"
  timeout 600 "$dir/obj/sim" +verilator+seed+$seed +verilator+rand+reset+2 \
    ${ABX_COV_DIR:+"+verilator+coverage+file+$ABX_COV_DIR/lib_$tb.dat"} > "$dir/run.log" 2>&1
  status=$?
  cat "$dir/run.log"
  passed=$((passed + $(grep -c '^PASS ' "$dir/run.log")))
  failed=$((failed + $(grep -c '^FAIL ' "$dir/run.log")))
  if [ $status -ne 0 ] || ! grep -q "^DONE $tb\$" "$dir/run.log"; then
    echo "FAIL $tb stopped early (exit status $status)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
