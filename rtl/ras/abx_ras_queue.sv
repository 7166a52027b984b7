// Queue lifecycle

module abx_ras_queue
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_enable,
    input  logic            i_reset_req,
    input  logic            i_fault,
    input  logic            i_quiesce,
    input  logic            i_active,
    input  logic            i_drained,
    input  logic      [7:0] i_last_error,
    output q_status_t       o_status,
    output logic            o_locked,
    output logic            o_accept_en,
    output logic            o_stop,
    output logic            o_kill,
    output logic            o_abort,
    output logic            o_clear,
    output logic            o_force_disable,
    output logic            o_error
);

  typedef enum logic [2:0] {
    LS_OFF,
    LS_RUN,
    LS_DRAIN,
    LS_FAULT,
    LS_RESET
  } life_e;

  life_e state_r;
  life_e state_nxt;
  logic  enable_r;
  logic  accept_en_r;
  logic  reset_done_r;
  logic  active_r;
  logic  finish;
  logic  enter_fault;

  // A reset ends once the queue is drained
  assign finish = state_r == LS_RESET && i_drained;
  assign enter_fault = i_fault && state_r != LS_FAULT && state_r != LS_RESET && !i_reset_req;

  // The enable is taken a cycle late, together with the acceptance it gates, so that a
  // queue is judged inactive only with every acceptance made under the old enable in view
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LS_OFF: begin
        if (enable_r) begin
          state_nxt = LS_RUN;
        end
      end
      LS_RUN: begin
        if (!enable_r) begin
          state_nxt = i_active ? LS_DRAIN : LS_OFF;
        end
      end
      LS_DRAIN: begin
        if (enable_r) begin
          state_nxt = LS_RUN;
        end else if (!i_active) begin
          state_nxt = LS_OFF;
        end
      end
      LS_RESET: begin
        if (finish) begin
          state_nxt = LS_OFF;
        end
      end
      default: ;
    endcase

    // A reset request wins over a fault in the same cycle
    if (enter_fault) begin
      state_nxt = LS_FAULT;
    end
    if (i_reset_req && state_r != LS_RESET) begin
      state_nxt = LS_RESET;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LS_OFF;
      enable_r <= 1'b0;
      accept_en_r <= 1'b0;
      reset_done_r <= 1'b0;
      active_r <= 1'b0;
      o_clear <= 1'b0;
      o_force_disable <= 1'b0;
      o_error <= 1'b0;
    end else begin
      state_r <= state_nxt;
      enable_r <= i_enable;
      accept_en_r <= i_enable && !i_quiesce && state_nxt != LS_FAULT && state_nxt != LS_RESET;
      active_r <= i_active;
      if (finish) begin
        reset_done_r <= 1'b1;
      end else if (enable_r || (i_reset_req && state_r != LS_RESET)) begin
        reset_done_r <= 1'b0;
      end
      o_clear <= finish;
      o_force_disable <= finish || enter_fault;
      o_error <= enter_fault;
    end
  end

  // The state field carries what STATUS shows, with ENABLED kept in abx_csr
  always_comb begin
    o_status.reset_done = reset_done_r;
    o_status.last_error = i_last_error;
    case (state_r)
      LS_RESET: o_status.state = QS_RESETTING;
      LS_FAULT: o_status.state = QS_NEEDS_RESET;
      LS_DRAIN: o_status.state = QS_DRAINING;
      LS_RUN:   o_status.state = active_r ? QS_ACTIVE : QS_DISABLED;
      default:  o_status.state = QS_DISABLED;
    endcase
  end

  assign o_locked = state_r != LS_OFF;
  // Stop marks a queue reset; a faulted queue has its reads killed and jobs aborted only
  assign o_stop = state_r == LS_RESET;
  assign o_kill = state_r == LS_FAULT || state_r == LS_RESET;
  assign o_abort = o_kill;
  assign o_accept_en = accept_en_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Reset done only from a drained reset, into a disabled queue
  assert property (o_clear |-> state_r == LS_OFF && reset_done_r);
  assert property (reset_done_r |-> state_r != LS_RESET);
  // Nothing is accepted while stopped or faulted, and only while the enable is seen
  assert property (o_kill |-> !o_accept_en);
  assert property (o_accept_en |-> enable_r);
  // The ring registers stay locked until the queue is off
  assert property (state_r != LS_OFF |-> o_locked);
`endif

endmodule : abx_ras_queue
