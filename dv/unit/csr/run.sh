#!/usr/bin/env bash
# Register block unit testbench
set -u
cd "$(dirname "$0")/../../.."

exec dv/unit/run_unit.sh -u csr -f -Idv/unit/csr "${1:-build/unit/csr}" \
  -- tb_csr rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_fifo.sv \
  rtl/csr/abx_csr_counter.sv rtl/csr/abx_csr_log.sv rtl/csr/abx_csr_queue.sv \
  rtl/csr/abx_csr.sv dv/unit/csr/tb_csr.sv
