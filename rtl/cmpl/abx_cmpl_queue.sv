// Completion engine of one queue

module abx_cmpl_queue
  import abx_cfg_pkg::*;
  import abx_pkg::*;
#(
    parameter int unsigned QID = 0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  cmpl_cfg_t        i_cfg,
    input  logic             i_clear,
    input  logic             i_stop,
    input  logic             i_push,
    input  ctx_t             i_push_ctx,
    input  logic      [15:0] i_push_head,
    output logic             o_full,
    input  logic             i_final_valid,
    input  result_t          i_final,
    output logic             o_final_hit,
    input  logic             i_nn_valid,
    input  logic             i_nn_set,
    output logic             o_nn_busy,
    output logic             o_nn_done,
    output logic             o_req_valid,
    output cw_req_t          o_req,
    input  logic             i_req_take,
    input  logic             i_rsp_valid,
    input  cw_rsp_t          i_rsp,
    output logic             o_done_valid,
    output logic      [ 2:0] o_done_count,
    output logic      [15:0] o_used_idx,
    output logic             o_idle,
    output logic             o_log_valid,
    output q_err_t           o_log,
    input  logic             i_log_take
);

  localparam int unsigned DEPTH = MAX_JOBS_PER_QUEUE;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned OUT_W = 4;

  // Write kinds carried in the completion tag
  localparam logic [1:0] KIND_STATUS = 2'd0;
  localparam logic [1:0] KIND_ELEM = 2'd1;
  localparam logic [1:0] KIND_IDX = 2'd2;
  localparam logic [1:0] KIND_FLAGS = 2'd3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_STEP,
    ST_ELEM,
    ST_WAIT,
    ST_IDX,
    ST_IDX_WAIT,
    ST_FAILED
  } state_e;

  // Tag layout: record slot, write kind, queue
  typedef struct packed {
    logic [1:0] slot;
    logic [1:0] kind;
    qid_t       qid;
  } tag_t;

  // Return records
  logic    [   DEPTH-1:0]            rec_final_r;
  ctx_t    [   DEPTH-1:0]            rec_ctx_r;
  logic    [   DEPTH-1:0][     15:0] rec_head_r;
  result_t [   DEPTH-1:0]            rec_res_r;
  logic    [   PTR_W-1:0]            rd_ptr_r;
  logic    [   PTR_W-1:0]            wr_ptr_r;
  logic    [   CNT_W-1:0]            count_r;
  logic    [   DEPTH-1:0]            slot_live;
  logic    [   DEPTH-1:0]            final_match;

  // Completion state
  state_e                            state_r;
  logic    [   CNT_W-1:0]            batch_r;
  logic    [   CNT_W-1:0]            step_r;
  logic                              part_r;
  logic    [   CNT_W-1:0]            part0_n_r;
  logic    [   OUT_W-1:0]            outstanding_r;
  logic                              ring_err_r;
  logic                              drop_r;
  logic                              round_stop_r;
  logic    [        15:0]            used_idx_r;
  logic    [        63:0]            part0_addr_r;
  logic    [        63:0]            part1_addr_r;
  logic    [   CNT_W-1:0]            run_len;
  logic    [   DEPTH-1:0][PTR_W-1:0] elem_rec;
  logic    [64*DEPTH-1:0]            elem_data;

  // No-notify write
  logic                              nn_pend_r;
  logic                              nn_issued_r;
  logic                              nn_set_r;

  // Step log slot and response error log
  logic                              step_log_valid_r;
  q_err_t                            step_log_r;
  logic                              err_push;
  q_err_t                            err_entry;
  logic                              err_fifo_valid;
  q_err_t                            err_fifo_data;
  logic                              err_fifo_ready;

  logic    [        15:0]            first_slot;
  logic    [        16:0]            room;
  logic    [        19:0]            part0_low;
  logic    [   PTR_W-1:0]            step_slot;
  logic    [   PTR_W-1:0]            fail_slot;
  // A record's context and a tag's slot are not needed by every step
  /* verilator lint_off UNUSEDSIGNAL */
  result_t                           step_res;
  tag_t                              rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              comp_req_valid;
  cw_req_t                           comp_req;
  cw_req_t                           nn_req;
  logic                              take_comp;
  logic                              take_nn;
  logic                              rsp_comp;
  logic                              rsp_idx;
  logic                              rsp_flags;

  // Slots left before the ring wraps, and the first used element's address
  assign first_slot = used_idx_r & i_cfg.size_mask;
  assign room = {1'b0, i_cfg.size_mask & ~used_idx_r} + 17'd1;
  assign part0_low = {1'b0, i_cfg.ring_addr[18:0]} + {1'b0, first_slot, 3'd0};
  assign o_full = count_r == CNT_W'(DEPTH);
  assign o_used_idx = used_idx_r;
  assign rsp_tag = tag_t'(i_rsp.tag[$bits(tag_t)-1:0]);

  // Mark live record slots
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_live[i] = {1'b0, PTR_W'(unsigned'(i)) - rd_ptr_r} < count_r;
      final_match[i] = i_final_valid && slot_live[i] && !rec_final_r[i] &&
          rec_ctx_r[i] == i_final.ctx;
    end
  end
  assign o_final_hit = |final_match;

  // Count finished records at the head
  always_comb begin
    logic stop;
    run_len = '0;
    stop = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if (!stop && CNT_W'(j) < count_r && rec_final_r[rd_ptr_r+PTR_W'(unsigned'(j))]) begin
        run_len = CNT_W'(j + 1);
      end else begin
        stop = 1'b1;
      end
    end
  end

  assign step_slot = PTR_W'(rd_ptr_r + PTR_W'(step_r));
  assign step_res  = rec_res_r[step_slot];
  assign fail_slot = rd_ptr_r;

  // Used elements of the current part, in ring order
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      elem_rec[j] = rd_ptr_r + PTR_W'(unsigned'(j)) + (part_r ? PTR_W'(part0_n_r) : '0);
      elem_data[64*j+:64] = {rec_res_r[elem_rec[j]].used_len, 16'd0, rec_head_r[elem_rec[j]]};
    end
  end

  // Build the completion write of the current step
  always_comb begin
    tag_t tag;
    comp_req_valid = 1'b0;
    comp_req = '0;
    tag = '0;
    tag.qid = qid_t'(QID);
    case (state_r)
      ST_STEP: begin
        if (step_res.status_valid && !step_log_valid_r) begin
          comp_req_valid = 1'b1;
        end
        tag.kind = KIND_STATUS;
        tag.slot = 2'(step_slot);
        comp_req.addr = step_res.status_addr;
        comp_req.nbytes = 7'd16;
        comp_req.data[7:0] = step_res.code;
        comp_req.data[15:8] = step_res.detail;
        comp_req.data[23:16] = step_res.retries;
        comp_req.data[63:32] = step_res.cycles;
        comp_req.data[127:64] = step_res.fault_addr;
      end
      ST_ELEM: begin
        comp_req_valid = 1'b1;
        tag.kind = KIND_ELEM;
        tag.slot = 2'(part_r);
        comp_req.addr = part_r ? part1_addr_r : part0_addr_r;
        comp_req.nbytes = part_r ? 7'({batch_r - part0_n_r, 3'd0}) : 7'({part0_n_r, 3'd0});
        comp_req.data[64*DEPTH-1:0] = elem_data;
      end
      ST_IDX: begin
        comp_req_valid = 1'b1;
        tag.kind = KIND_IDX;
        comp_req.addr = i_cfg.idx_addr;
        comp_req.nbytes = 7'd2;
        comp_req.data[15:0] = used_idx_r + 16'(batch_r);
      end
      default: begin
        comp_req_valid = 1'b0;
      end
    endcase
    comp_req.qid = qid_t'(QID);
    comp_req.tag = CW_TAG_W'(tag);
  end

  // Used.flags write
  always_comb begin
    tag_t tag;
    tag = '0;
    tag.qid = qid_t'(QID);
    tag.kind = KIND_FLAGS;
    nn_req = '0;
    nn_req.tag = CW_TAG_W'(tag);
    nn_req.qid = qid_t'(QID);
    nn_req.addr = i_cfg.flags_addr;
    nn_req.nbytes = 7'd2;
    nn_req.data[15:0] = nn_set_r ? USED_F_NO_NOTIFY : 16'd0;
  end

  // Offer one write, flags first
  always_comb begin
    if (nn_pend_r && !nn_issued_r) begin
      o_req_valid = 1'b1;
      o_req = nn_req;
    end else begin
      o_req_valid = comp_req_valid;
      o_req = comp_req;
    end
  end
  assign take_nn   = i_req_take && nn_pend_r && !nn_issued_r;
  assign take_comp = i_req_take && !take_nn;

  assign rsp_comp  = i_rsp_valid && (rsp_tag.kind == KIND_STATUS || rsp_tag.kind == KIND_ELEM);
  assign rsp_idx   = i_rsp_valid && rsp_tag.kind == KIND_IDX;
  assign rsp_flags = i_rsp_valid && rsp_tag.kind == KIND_FLAGS;

  // Response errors for the log
  always_comb begin
    err_push = 1'b0;
    err_entry = '0;
    err_entry.qid = qid_t'(QID);
    if (i_rsp_valid && i_rsp.err) begin
      err_push = 1'b1;
      case (rsp_tag.kind)
        KIND_STATUS: begin
          err_entry.code = ST_WRITE_ERROR;
          err_entry.head = rec_head_r[PTR_W'(rsp_tag.slot)];
          err_entry.addr = rec_res_r[PTR_W'(rsp_tag.slot)].status_addr;
        end
        KIND_ELEM: begin
          err_entry.code = LOG_RING_WRITE_ERROR;
          err_entry.addr = rsp_tag.slot[0] ? part1_addr_r : part0_addr_r;
        end
        KIND_IDX: begin
          err_entry.code = LOG_RING_WRITE_ERROR;
          err_entry.addr = i_cfg.idx_addr;
        end
        default: begin
          err_entry.code = LOG_RING_WRITE_ERROR;
          err_entry.addr = i_cfg.flags_addr;
        end
      endcase
    end
  end

  abx_fifo #(
      .WIDTH($bits(q_err_t)),
      .DEPTH(8)
  ) u_err_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(err_push),
      .o_ready(err_fifo_ready),
      .i_data (err_entry),
      .o_valid(err_fifo_valid),
      .i_ready(i_log_take && err_fifo_valid),
      .o_data (err_fifo_data),
      .o_count()
  );

  assign o_log_valid = err_fifo_valid || step_log_valid_r;
  assign o_log = err_fifo_valid ? err_fifo_data : step_log_r;

  // Records and completion sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rec_final_r <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r <= '0;
      state_r <= ST_IDLE;
      batch_r <= '0;
      step_r <= '0;
      part_r <= 1'b0;
      part0_n_r <= '0;
      outstanding_r <= '0;
      ring_err_r <= 1'b0;
      drop_r <= 1'b0;
      round_stop_r <= 1'b0;
      used_idx_r <= '0;
      step_log_valid_r <= 1'b0;
    end else begin
      logic [CNT_W-1:0] popped;
      popped = '0;

      // Accept and finish records
      if (i_push) begin
        rec_ctx_r[wr_ptr_r] <= i_push_ctx;
        rec_head_r[wr_ptr_r] <= i_push_head;
        rec_final_r[wr_ptr_r] <= 1'b0;
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (final_match[i]) begin
          rec_final_r[i] <= 1'b1;
          rec_res_r[i]   <= i_final;
        end
      end

      // Count completion writes in flight
      outstanding_r <= outstanding_r + OUT_W'(take_comp && (state_r == ST_STEP ||
          state_r == ST_ELEM)) - OUT_W'(rsp_comp);
      if (rsp_comp && rsp_tag.kind == KIND_ELEM && i_rsp.err) begin
        ring_err_r <= 1'b1;
      end
      if (i_log_take && !err_fifo_valid) begin
        step_log_valid_r <= 1'b0;
      end

      case (state_r)
        ST_IDLE: begin
          if (run_len != '0) begin
            batch_r <= run_len;
            round_stop_r <= i_stop;
            part0_n_r <= (17'(run_len) > room) ? CNT_W'(room) : run_len;
            part0_addr_r <= {
              part0_low[19] ? i_cfg.ring_high_next : i_cfg.ring_addr[63:19], part0_low[18:0]
            };
            part1_addr_r <= i_cfg.ring_addr;
            step_r <= '0;
            part_r <= 1'b0;
            state_r <= ST_STEP;
          end
        end

        // One record a step: its status block. The lifecycle unit logs failed jobs.
        ST_STEP: begin
          if (!step_log_valid_r && (!step_res.status_valid || take_comp)) begin
            step_r <= step_r + 1'b1;
            if (step_r + 1'b1 == batch_r) begin
              state_r <= ST_ELEM;
            end
          end
        end

        // Used elements, split where the ring wraps
        ST_ELEM: begin
          if (take_comp) begin
            if (part_r || part0_n_r == batch_r) begin
              state_r <= ST_WAIT;
            end else begin
              part_r <= 1'b1;
            end
          end
        end

        ST_WAIT: begin
          if (outstanding_r == '0 && !rsp_comp) begin
            state_r <= ring_err_r ? ST_FAILED : ST_IDX;
            drop_r  <= drop_r || (ring_err_r && round_stop_r);
          end
        end

        ST_IDX: begin
          if (take_comp) begin
            state_r <= ST_IDX_WAIT;
          end
        end

        // Return the batch once used.idx is acknowledged
        ST_IDX_WAIT: begin
          if (rsp_idx) begin
            if (i_rsp.err) begin
              state_r <= ST_FAILED;
              drop_r  <= drop_r || round_stop_r;
            end else begin
              used_idx_r <= used_idx_r + 16'(batch_r);
              popped = batch_r;
              state_r <= ST_IDLE;
            end
          end
        end

        // The used ring failed: hold the records until the queue reset retries
        // them once, and drop them with a log entry if that fails too.
        ST_FAILED: begin
          if (drop_r) begin
            if (count_r != '0 && rec_final_r[fail_slot] && !step_log_valid_r) begin
              step_log_valid_r <= 1'b1;
              step_log_r <= '{
                  qid: qid_t'(QID),
                  head: rec_head_r[fail_slot],
                  code: LOG_NOT_RETURNED,
                  addr: 64'd0
              };
              popped = CNT_W'(1);
            end
          end else if (i_stop) begin
            ring_err_r <= 1'b0;
            drop_r <= 1'b1;
            state_r <= ST_IDLE;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase

      rd_ptr_r <= rd_ptr_r + PTR_W'(popped);
      count_r  <= count_r + CNT_W'(i_push) - popped;
    end
  end

  assign o_done_valid = state_r == ST_IDX_WAIT && rsp_idx && !i_rsp.err;
  assign o_done_count = 3'(batch_r);

  // Used.flags requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      nn_pend_r <= 1'b0;
      nn_issued_r <= 1'b0;
      nn_set_r <= 1'b0;
    end else begin
      if (i_nn_valid && !nn_pend_r) begin
        nn_pend_r <= 1'b1;
        nn_issued_r <= 1'b0;
        nn_set_r <= i_nn_set;
      end
      if (take_nn) begin
        nn_issued_r <= 1'b1;
      end
      if (rsp_flags) begin
        nn_pend_r   <= 1'b0;
        nn_issued_r <= 1'b0;
      end
    end
  end
  assign o_nn_busy = nn_pend_r;
  assign o_nn_done = rsp_flags;

  assign o_idle = count_r == '0 && state_r inside {ST_IDLE, ST_FAILED} &&
      outstanding_r == '0 && !nn_pend_r && !o_log_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Records never overflow and finals hit one live record
  a_no_overflow :
  assert property (i_push |-> !o_full);
  a_one_final :
  assert property ($onehot0(final_match));
  a_out_bounded :
  assert property (outstanding_r <= OUT_W'(DEPTH + 2));
  a_err_fifo_room :
  assert property (err_push |-> err_fifo_ready);
  a_idx_after_all :
  assert property ((state_r == ST_IDX) |-> outstanding_r == '0);
`endif

endmodule
