#!/usr/bin/env bash
# Feeder unit tests with the array behind the feeder, on the small and edge
# builds unless BUILDS names others
set -u
cd "$(dirname "$0")/../../.."

# Build in the folder given, so that runs side by side never share one
exec dv/unit/run_unit.sh -u feed -b "small edge" -T 3600 "${1:-${BUILD_DIR:-build/unit/feed}}" \
  -- tb_feed rtl/pkg/abx_cfg_pkg.sv rtl/pkg/abx_pkg.sv rtl/lib/abx_secded_pkg.sv \
  rtl/lib/abx_secded_enc.sv rtl/lib/abx_secded_dec.sv \
  rtl/array/abx_array_pkg.sv rtl/array/abx_array_cell.sv rtl/array/abx_array_chk.sv \
  rtl/array/abx_array_drain.sv rtl/array/abx_array.sv \
  rtl/spad/abx_spad_pkg.sv rtl/feed/abx_feed_pkg.sv rtl/feed/abx_feed_port.sv rtl/feed/abx_feed_gen.sv \
  rtl/feed/abx_feed_xbuf.sv rtl/feed/abx_feed_bsum.sv rtl/feed/abx_feed_skew.sv rtl/feed/abx_feed_emit.sv \
  rtl/lib/abx_vote.sv rtl/lib/abx_vote_fifo.sv rtl/feed/abx_feed_ecc_enc.sv \
  rtl/feed/abx_feed_ecc_dec.sv \
  rtl/feed/abx_feed.sv dv/unit/feed/tb_feed.sv
