// Chain context record and watchdog

module abx_ras_ctx
  import abx_cfg_pkg::*;
  import abx_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_busy,
    input  logic    [31:0] i_budget,
    input  logic           i_run,
    input  logic           i_retry,
    input  logic           i_err_valid,
    input  status_e        i_err_code,
    input  logic    [ 7:0] i_err_detail,
    input  logic    [63:0] i_err_addr,
    input  logic           i_stored,
    input  logic           i_queue_abort,
    input  logic           i_all_idle,
    input  logic           i_select,
    input  logic           i_release,
    output logic           o_alloc,
    output logic           o_abort,
    output logic           o_ready,
    output status_e        o_code,
    output logic    [ 7:0] o_detail,
    output logic    [63:0] o_addr,
    output logic    [ 7:0] o_retries,
    output logic    [31:0] o_cycles
);

  localparam int unsigned SUB_W = 8;

  logic live_r;
  logic failed_r;
  logic stored_r;
  logic selected_r;
  logic abort_r;
  status_e code_r;
  logic [7:0] detail_r;
  logic [63:0] addr_r;
  logic [7:0] retries_r;
  logic [SUB_W-1:0] sub_r;
  logic [31:0] units_r;
  logic budget_hit_r;

  logic open_job;
  logic counting;
  logic fail_now;
  status_e fail_code;
  logic [7:0] fail_detail;
  logic [63:0] fail_addr;

  // A context is new in its first busy cycle, and the record is cleared at release
  assign o_alloc  = i_busy && !live_r;
  assign open_job = i_busy && !selected_r;

  // Count the budget in units of 256 cycles while the job runs. The compare is registered,
  // which is safe because the unit count then waits 255 cycles before it could move again.
  assign counting = open_job && i_run && !failed_r && !stored_r;

  // Record the first failure: a unit's error, the budget, then a queue abort
  always_comb begin
    fail_now = 1'b0;
    fail_code = ST_ABORTED;
    fail_detail = '0;
    fail_addr = '0;
    if (open_job && !failed_r) begin
      if (i_err_valid) begin
        fail_now = 1'b1;
        fail_code = i_err_code;
        fail_detail = i_err_detail;
        fail_addr = i_err_addr;
      end else if (budget_hit_r && !stored_r) begin
        fail_now  = 1'b1;
        fail_code = ST_BUDGET;
      end else if (i_queue_abort && !stored_r) begin
        fail_now  = 1'b1;
        fail_code = ST_ABORTED;
      end
    end

    // Keep detail and address only where the status code defines them
    case (fail_code)
      ST_CHECKSUM, ST_CMD_INVALID: fail_addr = '0;
      ST_READ_ERROR, ST_WRITE_ERROR: ;
      ST_CMD_ALIGN: fail_detail = '0;
      default: begin
        fail_detail = '0;
        fail_addr   = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      failed_r <= 1'b0;
      stored_r <= 1'b0;
      selected_r <= 1'b0;
      abort_r <= 1'b0;
      code_r <= ST_OK;
      detail_r <= '0;
      addr_r <= '0;
      retries_r <= '0;
      sub_r <= '0;
      units_r <= '0;
      budget_hit_r <= 1'b0;
    end else if (i_release) begin
      live_r <= 1'b0;
      failed_r <= 1'b0;
      stored_r <= 1'b0;
      selected_r <= 1'b0;
      abort_r <= 1'b0;
      code_r <= ST_OK;
      detail_r <= '0;
      addr_r <= '0;
      retries_r <= '0;
      sub_r <= '0;
      units_r <= '0;
      budget_hit_r <= 1'b0;
    end else begin
      if (i_busy) begin
        live_r <= 1'b1;
      end
      if (fail_now) begin
        failed_r <= 1'b1;
        abort_r  <= 1'b1;
        code_r   <= fail_code;
        detail_r <= fail_detail;
        addr_r   <= fail_addr;
      end
      if (open_job && i_stored) begin
        stored_r <= 1'b1;
      end
      if (i_select) begin
        selected_r <= 1'b1;
      end
      if (open_job && i_retry && retries_r != '1) begin
        retries_r <= retries_r + 1'b1;
      end

      // Stop at the budget, so cycles used then equals it
      budget_hit_r <= i_budget != '0 && units_r == i_budget;
      if (counting && !budget_hit_r) begin
        sub_r <= sub_r + 1'b1;
        if (sub_r == '1) begin
          units_r <= units_r + 1'b1;
        end
      end
    end
  end

  // Final once every unit is idle, units having taken nothing new since the abort or store.
  // The idle report is registered first, because the feeder's part of it arrives late in
  // the cycle. That is safe because no unit takes new work for a stored or aborted job, so
  // the report is still true a cycle later.
  logic settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= !i_release && i_all_idle && (failed_r || stored_r);
    end
  end

  assign o_ready = open_job && settled_r;
  assign o_abort = abort_r;
  assign o_code = failed_r ? code_r : ST_OK;
  assign o_detail = detail_r;
  assign o_addr = addr_r;
  assign o_retries = retries_r;
  assign o_cycles = units_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Aborts only of busy contexts, held until release
  assert property (abort_r |-> i_busy);
  assert property (abort_r && !i_release |=> abort_r);
  // Release only once selected, and every unit idle
  assert property (i_release |-> selected_r && i_all_idle);
  assert property (selected_r |-> i_all_idle);
  assert property (i_select |-> o_ready);
  // The registered idle report never goes stale
  assert property (o_ready |-> i_all_idle);
  // The watchdog stops at the budget
  assert property (budget_hit_r && !i_release |=> $stable(units_r));
  assert property (i_budget != '0 && units_r == i_budget && !i_release |=> units_r == $past(
      units_r
  ));
`endif

endmodule : abx_ras_ctx
