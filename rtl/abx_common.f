rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_secded_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_onehot_to_idx.sv
rtl/lib/abx_rr_arb.sv
rtl/lib/abx_ram_sp.sv
rtl/lib/abx_ram_1r1w.sv
rtl/lib/abx_fifo.sv
rtl/lib/abx_fifo_ram.sv
rtl/lib/abx_reg_slice.sv
rtl/lib/abx_pipe.sv
rtl/lib/abx_secded_enc.sv
rtl/lib/abx_secded_dec.sv
rtl/csr/abx_csr.sv
rtl/ras/abx_ras.sv
rtl/ring/abx_ring.sv
rtl/cmpl/abx_cmpl_queue.sv
rtl/cmpl/abx_cmpl.sv
rtl/seq/abx_seq_pkg.sv
rtl/seq/abx_seq_load.sv
rtl/seq/abx_seq_issue.sv
rtl/seq/abx_seq.sv
rtl/rdma/abx_rdma.sv
rtl/wdma/abx_wdma.sv
rtl/spad/abx_spad.sv
rtl/feed/abx_feed.sv
rtl/array/abx_array.sv
rtl/acc/abx_acc.sv
rtl/post/abx_post.sv
rtl/top/abx_top.sv
