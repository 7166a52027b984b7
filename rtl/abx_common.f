rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/csr/abx_csr.sv
rtl/ras/abx_ras.sv
rtl/ring/abx_ring.sv
rtl/cmpl/abx_cmpl.sv
rtl/seq/abx_seq.sv
rtl/rdma/abx_rdma.sv
rtl/wdma/abx_wdma.sv
rtl/spad/abx_spad.sv
rtl/feed/abx_feed.sv
rtl/array/abx_array.sv
rtl/acc/abx_acc.sv
rtl/post/abx_post.sv
rtl/top/abx_top.sv
