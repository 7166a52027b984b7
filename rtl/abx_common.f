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
rtl/lib/abx_req_buf.sv
rtl/lib/abx_pipe.sv
rtl/lib/abx_secded_enc.sv
rtl/lib/abx_secded_dec.sv
rtl/lib/abx_vote.sv
rtl/lib/abx_vote_fifo.sv
rtl/acc/abx_acc_fp_pkg.sv
rtl/acc/abx_acc_pkg.sv
rtl/array/abx_array_pkg.sv
rtl/feed/abx_feed_pkg.sv
rtl/rdma/abx_rdma_pkg.sv
rtl/seq/abx_seq_pkg.sv
rtl/spad/abx_spad_pkg.sv
rtl/wdma/abx_wdma_pkg.sv
rtl/acc/abx_acc.sv
rtl/acc/abx_acc_out.sv
rtl/acc/abx_acc_slots.sv
rtl/acc/abx_acc_cvt.sv
rtl/acc/abx_acc_stash.sv
rtl/acc/abx_acc_half.sv
rtl/acc/abx_acc_fp_add.sv
rtl/acc/abx_acc_lane.sv
rtl/array/abx_array.sv
rtl/array/abx_array_cell.sv
rtl/array/abx_array_chk.sv
rtl/array/abx_array_drain.sv
rtl/cmpl/abx_cmpl.sv
rtl/cmpl/abx_cmpl_queue.sv
rtl/csr/abx_csr.sv
rtl/csr/abx_csr_counter.sv
rtl/csr/abx_csr_log.sv
rtl/csr/abx_csr_queue.sv
rtl/feed/abx_feed.sv
rtl/feed/abx_feed_bsum.sv
rtl/feed/abx_feed_emit.sv
rtl/feed/abx_feed_ecc_dec.sv
rtl/feed/abx_feed_ecc_enc.sv
rtl/feed/abx_feed_gen.sv
rtl/feed/abx_feed_port.sv
rtl/feed/abx_feed_skew.sv
rtl/feed/abx_feed_xbuf.sv
rtl/post/abx_post.sv
rtl/post/abx_post_fp_mul.sv
rtl/post/abx_post_lane.sv
rtl/ras/abx_ras.sv
rtl/ras/abx_ras_ctx.sv
rtl/ras/abx_ras_final.sv
rtl/ras/abx_ras_log.sv
rtl/ras/abx_ras_queue.sv
rtl/rdma/abx_rdma.sv
rtl/rdma/abx_rdma_gen.sv
rtl/rdma/abx_rdma_resp.sv
rtl/rdma/abx_rdma_slots.sv
rtl/rdma/abx_rdma_track.sv
rtl/ring/abx_ring.sv
rtl/ring/abx_ring_accept.sv
rtl/ring/abx_ring_cmd_check.sv
rtl/ring/abx_ring_disp.sv
rtl/ring/abx_ring_poll.sv
rtl/ring/abx_ring_rows.sv
rtl/ring/abx_ring_walk.sv
rtl/seq/abx_seq.sv
rtl/seq/abx_seq_issue.sv
rtl/seq/abx_seq_load.sv
rtl/spad/abx_spad.sv
rtl/spad/abx_spad_arb.sv
rtl/spad/abx_spad_bank.sv
rtl/spad/abx_spad_enc.sv
rtl/spad/abx_spad_event.sv
rtl/spad/abx_spad_rsp.sv
rtl/spad/abx_spad_scrub.sv
rtl/spad/abx_spad_xbar.sv
rtl/wdma/abx_wdma.sv
rtl/wdma/abx_wdma_cw.sv
rtl/wdma/abx_wdma_read.sv
rtl/wdma/abx_wdma_rows.sv
rtl/wdma/abx_wdma_track.sv
rtl/wdma/abx_wdma_wsend.sv
rtl/top/abx_top.sv
