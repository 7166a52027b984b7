// Error log events

module abx_ras_log
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic     [   NUM_CTX-1:0]      i_alloc,
    input  qid_t     [   NUM_CTX-1:0]      i_alloc_qid,
    input  logic                           i_final_valid,
    input  ctx_t                           i_final_ctx,
    input  qid_t                           i_final_qid,
    input  logic     [          15:0]      i_final_head,
    input  status_e                        i_final_code,
    input  logic     [          63:0]      i_final_addr,
    input  logic                           i_ring_qerr_valid,
    input  q_err_t                         i_ring_qerr,
    input  logic                           i_cmpl_qerr_valid,
    input  q_err_t                         i_cmpl_qerr,
    input  logic     [NUM_QUEUES-1:0]      i_clear,
    input  logic     [NUM_QUEUES-1:0]      i_done_valid,
    input  logic     [NUM_QUEUES-1:0][2:0] i_done_count,
    output logic                           o_log_valid,
    input  logic                           i_log_ready,
    output err_log_t                       o_log,
    output logic     [NUM_QUEUES-1:0][7:0] o_last_error,
    output logic     [NUM_QUEUES-1:0]      o_drained
);

  // Job entries wait per queue in acceptance order, so that they reach the log in completion order
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LIST_DEPTH = NUM_QUEUES * SLOTS;
  localparam int unsigned RING_FAULT_DEPTH = (NUM_QUEUES > 2) ? NUM_QUEUES : 2;
  localparam int unsigned CMPL_FAULT_DEPTH = 4;
  localparam int unsigned LOG_W = $bits(err_log_t);

  typedef struct packed {
    status_e     code;
    logic [63:0] addr;
  } job_entry_t;

  localparam int unsigned ENTRY_W = $bits(job_entry_t);

  // Slot bookkeeping
  logic [NUM_QUEUES-1:0][SLOT_W:0] count_r;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] rd_ptr_r;
  logic [NUM_QUEUES-1:0][SLOT_W-1:0] wr_ptr_r;
  logic [NUM_QUEUES-1:0][SLOTS-1:0] final_r;
  logic [NUM_QUEUES-1:0][SLOTS-1:0] fail_r;
  logic [NUM_QUEUES-1:0][SLOTS-1:0][15:0] head_r;
  logic [NUM_CTX-1:0][SLOT_W-1:0] slot_of_ctx_r;

  // Pick the allocated context, one a cycle
  logic alloc_valid;
  ctx_t alloc_ctx;
  logic [NUM_CTX-1:0] unused_alloc_onehot;
  qid_t alloc_qid;

  abx_prio_enc #(
      .N(NUM_CTX)
  ) u_alloc_enc (
      .i_req   (i_alloc),
      .o_valid (alloc_valid),
      .o_idx   (alloc_ctx),
      .o_onehot(unused_alloc_onehot)
  );

  assign alloc_qid = i_alloc_qid[alloc_ctx];

  // A job entry is logged when its used element is written, so heads leave only as the
  // completion unit returns them. The completion unit returns records in the same order,
  // and drops each one it cannot return with a not-returned event, which replaces the
  // entry. Returns and drops are counted, and a drop always follows the returns before it.
  logic [NUM_QUEUES-1:0][SLOT_W:0] returned_r;
  logic [NUM_QUEUES-1:0][SLOT_W:0] dropped_r;
  logic [NUM_QUEUES-1:0] not_returned;
  logic [NUM_QUEUES-1:0] has_return;
  logic [NUM_QUEUES-1:0] has_drop;

  // Returned heads: clean and dropped ones leave quietly, failed ones queue for the log
  logic [NUM_QUEUES-1:0] head_final;
  logic [NUM_QUEUES-1:0] head_fail;
  logic [NUM_QUEUES-1:0] quiet_pop;
  logic [NUM_QUEUES-1:0] emit_req;
  logic [NUM_QUEUES-1:0] emit_grant;
  qid_t emit_qid;
  logic emit_valid;
  logic emit_go;
  logic [NUM_QUEUES-1:0] pop;
  logic job_valid_r;
  qid_t job_qid_r;
  logic [15:0] job_head_r;
  logic job_take;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_head
    assign head_final[q] = count_r[q] != '0 && final_r[q][rd_ptr_r[q]];
    assign head_fail[q] = fail_r[q][rd_ptr_r[q]];
    assign not_returned[q] = i_cmpl_qerr_valid && i_cmpl_qerr.qid == qid_t'(q) &&
        i_cmpl_qerr.code == LOG_NOT_RETURNED;
    assign has_return[q] = returned_r[q] != '0;
    assign has_drop[q] = !has_return[q] && dropped_r[q] != '0;
    assign quiet_pop[q] = head_final[q] && ((has_return[q] && !head_fail[q]) || has_drop[q]);
    assign emit_req[q] = head_final[q] && head_fail[q] && has_return[q];
    assign pop[q] = quiet_pop[q] || (emit_go && emit_grant[q]);
  end

  if (NUM_QUEUES > 1) begin : g_emit_arb
    abx_rr_arb #(
        .N(NUM_QUEUES)
    ) u_emit_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (emit_req),
        .i_accept   (emit_go),
        .o_grant    (emit_grant),
        .o_grant_idx(emit_qid),
        .o_valid    (emit_valid)
    );
  end else begin : g_emit_one
    assign emit_grant = emit_req;
    assign emit_qid   = '0;
    assign emit_valid = emit_req[0];
  end

  assign emit_go = emit_valid && (!job_valid_r || job_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      final_r <= '0;
      fail_r <= '0;
      slot_of_ctx_r <= '0;
      job_valid_r <= 1'b0;
      job_qid_r <= '0;
      job_head_r <= '0;
      returned_r <= '0;
      dropped_r <= '0;
      head_r <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (i_clear[q]) begin
          returned_r[q] <= '0;
          dropped_r[q]  <= '0;
        end else begin
          returned_r[q] <= returned_r[q] + (SLOT_W + 1)'(i_done_valid[q] ? i_done_count[q] : 3'd0) -
              (SLOT_W + 1)'(pop[q] && has_return[q]);
          dropped_r[q] <= dropped_r[q] + (SLOT_W + 1)'(not_returned[q]) -
              (SLOT_W + 1)'(pop[q] && has_drop[q]);
        end
        count_r[q] <= count_r[q] + (SLOT_W + 1)'(alloc_valid && alloc_qid == qid_t'(q)) -
            (SLOT_W + 1)'(pop[q]);
        if (pop[q]) begin
          rd_ptr_r[q] <= rd_ptr_r[q] + 1'b1;
        end
        if (alloc_valid && alloc_qid == qid_t'(q)) begin
          wr_ptr_r[q] <= wr_ptr_r[q] + 1'b1;
          final_r[q][wr_ptr_r[q]] <= 1'b0;
        end
      end
      if (alloc_valid) begin
        slot_of_ctx_r[alloc_ctx] <= wr_ptr_r[alloc_qid];
      end
      if (i_final_valid) begin
        final_r[i_final_qid][slot_of_ctx_r[i_final_ctx]] <= 1'b1;
        fail_r[i_final_qid][slot_of_ctx_r[i_final_ctx]]  <= i_final_code != ST_OK;
        head_r[i_final_qid][slot_of_ctx_r[i_final_ctx]]  <= i_final_head;
      end
      if (emit_go) begin
        job_valid_r <= 1'b1;
        job_qid_r   <= emit_qid;
        job_head_r  <= head_r[emit_qid][rd_ptr_r[emit_qid]];
      end else if (job_take) begin
        job_valid_r <= 1'b0;
      end
    end
  end

  // Job entries, written at the final and read once their turn comes
  job_entry_t write_entry;
  logic [ENTRY_W-1:0] read_bits;
  job_entry_t job_entry;

  assign write_entry.code = i_final_code;
  assign write_entry.addr = i_final_addr;

  abx_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .i_clk  (i_clk),
      .i_we   (i_final_valid),
      .i_waddr({i_final_qid, slot_of_ctx_r[i_final_ctx]}),
      .i_wdata(write_entry),
      .i_re   (emit_go),
      .i_raddr({emit_qid, rd_ptr_r[emit_qid]}),
      .o_rdata(read_bits)
  );

  assign job_entry = job_entry_t'(read_bits);

  // Queue faults, held in arrival order per source
  err_log_t ring_fault_in;
  err_log_t cmpl_fault_in;
  logic ring_fault_room;
  logic cmpl_fault_room;
  logic ring_fault_valid;
  logic cmpl_fault_valid;
  logic [LOG_W-1:0] ring_fault_bits;
  logic [LOG_W-1:0] cmpl_fault_bits;
  logic ring_fault_take;
  logic cmpl_fault_take;
  logic [$clog2(RING_FAULT_DEPTH+1)-1:0] unused_ring_count;
  logic [$clog2(CMPL_FAULT_DEPTH+1)-1:0] unused_cmpl_count;

  always_comb begin
    ring_fault_in.qid  = i_ring_qerr.qid;
    ring_fault_in.head = i_ring_qerr.head;
    ring_fault_in.code = i_ring_qerr.code;
    ring_fault_in.addr = i_ring_qerr.addr;
    cmpl_fault_in.qid  = i_cmpl_qerr.qid;
    cmpl_fault_in.head = i_cmpl_qerr.head;
    cmpl_fault_in.code = i_cmpl_qerr.code;
    cmpl_fault_in.addr = i_cmpl_qerr.addr;
  end

  // The ring raises one fault per queue until its reset, which waits for this FIFO
  abx_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(RING_FAULT_DEPTH)
  ) u_ring_fault (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ring_qerr_valid),
      .o_ready(ring_fault_room),
      .i_data (ring_fault_in),
      .o_valid(ring_fault_valid),
      .i_ready(ring_fault_take),
      .o_data (ring_fault_bits),
      .o_count(unused_ring_count)
  );

  // Completion events come at most one a cycle and leave first
  abx_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(CMPL_FAULT_DEPTH)
  ) u_cmpl_fault (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmpl_qerr_valid),
      .o_ready(cmpl_fault_room),
      .i_data (cmpl_fault_in),
      .o_valid(cmpl_fault_valid),
      .i_ready(cmpl_fault_take),
      .o_data (cmpl_fault_bits),
      .o_count(unused_cmpl_count)
  );

  // Output register: completion events, ring faults, then jobs
  logic out_valid_r;
  err_log_t out_r;
  logic load;
  logic faults;

  assign load = !out_valid_r || i_log_ready;
  assign faults = ring_fault_valid || cmpl_fault_valid;
  assign cmpl_fault_take = load && cmpl_fault_valid;
  assign ring_fault_take = load && !cmpl_fault_valid && ring_fault_valid;
  assign job_take = load && !faults && job_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r <= '0;
    end else if (load) begin
      out_valid_r <= ring_fault_take || cmpl_fault_take || job_take;
      if (cmpl_fault_take) begin
        out_r <= err_log_t'(cmpl_fault_bits);
      end else if (ring_fault_take) begin
        out_r <= err_log_t'(ring_fault_bits);
      end else if (job_take) begin
        out_r.qid  <= job_qid_r;
        out_r.head <= job_head_r;
        out_r.code <= job_entry.code;
        out_r.addr <= job_entry.addr;
      end
    end
  end

  assign o_log_valid = out_valid_r;
  assign o_log = out_r;

  // Latest code per queue. Queue faults are taken as they arrive, so that STATUS never shows
  // NEEDS_RESET beside an older code while the log holds the fault behind other entries. A
  // fault that arrives with a job entry of its queue wins, because it follows that entry.
  logic [NUM_QUEUES-1:0][7:0] last_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_error_r <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (i_clear[q]) begin
          last_error_r[q] <= '0;
        end else if (i_ring_qerr_valid && i_ring_qerr.qid == qid_t'(q)) begin
          last_error_r[q] <= i_ring_qerr.code;
        end else if (i_cmpl_qerr_valid && i_cmpl_qerr.qid == qid_t'(q)) begin
          last_error_r[q] <= i_cmpl_qerr.code;
        end else if (job_take && job_qid_r == qid_t'(q)) begin
          last_error_r[q] <= job_entry.code;
        end
      end
    end
  end

  assign o_last_error = last_error_r;

  // Nothing of the queue is waiting on its way to the log. A queue fault counts from the
  // cycle it arrives, because its source can show the queue idle in that same cycle.
  logic [NUM_QUEUES-1:0] ring_fault_arrive;
  logic [NUM_QUEUES-1:0] cmpl_fault_arrive;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_drained
    assign ring_fault_arrive[q] = i_ring_qerr_valid && i_ring_qerr.qid == qid_t'(q);
    assign cmpl_fault_arrive[q] = i_cmpl_qerr_valid && i_cmpl_qerr.qid == qid_t'(q);
    assign o_drained[q] = count_r[q] == '0 && !(job_valid_r && job_qid_r == qid_t'(q)) &&
        !ring_fault_arrive[q] && !cmpl_fault_arrive[q] && !ring_fault_valid && !cmpl_fault_valid &&
        !(out_valid_r && out_r.qid == qid_t'(q));
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // One acceptance a cycle, into a list with room
  assert property ($onehot0(i_alloc));
  assert property (alloc_valid |-> count_r[alloc_qid] < (SLOT_W + 1)'(SLOTS));
  // A final always has its slot, not yet final
  assert property (i_final_valid |-> count_r[i_final_qid] != '0 &&
                   !final_r[i_final_qid][slot_of_ctx_r[i_final_ctx]]);
  // Heads leave only as they are returned or dropped, and never ahead of their final
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_return_check
    assert property ({1'b0, returned_r[q]} + {1'b0, dropped_r[q]} <= {1'b0, count_r[q]});
    assert property (has_return[q] || has_drop[q] |-> head_final[q]);
  end
  // Fault events always find room
  assert property (i_ring_qerr_valid |-> ring_fault_room);
  assert property (i_cmpl_qerr_valid |-> cmpl_fault_room);
  // The output holds until taken
  assert property (o_log_valid && !i_log_ready |=> o_log_valid && $stable(o_log));

  // Note every ring fault of a queue, as it arrives and as it is logged, until its reset ends
  logic [NUM_QUEUES-1:0] ring_fault_seen_r;
  logic [NUM_QUEUES-1:0] ring_fault_logged_r;
  logic out_ring_fault;

  assign out_ring_fault = o_log_valid && i_log_ready &&
      (o_log.code == LOG_RING_CORRUPT || o_log.code == LOG_RING_READ_ERROR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_fault_seen_r   <= '0;
      ring_fault_logged_r <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (i_clear[q]) begin
          ring_fault_seen_r[q]   <= 1'b0;
          ring_fault_logged_r[q] <= 1'b0;
        end else begin
          if (i_ring_qerr_valid && i_ring_qerr.qid == qid_t'(q)) begin
            ring_fault_seen_r[q] <= 1'b1;
          end
          if (out_ring_fault && o_log.qid == qid_t'(q)) begin
            ring_fault_logged_r[q] <= 1'b1;
          end
        end
      end
    end
  end

  // A queue raises and logs at most one ring fault between two resets
  assert property (i_ring_qerr_valid |-> !ring_fault_seen_r[i_ring_qerr.qid]);
  assert property (out_ring_fault |-> !ring_fault_logged_r[o_log.qid]);
  // A reset ends only after its queue's ring fault has left for the register log
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fault_check
    assert property (i_clear[q] |-> ring_fault_seen_r[q] == ring_fault_logged_r[q]);
  end

  // Count the queue faults of each queue from their arrival until they leave for the log
  localparam int unsigned PEND_W = $clog2(RING_FAULT_DEPTH + CMPL_FAULT_DEPTH + 2);

  logic out_fault_r;
  logic out_fault_left;
  logic [NUM_QUEUES-1:0][PEND_W-1:0] fault_pend_r;

  assign out_fault_left = o_log_valid && i_log_ready && out_fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_fault_r  <= 1'b0;
      fault_pend_r <= '0;
    end else begin
      if (load) begin
        out_fault_r <= ring_fault_take || cmpl_fault_take;
      end
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        fault_pend_r[q] <= fault_pend_r[q] + PEND_W'(ring_fault_arrive[q]) +
            PEND_W'(cmpl_fault_arrive[q]) - PEND_W'(out_fault_left && o_log.qid == qid_t'(q));
      end
    end
  end

  // A queue with a fault arriving or on its way to the log is not drained, so its reset
  // ends only after every such fault has left for the register log
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_drain_check
    assert property (o_drained[q] |-> fault_pend_r[q] == '0 && !ring_fault_arrive[q] &&
                     !cmpl_fault_arrive[q]);
    assert property (i_clear[q] |-> fault_pend_r[q] == '0);
  end
`endif

endmodule : abx_ras_log
