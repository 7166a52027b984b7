#!/usr/bin/env bash
# Accumulator unit testbench, on every build unless CONFIGS names some
set -u
cd "$(dirname "$0")/../../.."

# Name sources relative to the tree, because Verilator writes each path into the generated
# C++ and absolute paths keep copies of the tree from sharing a compiler cache
sources=(
  rtl/pkg/abx_cfg_pkg.sv
  rtl/pkg/abx_pkg.sv
  rtl/lib/abx_fifo.sv
  rtl/lib/abx_pipe.sv
  rtl/acc/abx_acc_fp_pkg.sv
  rtl/acc/abx_acc_pkg.sv
  rtl/lib/abx_vote.sv
  rtl/lib/abx_vote_fifo.sv
  rtl/acc/abx_acc_fp_add.sv
  rtl/acc/abx_acc_cvt.sv
  rtl/acc/abx_acc_stash.sv
  rtl/acc/abx_acc_half.sv
  rtl/acc/abx_acc_lane.sv
  rtl/acc/abx_acc_out.sv
  rtl/acc/abx_acc_slots.sv
  rtl/acc/abx_acc.sv
  dv/unit/acc/tb_acc.sv
)
csources=(
  dv/model/abx_model.c
)

# Compile the testbench's own code without optimization, because its test program
# becomes one coroutine of about 200,000 lines that gcc takes over an hour to
# optimize, and the RTL with -O1. Give the server configuration a guard of hours,
# because its run lasts far longer than the others; it runs in make long.
BUILDS=${CONFIGS:-${BUILDS:-small edge server}} \
  exec dv/unit/run_unit.sh -u acc -C "-O1" -n "Vtb_acc_tb_acc__%" -e '^DONE tb_acc$' \
  -L server=14400 -f --output-groups -f 0 -f -CFLAGS -f "-I$PWD/dv/model" -f -Idv/unit/acc \
  -r "+seed=${SEED:-1}" "${1:-build/acc}" -- tb_acc "${sources[@]}" "${csources[@]}"
