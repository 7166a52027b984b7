#!/usr/bin/env bash
# Post-processing unit testbench, on every build unless CONFIGS names some
set -u
cd "$(dirname "$0")/../../.."

# Name the sources relative to the tree, because Verilator writes each source path
# into the generated C++ and a path that differs per copy defeats the compiler cache
sources=(
  "rtl/pkg/abx_cfg_pkg.sv"
  "rtl/pkg/abx_pkg.sv"
  "rtl/lib/abx_fifo.sv"
  "rtl/lib/abx_pipe.sv"
  "rtl/lib/abx_vote.sv"
  "rtl/acc/abx_acc_fp_pkg.sv"
  "rtl/acc/abx_acc_fp_add.sv"
  "rtl/post/abx_post_fp_mul.sv"
  "rtl/post/abx_post_lane.sv"
  "rtl/post/abx_post.sv"
  "dv/unit/post/tb_post.sv"
)
csources=(
  "dv/model/abx_model.c"
  "dv/unit/post/post_ref.c"
)

BUILDS=${CONFIGS:-${BUILDS:-small edge server}} \
  exec dv/unit/run_unit.sh -u post -C "-O1" -e '^DONE tb_post$' \
  -f -CFLAGS -f "-I$PWD/dv/model" -r "+seed=${SEED:-1}" \
  "${1:-build/post}" -- tb_post "${sources[@]}" "${csources[@]}"
