#!/usr/bin/env bash
# Ring unit testbench, on every build unless BUILDS names some
set -u
cd "$(dirname "$0")/../../.."

# Name the sources relative to the tree, because Verilator writes each source path
# into the generated C++ and a path that differs per copy defeats the compiler cache
rtl=(
  "rtl/pkg/abx_cfg_pkg.sv"
  "rtl/pkg/abx_pkg.sv"
  "rtl/lib/abx_prio_enc.sv"
  "rtl/lib/abx_onehot_to_idx.sv"
  "rtl/lib/abx_rr_arb.sv"
  "rtl/lib/abx_ram_1r1w.sv"
  "rtl/ring/abx_ring_cmd_check.sv"
  "rtl/ring/abx_ring_poll.sv"
  "rtl/ring/abx_ring_accept.sv"
  "rtl/ring/abx_ring_walk.sv"
  "rtl/ring/abx_ring_rows.sv"
  "rtl/ring/abx_ring_disp.sv"
  "rtl/ring/abx_ring.sv"
)

# The testbench mixes int arithmetic with sized fields, drives a few signals from
# both the port models and the test tasks, and leaves package constants unused,
# so those warnings are off for the build. The RTL is linted on its own.
exec dv/unit/run_unit.sh -u ring -e '^DONE tb_ring$' \
  -w "-Wall -Wno-WIDTH -Wno-UNUSEDSIGNAL -Wno-BLKSEQ -Wno-MULTIDRIVEN -Wno-UNUSEDPARAM" \
  -f -Idv/unit/ring "${1:-build/ring}" -- tb_ring "${rtl[@]}" dv/unit/ring/tb_ring.sv
