// Formal harness choices and helpers

package abx_fv_pkg;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Completion harness: every environment choice of one cycle
  typedef struct packed {
    logic [NUM_QUEUES-1:0][59:0] used_base;
    logic [NUM_QUEUES-1:0][3:0]  size_log2;
    logic [1:0]                  acc_go;
    qid_t                        acc_qid;
    ctx_t                        acc_ctx;
    logic [1:0]                  fin_go;
    ctx_t                        fin_ctx;
    logic                        fin_ok;
    logic [3:0]                  fin_code;
    logic                        fin_status_valid;
    logic [7:0]                  fin_detail;
    logic [31:0]                 fin_cycles;
    logic [63:0]                 fin_fault_addr;
    logic [1:0]                  nn_go;
    qid_t                        nn_qid;
    logic                        nn_set;
    logic [1:0]                  cw_ready;
    logic                        rsp_go;
    logic [5:0]                  rsp_tag;
    logic [4:0]                  rsp_err;
    logic [NUM_QUEUES-1:0][9:0]  stop_go;
    logic [NUM_QUEUES-1:0]       clear_go;
  } cmpl_choice_t;

  // Completion engine harness: every environment choice of one cycle
  typedef struct packed {
    logic [59:0]                 used_base;
    logic [3:0]                  size_log2;
    logic [1:0]                  acc_go;
    ctx_t                        acc_ctx;
    logic [1:0]                  fin_go;
    ctx_t                        fin_ctx;
    logic                        fin_ok;
    logic [3:0]                  fin_code;
    logic                        fin_status_valid;
    logic [1:0]                  nn_go;
    logic                        nn_set;
    logic [1:0]                  take;
    logic                        rsp_go;
    logic [3:0]                  rsp_tag;
    logic [4:0]                  rsp_err;
    logic [1:0]                  log_go;
    logic [9:0]                  stop_go;
    logic                        clear_go;
  } queue_choice_t;

  // Queue reset harness: every environment choice of one cycle
  typedef struct packed {
    logic [NUM_QUEUES-1:0][2:0]  enable_go;
    logic [NUM_QUEUES-1:0][7:0]  reset_go;
    logic [5:0]                  quiesce_go;
    logic [1:0]                  alloc_go;
    ctx_t                        alloc_ctx;
    qid_t                        alloc_qid;
    logic                        alloc_budget;
    logic [NUM_CTX-1:0]          run;
    logic [3:0]                  retry_go;
    ctx_t                        retry_ctx;
    logic [6:0][NUM_CTX-1:0]     unit_idle;
    logic [2:0]                  stored_go;
    ctx_t                        stored_ctx;
    logic [6:0][3:0]             err_go;
    logic [6:0][2:0]             err_ctx;
    logic [6:0][3:0]             err_code;
    logic [NUM_QUEUES-1:0][6:0]  ring_fault_go;
    logic                        ring_fault_code;
    logic [3:0]                  cmpl_err_go;
    qid_t                        cmpl_err_qid;
    logic [1:0]                  cmpl_err_code;
    logic [NUM_QUEUES-1:0]       ret_go;
    logic [NUM_QUEUES-1:0]       ring_idle;
    logic [NUM_QUEUES-1:0]       cmpl_busy;
    logic [NUM_QUEUES-1:0][1:0]  rd_busy;
    logic [NUM_QUEUES-1:0][1:0]  wr_busy;
    logic [1:0]                  stray;
  } ras_choice_t;

  // Chain walker harness: every environment choice of one cycle
  typedef struct packed {
    logic [NUM_QUEUES-1:0][59:0] desc_base;
    logic [NUM_QUEUES-1:0][3:0]  size_log2;
    logic [1:0]                  alloc_go;
    ctx_t                        alloc_ctx;
    qid_t                        alloc_qid;
    logic [15:0]                 alloc_head;
    logic                        poll_req;
    logic                        rd_ready;
    logic                        rsp_go;
    ctx_t                        rsp_ctx;
    logic                        rsp_poll;
    logic [4:0]                  rsp_err;
    logic [511:0]                rsp_data;
    logic [2:0]                  rsp_shape;
    logic                        drop_go;
    logic [NUM_QUEUES-1:0][9:0]  stop_go;
    logic [NUM_QUEUES-1:0][11:0] fault_go;
    logic [NUM_QUEUES-1:0]       clear_go;
    logic [9:0]                  abort_go;
    ctx_t                        abort_ctx;
    logic [NUM_CTX-1:0]          release_go;
  } walk_choice_t;

  // Status block address of a job: below 2^63, one per queue and head
  function automatic logic [63:0] status_addr(qid_t q, logic [15:0] seq);
    return 64'({q, seq, 4'h0});
  endfunction

  // Used element length of a job, distinct per queue and head
  function automatic logic [31:0] used_len(qid_t q, logic [15:0] seq);
    return {16'(q) ^ 16'h5A00, seq};
  endfunction

  // One of the status codes a job can end with
  function automatic status_e status_pick(logic ok, logic [3:0] sel);
    if (ok) begin
      return ST_OK;
    end
    case (sel)
      4'd0: return ST_ABORTED;
      4'd1: return ST_BUDGET;
      4'd2: return ST_CHECKSUM;
      4'd3: return ST_POISON;
      4'd4: return ST_READ_ERROR;
      4'd5: return ST_WRITE_ERROR;
      4'd6: return ST_CHAIN_INDEX;
      4'd7: return ST_CHAIN_LENGTH;
      4'd8: return ST_CHAIN_INDIRECT;
      4'd9: return ST_CHAIN_DIRECTION;
      4'd10: return ST_CHAIN_SHORT;
      4'd11: return ST_CHAIN_DBUF;
      4'd12: return ST_CMD_ALIGN;
      4'd13: return ST_CMD_INVALID;
      default: return ST_OK;
    endcase
  endfunction

endpackage
