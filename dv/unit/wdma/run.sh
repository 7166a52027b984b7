#!/usr/bin/env bash
# Write engine unit testbench
set -u
cd "$(dirname "$0")/../../.."

exec dv/unit/run_unit.sh -u wdma -f -O2 -f -Idv/unit/wdma "${1:-build/unit/wdma}" \
  -- tb_wdma rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_prio_enc.sv \
  rtl/lib/abx_fifo.sv rtl/lib/abx_fifo_ram.sv rtl/lib/abx_ram_1r1w.sv \
  rtl/lib/abx_reg_slice.sv rtl/lib/abx_pipe.sv \
  rtl/wdma/abx_wdma_pkg.sv rtl/wdma/abx_wdma_rows.sv rtl/wdma/abx_wdma_read.sv \
  rtl/wdma/abx_wdma_cw.sv rtl/wdma/abx_wdma_track.sv rtl/wdma/abx_wdma_wsend.sv \
  rtl/wdma/abx_wdma.sv dv/unit/wdma/tb_wdma_pkg.sv dv/unit/wdma/wdma_axi_sub.sv \
  dv/unit/wdma/tb_wdma.sv
