// Completion ordering harness

module abx_fv_cmpl
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_fv_pkg::*;
#(
  // Keep at most S jobs of a queue of size S unreturned, as a driver does
  parameter bit STRICT_DRIVER = 1'b1
) (
  input logic         i_clk,
  input logic         i_rst_n,
  input cmpl_choice_t i_choice
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned DEPTH = MAX_JOBS_PER_QUEUE;
  localparam int unsigned REC_W = $clog2(DEPTH);
  localparam int unsigned TAGS = 64;
  localparam int unsigned TAG_IDX_W = $clog2(TAGS);

  // Write classes, told apart by address
  localparam logic [1:0] CLS_STATUS = 2'd0;
  localparam logic [1:0] CLS_ELEM = 2'd1;
  localparam logic [1:0] CLS_IDX = 2'd2;
  localparam logic [1:0] CLS_FLAGS = 2'd3;

  cmpl_choice_t ch;
  assign ch = i_choice;

  // Design under test
  q_cfg_t  [NQ-1:0]      q_cfg;
  logic    [NQ-1:0]      q_clear;
  logic    [NQ-1:0]      q_stop;
  logic                  accept_valid;
  logic                  accept_ready;
  accept_t               accept;
  logic                  final_valid;
  result_t               final_res;
  logic                  nn_valid;
  logic                  nn_ready;
  qid_t                  nn_qid;
  logic                  nn_set;
  logic    [NQ-1:0]      nn_done;
  logic                  cw_valid;
  logic                  cw_ready;
  cw_req_t               cw;
  logic                  cwr_valid;
  cw_rsp_t               cwr;
  logic    [NQ-1:0]      done_valid;
  logic    [NQ-1:0][2:0] done_count;
  logic    [NQ-1:0][15:0] used_idx;
  logic    [NQ-1:0]      q_idle;
  logic                  qerr_valid;
  q_err_t                qerr;

  abx_cmpl u_dut (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_q_cfg       (q_cfg),
    .i_q_clear     (q_clear),
    .i_q_stop      (q_stop),
    .i_accept_valid(accept_valid),
    .o_accept_ready(accept_ready),
    .i_accept      (accept),
    .i_final_valid (final_valid),
    .i_final       (final_res),
    .i_nn_valid    (nn_valid),
    .o_nn_ready    (nn_ready),
    .i_nn_qid      (nn_qid),
    .i_nn_set      (nn_set),
    .o_nn_done     (nn_done),
    .o_cw_valid    (cw_valid),
    .i_cw_ready    (cw_ready),
    .o_cw          (cw),
    .i_cwr_valid   (cwr_valid),
    .i_cwr         (cwr),
    .o_q_done_valid(done_valid),
    .o_q_done_count(done_count),
    .o_q_used_idx  (used_idx),
    .o_q_idle      (q_idle),
    .o_qerr_valid  (qerr_valid),
    .o_qerr        (qerr)
  );

  // Queue configuration, taken in reset and fixed afterwards
  logic [NQ-1:0][63:0] used_addr_r;
  logic [NQ-1:0][3:0]  size_log2_r;
  logic [NQ-1:0][16:0] qsize;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        used_addr_r[q] <= {2'b10, ch.used_base[q], 2'b00};
        size_log2_r[q] <= ch.size_log2[q];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      q_cfg[q] = '0;
      q_cfg[q].used_addr = used_addr_r[q];
      q_cfg[q].size_log2 = size_log2_r[q];
      q_cfg[q].enable = 1'b1;
      qsize[q] = 17'd1 << size_log2_r[q];
    end
  end

  // Shadow of the queues
  logic [NQ-1:0]                  stop_r;
  logic [NQ-1:0]                  clear_arm_r;
  logic [NQ-1:0][15:0]            acc_r;
  logic [NQ-1:0][15:0]            gone_r;
  logic [NQ-1:0][15:0]            uidx_r;
  logic [NQ-1:0][15:0]            el_next_r;
  logic [NQ-1:0]                  idx_out_r;
  logic [NQ-1:0][2:0]             idx_n_r;
  logic [NQ-1:0]                  notret_ok_r;
  logic [NQ-1:0]                  nn_acc_r;
  logic [NQ-1:0]                  nn_val_r;
  logic [NQ-1:0]                  nn_wr_r;

  // Shadow of the jobs, by queue and head modulo DEPTH
  logic [NQ-1:0][DEPTH-1:0]       rec_fin_r;
  logic [NQ-1:0][DEPTH-1:0]       rec_sv_r;
  logic [NQ-1:0][DEPTH-1:0]       st_pend_r;
  logic [NQ-1:0][DEPTH-1:0]       st_resp_r;
  logic [NQ-1:0][DEPTH-1:0]       el_pend_r;
  logic [NQ-1:0][DEPTH-1:0]       el_ok_r;

  // Shadow of the contexts
  logic [NUM_CTX-1:0]             ctx_held_r;
  qid_t [NUM_CTX-1:0]             ctx_q_r;
  logic [NUM_CTX-1:0][REC_W-1:0]  ctx_rec_r;

  // Outstanding writes by tag
  logic [TAGS-1:0]                tag_busy_r;
  logic [TAGS-1:0][1:0]           tag_cls_r;
  logic [TAGS-1:0]                tag_stop_r;
  logic [TAGS-1:0][REC_W-1:0]     tag_rec_r;
  logic [TAGS-1:0][2:0]           tag_n_r;

  // Pending NO_NOTIFY request of the ring side
  logic                           nn_v_r;
  qid_t                           nn_q_r;
  logic                           nn_s_r;

  logic [NQ-1:0][15:0]            unret;
  logic [NQ-1:0][2:0]             limit;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      unret[q] = acc_r[q] - gone_r[q];
      if (STRICT_DRIVER && qsize[q] < 17'(DEPTH)) begin
        limit[q] = 3'(qsize[q]);
      end else begin
        limit[q] = 3'(DEPTH);
      end
    end
  end

  // Environment: the queues are enabled, and the engine is used, only once
  // abx_cmpl has registered the configuration
  logic [1:0] settle_r;
  logic settled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (!settled) begin
      settle_r <= settle_r + 2'd1;
    end
  end

  assign settled = settle_r == 2'd3;

  // Environment: accept records within the job limit into free contexts
  logic acc_fire;
  logic fin_fire;
  qid_t fin_q;
  logic [REC_W-1:0] fin_rec;
  logic [15:0] fin_seq;

  assign acc_fire = settled && (&ch.acc_go) && unret[ch.acc_qid] < 16'(limit[ch.acc_qid]) &&
      !ctx_held_r[ch.acc_ctx] && !clear_arm_r[ch.acc_qid]
`ifdef ABX_FV_ONE_QUEUE
      && ch.acc_qid == '0 && ch.nn_qid == '0
`endif
      ;
  assign accept_valid = acc_fire;
  assign accept.qid = ch.acc_qid;
  assign accept.ctx = ch.acc_ctx;
  assign accept.head = acc_r[ch.acc_qid];

  // Environment: finals name a context held by an unfinished record
  assign fin_fire = (&ch.fin_go) && ctx_held_r[ch.fin_ctx];
  assign fin_q = ctx_q_r[ch.fin_ctx];
  assign fin_rec = ctx_rec_r[ch.fin_ctx];

  always_comb begin
    fin_seq = gone_r[fin_q];
    for (int k = 0; k < DEPTH; k++) begin
      if (REC_W'(gone_r[fin_q] + 16'(k)) == fin_rec) begin
        fin_seq = gone_r[fin_q] + 16'(k);
      end
    end
    final_res = '0;
    final_res.ctx = ch.fin_ctx;
    final_res.code = status_pick(ch.fin_ok, ch.fin_code);
    final_res.detail = ch.fin_detail;
    final_res.cycles = ch.fin_cycles;
    final_res.fault_addr = ch.fin_fault_addr;
    final_res.status_valid = ch.fin_status_valid;
    final_res.status_addr = status_addr(fin_q, fin_seq);
    final_res.used_len = used_len(fin_q, fin_seq);
  end
  assign final_valid = fin_fire;

  // Environment: NO_NOTIFY requests hold until taken
  logic nn_fire;

  assign nn_valid = nn_v_r;
  assign nn_qid = nn_q_r;
  assign nn_set = nn_s_r;
  assign nn_fire = nn_v_r && nn_ready;

  // Environment: ready at random, responses only for outstanding tags
  logic rsp_fire;
  logic [TAG_IDX_W-1:0] rsp_idx;

  assign cw_ready = |ch.cw_ready;
  // Answer the chosen tag, or the lowest outstanding one if it has nothing outstanding
  always_comb begin
    rsp_idx = ch.rsp_tag;
    if (!tag_busy_r[ch.rsp_tag]) begin
      for (int t = TAGS - 1; t >= 0; t--) begin
        if (tag_busy_r[t]) begin
          rsp_idx = TAG_IDX_W'(t);
        end
      end
    end
  end
  assign rsp_fire = ch.rsp_go && tag_busy_r[rsp_idx];
  assign cwr_valid = rsp_fire;
  assign cwr.tag = CW_TAG_W'(rsp_idx);
  assign cwr.err = &ch.rsp_err;

  assign q_stop = stop_r;
  assign q_clear = clear_arm_r;

  // Classify the offered write
  logic cw_fire;
  qid_t wq;
  logic [63:0] w_used;
  logic [63:0] el_off;
  logic w_flags;
  logic w_idx;
  logic w_elem;
  logic w_status;
  logic [1:0] w_cls;
  logic [TAG_IDX_W-1:0] w_tag;
  logic [3:0] el_n;
  logic [16:0] el_slot0;
  logic [15:0] el_h0;
  logic [15:0] el_k0;
  logic [15:0] st_seq;
  qid_t st_q;
  logic [15:0] idx_val;
  logic [15:0] idx_n;

  assign cw_fire = cw_valid && cw_ready;
  assign wq = cw.qid;
  assign w_used = used_addr_r[wq];
  assign el_off = cw.addr - w_used - 64'd4;
  assign w_flags = cw.addr == w_used && cw.nbytes == 7'd2;
  assign w_idx = cw.addr == w_used + 64'd2 && cw.nbytes == 7'd2;
  assign w_elem = cw.addr[63] && el_off < {44'd0, qsize[wq], 3'd0};
  assign w_status = !cw.addr[63];
  assign w_cls = w_status ? CLS_STATUS : w_elem ? CLS_ELEM : w_idx ? CLS_IDX : CLS_FLAGS;
  assign w_tag = cw.tag[TAG_IDX_W-1:0];
  assign el_n = cw.nbytes[6:3];
  assign el_slot0 = el_off[19:3];
  assign el_h0 = cw.data[15:0];
  assign el_k0 = el_h0 - gone_r[wq];
  assign st_seq = cw.addr[19:4];
  assign st_q = cw.addr[20+:QUEUE_W];
  assign idx_val = cw.data[15:0];
  assign idx_n = idx_val - uidx_r[wq];

  // Write checks
  logic ok_target;
  logic ok_elem_order;
  logic ok_elem_slot;
  logic ok_elem_final;
  logic ok_status;
  logic ok_idx_cover;
  logic ok_flags;

  always_comb begin
    ok_target = (32'(w_flags) + 32'(w_idx) + 32'(w_elem) + 32'(w_status)) == 32'd1 &&
        cw.tag[CW_TAG_W-1:TAG_IDX_W] == '0 && cw.tag[QUEUE_W-1:0] == wq && !tag_busy_r[w_tag];

    // Heads in acceptance order, from the oldest job or on from the last burst
    ok_elem_order = el_n >= 4'd1 && el_n <= 4'(DEPTH) && cw.nbytes[2:0] == '0 &&
        (el_h0 == gone_r[wq] || el_h0 == el_next_r[wq]) &&
        32'(el_k0) + 32'(el_n) <= 32'(unret[wq]);
    ok_elem_slot = el_off[2:0] == '0 && 32'(el_slot0) + 32'(el_n) <= 32'(qsize[wq]);
    ok_elem_final = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      logic [15:0] seq;
      logic [REC_W-1:0] rec;
      logic [15:0] slot;
      seq = el_h0 + 16'(j);
      rec = REC_W'(seq);
      slot = 16'(uidx_r[wq] + el_k0 + 16'(j)) & 16'(qsize[wq] - 17'd1);
      if (4'(j) < el_n) begin
        if (cw.data[64*j+:16] != seq) begin
          ok_elem_order = 1'b0;
        end
        if (17'(el_slot0 + 17'(j)) != {1'b0, slot}) begin
          ok_elem_slot = 1'b0;
        end
        if (!rec_fin_r[wq][rec]) begin
          ok_elem_final = 1'b0;
        end
      end
    end

    // A status block only for a finished job with a status buffer
    ok_status = cw.nbytes == 7'd16 && st_q == wq &&
        16'(st_seq - gone_r[wq]) < unret[wq] && rec_fin_r[wq][REC_W'(st_seq)] &&
        rec_sv_r[wq][REC_W'(st_seq)] && !st_pend_r[wq][REC_W'(st_seq)];

    // used.idx covers finished jobs whose writes all have their responses
    ok_idx_cover = idx_n >= 16'd1 && idx_n <= unret[wq];
    for (int k = 0; k < DEPTH; k++) begin
      logic [REC_W-1:0] rec;
      rec = REC_W'(gone_r[wq] + 16'(k));
      if (16'(k) < idx_n) begin
        if (!rec_fin_r[wq][rec] || !el_ok_r[wq][rec] || el_pend_r[wq][rec] ||
            (rec_sv_r[wq][rec] && (!st_resp_r[wq][rec] || st_pend_r[wq][rec]))) begin
          ok_idx_cover = 1'b0;
        end
      end
    end

    ok_flags = nn_acc_r[wq] && cw.data[15:0] == (nn_val_r[wq] ? USED_F_NO_NOTIFY : 16'd0);
  end

  // Response bookkeeping
  qid_t rq;
  logic [1:0] r_cls;
  logic r_err;

  assign rq = qid_t'(rsp_idx);
  assign r_cls = tag_cls_r[rsp_idx];
  assign r_err = cwr.err;

  // Log events
  logic notret;
  qid_t nr_q;

  assign notret = qerr_valid && qerr.code == LOG_NOT_RETURNED;
  assign nr_q = qerr.qid;

  // Shadow update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= '0;
      clear_arm_r <= '0;
      acc_r <= '0;
      gone_r <= '0;
      uidx_r <= '0;
      el_next_r <= '0;
      idx_out_r <= '0;
      idx_n_r <= '0;
      notret_ok_r <= '0;
      nn_acc_r <= '0;
      nn_val_r <= '0;
      nn_wr_r <= '0;
      rec_fin_r <= '0;
      rec_sv_r <= '0;
      st_pend_r <= '0;
      st_resp_r <= '0;
      el_pend_r <= '0;
      el_ok_r <= '0;
      ctx_held_r <= '0;
      ctx_q_r <= '0;
      ctx_rec_r <= '0;
      tag_busy_r <= '0;
      tag_cls_r <= '0;
      tag_stop_r <= '0;
      tag_rec_r <= '0;
      tag_n_r <= '0;
      nn_v_r <= 1'b0;
      nn_q_r <= '0;
      nn_s_r <= 1'b0;
    end else begin
      // Retire a response
      if (rsp_fire) begin
        tag_busy_r[rsp_idx] <= 1'b0;
        case (r_cls)
          CLS_STATUS: begin
            st_pend_r[rq][tag_rec_r[rsp_idx]] <= 1'b0;
            st_resp_r[rq][tag_rec_r[rsp_idx]] <= 1'b1;
          end
          CLS_ELEM: begin
            for (int j = 0; j < DEPTH; j++) begin
              if (3'(j) < tag_n_r[rsp_idx]) begin
                el_pend_r[rq][REC_W'(tag_rec_r[rsp_idx] + REC_W'(j))] <= 1'b0;
                el_ok_r[rq][REC_W'(tag_rec_r[rsp_idx] + REC_W'(j))] <= !r_err;
              end
            end
            if (r_err && tag_stop_r[rsp_idx]) begin
              notret_ok_r[rq] <= 1'b1;
            end
          end
          CLS_IDX: begin
            idx_out_r[rq] <= 1'b0;
            if (r_err && tag_stop_r[rsp_idx]) begin
              notret_ok_r[rq] <= 1'b1;
            end
          end
          default: begin
            nn_wr_r[rq] <= 1'b0;
          end
        endcase
      end

      // Record an issued write
      if (cw_fire) begin
        tag_busy_r[w_tag] <= 1'b1;
        tag_cls_r[w_tag] <= w_cls;
        tag_stop_r[w_tag] <= stop_r[wq];
        tag_rec_r[w_tag] <= w_status ? REC_W'(st_seq) : REC_W'(el_h0);
        tag_n_r[w_tag] <= 3'(el_n);
        case (w_cls)
          CLS_STATUS: begin
            st_pend_r[wq][REC_W'(st_seq)] <= 1'b1;
            st_resp_r[wq][REC_W'(st_seq)] <= 1'b0;
          end
          CLS_ELEM: begin
            for (int j = 0; j < DEPTH; j++) begin
              if (4'(j) < el_n) begin
                el_pend_r[wq][REC_W'(el_h0 + 16'(j))] <= 1'b1;
                el_ok_r[wq][REC_W'(el_h0 + 16'(j))] <= 1'b0;
              end
            end
            el_next_r[wq] <= el_h0 + 16'(el_n);
          end
          CLS_IDX: begin
            idx_out_r[wq] <= 1'b1;
            idx_n_r[wq] <= 3'(idx_n);
          end
          default: begin
            nn_acc_r[wq] <= 1'b0;
            nn_wr_r[wq] <= 1'b1;
          end
        endcase
      end

      // New record
      if (acc_fire) begin
        acc_r[ch.acc_qid] <= acc_r[ch.acc_qid] + 16'd1;
        rec_fin_r[ch.acc_qid][REC_W'(acc_r[ch.acc_qid])] <= 1'b0;
        rec_sv_r[ch.acc_qid][REC_W'(acc_r[ch.acc_qid])] <= 1'b0;
        st_pend_r[ch.acc_qid][REC_W'(acc_r[ch.acc_qid])] <= 1'b0;
        st_resp_r[ch.acc_qid][REC_W'(acc_r[ch.acc_qid])] <= 1'b0;
        el_pend_r[ch.acc_qid][REC_W'(acc_r[ch.acc_qid])] <= 1'b0;
        el_ok_r[ch.acc_qid][REC_W'(acc_r[ch.acc_qid])] <= 1'b0;
        ctx_held_r[ch.acc_ctx] <= 1'b1;
        ctx_q_r[ch.acc_ctx] <= ch.acc_qid;
        ctx_rec_r[ch.acc_ctx] <= REC_W'(acc_r[ch.acc_qid]);
      end

      // Final result
      if (fin_fire) begin
        ctx_held_r[ch.fin_ctx] <= 1'b0;
        rec_fin_r[fin_q][fin_rec] <= 1'b1;
        rec_sv_r[fin_q][fin_rec] <= final_res.status_valid;
      end

      // Returned and dropped jobs leave in order
      for (int q = 0; q < NQ; q++) begin
        if (done_valid[q]) begin
          gone_r[q] <= gone_r[q] + 16'(done_count[q]);
          uidx_r[q] <= uidx_r[q] + 16'(done_count[q]);
        end
      end
      if (notret) begin
        gone_r[nr_q] <= gone_r[nr_q] + 16'd1;
      end

      // NO_NOTIFY requests
      if (nn_fire) begin
        nn_v_r <= 1'b0;
        nn_acc_r[nn_q_r] <= 1'b1;
        nn_val_r[nn_q_r] <= nn_s_r;
      end
      if (settled && !nn_v_r && (&ch.nn_go) && !clear_arm_r[ch.nn_qid]
`ifdef ABX_FV_ONE_QUEUE
          && ch.nn_qid == '0
`endif
          ) begin
        nn_v_r <= 1'b1;
        nn_q_r <= ch.nn_qid;
        nn_s_r <= ch.nn_set;
      end

      // Stop, and the clear that ends a queue reset once the queue is idle
      for (int q = 0; q < NQ; q++) begin
        if ((&ch.stop_go[q]) && !clear_arm_r[q]) begin
          stop_r[q] <= 1'b1;
        end
        if (stop_r[q] && q_idle[q] && ch.clear_go[q] && !clear_arm_r[q] &&
            !(acc_fire && ch.acc_qid == qid_t'(q)) && !(nn_v_r && nn_q_r == qid_t'(q)) &&
            !(!nn_v_r && (&ch.nn_go) && ch.nn_qid == qid_t'(q))) begin
          clear_arm_r[q] <= 1'b1;
          stop_r[q] <= 1'b0;
        end
        if (clear_arm_r[q]) begin
          clear_arm_r[q] <= 1'b0;
          acc_r[q] <= '0;
          gone_r[q] <= '0;
          uidx_r[q] <= '0;
          el_next_r[q] <= '0;
          notret_ok_r[q] <= 1'b0;
        end
      end
    end
  end

  // Property terms per queue
  logic [NQ-1:0] elem_issue;
  logic [NQ-1:0] status_issue;
  logic [NQ-1:0] idx_issue;
  logic [NQ-1:0] flags_issue;
  logic [NQ-1:0] idx_ack;
  logic [NQ-1:0] flags_ack;
  logic [NQ-1:0] notret_q;
  logic [NQ-1:0] idle_clean;
  logic [NQ-1:0] nn_take_q;
  logic [NQ-1:0] log_room;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      elem_issue[q] = cw_valid && wq == qid_t'(q) && w_elem;
      status_issue[q] = cw_valid && wq == qid_t'(q) && w_status;
      idx_issue[q] = cw_valid && wq == qid_t'(q) && w_idx && !w_elem;
      flags_issue[q] = cw_valid && wq == qid_t'(q) && w_flags && !w_elem;
      idx_ack[q] = rsp_fire && rq == qid_t'(q) && r_cls == CLS_IDX && !r_err;
      flags_ack[q] = rsp_fire && rq == qid_t'(q) && r_cls == CLS_FLAGS;
      notret_q[q] = notret && nr_q == qid_t'(q);
      nn_take_q[q] = nn_fire && nn_q_r == qid_t'(q);
      idle_clean[q] = unret[q] == '0 && !idx_out_r[q];
      for (int t = 0; t < TAGS; t++) begin
        if (tag_busy_r[t] && qid_t'(t) == qid_t'(q) && tag_cls_r[t] != CLS_FLAGS) begin
          idle_clean[q] = 1'b0;
        end
      end
    end
  end

  // A final finds exactly one record
  logic final_one;

  assign final_one = u_dut.final_hit != '0 &&
      (u_dut.final_hit & (u_dut.final_hit - 1'b1)) == '0;

  // Cover points
  logic [NQ-1:0] split_issue;

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      split_issue[q] = cw_fire && elem_issue[q] && el_h0 != gone_r[q];
    end
  end

  // Stop level when each batch left idle, seen from outside the queue engine
  logic [NQ-1:0] round_stop_r;

  // Induction invariants: the queue engines agree with the shadow
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_STEP = 3'd1;
  localparam logic [2:0] S_ELEM = 3'd2;
  localparam logic [2:0] S_WAIT = 3'd3;
  localparam logic [2:0] S_IDX = 3'd4;
  localparam logic [2:0] S_IDX_WAIT = 3'd5;
  localparam logic [2:0] S_FAILED = 3'd6;

  logic [NQ-1:0] inv_count;
  logic [NQ-1:0] inv_records;
  logic [NQ-1:0] inv_ctx;
  logic [NQ-1:0] inv_state;
  logic [NQ-1:0] inv_batch;
  logic [NQ-1:0] inv_writes;
  logic [NQ-1:0] inv_tags;
  logic [NQ-1:0] inv_nn;
  logic [NQ-1:0] inv_log;
  logic [NQ-1:0] inv_cfg;

  for (genvar q = 0; q < NQ; q++) begin : g_inv
    logic [2:0] st;
    logic sl_nr;
    logic qe_nr;
    logic [2:0] np;
    logic cw_mine;
    logic [1:0] cw_kind;
    logic [3:0] busy_se;
    logic [15:0] base;
    logic [15:0] first_slot;
    logic [16:0] room;
    logic [2:0] part0_n;

    assign st = u_dut.g_queue[q].u_queue.state_r;
    assign sl_nr = u_dut.g_queue[q].u_queue.step_log_valid_r &&
        u_dut.g_queue[q].u_queue.step_log_r.code == LOG_NOT_RETURNED;
    assign qe_nr = u_dut.qerr_valid_r && u_dut.qerr_r.qid == qid_t'(q) &&
        u_dut.qerr_r.code == LOG_NOT_RETURNED;
    assign np = 3'(sl_nr) + 3'(qe_nr);
    assign cw_mine = u_dut.cw_valid_r && u_dut.cw_r.qid == qid_t'(q);
    assign cw_kind = u_dut.cw_r.tag[3:2];
    assign base = gone_r[q] + 16'(np);
    assign first_slot = uidx_r[q] & 16'(qsize[q] - 17'd1);
    assign room = qsize[q] - {1'b0, first_slot};
    assign part0_n = (17'(u_dut.g_queue[q].u_queue.batch_r) > room) ? 3'(room) :
        3'(u_dut.g_queue[q].u_queue.batch_r);

    always_comb begin
      busy_se = '0;
      for (int t = 0; t < TAGS; t++) begin
        if (tag_busy_r[t] && qid_t'(t) == qid_t'(q) && !tag_cls_r[t][1]) begin
          busy_se = busy_se + 4'd1;
        end
      end
    end

    always_comb begin
      // Occupancy and pointers
      inv_count[q] = used_addr_r[q][63:62] == 2'b10 && used_addr_r[q][1:0] == '0 &&
          unret[q] <= 16'(limit[q]) &&
          16'(u_dut.g_queue[q].u_queue.count_r) + 16'(np) == unret[q] &&
          u_dut.g_queue[q].u_queue.rd_ptr_r == REC_W'(base) &&
          u_dut.g_queue[q].u_queue.wr_ptr_r == REC_W'(acc_r[q]) &&
          u_dut.g_queue[q].u_queue.used_idx_r == uidx_r[q];

      // Live records hold their head, finish state and owning context
      inv_records[q] = 1'b1;
      for (int k = 0; k < DEPTH; k++) begin
        logic [15:0] seq;
        logic [REC_W-1:0] sl;
        seq = base + 16'(k);
        sl = REC_W'(seq);
        if (3'(k) < u_dut.g_queue[q].u_queue.count_r) begin
          if (u_dut.g_queue[q].u_queue.rec_head_r[sl] != seq ||
              u_dut.g_queue[q].u_queue.rec_final_r[sl] != rec_fin_r[q][sl] ||
              (rec_fin_r[q][sl] &&
               (u_dut.g_queue[q].u_queue.rec_res_r[sl].status_valid != rec_sv_r[q][sl] ||
                u_dut.g_queue[q].u_queue.rec_res_r[sl].code == LOG_NOT_RETURNED ||
                u_dut.g_queue[q].u_queue.rec_res_r[sl].status_addr != status_addr(q, seq))) ||
              (!rec_fin_r[q][sl] &&
               (!ctx_held_r[u_dut.g_queue[q].u_queue.rec_ctx_r[sl]] ||
                ctx_q_r[u_dut.g_queue[q].u_queue.rec_ctx_r[sl]] != qid_t'(q) ||
                ctx_rec_r[u_dut.g_queue[q].u_queue.rec_ctx_r[sl]] != sl))) begin
            inv_records[q] = 1'b0;
          end
        end
        if (16'(k) >= unret[q] && (st_pend_r[q][sl] || el_pend_r[q][sl])) begin
          inv_records[q] = 1'b0;
        end
      end
      if (np != '0 && !rec_fin_r[q][REC_W'(gone_r[q])]) begin
        inv_records[q] = 1'b0;
      end
      if (np == 3'd2 && !rec_fin_r[q][REC_W'(gone_r[q] + 16'd1)]) begin
        inv_records[q] = 1'b0;
      end

      // Held contexts name a live unfinished record
      inv_ctx[q] = 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_held_r[c] && ctx_q_r[c] == qid_t'(q)) begin
          if (!({1'b0, 2'(ctx_rec_r[c] - REC_W'(base))} <
                u_dut.g_queue[q].u_queue.count_r) ||
              rec_fin_r[q][ctx_rec_r[c]] ||
              u_dut.g_queue[q].u_queue.rec_ctx_r[ctx_rec_r[c]] != ctx_t'(c)) begin
            inv_ctx[q] = 1'b0;
          end
        end
      end

      // Engine state against the outstanding writes
      inv_state[q] = st <= S_FAILED &&
          u_dut.g_queue[q].u_queue.outstanding_r ==
          4'(busy_se) + 4'(cw_mine && !cw_kind[1]) &&
          idx_out_r[q] == (st == S_IDX_WAIT && !(cw_mine && cw_kind == 2'd2)) &&
          (!(cw_mine && cw_kind == 2'd2) || st == S_IDX_WAIT) &&
          (!(round_stop_r[q] && st != S_IDLE) || stop_r[q] || clear_arm_r[q]) &&
          (!(u_dut.g_queue[q].u_queue.ring_err_r && round_stop_r[q]) || notret_ok_r[q]) &&
          (st == S_IDLE || u_dut.g_queue[q].u_queue.round_stop_r == round_stop_r[q]) &&
          (!(u_dut.g_queue[q].u_queue.drop_r && st == S_FAILED) || notret_ok_r[q]) &&
          (!u_dut.g_queue[q].u_queue.drop_r || stop_r[q] || clear_arm_r[q]) &&
          (!u_dut.g_queue[q].u_queue.drop_r || st == S_IDLE || st == S_FAILED ||
           round_stop_r[q]) &&
          (!clear_arm_r[q] || (unret[q] == '0 && !stop_r[q] && !nn_acc_r[q] && !nn_wr_r[q] &&
                               !(nn_v_r && nn_q_r == qid_t'(q)) && !idx_out_r[q] &&
                               busy_se == '0 && !cw_mine && (st == S_IDLE || st == S_FAILED) &&
                               !u_dut.g_queue[q].u_queue.o_log_valid && np == '0));
      case (st)
        S_IDLE: begin
          if (busy_se != '0 || (cw_mine && cw_kind != 2'd3) ||
              u_dut.g_queue[q].u_queue.ring_err_r) begin
            inv_state[q] = 1'b0;
          end
        end
        S_FAILED: begin
          if (busy_se != '0 || (cw_mine && cw_kind != 2'd3)) begin
            inv_state[q] = 1'b0;
          end
        end
        S_IDX, S_IDX_WAIT: begin
          if (np != '0 || busy_se != '0 || (cw_mine && !cw_kind[1])) begin
            inv_state[q] = 1'b0;
          end
        end
        default: begin
          if (np != '0) begin
            inv_state[q] = 1'b0;
          end
        end
      endcase

      // The batch: finished jobs at the head, element parts at the ring position
      inv_batch[q] = 1'b1;
      if (st != S_IDLE && st != S_FAILED) begin
        inv_batch[q] = u_dut.g_queue[q].u_queue.batch_r != '0 &&
            u_dut.g_queue[q].u_queue.batch_r <= u_dut.g_queue[q].u_queue.count_r &&
            u_dut.g_queue[q].u_queue.part0_n_r == part0_n &&
            u_dut.g_queue[q].u_queue.part0_addr_r ==
            used_addr_r[q] + 64'd4 + {45'd0, first_slot, 3'd0} &&
            u_dut.g_queue[q].u_queue.part1_addr_r == used_addr_r[q] + 64'd4 &&
            (st != S_STEP || u_dut.g_queue[q].u_queue.step_r < u_dut.g_queue[q].u_queue.batch_r) &&
            (st != S_STEP || !u_dut.g_queue[q].u_queue.ring_err_r) &&
            (!u_dut.g_queue[q].u_queue.part_r || st != S_STEP) &&
            (!u_dut.g_queue[q].u_queue.part_r || st != S_ELEM || (cw_mine && cw_kind == 2'd1) ||
             el_next_r[q] == gone_r[q] + 16'(part0_n)) &&
            (!u_dut.g_queue[q].u_queue.part_r || st != S_ELEM ||
             u_dut.g_queue[q].u_queue.part0_n_r != u_dut.g_queue[q].u_queue.batch_r);
        for (int k = 0; k < DEPTH; k++) begin
          if (3'(k) < u_dut.g_queue[q].u_queue.batch_r &&
              !rec_fin_r[q][REC_W'(gone_r[q] + 16'(k))]) begin
            inv_batch[q] = 1'b0;
          end
        end
      end

      // Writes issued in this round, per job
      inv_writes[q] = 1'b1;
      for (int k = 0; k < DEPTH; k++) begin
        logic [REC_W-1:0] sl;
        logic st_done;
        logic st_none;
        logic el_done;
        logic el_none;
        logic in_cw_st;
        logic in_cw_el;
        sl = REC_W'(gone_r[q] + 16'(k));
        in_cw_st = cw_mine && cw_kind == 2'd0 && u_dut.cw_r.addr[19:4] == gone_r[q] + 16'(k);
        in_cw_el = cw_mine && cw_kind == 2'd1 &&
            16'(gone_r[q] + 16'(k) - u_dut.cw_r.data[15:0]) < 16'(u_dut.cw_r.nbytes[6:3]);
        st_done = !rec_sv_r[q][sl] || st_pend_r[q][sl] || st_resp_r[q][sl] || in_cw_st;
        st_none = !st_pend_r[q][sl] && !in_cw_st;
        el_done = el_pend_r[q][sl] || el_ok_r[q][sl] || in_cw_el ||
            u_dut.g_queue[q].u_queue.ring_err_r;
        el_none = !el_pend_r[q][sl] && !in_cw_el;
        if (3'(k) < u_dut.g_queue[q].u_queue.batch_r) begin
          case (st)
            S_STEP: begin
              if (3'(k) < u_dut.g_queue[q].u_queue.step_r) begin
                if (!st_done) inv_writes[q] = 1'b0;
              end else begin
                if (!st_none) inv_writes[q] = 1'b0;
              end
              if (!el_none) inv_writes[q] = 1'b0;
            end
            S_ELEM: begin
              if (!st_done) inv_writes[q] = 1'b0;
              if (u_dut.g_queue[q].u_queue.part_r &&
                  3'(k) < u_dut.g_queue[q].u_queue.part0_n_r) begin
                if (!el_done) inv_writes[q] = 1'b0;
              end else begin
                if (!el_none) inv_writes[q] = 1'b0;
              end
            end
            S_WAIT: begin
              if (!st_done || !el_done) inv_writes[q] = 1'b0;
            end
            S_IDX, S_IDX_WAIT: begin
              if (!st_done || !el_done || st_pend_r[q][sl] || el_pend_r[q][sl] ||
                  (rec_sv_r[q][sl] && !st_resp_r[q][sl]) || !el_ok_r[q][sl]) begin
                inv_writes[q] = 1'b0;
              end
            end
            default: begin
              if (!st_none || !el_none) inv_writes[q] = 1'b0;
            end
          endcase
        end else begin
          if (!st_none || !el_none) inv_writes[q] = 1'b0;
        end
      end
      if ((st == S_IDX || st == S_IDX_WAIT) && u_dut.g_queue[q].u_queue.ring_err_r) begin
        inv_writes[q] = 1'b0;
      end

      // Outstanding tags match the engine's tag layout
      inv_tags[q] = 1'b1;
      for (int t = 0; t < TAGS; t++) begin
        if (tag_busy_r[t] && qid_t'(t) == qid_t'(q)) begin
          if (tag_cls_r[t] != 2'(t >> 2) || (tag_stop_r[t] && !stop_r[q]) ||
              (round_stop_r[q] && tag_cls_r[t] != CLS_FLAGS && !tag_stop_r[t])) begin
            inv_tags[q] = 1'b0;
          end
          case (tag_cls_r[t])
            CLS_STATUS: begin
              if (tag_rec_r[t] != 2'(t >> 4) || !st_pend_r[q][tag_rec_r[t]]) begin
                inv_tags[q] = 1'b0;
              end
            end
            CLS_ELEM: begin
              if ((t >> 4) == 0) begin
                if (tag_rec_r[t] != REC_W'(gone_r[q]) ||
                    tag_n_r[t] != u_dut.g_queue[q].u_queue.part0_n_r) begin
                  inv_tags[q] = 1'b0;
                end
              end else if ((t >> 4) == 1) begin
                if (tag_rec_r[t] != REC_W'(gone_r[q] + 16'(u_dut.g_queue[q].u_queue.part0_n_r)) ||
                    tag_n_r[t] != u_dut.g_queue[q].u_queue.batch_r -
                    u_dut.g_queue[q].u_queue.part0_n_r) begin
                  inv_tags[q] = 1'b0;
                end
              end else begin
                inv_tags[q] = 1'b0;
              end
              if (st != S_ELEM && st != S_WAIT) begin
                inv_tags[q] = 1'b0;
              end
              for (int j = 0; j < DEPTH; j++) begin
                if (3'(j) < tag_n_r[t] && !el_pend_r[q][REC_W'(tag_rec_r[t] + REC_W'(j))]) begin
                  inv_tags[q] = 1'b0;
                end
              end
            end
            CLS_IDX: begin
              if ((t >> 4) != 0 || idx_n_r[q] != u_dut.g_queue[q].u_queue.batch_r) begin
                inv_tags[q] = 1'b0;
              end
            end
            default: begin
              if ((t >> 4) != 0) begin
                inv_tags[q] = 1'b0;
              end
            end
          endcase
        end
      end
      if (cw_mine && (u_dut.cw_r.tag[CW_TAG_W-1:TAG_IDX_W] != '0 || cw_kind != w_cls)) begin
        inv_tags[q] = 1'b0;
      end

      // The write waiting in the output register, as it will be recorded
      if (cw_mine) begin
        case (w_cls)
          CLS_STATUS: begin
            if (u_dut.cw_r.tag[5:4] != REC_W'(st_seq)) begin
              inv_tags[q] = 1'b0;
            end
          end
          CLS_ELEM: begin
            if (u_dut.cw_r.tag[5:4] == 2'd0) begin
              if (el_h0 != gone_r[q] || 3'(el_n) != u_dut.g_queue[q].u_queue.part0_n_r) begin
                inv_tags[q] = 1'b0;
              end
            end else if (u_dut.cw_r.tag[5:4] == 2'd1) begin
              if (el_h0 != gone_r[q] + 16'(u_dut.g_queue[q].u_queue.part0_n_r) ||
                  3'(el_n) != u_dut.g_queue[q].u_queue.batch_r -
                  u_dut.g_queue[q].u_queue.part0_n_r) begin
                inv_tags[q] = 1'b0;
              end
            end else begin
              inv_tags[q] = 1'b0;
            end
            if (st != S_ELEM && st != S_WAIT) begin
              inv_tags[q] = 1'b0;
            end
          end
          CLS_IDX: begin
            if (u_dut.cw_r.tag[5:4] != 2'd0 || st != S_IDX_WAIT ||
                idx_n != 16'(u_dut.g_queue[q].u_queue.batch_r)) begin
              inv_tags[q] = 1'b0;
            end
          end
          default: begin
            if (u_dut.cw_r.tag[5:4] != 2'd0) begin
              inv_tags[q] = 1'b0;
            end
          end
        endcase
      end
      if (tag_busy_r[TAG_IDX_W'({2'd0, 2'd2, qid_t'(q)})] != idx_out_r[q]) begin
        inv_tags[q] = 1'b0;
      end
      for (int r = 0; r < DEPTH; r++) begin
        logic covered;
        covered = 1'b0;
        for (int t = 0; t < TAGS; t++) begin
          if (tag_busy_r[t] && qid_t'(t) == qid_t'(q) && tag_cls_r[t] == CLS_ELEM &&
              {1'b0, REC_W'(REC_W'(r) - tag_rec_r[t])} < tag_n_r[t]) begin
            covered = 1'b1;
          end
        end
        if (covered != el_pend_r[q][r] ||
            tag_busy_r[TAG_IDX_W'({2'(r), 2'd0, qid_t'(q)})] != st_pend_r[q][r]) begin
          inv_tags[q] = 1'b0;
        end
      end

      // NO_NOTIFY writes
      inv_nn[q] = u_dut.g_queue[q].u_queue.nn_pend_r == (nn_acc_r[q] || nn_wr_r[q]) &&
          u_dut.g_queue[q].u_queue.nn_issued_r == (nn_wr_r[q] || (cw_mine && cw_kind == 2'd3)) &&
          (!u_dut.g_queue[q].u_queue.nn_pend_r ||
           u_dut.g_queue[q].u_queue.nn_set_r == nn_val_r[q]) &&
          !(nn_acc_r[q] && nn_wr_r[q]) &&
          (!(cw_mine && cw_kind == 2'd3) || (nn_acc_r[q] && !nn_wr_r[q]));
      for (int t = 0; t < TAGS; t++) begin
        if (qid_t'(t) == qid_t'(q) && 2'(t >> 2) == 2'd3 &&
            tag_busy_r[t] != ((t >> 4) == 0 && nn_wr_r[q])) begin
          inv_nn[q] = 1'b0;
        end
      end

      // Entries not yet returned, on their way to the log
      inv_log[q] = (!sl_nr || (st == S_FAILED && u_dut.g_queue[q].u_queue.drop_r)) &&
          (!qe_nr || notret_ok_r[q]) &&
          (!qe_nr || u_dut.qerr_r.head == gone_r[q]) &&
          (!sl_nr || u_dut.g_queue[q].u_queue.step_log_r.head == gone_r[q] + 16'(qe_nr)) &&
          (!sl_nr || u_dut.g_queue[q].u_queue.step_log_r.qid == qid_t'(q)) &&
          (!u_dut.g_queue[q].u_queue.step_log_valid_r ||
       u_dut.g_queue[q].u_queue.step_log_r.qid == qid_t'(q)) &&
      u_dut.g_queue[q].u_queue.u_err_fifo.write_ptr_r ==
      3'(u_dut.g_queue[q].u_queue.u_err_fifo.read_ptr_r +
         3'(u_dut.g_queue[q].u_queue.u_err_fifo.count_r)) &&
      u_dut.g_queue[q].u_queue.u_err_fifo.count_r <= 4'd8 &&
      u_dut.g_queue[q].u_queue.u_err_fifo.valid_r ==
      (u_dut.g_queue[q].u_queue.u_err_fifo.count_r != '0) &&
      (u_dut.g_queue[q].u_queue.u_err_fifo.ready_r ==
       (u_dut.g_queue[q].u_queue.u_err_fifo.count_r != 4'd8) ||
       u_dut.g_queue[q].u_queue.u_err_fifo.count_r == '0);
      for (int k = 0; k < 8; k++) begin
        logic [2:0] slot;
        q_err_t entry;
        slot = 3'(u_dut.g_queue[q].u_queue.u_err_fifo.read_ptr_r + 3'(k));
        entry = q_err_t'(u_dut.g_queue[q].u_queue.u_err_fifo.mem[slot]);
        if (4'(k) < u_dut.g_queue[q].u_queue.u_err_fifo.count_r &&
            (entry.qid != qid_t'(q) || entry.code == LOG_NOT_RETURNED)) begin
          inv_log[q] = 1'b0;
        end
      end
    end

    // The engine's copy of the configuration, and no traffic before it is settled
    always_comb begin
      logic [63:0] ring_next;
      ring_next = used_addr_r[q] + 64'h8_0004;
      inv_cfg[q] = 1'b1;
      if (settle_r != '0) begin
        inv_cfg[q] = u_dut.used_addr_r[q] == used_addr_r[q] &&
            u_dut.size_log2_r[q] == size_log2_r[q];
      end
      if (settle_r >= 2'd2) begin
        inv_cfg[q] = inv_cfg[q] && u_dut.cfg_r[q].flags_addr == used_addr_r[q] &&
            u_dut.cfg_r[q].idx_addr == used_addr_r[q] + 64'd2 &&
            u_dut.cfg_r[q].ring_addr == used_addr_r[q] + 64'd4 &&
            u_dut.cfg_r[q].ring_high_next == ring_next[63:19] &&
            u_dut.cfg_r[q].size_mask == 16'(qsize[q] - 17'd1);
      end
      if (!settled) begin
        inv_cfg[q] = inv_cfg[q] && acc_r[q] == '0 && gone_r[q] == '0 && uidx_r[q] == '0 &&
            !nn_acc_r[q] && !nn_wr_r[q] && !nn_v_r && !cw_valid && ctx_held_r == '0 &&
            tag_busy_r == '0 && st == S_IDLE;
      end
    end

    assign log_room[q] = !u_dut.g_queue[q].u_queue.err_push ||
        u_dut.g_queue[q].u_queue.err_fifo_ready;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear_arm_r[q]) begin
        round_stop_r[q] <= 1'b0;
      end else if (st == S_IDLE && u_dut.g_queue[q].u_queue.run_len != '0) begin
        round_stop_r[q] <= stop_r[q];
      end
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Writes hold while stalled
  logic cw_hold_r;
  cw_req_t cw_prev_r;

  always_ff @(posedge i_clk) begin
    cw_hold_r <= i_rst_n && cw_valid && !cw_ready;
    cw_prev_r <= cw;
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      a_cw_hold : assert (!cw_hold_r || (cw_valid && cw == cw_prev_r));
      a_accept_room : assert (!acc_fire || accept_ready);
      a_final_hit : assert (!fin_fire || final_one);
      a_target : assert (!cw_valid || ok_target);
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_check
    always_comb begin
      if (!init_r && i_rst_n) begin
        a_elem_order : assert (!elem_issue[q] || ok_elem_order);
        a_elem_slot : assert (!elem_issue[q] || ok_elem_slot);
        a_elem_final : assert (!elem_issue[q] || ok_elem_final);
        a_status : assert (!status_issue[q] || ok_status);
        a_idx_cover : assert (!idx_issue[q] || ok_idx_cover);
        a_idx_single : assert (!idx_issue[q] || !idx_out_r[q]);
        a_done : assert (done_valid[q] == idx_ack[q] && (!done_valid[q] ||
                                                         done_count[q] == idx_n_r[q]));
        a_used_idx : assert (used_idx[q] == uidx_r[q]);
        a_not_returned : assert (!notret_q[q] || (unret[q] != '0 &&
                                 qerr.head == gone_r[q] && notret_ok_r[q] &&
                                 rec_fin_r[q][REC_W'(gone_r[q])]));
        a_idle : assert (!q_idle[q] || idle_clean[q]);
        a_flags : assert (!flags_issue[q] || ok_flags);
        a_nn_done : assert (nn_done[q] == flags_ack[q]);
        a_nn_take : assert (!nn_take_q[q] || (!nn_acc_r[q] && !nn_wr_r[q]));
`ifdef ABX_FV_LOG_ROOM
        a_log_room : assert (log_room[q]);
`endif
        i_count : assert (inv_count[q]);
        i_records : assert (inv_records[q]);
        i_ctx : assert (inv_ctx[q]);
        i_state : assert (inv_state[q]);
        i_batch : assert (inv_batch[q]);
        i_writes : assert (inv_writes[q]);
        i_tags : assert (inv_tags[q]);
        i_nn : assert (inv_nn[q]);
        i_log : assert (inv_log[q]);
        i_cfg : assert (inv_cfg[q]);
        c_split : cover (split_issue[q]);
        c_batch : cover (done_valid[q] && done_count[q] == 3'(DEPTH));
        c_not_returned : cover (notret_q[q]);
        c_reset_done : cover (clear_arm_r[q] && notret_ok_r[q]);
      end
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  a_cw_hold :
  assert property (cw_valid && !cw_ready |=> cw_valid && $stable(cw));
  a_accept_room :
  assert property (acc_fire |-> accept_ready);
  a_final_hit :
  assert property (fin_fire |-> final_one);
  a_target :
  assert property (cw_valid |-> ok_target);

  for (genvar q = 0; q < NQ; q++) begin : g_sva
    a_elem_order :
    assert property (elem_issue[q] |-> ok_elem_order);
    a_elem_slot :
    assert property (elem_issue[q] |-> ok_elem_slot);
    a_elem_final :
    assert property (elem_issue[q] |-> ok_elem_final);
    a_status :
    assert property (status_issue[q] |-> ok_status);
    a_idx_cover :
    assert property (idx_issue[q] |-> ok_idx_cover);
    a_idx_single :
    assert property (idx_issue[q] |-> !idx_out_r[q]);
    a_done :
    assert property (done_valid[q] |-> idx_ack[q] && done_count[q] == idx_n_r[q]);
    a_done_all :
    assert property (idx_ack[q] |-> done_valid[q]);
    a_used_idx :
    assert property (used_idx[q] == uidx_r[q]);
    a_not_returned :
    assert property (notret_q[q] |-> unret[q] != '0 && qerr.head == gone_r[q] &&
                     notret_ok_r[q] && rec_fin_r[q][REC_W'(gone_r[q])]);
    a_idle :
    assert property (q_idle[q] |-> idle_clean[q]);
    a_flags :
    assert property (flags_issue[q] |-> ok_flags);
    a_nn_done :
    assert property (nn_done[q] == flags_ack[q]);
    a_nn_take :
    assert property (nn_take_q[q] |-> !nn_acc_r[q] && !nn_wr_r[q]);
    a_log_room :
    assert property (log_room[q]);
    i_count :
    assert property (inv_count[q]);
    i_records :
    assert property (inv_records[q]);
    i_ctx :
    assert property (inv_ctx[q]);
    i_state :
    assert property (inv_state[q]);
    i_batch :
    assert property (inv_batch[q]);
    i_writes :
    assert property (inv_writes[q]);
    i_tags :
    assert property (inv_tags[q]);
    i_nn :
    assert property (inv_nn[q]);
    i_log :
    assert property (inv_log[q]);
    i_cfg :
    assert property (inv_cfg[q]);
    c_split :
    cover property (split_issue[q]);
    c_batch :
    cover property (done_valid[q] && done_count[q] == 3'(DEPTH));
    c_not_returned :
    cover property (notret_q[q]);
  end

  // Count the events a random run reached
  int unsigned n_done;
  int unsigned n_batch;
  int unsigned n_split;
  int unsigned n_error;
  int unsigned n_not_returned;
  int unsigned n_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_done <= 0;
      n_batch <= 0;
      n_split <= 0;
      n_error <= 0;
      n_not_returned <= 0;
      n_clear <= 0;
    end else begin
      n_done <= n_done + $countones(done_valid);
      n_batch <= n_batch + $countones(done_valid & {NQ{done_count[0] == 3'(DEPTH)}});
      n_split <= n_split + $countones(split_issue);
      n_error <= n_error + 32'(rsp_fire && r_err && r_cls != CLS_STATUS);
      n_not_returned <= n_not_returned + 32'(notret);
      n_clear <= n_clear + $countones(clear_arm_r);
    end
  end

  final begin
    $display("events: %0d returns, %0d full batches on queue 0, %0d split bursts",
             n_done, n_batch, n_split);
    $display("events: %0d used-ring errors, %0d not returned, %0d queue clears",
             n_error, n_not_returned, n_clear);
  end
`endif

endmodule
