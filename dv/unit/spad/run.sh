#!/usr/bin/env bash
# Scratchpad unit testbench
set -u
cd "$(dirname "$0")/../../.."

exec dv/unit/run_unit.sh -u spad -b "small edge server" -T 900 -f --timescale -f 1ns/1ps \
  -r "+cycles=${CYCLES:-20000}" "${1:-build/unit/spad}" \
  -- tb_spad rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv \
  rtl/lib/abx_secded_pkg.sv rtl/lib/abx_secded_enc.sv rtl/lib/abx_secded_dec.sv \
  rtl/lib/abx_ram_sp.sv rtl/spad/abx_spad_pkg.sv rtl/spad/abx_spad_enc.sv \
  rtl/spad/abx_spad_bank.sv rtl/spad/abx_spad_arb.sv rtl/spad/abx_spad_xbar.sv \
  rtl/spad/abx_spad_rsp.sv rtl/spad/abx_spad_scrub.sv rtl/spad/abx_spad_event.sv \
  rtl/spad/abx_spad.sv dv/unit/spad/tb_spad.sv
