// Completion engine ordering harness, one queue

module abx_fv_cmpl_queue
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import abx_fv_pkg::*;
#(
  // Keep at most S jobs of a queue of size S unreturned, as a driver does
  parameter bit STRICT_DRIVER = 1'b1
) (
  input logic          i_clk,
  input logic          i_rst_n,
  input queue_choice_t i_choice
);

  localparam int unsigned DEPTH = MAX_JOBS_PER_QUEUE;
  localparam int unsigned REC_W = $clog2(DEPTH);
  localparam int unsigned TAGS = 16;
  localparam int unsigned TAG_IDX_W = $clog2(TAGS);
  localparam qid_t QID = '0;

  // Write classes, told apart by address
  localparam logic [1:0] CLS_STATUS = 2'd0;
  localparam logic [1:0] CLS_ELEM = 2'd1;
  localparam logic [1:0] CLS_IDX = 2'd2;
  localparam logic [1:0] CLS_FLAGS = 2'd3;

  // Engine states
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_STEP = 3'd1;
  localparam logic [2:0] S_ELEM = 3'd2;
  localparam logic [2:0] S_WAIT = 3'd3;
  localparam logic [2:0] S_IDX = 3'd4;
  localparam logic [2:0] S_IDX_WAIT = 3'd5;
  localparam logic [2:0] S_FAILED = 3'd6;

  queue_choice_t ch;
  assign ch = i_choice;

  // Design under test
  logic [15:0] acc_r;
  cmpl_cfg_t   cfg;
  logic        clear;
  logic        stop;
  logic        push;
  logic        full;
  logic        final_valid;
  result_t     final_res;
  logic        final_hit;
  logic        nn_valid;
  logic        nn_busy;
  logic        nn_done;
  logic        req_valid;
  cw_req_t     req;
  logic        req_take;
  logic        rsp_valid;
  cw_rsp_t     rsp;
  logic        done_valid;
  logic [2:0]  done_count;
  logic [15:0] used_idx;
  logic        idle;
  logic        log_valid;
  q_err_t      log;
  logic        log_take;

  abx_cmpl_queue #(
    .QID(0)
  ) u_dut (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (cfg),
    .i_clear      (clear),
    .i_stop       (stop),
    .i_push       (push),
    .i_push_ctx   (ch.acc_ctx),
    .i_push_head  (acc_r),
    .o_full       (full),
    .i_final_valid(final_valid),
    .i_final      (final_res),
    .o_final_hit  (final_hit),
    .i_nn_valid   (nn_valid),
    .i_nn_set     (ch.nn_set),
    .o_nn_busy    (nn_busy),
    .o_nn_done    (nn_done),
    .o_req_valid  (req_valid),
    .o_req        (req),
    .i_req_take   (req_take),
    .i_rsp_valid  (rsp_valid),
    .i_rsp        (rsp),
    .o_done_valid (done_valid),
    .o_done_count (done_count),
    .o_used_idx   (used_idx),
    .o_idle       (idle),
    .o_log_valid  (log_valid),
    .o_log        (log),
    .i_log_take   (log_take)
  );

  // Configuration, taken in reset and fixed afterwards
  logic [63:0] used_addr_r;
  logic [3:0]  size_log2_r;
  logic [16:0] qsize;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_addr_r <= {2'b10, ch.used_base, 2'b00};
      size_log2_r <= ch.size_log2;
    end
  end

  // The engine's view of it, as abx_cmpl registers it
  always_comb begin
    qsize = 17'd1 << size_log2_r;
    cfg.flags_addr = used_addr_r;
    cfg.idx_addr = used_addr_r + 64'd2;
    cfg.ring_addr = used_addr_r + 64'd4;
    cfg.ring_high_next = cfg.ring_addr[63:19] + 45'd1;
    cfg.size_mask = 16'(qsize - 17'd1);
  end

  // Shadow of the queue
  logic                          stop_r;
  logic                          clear_arm_r;
  logic [15:0]                   gone_r;
  logic [15:0]                   uidx_r;
  logic [15:0]                   el_next_r;
  logic                          idx_out_r;
  logic [2:0]                    idx_n_r;
  logic                          notret_ok_r;
  logic                          nn_acc_r;
  logic                          nn_val_r;
  logic                          nn_wr_r;
  logic                          round_stop_r;

  // Shadow of the jobs, by head modulo DEPTH
  logic [DEPTH-1:0]              rec_fin_r;
  logic [DEPTH-1:0]              rec_sv_r;
  logic [DEPTH-1:0]              st_pend_r;
  logic [DEPTH-1:0]              st_resp_r;
  logic [DEPTH-1:0]              el_pend_r;
  logic [DEPTH-1:0]              el_ok_r;

  // Shadow of the contexts
  logic [NUM_CTX-1:0]            ctx_held_r;
  logic [NUM_CTX-1:0][REC_W-1:0] ctx_rec_r;

  // Outstanding writes by tag
  logic [TAGS-1:0]               tag_busy_r;
  logic [TAGS-1:0][1:0]          tag_cls_r;
  logic [TAGS-1:0]               tag_stop_r;
  logic [TAGS-1:0][REC_W-1:0]    tag_rec_r;
  logic [TAGS-1:0][2:0]          tag_n_r;

  logic [15:0] unret;
  logic [2:0]  limit;

  assign unret = acc_r - gone_r;
  assign limit = (STRICT_DRIVER && qsize < 17'(DEPTH)) ? 3'(qsize) : 3'(DEPTH);

  // Environment: records within the job limit, finals for held contexts
  logic fin_fire;
  logic [REC_W-1:0] fin_rec;
  logic [15:0] fin_seq;

  assign push = (&ch.acc_go) && unret < 16'(limit) && !ctx_held_r[ch.acc_ctx] && !clear_arm_r;
  assign fin_fire = (&ch.fin_go) && ctx_held_r[ch.fin_ctx];
  assign fin_rec = ctx_rec_r[ch.fin_ctx];
  assign final_valid = fin_fire;

  always_comb begin
    fin_seq = gone_r;
    for (int k = 0; k < DEPTH; k++) begin
      if (REC_W'(gone_r + 16'(k)) == fin_rec) begin
        fin_seq = gone_r + 16'(k);
      end
    end
    final_res = '0;
    final_res.ctx = ch.fin_ctx;
    final_res.code = status_pick(ch.fin_ok, ch.fin_code);
    final_res.status_valid = ch.fin_status_valid;
    final_res.status_addr = status_addr(QID, fin_seq);
    final_res.used_len = used_len(QID, fin_seq);
  end

  // Environment: NO_NOTIFY requests reach the engine only when it has room
  assign nn_valid = (&ch.nn_go) && !nn_busy && !clear_arm_r;

  // Environment: the output register takes a write now and then, one response a cycle
  logic [TAG_IDX_W-1:0] rsp_idx;
  logic rsp_fire;

  assign req_take = req_valid && (|ch.take);
  assign log_take = log_valid && (|ch.log_go);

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
  assign rsp_valid = rsp_fire;
  assign rsp.tag = CW_TAG_W'({rsp_idx, QID});
  assign rsp.err = &ch.rsp_err;

  assign stop = stop_r;
  assign clear = clear_arm_r;

  // Classify the offered write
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

  assign el_off = req.addr - used_addr_r - 64'd4;
  assign w_flags = req.addr == used_addr_r && req.nbytes == 7'd2;
  assign w_idx = req.addr == used_addr_r + 64'd2 && req.nbytes == 7'd2;
  assign w_elem = req.addr[63] && el_off < {44'd0, qsize, 3'd0};
  assign w_status = !req.addr[63];
  assign w_cls = w_status ? CLS_STATUS : w_elem ? CLS_ELEM : w_idx ? CLS_IDX : CLS_FLAGS;
  assign w_tag = req.tag[QUEUE_W+:TAG_IDX_W];
  assign el_n = req.nbytes[6:3];
  assign el_slot0 = el_off[19:3];
  assign el_h0 = req.data[15:0];
  assign el_k0 = el_h0 - gone_r;
  assign st_seq = req.addr[19:4];
  assign st_q = req.addr[20+:QUEUE_W];
  assign idx_val = req.data[15:0];
  assign idx_n = idx_val - uidx_r;

  // Write checks, on every offered write
  logic ok_target;
  logic ok_elem_order;
  logic ok_elem_slot;
  logic ok_elem_final;
  logic ok_status;
  logic ok_idx_cover;
  logic ok_flags;

  always_comb begin
    ok_target = (32'(w_flags) + 32'(w_idx) + 32'(w_elem) + 32'(w_status)) == 32'd1 &&
        req.qid == QID && req.tag[QUEUE_W-1:0] == QID &&
        req.tag[CW_TAG_W-1:QUEUE_W+TAG_IDX_W] == '0 && !tag_busy_r[w_tag];

    // Heads in acceptance order, from the oldest job or on from the last burst
    ok_elem_order = el_n >= 4'd1 && el_n <= 4'(DEPTH) && req.nbytes[2:0] == '0 &&
        (el_h0 == gone_r || el_h0 == el_next_r) && 32'(el_k0) + 32'(el_n) <= 32'(unret);
    ok_elem_slot = el_off[2:0] == '0 && 32'(el_slot0) + 32'(el_n) <= 32'(qsize);
    ok_elem_final = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      logic [15:0] seq;
      logic [15:0] slot;
      seq = el_h0 + 16'(j);
      slot = 16'(uidx_r + el_k0 + 16'(j)) & 16'(qsize - 17'd1);
      if (4'(j) < el_n) begin
        if (req.data[64*j+:16] != seq) begin
          ok_elem_order = 1'b0;
        end
        if (17'(el_slot0 + 17'(j)) != {1'b0, slot}) begin
          ok_elem_slot = 1'b0;
        end
        if (!rec_fin_r[REC_W'(seq)]) begin
          ok_elem_final = 1'b0;
        end
      end
    end

    // A status block only for a finished job with a status buffer
    ok_status = req.nbytes == 7'd16 && st_q == QID && 16'(st_seq - gone_r) < unret &&
        rec_fin_r[REC_W'(st_seq)] && rec_sv_r[REC_W'(st_seq)] && !st_pend_r[REC_W'(st_seq)];

    // used.idx covers finished jobs whose writes all have their responses
    ok_idx_cover = idx_n >= 16'd1 && idx_n <= unret;
    for (int k = 0; k < DEPTH; k++) begin
      logic [REC_W-1:0] rec;
      rec = REC_W'(gone_r + 16'(k));
      if (16'(k) < idx_n) begin
        if (!rec_fin_r[rec] || !el_ok_r[rec] || el_pend_r[rec] ||
            (rec_sv_r[rec] && (!st_resp_r[rec] || st_pend_r[rec]))) begin
          ok_idx_cover = 1'b0;
        end
      end
    end

    ok_flags = nn_acc_r && req.data[15:0] == (nn_val_r ? USED_F_NO_NOTIFY : 16'd0);
  end

  // Log events
  logic notret;
  logic [1:0] r_cls;
  logic r_err;

  assign notret = log_take && log.code == LOG_NOT_RETURNED;
  assign r_cls = tag_cls_r[rsp_idx];
  assign r_err = rsp.err;

  // Shadow update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
      clear_arm_r <= 1'b0;
      acc_r <= '0;
      gone_r <= '0;
      uidx_r <= '0;
      el_next_r <= '0;
      idx_out_r <= 1'b0;
      idx_n_r <= '0;
      notret_ok_r <= 1'b0;
      nn_acc_r <= 1'b0;
      nn_val_r <= 1'b0;
      nn_wr_r <= 1'b0;
      round_stop_r <= 1'b0;
      rec_fin_r <= '0;
      rec_sv_r <= '0;
      st_pend_r <= '0;
      st_resp_r <= '0;
      el_pend_r <= '0;
      el_ok_r <= '0;
      ctx_held_r <= '0;
      ctx_rec_r <= '0;
      tag_busy_r <= '0;
      tag_cls_r <= '0;
      tag_stop_r <= '0;
      tag_rec_r <= '0;
      tag_n_r <= '0;
    end else begin
      // Retire a response
      if (rsp_fire) begin
        tag_busy_r[rsp_idx] <= 1'b0;
        case (r_cls)
          CLS_STATUS: begin
            st_pend_r[tag_rec_r[rsp_idx]] <= 1'b0;
            st_resp_r[tag_rec_r[rsp_idx]] <= 1'b1;
          end
          CLS_ELEM: begin
            for (int j = 0; j < DEPTH; j++) begin
              if (3'(j) < tag_n_r[rsp_idx]) begin
                el_pend_r[REC_W'(tag_rec_r[rsp_idx] + REC_W'(j))] <= 1'b0;
                el_ok_r[REC_W'(tag_rec_r[rsp_idx] + REC_W'(j))] <= !r_err;
              end
            end
            if (r_err && tag_stop_r[rsp_idx]) begin
              notret_ok_r <= 1'b1;
            end
          end
          CLS_IDX: begin
            idx_out_r <= 1'b0;
            if (r_err && tag_stop_r[rsp_idx]) begin
              notret_ok_r <= 1'b1;
            end
          end
          default: begin
            nn_wr_r <= 1'b0;
          end
        endcase
      end

      // Record a write handed to the output register
      if (req_take) begin
        tag_busy_r[w_tag] <= 1'b1;
        tag_cls_r[w_tag] <= w_cls;
        tag_stop_r[w_tag] <= stop_r;
        tag_rec_r[w_tag] <= w_status ? REC_W'(st_seq) : REC_W'(el_h0);
        tag_n_r[w_tag] <= 3'(el_n);
        case (w_cls)
          CLS_STATUS: begin
            st_pend_r[REC_W'(st_seq)] <= 1'b1;
            st_resp_r[REC_W'(st_seq)] <= 1'b0;
          end
          CLS_ELEM: begin
            for (int j = 0; j < DEPTH; j++) begin
              if (4'(j) < el_n) begin
                el_pend_r[REC_W'(el_h0 + 16'(j))] <= 1'b1;
                el_ok_r[REC_W'(el_h0 + 16'(j))] <= 1'b0;
              end
            end
            el_next_r <= el_h0 + 16'(el_n);
          end
          CLS_IDX: begin
            idx_out_r <= 1'b1;
            idx_n_r <= 3'(idx_n);
          end
          default: begin
            nn_acc_r <= 1'b0;
            nn_wr_r <= 1'b1;
          end
        endcase
      end

      // New record
      if (push) begin
        acc_r <= acc_r + 16'd1;
        rec_fin_r[REC_W'(acc_r)] <= 1'b0;
        rec_sv_r[REC_W'(acc_r)] <= 1'b0;
        st_pend_r[REC_W'(acc_r)] <= 1'b0;
        st_resp_r[REC_W'(acc_r)] <= 1'b0;
        el_pend_r[REC_W'(acc_r)] <= 1'b0;
        el_ok_r[REC_W'(acc_r)] <= 1'b0;
        ctx_held_r[ch.acc_ctx] <= 1'b1;
        ctx_rec_r[ch.acc_ctx] <= REC_W'(acc_r);
      end

      // Final result
      if (fin_fire) begin
        ctx_held_r[ch.fin_ctx] <= 1'b0;
        rec_fin_r[fin_rec] <= 1'b1;
        rec_sv_r[fin_rec] <= final_res.status_valid;
      end

      // Returned and dropped jobs leave in order
      if (done_valid) begin
        gone_r <= gone_r + 16'(done_count);
        uidx_r <= uidx_r + 16'(done_count);
      end
      if (notret) begin
        gone_r <= gone_r + 16'd1;
      end

      // NO_NOTIFY requests
      if (nn_valid) begin
        nn_acc_r <= 1'b1;
        nn_val_r <= ch.nn_set;
      end

      // Stop level when each batch leaves idle
      if (u_dut.state_r == S_IDLE && u_dut.run_len != '0) begin
        round_stop_r <= stop_r;
      end

      // Stop, and the clear that ends a queue reset once the queue is idle
      if ((&ch.stop_go) && !clear_arm_r) begin
        stop_r <= 1'b1;
      end
      if (stop_r && idle && ch.clear_go && !clear_arm_r && !push && !nn_valid) begin
        clear_arm_r <= 1'b1;
        stop_r <= 1'b0;
      end
      if (clear_arm_r) begin
        clear_arm_r <= 1'b0;
        acc_r <= '0;
        gone_r <= '0;
        uidx_r <= '0;
        el_next_r <= '0;
        notret_ok_r <= 1'b0;
        round_stop_r <= 1'b0;
      end
    end
  end

  // Property terms
  logic elem_issue;
  logic status_issue;
  logic idx_issue;
  logic flags_issue;
  logic idx_ack;
  logic flags_ack;
  logic idle_clean;

  always_comb begin
    elem_issue = req_valid && w_elem;
    status_issue = req_valid && w_status;
    idx_issue = req_valid && w_idx && !w_elem;
    flags_issue = req_valid && w_flags && !w_elem;
    idx_ack = rsp_fire && r_cls == CLS_IDX && !r_err;
    flags_ack = rsp_fire && r_cls == CLS_FLAGS;
    idle_clean = unret == '0 && !idx_out_r;
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy_r[t] && tag_cls_r[t] != CLS_FLAGS) begin
        idle_clean = 1'b0;
      end
    end
  end

  // Induction invariants: the engine agrees with the shadow
  logic [2:0] st;
  logic sl_nr;
  logic [15:0] base;
  logic [3:0] busy_se;
  logic [15:0] first_slot;
  logic [16:0] room;
  logic [2:0] part0_n;

  assign st = u_dut.state_r;
  assign sl_nr = u_dut.step_log_valid_r && u_dut.step_log_r.code == LOG_NOT_RETURNED;
  assign base = gone_r + 16'(sl_nr);
  assign first_slot = uidx_r & 16'(qsize - 17'd1);
  assign room = qsize - {1'b0, first_slot};
  assign part0_n = (17'(u_dut.batch_r) > room) ? 3'(room) : 3'(u_dut.batch_r);

  always_comb begin
    busy_se = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy_r[t] && !tag_cls_r[t][1]) begin
        busy_se = busy_se + 4'd1;
      end
    end
  end

  logic inv_count;
  logic inv_records;
  logic inv_ctx;
  logic inv_state;
  logic inv_batch;
  logic inv_writes;
  logic inv_tags;
  logic inv_nn;
  logic inv_log;

  always_comb begin
    // Occupancy and pointers
    inv_count = used_addr_r[63:62] == 2'b10 && used_addr_r[1:0] == '0 &&
        unret <= 16'(limit) && 16'(u_dut.count_r) + 16'(sl_nr) == unret &&
        u_dut.rd_ptr_r == REC_W'(base) && u_dut.wr_ptr_r == REC_W'(acc_r) &&
        u_dut.used_idx_r == uidx_r;

    // Live records hold their head, finish state and owning context
    inv_records = !sl_nr || rec_fin_r[REC_W'(gone_r)];
    for (int k = 0; k < DEPTH; k++) begin
      logic [15:0] seq;
      logic [REC_W-1:0] sl;
      seq = base + 16'(k);
      sl = REC_W'(seq);
      if (3'(k) < u_dut.count_r) begin
        if (u_dut.rec_head_r[sl] != seq || u_dut.rec_final_r[sl] != rec_fin_r[sl] ||
            (rec_fin_r[sl] && (u_dut.rec_res_r[sl].status_valid != rec_sv_r[sl] ||
                               u_dut.rec_res_r[sl].code == LOG_NOT_RETURNED ||
                               u_dut.rec_res_r[sl].status_addr != status_addr(QID, seq))) ||
            (!rec_fin_r[sl] && (!ctx_held_r[u_dut.rec_ctx_r[sl]] ||
                                ctx_rec_r[u_dut.rec_ctx_r[sl]] != sl))) begin
          inv_records = 1'b0;
        end
      end
      if (16'(k) >= unret && (st_pend_r[sl] || el_pend_r[sl])) begin
        inv_records = 1'b0;
      end
    end

    // Held contexts name a live unfinished record
    inv_ctx = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_held_r[c]) begin
        if (!({1'b0, 2'(ctx_rec_r[c] - REC_W'(base))} < u_dut.count_r) ||
            rec_fin_r[ctx_rec_r[c]] || u_dut.rec_ctx_r[ctx_rec_r[c]] != ctx_t'(c)) begin
          inv_ctx = 1'b0;
        end
      end
    end

    // Engine state against the outstanding writes
    inv_state = st <= S_FAILED && u_dut.outstanding_r == busy_se &&
        idx_out_r == (st == S_IDX_WAIT) &&
        (!(round_stop_r && st != S_IDLE) || stop_r || clear_arm_r) &&
        (!(u_dut.ring_err_r && round_stop_r) || notret_ok_r) &&
        (st == S_IDLE || u_dut.round_stop_r == round_stop_r) &&
        (!(u_dut.drop_r && st == S_FAILED) || notret_ok_r) &&
        (!u_dut.drop_r || stop_r || clear_arm_r) &&
        (!u_dut.drop_r || st == S_IDLE || st == S_FAILED || round_stop_r) &&
        (!clear_arm_r || (unret == '0 && !stop_r && !nn_acc_r && !nn_wr_r && !idx_out_r &&
                          busy_se == '0 && (st == S_IDLE || st == S_FAILED) && !log_valid));
    case (st)
      S_IDLE: begin
        if (busy_se != '0 || u_dut.ring_err_r) inv_state = 1'b0;
      end
      S_FAILED: begin
        if (busy_se != '0) inv_state = 1'b0;
      end
      S_IDX, S_IDX_WAIT: begin
        if (sl_nr || busy_se != '0) inv_state = 1'b0;
      end
      default: begin
        if (sl_nr) inv_state = 1'b0;
      end
    endcase

    // The batch: finished jobs at the head, element parts at the ring position
    inv_batch = 1'b1;
    if (st != S_IDLE && st != S_FAILED) begin
      inv_batch = u_dut.batch_r != '0 && u_dut.batch_r <= u_dut.count_r &&
          u_dut.part0_n_r == part0_n &&
          u_dut.part0_addr_r == used_addr_r + 64'd4 + {45'd0, first_slot, 3'd0} &&
          u_dut.part1_addr_r == used_addr_r + 64'd4 &&
          (st != S_STEP || u_dut.step_r < u_dut.batch_r) &&
          (st != S_STEP || !u_dut.ring_err_r) &&
          (!u_dut.part_r || st != S_STEP) &&
          (!u_dut.part_r || st != S_ELEM || el_next_r == gone_r + 16'(part0_n)) &&
          (!u_dut.part_r || st != S_ELEM || u_dut.part0_n_r != u_dut.batch_r);
      for (int k = 0; k < DEPTH; k++) begin
        if (3'(k) < u_dut.batch_r && !rec_fin_r[REC_W'(gone_r + 16'(k))]) begin
          inv_batch = 1'b0;
        end
      end
    end

    // Writes issued in this round, per job
    inv_writes = !((st == S_IDX || st == S_IDX_WAIT) && u_dut.ring_err_r);
    for (int k = 0; k < DEPTH; k++) begin
      logic [REC_W-1:0] sl;
      logic st_done;
      logic st_none;
      logic el_done;
      logic el_none;
      sl = REC_W'(gone_r + 16'(k));
      st_done = !rec_sv_r[sl] || st_pend_r[sl] || st_resp_r[sl];
      st_none = !st_pend_r[sl];
      el_done = el_pend_r[sl] || el_ok_r[sl] || u_dut.ring_err_r;
      el_none = !el_pend_r[sl];
      if (3'(k) < u_dut.batch_r) begin
        case (st)
          S_STEP: begin
            if (3'(k) < u_dut.step_r) begin
              if (!st_done) inv_writes = 1'b0;
            end else begin
              if (!st_none) inv_writes = 1'b0;
            end
            if (!el_none) inv_writes = 1'b0;
          end
          S_ELEM: begin
            if (!st_done) inv_writes = 1'b0;
            if (u_dut.part_r && 3'(k) < u_dut.part0_n_r) begin
              if (!el_done) inv_writes = 1'b0;
            end else begin
              if (!el_none) inv_writes = 1'b0;
            end
          end
          S_WAIT: begin
            if (!st_done || !el_done) inv_writes = 1'b0;
          end
          S_IDX, S_IDX_WAIT: begin
            if (st_pend_r[sl] || el_pend_r[sl] || (rec_sv_r[sl] && !st_resp_r[sl]) ||
                !el_ok_r[sl]) begin
              inv_writes = 1'b0;
            end
          end
          default: begin
            if (!st_none || !el_none) inv_writes = 1'b0;
          end
        endcase
      end else begin
        if (!st_none || !el_none) inv_writes = 1'b0;
      end
    end

    // Outstanding tags match the engine's tag layout: slot above kind
    inv_tags = tag_busy_r[TAG_IDX_W'({2'd0, 2'd2})] == idx_out_r;
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy_r[t]) begin
        if (tag_cls_r[t] != 2'(t) || (tag_stop_r[t] && !stop_r) ||
            (round_stop_r && tag_cls_r[t] != CLS_FLAGS && !tag_stop_r[t])) begin
          inv_tags = 1'b0;
        end
        case (tag_cls_r[t])
          CLS_STATUS: begin
            if (tag_rec_r[t] != 2'(t >> 2) || !st_pend_r[tag_rec_r[t]]) inv_tags = 1'b0;
          end
          CLS_ELEM: begin
            if ((t >> 2) == 0) begin
              if (tag_rec_r[t] != REC_W'(gone_r) || tag_n_r[t] != u_dut.part0_n_r) begin
                inv_tags = 1'b0;
              end
            end else if ((t >> 2) == 1) begin
              if (tag_rec_r[t] != REC_W'(gone_r + 16'(u_dut.part0_n_r)) ||
                  tag_n_r[t] != u_dut.batch_r - u_dut.part0_n_r) begin
                inv_tags = 1'b0;
              end
            end else begin
              inv_tags = 1'b0;
            end
            if (st != S_ELEM && st != S_WAIT) inv_tags = 1'b0;
          end
          CLS_IDX: begin
            if ((t >> 2) != 0 || idx_n_r != u_dut.batch_r) inv_tags = 1'b0;
          end
          default: begin
            if ((t >> 2) != 0) inv_tags = 1'b0;
          end
        endcase
      end
    end
    for (int r = 0; r < DEPTH; r++) begin
      logic covered;
      covered = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        if (tag_busy_r[t] && tag_cls_r[t] == CLS_ELEM &&
            {1'b0, REC_W'(REC_W'(r) - tag_rec_r[t])} < tag_n_r[t]) begin
          covered = 1'b1;
        end
      end
      if (covered != el_pend_r[r] || tag_busy_r[TAG_IDX_W'({2'(r), 2'd0})] != st_pend_r[r]) begin
        inv_tags = 1'b0;
      end
    end

    // NO_NOTIFY writes
    inv_nn = u_dut.nn_pend_r == (nn_acc_r || nn_wr_r) && u_dut.nn_issued_r == nn_wr_r &&
        (!u_dut.nn_pend_r || u_dut.nn_set_r == nn_val_r) && !(nn_acc_r && nn_wr_r) &&
        tag_busy_r[TAG_IDX_W'({2'd0, 2'd3})] == nn_wr_r;
    for (int t = 0; t < TAGS; t++) begin
      if (2'(t) == 2'd3 && (t >> 2) != 0 && tag_busy_r[t]) inv_nn = 1'b0;
    end

    // Entries not yet returned, on their way to the log
    inv_log = (!sl_nr || (st == S_FAILED && u_dut.drop_r)) &&
        (!sl_nr || u_dut.step_log_r.head == gone_r) &&
        (!u_dut.step_log_valid_r || u_dut.step_log_r.qid == QID) &&
        u_dut.u_err_fifo.write_ptr_r ==
        3'(u_dut.u_err_fifo.read_ptr_r + 3'(u_dut.u_err_fifo.count_r)) &&
        u_dut.u_err_fifo.count_r <= 4'd8 &&
        u_dut.u_err_fifo.valid_r == (u_dut.u_err_fifo.count_r != '0) &&
        (u_dut.u_err_fifo.ready_r == (u_dut.u_err_fifo.count_r != 4'd8) ||
         u_dut.u_err_fifo.count_r == '0);
    for (int k = 0; k < 8; k++) begin
      logic [2:0] slot;
      q_err_t entry;
      slot = 3'(u_dut.u_err_fifo.read_ptr_r + 3'(k));
      entry = q_err_t'(u_dut.u_err_fifo.mem[slot]);
      if (4'(k) < u_dut.u_err_fifo.count_r &&
          (entry.qid != QID || entry.code == LOG_NOT_RETURNED)) begin
        inv_log = 1'b0;
      end
    end
  end

  // Every check of one cycle
  logic chk_props;
  logic chk_inv;

  assign chk_props = (!push || !full) && (!fin_fire || final_hit) && (!req_valid || ok_target) &&
      (!elem_issue || (ok_elem_order && ok_elem_slot && ok_elem_final)) &&
      (!status_issue || ok_status) && (!idx_issue || (ok_idx_cover && !idx_out_r)) &&
      done_valid == idx_ack && (!done_valid || done_count == idx_n_r) && used_idx == uidx_r &&
      (!notret || (unret != '0 && log.head == gone_r && notret_ok_r && rec_fin_r[REC_W'(gone_r)]))
      && (!idle || idle_clean) && (!flags_issue || ok_flags) && nn_done == flags_ack;
  assign chk_inv = inv_count && inv_records && inv_ctx && inv_state && inv_batch && inv_writes &&
      inv_tags && inv_nn && inv_log;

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

`ifdef ABX_FV_JOINT
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_all : assert (chk_props && chk_inv);
    end
  end
`else
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_accept_room : assert (!push || !full);
      a_final_hit : assert (!fin_fire || final_hit);
      a_target : assert (!req_valid || ok_target);
      a_elem_order : assert (!elem_issue || ok_elem_order);
      a_elem_slot : assert (!elem_issue || ok_elem_slot);
      a_elem_final : assert (!elem_issue || ok_elem_final);
      a_status : assert (!status_issue || ok_status);
      a_idx_cover : assert (!idx_issue || ok_idx_cover);
      a_idx_single : assert (!idx_issue || !idx_out_r);
      a_done : assert (done_valid == idx_ack && (!done_valid || done_count == idx_n_r));
      a_used_idx : assert (used_idx == uidx_r);
      a_not_returned : assert (!notret || (unret != '0 && log.head == gone_r && notret_ok_r &&
                                           rec_fin_r[REC_W'(gone_r)]));
      a_idle : assert (!idle || idle_clean);
      a_flags : assert (!flags_issue || ok_flags);
      a_nn_done : assert (nn_done == flags_ack);
      i_count : assert (inv_count);
      i_records : assert (inv_records);
      i_ctx : assert (inv_ctx);
      i_state : assert (inv_state);
      i_batch : assert (inv_batch);
      i_writes : assert (inv_writes);
      i_tags : assert (inv_tags);
      i_nn : assert (inv_nn);
      i_log : assert (inv_log);
      c_split : cover (req_take && elem_issue && el_h0 != gone_r);
      c_batch : cover (done_valid && done_count == 3'(DEPTH));
      c_not_returned : cover (notret);
      c_reset_done : cover (clear_arm_r && notret_ok_r);
    end
  end
`endif
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  a_accept_room :
  assert property (push |-> !full);
  a_final_hit :
  assert property (fin_fire |-> final_hit);
  a_target :
  assert property (req_valid |-> ok_target);
  a_elem_order :
  assert property (elem_issue |-> ok_elem_order);
  a_elem_slot :
  assert property (elem_issue |-> ok_elem_slot);
  a_elem_final :
  assert property (elem_issue |-> ok_elem_final);
  a_status :
  assert property (status_issue |-> ok_status);
  a_idx_cover :
  assert property (idx_issue |-> ok_idx_cover);
  a_idx_single :
  assert property (idx_issue |-> !idx_out_r);
  a_done :
  assert property (done_valid |-> idx_ack && done_count == idx_n_r);
  a_done_all :
  assert property (idx_ack |-> done_valid);
  a_used_idx :
  assert property (used_idx == uidx_r);
  a_not_returned :
  assert property (notret |-> unret != '0 && log.head == gone_r && notret_ok_r &&
                   rec_fin_r[REC_W'(gone_r)]);
  a_idle :
  assert property (idle |-> idle_clean);
  a_flags :
  assert property (flags_issue |-> ok_flags);
  a_nn_done :
  assert property (nn_done == flags_ack);
  i_invariants :
  assert property (chk_inv);
`endif

endmodule
