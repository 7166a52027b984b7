// Queue register page

module abx_csr_queue
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_we,
    input  logic      [11:0] i_waddr,
    input  logic      [31:0] i_wdata,
    input  logic      [11:0] i_raddr,
    output logic      [31:0] o_rdata,
    input  logic             i_quiesce_release,
    output q_cfg_t           o_cfg,
    output logic             o_doorbell,
    output logic             o_reset_req,
    input  logic             i_locked,
    input  logic             i_force_disable,
    input  q_status_t        i_status,
    input  logic      [15:0] i_last_avail,
    input  logic      [15:0] i_used_idx,
    input  logic             i_done_valid,
    input  logic      [ 2:0] i_done_count,
    input  logic             i_error,
    input  logic             i_log_taken,
    output logic             o_event_valid,
    output logic      [ 7:0] o_event_code,
    output logic      [15:0] o_event_head,
    output logic             o_irq
);

  // Register offsets in the page
  localparam logic [11:0] OFF_DESC_LO = 12'h000;
  localparam logic [11:0] OFF_DESC_HI = 12'h004;
  localparam logic [11:0] OFF_AVAIL_LO = 12'h008;
  localparam logic [11:0] OFF_AVAIL_HI = 12'h00C;
  localparam logic [11:0] OFF_USED_LO = 12'h010;
  localparam logic [11:0] OFF_USED_HI = 12'h014;
  localparam logic [11:0] OFF_SIZE = 12'h018;
  localparam logic [11:0] OFF_CTRL = 12'h020;
  localparam logic [11:0] OFF_DOORBELL = 12'h024;
  localparam logic [11:0] OFF_STATUS = 12'h028;
  localparam logic [11:0] OFF_IRQ_CTRL = 12'h030;
  localparam logic [11:0] OFF_IRQ_TIMER = 12'h034;
  localparam logic [11:0] OFF_IRQ_STATUS = 12'h038;
  localparam logic [11:0] OFF_IRQ_ACK = 12'h03C;
  localparam logic [11:0] OFF_LAST_AVAIL = 12'h040;
  localparam logic [11:0] OFF_USED_IDX = 12'h044;

  localparam int unsigned PENDING_W = 16;
  localparam int unsigned TIMER_W = 32;
  localparam int unsigned STATUS_RESET_DONE_BIT = 4;

  // Ring registers
  logic [63:0] desc_r;
  logic [63:0] avail_r;
  logic [63:0] used_r;
  logic [15:0] size_r;
  logic [3:0] size_log2_r;

  // Lifecycle as seen by software
  logic enable_r;
  logic enable_nxt;
  logic reset_pend_r;
  logic reset_pend_nxt;
  logic enable_failed_r;
  logic enable_failed_nxt;
  logic reset_done_seen_r;
  logic reset_end;
  logic resetting;
  logic needs_reset;
  logic active;
  logic reset_done;
  logic locked;

  // Own log events and the latest queue error
  logic event_valid_r;
  logic [7:0] event_code_r;
  logic [15:0] event_head_r;
  logic [7:0] own_last_r;
  logic own_newer_r;
  logic [7:0] last_error;

  // Interrupt coalescing
  logic irq_enable_r;
  logic [15:0] irq_threshold_r;
  logic [TIMER_W-1:0] irq_limit_r;
  logic [PENDING_W-1:0] pending_r;
  logic [PENDING_W-1:0] pending_nxt;
  logic irq_error_r;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic expired_r;
  logic expired_nxt;
  logic irq_r;

  // Write decode
  logic write_ring;
  logic write_ctrl;
  logic write_doorbell;
  logic write_irq_ctrl;
  logic write_irq_timer;
  logic write_ack;
  logic ring_write_ok;
  logic enable_request;
  logic enabled;
  logic reset_request;
  logic enable_check_ok;
  logic size_pow2;
  logic doorbell_nxt;
  logic reset_req_nxt;
  logic event_nxt;
  logic [7:0] event_code_nxt;

  assign write_ring = i_we && i_waddr <= OFF_SIZE;
  assign write_ctrl = i_we && i_waddr == OFF_CTRL;
  assign write_doorbell = i_we && i_waddr == OFF_DOORBELL;
  assign write_irq_ctrl = i_we && i_waddr == OFF_IRQ_CTRL;
  assign write_irq_timer = i_we && i_waddr == OFF_IRQ_TIMER;
  assign write_ack = i_we && i_waddr == OFF_IRQ_ACK;

  // End a reset one cycle after the lifecycle unit raises reset done. That unit clears
  // the queue's indices and code with a pulse in the same cycle, so they read 0 only
  // from the next one. The page shows RESET_DONE and clears ENABLE_FAILED and its own
  // code together at that later edge, and stays resetting and locked until then.
  assign reset_end = i_status.reset_done && !reset_done_seen_r;
  assign reset_done = i_status.reset_done && reset_done_seen_r && !enable_r && !reset_pend_r;

  // Lifecycle view, with this page's requests ahead of abx_ras
  assign resetting = reset_pend_r || i_status.state == QS_RESETTING || reset_end;
  assign needs_reset = i_status.state == QS_NEEDS_RESET && !reset_pend_r;
  assign active = i_status.state == QS_ACTIVE || i_status.state == QS_DRAINING;

  // Show a faulted queue disabled at once. The lifecycle unit's forced disable
  // clears enable_r one cycle after its state shows needs-reset.
  assign enabled = enable_r && !needs_reset;
  assign locked = enable_r || reset_pend_r || i_locked || reset_end;

  // Check sizes and ring alignment for an enable
  assign size_pow2 = size_r != '0 && (size_r & (size_r - 16'd1)) == '0;
  assign enable_check_ok = size_pow2 && desc_r[3:0] == '0 && avail_r[0] == 1'b0 &&
      used_r[1:0] == '0;

  assign ring_write_ok = write_ring && !locked;

  // Encode the size as a power of two, its highest set bit
  logic [3:0] size_log2_nxt;

  always_comb begin
    size_log2_nxt = '0;
    for (int b = 0; b < 16; b++) begin
      if (i_wdata[b]) begin
        size_log2_nxt = 4'(b);
      end
    end
  end
  assign reset_request = write_ctrl && i_wdata[1] && !resetting;
  assign enable_request = write_ctrl && i_wdata[0] && !i_wdata[1] && !enable_r && !resetting &&
      !needs_reset;

  // Lifecycle bits, doorbells and own events
  always_comb begin
    enable_nxt = enable_r;
    reset_pend_nxt = reset_pend_r;
    enable_failed_nxt = enable_failed_r;
    doorbell_nxt = 1'b0;
    reset_req_nxt = 1'b0;
    event_nxt = 1'b0;
    event_code_nxt = LOG_REG_LOCKED;

    if (i_status.state == QS_RESETTING) begin
      reset_pend_nxt = 1'b0;
    end
    if (reset_end) begin
      enable_failed_nxt = 1'b0;
    end

    if (write_ring && locked) begin
      event_nxt = 1'b1;
      event_code_nxt = LOG_REG_LOCKED;
    end

    if (reset_request) begin
      reset_pend_nxt = 1'b1;
      enable_nxt = 1'b0;
      reset_req_nxt = 1'b1;
    end else if (enable_request) begin
      if (enable_check_ok) begin
        enable_nxt = 1'b1;
        enable_failed_nxt = 1'b0;
        doorbell_nxt = 1'b1;
      end else begin
        enable_failed_nxt = 1'b1;
        event_nxt = 1'b1;
        event_code_nxt = LOG_ENABLE_FAILED;
      end
    end else if (write_ctrl && !i_wdata[0] && !i_wdata[1]) begin
      enable_nxt = 1'b0;
    end

    if ((write_doorbell || i_quiesce_release) && enable_r && !resetting && !needs_reset) begin
      doorbell_nxt = 1'b1;
    end

    if (i_force_disable) begin
      enable_nxt   = 1'b0;
      doorbell_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r <= '0;
      avail_r <= '0;
      used_r <= '0;
      size_r <= '0;
      size_log2_r <= '0;
      enable_r <= 1'b0;
      reset_pend_r <= 1'b0;
      enable_failed_r <= 1'b0;
      reset_done_seen_r <= 1'b0;
      o_doorbell <= 1'b0;
      o_reset_req <= 1'b0;
      event_valid_r <= 1'b0;
      event_code_r <= '0;
      event_head_r <= '0;
      own_last_r <= '0;
      own_newer_r <= 1'b0;
    end else begin
      // Write ring registers while the queue is unlocked
      if (ring_write_ok) begin
        case (i_waddr)
          OFF_DESC_LO: desc_r[31:0] <= i_wdata;
          OFF_DESC_HI: desc_r[63:32] <= i_wdata;
          OFF_AVAIL_LO: avail_r[31:0] <= i_wdata;
          OFF_AVAIL_HI: avail_r[63:32] <= i_wdata;
          OFF_USED_LO: used_r[31:0] <= i_wdata;
          OFF_USED_HI: used_r[63:32] <= i_wdata;
          OFF_SIZE: begin
            size_r <= i_wdata[15:0];
            size_log2_r <= size_log2_nxt;
          end
          default: ;
        endcase
      end

      enable_r <= enable_nxt;
      reset_pend_r <= reset_pend_nxt;
      enable_failed_r <= enable_failed_nxt;
      reset_done_seen_r <= i_status.reset_done;
      o_doorbell <= doorbell_nxt;
      o_reset_req <= reset_req_nxt;

      // Raise own events, and note which error source spoke last. The end of a reset
      // clears the code of an event that meets it, as that event came while resetting.
      event_valid_r <= event_nxt;
      if (event_nxt) begin
        event_code_r <= event_code_nxt;
        event_head_r <= (event_code_nxt == LOG_REG_LOCKED) ? {4'd0, i_waddr} : '0;
        own_last_r   <= event_code_nxt;
        own_newer_r  <= 1'b1;
      end else if (i_log_taken) begin
        own_newer_r <= 1'b0;
      end
      if (reset_end) begin
        own_last_r  <= '0;
        own_newer_r <= 1'b0;
      end
    end
  end

  // Show no lifecycle code beside RESET_DONE
  assign last_error = own_newer_r ? own_last_r : reset_done ? '0 : i_status.last_error;

  // STATUS fields
  logic [31:0] status;

  assign status = {
    16'd0, last_error, 2'd0, enable_failed_r, reset_done, resetting, needs_reset, active, enabled
  };

  // Register acknowledgements and completions apart from the register port and the
  // completion unit. The extra completion stage keeps every completion that meets an
  // acknowledgement behind it, so the acknowledgement never removes it.
  logic ack_r;
  logic ack_error_r;
  logic [PENDING_W-1:0] ack_count_r;
  logic done_valid_r;
  logic [2:0] done_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r <= 1'b0;
      ack_error_r <= 1'b0;
      ack_count_r <= '0;
      done_valid_r <= 1'b0;
      done_count_r <= '0;
    end else begin
      ack_r <= write_ack;
      ack_error_r <= write_ack && i_wdata[16];
      ack_count_r <= write_ack ? i_wdata[PENDING_W-1:0] : '0;
      done_valid_r <= i_done_valid && i_done_count != '0;
      done_count_r <= i_done_count;
    end
  end

  // Acknowledge first, then add the completions, within 0 .. 65535
  logic [PENDING_W:0] pending_left;
  logic [PENDING_W-1:0] pending_acked;
  logic [PENDING_W:0] pending_sum;
  logic pending_cleared;

  assign pending_left = {1'b0, pending_r} - {1'b0, ack_count_r};
  assign pending_acked = pending_left[PENDING_W] ? '0 : pending_left[PENDING_W-1:0];
  assign pending_sum = {1'b0, pending_acked} + (done_valid_r ? (PENDING_W + 1)'(done_count_r) : '0);
  assign pending_nxt = pending_sum[PENDING_W] ? '1 : pending_sum[PENDING_W-1:0];
  assign pending_cleared = pending_r <= ack_count_r && !done_valid_r;

  // Run the timer while completions are pending
  always_comb begin
    timer_nxt   = timer_r;
    expired_nxt = expired_r;
    if (pending_cleared) begin
      timer_nxt   = '0;
      expired_nxt = 1'b0;
    end else if (ack_r || pending_r == '0) begin
      timer_nxt   = '0;
      expired_nxt = 1'b0;
    end else begin
      if (timer_r != '1) begin
        timer_nxt = timer_r + 1'b1;
      end
      if (irq_limit_r != '0 && timer_r >= irq_limit_r) begin
        expired_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= 1'b0;
      irq_threshold_r <= '0;
      irq_limit_r <= '0;
      pending_r <= '0;
      irq_error_r <= 1'b0;
      timer_r <= '0;
      expired_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      if (write_irq_ctrl) begin
        irq_enable_r <= i_wdata[0];
        irq_threshold_r <= i_wdata[31:16];
      end
      if (write_irq_timer) begin
        irq_limit_r <= i_wdata;
      end
      pending_r <= pending_nxt;
      timer_r   <= timer_nxt;
      expired_r <= expired_nxt;

      // A new error outlives an acknowledgement in the same cycle
      if (i_error) begin
        irq_error_r <= 1'b1;
      end else if (ack_error_r) begin
        irq_error_r <= 1'b0;
      end

      irq_r <= irq_enable_r && (irq_error_r || expired_r ||
                                (irq_threshold_r != '0 && pending_r >= irq_threshold_r));
    end
  end

  assign o_irq = irq_r;

  // Read back
  always_comb begin
    o_rdata = '0;
    case (i_raddr)
      OFF_DESC_LO: o_rdata = desc_r[31:0];
      OFF_DESC_HI: o_rdata = desc_r[63:32];
      OFF_AVAIL_LO: o_rdata = avail_r[31:0];
      OFF_AVAIL_HI: o_rdata = avail_r[63:32];
      OFF_USED_LO: o_rdata = used_r[31:0];
      OFF_USED_HI: o_rdata = used_r[63:32];
      OFF_SIZE: o_rdata = {16'd0, size_r};
      OFF_CTRL: o_rdata = {30'd0, resetting, enabled};
      OFF_STATUS: o_rdata = status;
      OFF_IRQ_CTRL: o_rdata = {irq_threshold_r, 15'd0, irq_enable_r};
      OFF_IRQ_TIMER: o_rdata = irq_limit_r;
      OFF_IRQ_STATUS: o_rdata = {13'd0, irq_r, expired_r, irq_error_r, pending_r};
      OFF_LAST_AVAIL: o_rdata = {16'd0, i_last_avail};
      OFF_USED_IDX: o_rdata = {16'd0, i_used_idx};
      default: o_rdata = '0;
    endcase
  end

  // Queue configuration
  assign o_cfg.desc_addr = desc_r;
  assign o_cfg.avail_addr = avail_r;
  assign o_cfg.used_addr = used_r;
  assign o_cfg.size_log2 = size_log2_r;
  assign o_cfg.enable = enable_r;

  assign o_event_valid = event_valid_r;
  assign o_event_code = event_code_r;
  assign o_event_head = event_head_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Ring registers never change while locked
  assert property (locked |=> $stable(
      desc_r
  ) && $stable(
      avail_r
  ) && $stable(
      used_r
  ) && $stable(
      size_r
  ));
  // An enabled queue has a legal ring
  assert property (enable_r |-> enable_check_ok);
  // Doorbells reach only enabled queues
  assert property (o_doorbell |-> enable_r);
  assert property (o_reset_req |-> reset_pend_r && !enable_r);
  assert property (reset_done |-> !resetting && !enable_r);
  assert property (pending_r == '0 |-> !expired_r);
  // A needs-reset queue loses its enable by the next cycle
  assert property (needs_reset |=> !enable_r);

  // RESET_DONE rises alone, in the cycle in which RESETTING falls
  assert property ($rose(reset_done) |-> status == 32'(1) << STATUS_RESET_DONE_BIT);
  assert property ($fell(resetting) |-> reset_done);
  // Until a new own event, RESET_DONE keeps ENABLE_FAILED and LAST_ERROR as the reset left them
  assert property (reset_done && $past(
      reset_done
  ) && !event_valid_r |-> $stable(
      enable_failed_r
  ) && $stable(
      last_error
  ));
  // A reset queue has zero indices until its next enable
  assert property (reset_done |-> i_last_avail == '0 && i_used_idx == '0);
`endif

endmodule : abx_csr_queue
