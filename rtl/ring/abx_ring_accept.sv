// Avail entry acceptance

module abx_ring_accept
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  ring_cfg_t [NUM_QUEUES-1:0]      i_q_cfg,
    input  logic      [NUM_QUEUES-1:0]      i_q_waiting,
    input  logic      [NUM_QUEUES-1:0][4:0] i_q_word,
    input  logic      [   NUM_CTX-1:0]      i_ctx_busy,
    // Entry buffer writes
    input  logic                            i_entry_we,
    input  qid_t                            i_entry_qid,
    input  logic      [         511:0]      i_entry_data,
    // Accept records
    output logic                            o_accept_valid,
    input  logic                            i_accept_ready,
    output accept_t                         o_accept,
    // Context allocation
    output logic                            o_alloc_valid,
    output ctx_t                            o_alloc_ctx,
    output qid_t                            o_alloc_qid,
    output logic      [          15:0]      o_alloc_head,
    output logic      [          63:0]      o_alloc_head_addr,
    output logic                            o_alloc_head_bad,
    output logic                            o_busy,
    output qid_t                            o_busy_qid
);

  typedef enum logic [1:0] {
    AS_IDLE  = 2'd0,
    AS_LOAD  = 2'd1,
    AS_PICK  = 2'd2,
    AS_OFFER = 2'd3
  } accept_state_e;

  accept_state_e state_r;
  qid_t qid_r;
  ctx_t ctx_r;
  logic [15:0] head_r;

  logic [NUM_QUEUES-1:0] queue_grant;
  qid_t queue_idx;
  logic queue_valid;
  logic [NUM_CTX-1:0] free_onehot;
  ctx_t free_idx;
  logic free_valid;
  logic start;
  logic cancel;
  logic fire;
  logic [511:0] block;

  // Buffer of fetched ring entries, one 64-byte block per queue
  abx_ram_1r1w #(
      .WIDTH(512),
      .DEPTH(NUM_QUEUES)
  ) u_entries (
      .i_clk  (i_clk),
      .i_we   (i_entry_we),
      .i_waddr(i_entry_qid),
      .i_wdata(i_entry_data),
      .i_re   (state_r == AS_LOAD),
      .i_raddr(qid_r),
      .o_rdata(block)
  );

  // Pick a waiting queue round robin and the lowest free context
  abx_rr_arb #(
      .N(NUM_QUEUES)
  ) u_queue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_q_waiting),
      .i_accept   (start),
      .o_grant    (queue_grant),
      .o_grant_idx(queue_idx),
      .o_valid    (queue_valid)
  );

  abx_prio_enc #(
      .N(NUM_CTX)
  ) u_free (
      .i_req   (~i_ctx_busy),
      .o_valid (free_valid),
      .o_idx   (free_idx),
      .o_onehot(free_onehot)
  );

  assign start  = state_r == AS_IDLE && queue_valid && free_valid;

  // Withdraw when the queue stops accepting, for example on disable
  assign cancel = state_r != AS_IDLE && !i_q_waiting[qid_r];
  assign fire   = state_r == AS_OFFER && !cancel && i_accept_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AS_IDLE;
      qid_r   <= '0;
      ctx_r   <= '0;
      head_r  <= '0;
    end else begin
      case (state_r)
        AS_IDLE: begin
          if (start) begin
            state_r <= AS_LOAD;
            qid_r   <= queue_idx;
            ctx_r   <= free_idx;
          end
        end
        AS_LOAD: begin
          state_r <= cancel ? AS_IDLE : AS_PICK;
        end
        AS_PICK: begin
          state_r <= cancel ? AS_IDLE : AS_OFFER;
          head_r  <= block[{i_q_word[qid_r], 4'd0}+:16];
        end
        default: begin
          if (cancel || fire) begin
            state_r <= AS_IDLE;
          end
        end
      endcase
    end
  end

  // Head descriptor address and range check
  logic [ 63:0] desc_addr;
  logic [63:20] desc_high_next;
  logic [ 16:0] head_low;

  assign desc_addr = i_q_cfg[qid_r].desc_addr;
  assign desc_high_next = i_q_cfg[qid_r].desc_high_next;
  assign head_low = {1'b0, desc_addr[19:4]} + {1'b0, head_r};

  assign o_accept_valid = state_r == AS_OFFER && !cancel && i_rst_n;
  always_comb begin
    o_accept = '0;
    o_accept.qid = qid_r;
    o_accept.ctx = ctx_r;
    o_accept.head = head_r;
  end

  assign o_alloc_valid = fire;
  assign o_alloc_ctx = ctx_r;
  assign o_alloc_qid = qid_r;
  assign o_alloc_head = head_r;
  assign o_alloc_head_addr = {
    head_low[16] ? desc_high_next : desc_addr[63:20], head_low[15:0], desc_addr[3:0]
  };
  assign o_alloc_head_bad = {1'b0, head_r} >= i_q_cfg[qid_r].size;
  assign o_busy = state_r != AS_IDLE;
  assign o_busy_qid = qid_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Accept only into a free context, and only for a waiting queue
  assert property (fire |-> !i_ctx_busy[ctx_r]);
  assert property (state_r != AS_IDLE |-> !i_ctx_busy[ctx_r]);
  assert property (fire |-> i_q_waiting[qid_r]);
  assert property (start |-> queue_grant[queue_idx] && free_onehot[free_idx]);
  // The offer holds until taken unless the queue stops accepting
  logic offer_held;
  assign offer_held = o_accept_valid && !i_accept_ready;
  assert property (offer_held |=> (o_accept_valid && $stable(o_accept)) || cancel);
  // A queue's buffer is never written while its entry is being read
  assert property (i_entry_we && state_r != AS_IDLE |-> i_entry_qid != qid_r);
`endif

endmodule : abx_ring_accept
