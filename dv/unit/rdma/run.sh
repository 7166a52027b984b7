#!/usr/bin/env bash
# Read engine unit testbench
set -u
cd "$(dirname "$0")/../../.."

exec dv/unit/run_unit.sh -u rdma -f -O2 -f -Idv/unit/rdma "${1:-build/unit/rdma}" \
  -- tb_rdma rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_prio_enc.sv \
  rtl/lib/abx_fifo.sv rtl/lib/abx_fifo_ram.sv rtl/lib/abx_ram_1r1w.sv \
  rtl/lib/abx_reg_slice.sv rtl/lib/abx_rr_arb.sv \
  rtl/rdma/abx_rdma_pkg.sv rtl/rdma/abx_rdma_slots.sv rtl/rdma/abx_rdma_gen.sv \
  rtl/rdma/abx_rdma_track.sv rtl/rdma/abx_rdma_resp.sv rtl/rdma/abx_rdma.sv \
  dv/unit/rdma/tb_rdma_pkg.sv dv/unit/rdma/rdma_axi_sub.sv dv/unit/rdma/tb_rdma.sv
