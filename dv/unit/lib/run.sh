#!/usr/bin/env bash
# Library unit testbenches
set -u
cd "$(dirname "$0")/../../.."
rtl=rtl/lib
tb=dv/unit/lib

exec dv/unit/run_unit.sh -u lib -b none -w -Wall \
  -c "python3 $tb/secded_table.py | diff -q - $rtl/abx_secded_pkg.sv" \
  "${1:-build/unit/lib}" \
  -- tb_handshake $rtl/abx_fifo.sv $rtl/abx_ram_1r1w.sv $rtl/abx_fifo_ram.sv \
  $rtl/abx_reg_slice.sv $tb/handshake_harness.sv $tb/tb_handshake.sv \
  -- tb_arb $rtl/abx_prio_enc.sv $rtl/abx_onehot_to_idx.sv $rtl/abx_rr_arb.sv \
  $tb/arb_harness.sv $tb/encoder_harness.sv $tb/tb_arb.sv \
  -- tb_secded $rtl/abx_secded_pkg.sv $rtl/abx_secded_enc.sv $rtl/abx_secded_dec.sv \
  $tb/secded_harness.sv $tb/tb_secded.sv \
  -- tb_ram $rtl/abx_ram_sp.sv $rtl/abx_ram_1r1w.sv $rtl/abx_fifo.sv $rtl/abx_fifo_ram.sv \
  $tb/ram_harness.sv $tb/ram_bank.sv $tb/tb_ram.sv \
  -- tb_pipe $rtl/abx_pipe.sv $tb/pipe_harness.sv $tb/tb_pipe.sv \
  -- tb_req_buf $rtl/abx_vote.sv $rtl/abx_req_buf.sv $tb/req_buf_harness.sv $tb/tb_req_buf.sv
