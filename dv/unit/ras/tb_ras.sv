// Lifecycle and error aggregation unit testbench
//
// Behavioural neighbours stand in for the ring, the compute and memory units
// and the completion unit. Each context follows a script (walk, run, store)
// and every unit holds the context until it has drained after an abort.
// Expected codes, lengths and log order come from the interface
// specification's status, used element and error log rules.

module tb_ras;
  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NC = NUM_CTX;
  localparam int unsigned UNITS = 7;
  localparam longint unsigned FOREVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Unit indices for the context idle flags
  localparam int U_RING = 0;
  localparam int U_SEQ = 1;
  localparam int U_RDMA = 2;
  localparam int U_WDMA = 3;
  localparam int U_FEED = 4;
  localparam int U_ACC = 5;
  localparam int U_POST = 6;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  q_cfg_t [NQ-1:0] q_cfg = '0;
  logic [NQ-1:0] q_reset_req = '0;
  logic [NQ-1:0] q_locked;
  logic [NQ-1:0] q_force_disable;
  q_status_t [NQ-1:0] q_status;
  logic [NQ-1:0] q_error;
  logic [NQ-1:0] q_accept_en;
  logic [NQ-1:0] q_stop;
  logic [NQ-1:0] q_kill;
  logic [NQ-1:0] q_clear;
  logic [NQ-1:0] q_ring_idle;
  logic [NQ-1:0] q_cmpl_idle;
  logic [NQ-1:0] q_rd_busy;
  logic [NQ-1:0] q_wr_busy;
  logic [NQ-1:0] q_done_valid = '0;
  logic [NQ-1:0][2:0] q_done_count = '0;
  logic quiesce = 1'b0;
  logic idle;
  job_t [NC-1:0] job = '0;
  logic [NC-1:0] ctx_busy = '0;
  logic [NC-1:0] ctx_run = '0;
  logic [NC-1:0] ctx_retry = '0;
  logic [UNITS-1:0][NC-1:0] unit_idle;
  logic stored_valid = 1'b0;
  ctx_t stored_ctx = '0;
  logic [UNITS-1:0] err_valid = '0;
  job_err_t [UNITS-1:0] err = '0;
  logic ring_qerr_valid = 1'b0;
  q_err_t ring_qerr = '0;
  logic cmpl_qerr_valid = 1'b0;
  q_err_t cmpl_qerr = '0;
  logic [NC-1:0] ctx_abort;
  logic [NC-1:0] ctx_release;
  logic final_valid;
  result_t final_result;
  logic log_valid;
  logic log_ready = 1'b1;
  err_log_t log_entry;
  logic cnt_retry;

  abx_ras dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_q_cfg          (q_cfg),
      .i_q_reset_req    (q_reset_req),
      .o_q_locked       (q_locked),
      .o_q_force_disable(q_force_disable),
      .o_q_status       (q_status),
      .o_q_error        (q_error),
      .o_q_accept_en    (q_accept_en),
      .o_q_stop         (q_stop),
      .o_q_kill         (q_kill),
      .o_q_clear        (q_clear),
      .i_q_ring_idle    (q_ring_idle),
      .i_q_cmpl_idle    (q_cmpl_idle),
      .i_q_rd_busy      (q_rd_busy),
      .i_q_wr_busy      (q_wr_busy),
      .i_q_done_valid   (q_done_valid),
      .i_q_done_count   (q_done_count),
      .i_quiesce        (quiesce),
      .o_idle           (idle),
      .i_job            (job),
      .i_ctx_busy       (ctx_busy),
      .i_ctx_run        (ctx_run),
      .i_ctx_retry      (ctx_retry),
      .i_ring_ctx_idle  (unit_idle[U_RING]),
      .i_seq_ctx_idle   (unit_idle[U_SEQ]),
      .i_rdma_ctx_idle  (unit_idle[U_RDMA]),
      .i_wdma_ctx_idle  (unit_idle[U_WDMA]),
      .i_feed_ctx_idle  (unit_idle[U_FEED]),
      .i_acc_ctx_idle   (unit_idle[U_ACC]),
      .i_post_ctx_idle  (unit_idle[U_POST]),
      .i_stored_valid   (stored_valid),
      .i_stored_ctx     (stored_ctx),
      .i_walk_fail_valid(err_valid[U_RING]),
      .i_walk_fail      (err[U_RING]),
      .i_ring_qerr_valid(ring_qerr_valid),
      .i_ring_qerr      (ring_qerr),
      .i_cmpl_qerr_valid(cmpl_qerr_valid),
      .i_cmpl_qerr      (cmpl_qerr),
      .i_rdma_err_valid (err_valid[U_RDMA]),
      .i_rdma_err       (err[U_RDMA]),
      .i_wdma_err_valid (err_valid[U_WDMA]),
      .i_wdma_err       (err[U_WDMA]),
      .i_seq_err_valid  (err_valid[U_SEQ]),
      .i_seq_err        (err[U_SEQ]),
      .i_feed_err_valid (err_valid[U_FEED]),
      .i_feed_err       (err[U_FEED]),
      .i_acc_err_valid  (err_valid[U_ACC]),
      .i_acc_err        (err[U_ACC]),
      .i_post_err_valid (err_valid[U_POST]),
      .i_post_err       (err[U_POST]),
      .o_ctx_abort      (ctx_abort),
      .o_ctx_release    (ctx_release),
      .o_final_valid    (final_valid),
      .o_final          (final_result),
      .o_log_valid      (log_valid),
      .i_log_ready      (log_ready),
      .o_log            (log_entry),
      .o_cnt_retry      (cnt_retry)
  );

  // Results, one PASS or FAIL line per test
  int unsigned checks = 0;
  int unsigned test_errors = 0;
  int unsigned passes = 0;
  int unsigned fails = 0;
  string test_name = "";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      test_errors++;
      if (test_errors <= 12) $display("  error in %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  function automatic void begin_test(string name);
    test_name = name;
    test_errors = 0;
    checks = 0;
    $display("Running %s", name);
  endfunction

  function automatic void end_test();
    if (test_errors == 0 && checks > 0) begin
      passes++;
      $display("PASS %s (%0d checks)", test_name, checks);
    end else begin
      fails++;
      $display("FAIL %s (%0d of %0d checks failed)", test_name, test_errors, checks);
    end
  endfunction

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Context scripts
  typedef enum int {
    P_FREE,
    P_WALK,
    P_WALK_FAILED,
    P_RUN,
    P_STORED,
    P_DONE
  } phase_e;

  typedef struct {
    int unsigned walk_cycles;
    status_e walk_code;
    logic [7:0] walk_detail;
    logic [63:0] walk_addr;
    int unsigned run_cycles;
    int unsigned run_duty;
    int err_at;
    int err_unit;
    status_e err_code;
    logic [7:0] err_detail;
    logic [63:0] err_addr;
    int unsigned retries;
    int unsigned drain_max;
    int unsigned read_latency_max;
    int unsigned walk_tail;
    int unsigned store_tail;
  } script_t;

  phase_e phase[NC];
  script_t script[NC];
  int unsigned left[NC];
  int unsigned run_done[NC];
  int unsigned run_counted[NC];
  int unsigned retries_left[NC];
  longint unsigned hold_until[UNITS][NC];
  bit abort_seen[NC];
  bit failed_by_unit[NC];
  bit stored_sent[NC];
  int job_id[NC];
  int next_job_id = 0;

  // What the testbench expects of each allocated job
  typedef struct {
    int id;
    int q;
    int ctx;
    bit [15:0] head;
    bit status_valid;
    bit [63:0] status_addr;
    bit [15:0] m;
    bit [15:0] n;
    fmt_out_e out_fmt;
    bit finalised;
    result_t result;
    longint unsigned final_cycle;
    longint unsigned alloc_cycle;
    status_e own;
    bit queue_aborted;
    bit stored;
    bit budget_job;
    int unsigned run_counted;
    longint unsigned ring_fail_cycle;
    bit not_returned;
  } job_rec_t;

  job_rec_t jobs[int];

  // Outstanding memory transactions per queue, as completion cycles
  longint unsigned reads[NQ][$];
  longint unsigned writes[NQ][$];
  longint unsigned last_response[NQ];
  bit ring_polling[NQ];

  // Completion unit stand-in: per-queue records in acceptance order
  int records[NQ][$];
  longint unsigned cmpl_write_until[NQ];
  bit used_ring_failed[NQ];
  bit fail_used_ring_next[NQ];
  bit retry_round[NQ];
  bit retry_fails[NQ];
  bit dropping[NQ];
  int returned[NQ][$];

  // Pulses requested by a test, driven by the next world step
  bit [UNITS-1:0] inj_valid = '0;
  job_err_t inj_err[UNITS];
  bit inj_ring_qerr = 0;
  q_err_t inj_ring_qerr_value;
  bit inj_cmpl_qerr = 0;
  q_err_t inj_cmpl_qerr_value;
  bit [NC-1:0] inj_retry = '0;
  bit queue_aborted[NC];
  bit release_seen[NC];
  status_e own_code[NC];

  // Queue events at set cycles. The source of a scheduled fault stays busy until its event,
  // as a read waits for its error response, and the ring raises no fault for a queue that
  // was stopped in the cycle before, because its fault register is loaded a cycle ahead.
  longint unsigned fault_at[NQ];
  bit fault_from_cmpl[NQ];
  q_err_t fault_event[NQ];
  bit fault_raised[NQ];
  longint unsigned reset_at[NQ];
  bit reset_pulse[NQ];
  bit stop_prev[NQ];

  // Log consumer
  err_log_t log_seen[$];
  int unsigned log_ready_pct = 100;
  int unsigned retry_counted = 0;
  int unsigned retry_sent = 0;

  // The completion unit sees a final one cycle after it is presented
  function automatic bit record_ready(int id);
    return jobs[id].finalised && jobs[id].final_cycle < cycle;
  endfunction

  function automatic bit [3:0] out_bytes_of(fmt_out_e f);
    return (f == OUT_INT8 || f == OUT_E4M3) ? 4'd1 : 4'd4;
  endfunction

  // Allocate a context to a queue, as the ring does, at a falling edge
  task automatic allocate(input int c, input int q, input script_t s, input bit status_valid = 1,
                          input bit [15:0] m = 16'd64, input bit [15:0] n = 16'd32,
                          input fmt_out_e out_fmt = OUT_INT8, input bit [31:0] budget = 0);
    job_t j = '0;
    job_rec_t r;
    j.qid = qid_t'(q);
    j.head = 16'($urandom);
    j.cmd.m = m;
    j.cmd.n = n;
    j.cmd.fmt.out_fmt = out_fmt;
    j.cmd.budget = budget;
    j.status_valid = status_valid;
    j.status_addr = {$urandom, $urandom} & ~64'hF;
    job[c] = j;
    ctx_busy[c] = 1'b1;
    script[c] = s;
    phase[c] = P_WALK;
    left[c] = s.walk_cycles;
    run_done[c] = 0;
    run_counted[c] = 0;
    retries_left[c] = s.retries;
    abort_seen[c] = 0;
    failed_by_unit[c] = 0;
    stored_sent[c] = 0;
    queue_aborted[c] = 0;
    own_code[c] = ST_OK;
    hold_until[U_RING][c] = FOREVER;
    for (int u = 1; u < UNITS; u++) hold_until[u][c] = 0;
    r.id = next_job_id++;
    r.q = q;
    r.ctx = c;
    r.head = j.head;
    r.status_valid = status_valid;
    r.status_addr = j.status_addr;
    r.m = m;
    r.n = n;
    r.out_fmt = out_fmt;
    r.finalised = 0;
    r.result = '0;
    r.alloc_cycle = cycle;
    r.ring_fail_cycle = 0;
    r.not_returned = 0;
    r.final_cycle = 0;
    jobs[r.id] = r;
    job_id[c] = r.id;
    records[q].push_back(r.id);

    // The ring allocates one context a cycle
    step();
  endtask

  function automatic script_t quick_script(int unsigned run_cycles = 40);
    script_t s;
    s.walk_cycles = $urandom_range(3, 12);
    s.walk_code = ST_OK;
    s.walk_detail = '0;
    s.walk_addr = '0;
    s.run_cycles = run_cycles;
    s.run_duty = 100;
    s.err_at = -1;
    s.err_unit = U_RDMA;
    s.err_code = ST_OK;
    s.err_detail = '0;
    s.err_addr = '0;
    s.retries = 0;
    s.drain_max = 20;
    s.read_latency_max = 60;
    s.walk_tail = 6;
    s.store_tail = 3;
    return s;
  endfunction

  function automatic int free_ctx();
    for (int c = 0; c < NC; c++) if (!ctx_busy[c] && phase[c] == P_FREE) return c;
    return -1;
  endfunction

  // Advance every neighbour once a cycle, driving at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      ctx_run = '0;
      ctx_retry = '0;
      err_valid = '0;
      stored_valid = 1'b0;
    end else begin
      world_step();
    end
  end

  task automatic world_step();
    observe();
    ctx_retry = '0;
    err_valid = '0;
    stored_valid = 1'b0;
    ring_qerr_valid = 1'b0;
    cmpl_qerr_valid = 1'b0;
    q_done_valid = '0;
    q_done_count = '0;

    // Requested pulses
    for (int u = 0; u < UNITS; u++) begin
      if (inj_valid[u]) begin
        err_valid[u] = 1'b1;
        err[u] = inj_err[u];
        if (!failed_by_unit[int'(inj_err[u].ctx)]) own_code[int'(inj_err[u].ctx)] = inj_err[u].code;
        failed_by_unit[int'(inj_err[u].ctx)] = 1;
      end
    end
    inj_valid = '0;
    ctx_retry = inj_retry;
    inj_retry = '0;
    if (inj_ring_qerr) begin
      ring_qerr_valid = 1'b1;
      ring_qerr = inj_ring_qerr_value;
      inj_ring_qerr = 0;
    end
    if (inj_cmpl_qerr) begin
      cmpl_qerr_valid = 1'b1;
      cmpl_qerr = inj_cmpl_qerr_value;
      inj_cmpl_qerr = 0;
    end

    // Scheduled resets and queue faults
    for (int q = 0; q < NQ; q++) begin
      if (reset_pulse[q]) begin
        q_reset_req[q] = 1'b0;
        reset_pulse[q] = 0;
      end
      if (reset_at[q] != 0 && reset_at[q] == cycle) begin
        q_cfg[q].enable = 1'b0;
        q_reset_req[q] = 1'b1;
        reset_pulse[q] = 1;
        reset_at[q] = 0;
      end
      if (fault_at[q] != 0 && fault_at[q] == cycle) begin
        fault_at[q] = 0;
        if (fault_from_cmpl[q]) begin
          cmpl_qerr_valid = 1'b1;
          cmpl_qerr = fault_event[q];
          fault_raised[q] = 1;
        end else if (!stop_prev[q]) begin
          ring_qerr_valid = 1'b1;
          ring_qerr = fault_event[q];
          fault_raised[q] = 1;
        end
      end
    end

    for (int c = 0; c < NC; c++) begin
      int q = int'(job[c].qid);

      if (ctx_busy[c] && (q_stop[q] || q_status[q].state == QS_RESETTING ||
                          q_status[q].state == QS_NEEDS_RESET))
        queue_aborted[c] = 1;

      // Units drain an aborted context in their own time
      if (ctx_abort[c] && !abort_seen[c]) begin
        abort_seen[c] = 1;
        for (int u = 0; u < UNITS; u++) begin
          if (hold_until[u][c] > cycle)
            hold_until[u][c] = cycle + $urandom_range(1, script[c].drain_max);
        end
      end

      // Release, which the ring applies one cycle later
      if (release_seen[c]) begin
        release_seen[c] = 0;
        ctx_busy[c] = 1'b0;
        continue;
      end
      if (ctx_release[c]) begin
        release_seen[c] = 1;
        ctx_run[c] = 1'b0;
        phase[c] = P_FREE;
        for (int u = 0; u < UNITS; u++) hold_until[u][c] = 0;
        continue;
      end

      case (phase[c])
        P_WALK: begin
          if (abort_seen[c]) begin
            phase[c] = P_DONE;
          end else if (left[c] > 0) begin
            left[c]--;
          end else if (script[c].walk_code != ST_OK) begin
            err_valid[U_RING] = 1'b1;
            err[U_RING] = '{
                ctx: ctx_t'(c),
                code: script[c].walk_code,
                detail: script[c].walk_detail,
                addr: script[c].walk_addr
            };
            if (!failed_by_unit[c]) own_code[c] = script[c].walk_code;
            failed_by_unit[c] = 1;
            hold_until[U_RING][c] = cycle + script[c].walk_tail;
            phase[c] = P_WALK_FAILED;
          end else begin
            hold_until[U_RING][c] = cycle + 1;
            for (int u = 1; u < UNITS; u++) hold_until[u][c] = FOREVER;
            left[c]  = script[c].run_cycles;
            phase[c] = P_RUN;
          end
        end
        P_RUN: begin
          if (abort_seen[c]) begin
            ctx_run[c] = 1'b0;
            phase[c]   = P_DONE;
          end else begin
            bit run_now = ($urandom_range(1, 100) <= script[c].run_duty);
            bit finishing = left[c] == 0 && retries_left[c] == 0 && !failed_by_unit[c] && !stored_valid;
            ctx_run[c] = run_now && !finishing;
            if (ctx_run[c]) run_counted[c]++;
            run_done[c]++;
            if (retries_left[c] > 0 && $urandom_range(0, 3) == 0) begin
              ctx_retry[c] = 1'b1;
              retry_sent++;
              retries_left[c]--;
            end
            if ($urandom_range(0, 3) == 0) begin
              reads[q].push_back(cycle + $urandom_range(5, script[c].read_latency_max));
            end
            if (script[c].err_at >= 0 && run_done[c] == script[c].err_at) begin
              err_valid[script[c].err_unit] = 1'b1;
              err[script[c].err_unit] = '{
                  ctx: ctx_t'(c),
                  code: script[c].err_code,
                  detail: script[c].err_detail,
                  addr: script[c].err_addr
              };
              if (!failed_by_unit[c]) own_code[c] = script[c].err_code;
              failed_by_unit[c] = 1;
            end
            if (left[c] > 0) begin
              left[c]--;
            end else if (finishing) begin
              // The last D write has its B response
              stored_valid = 1'b1;
              stored_ctx = ctx_t'(c);
              stored_sent[c] = 1;
              for (int u = 1; u < UNITS; u++) hold_until[u][c] = cycle + script[c].store_tail;
              phase[c] = P_STORED;
            end
          end
        end
        default: ;
      endcase
    end

    // Unit idle flags
    for (int u = 0; u < UNITS; u++) begin
      for (int c = 0; c < NC; c++) unit_idle[u][c] = hold_until[u][c] <= cycle;
    end

    // Memory transactions finish; dead ones too
    for (int q = 0; q < NQ; q++) begin
      for (int i = reads[q].size() - 1; i >= 0; i--) begin
        if (reads[q][i] <= cycle) begin
          reads[q].delete(i);
          last_response[q] = cycle;
        end
      end
      for (int i = writes[q].size() - 1; i >= 0; i--) begin
        if (writes[q][i] <= cycle) begin
          writes[q].delete(i);
          last_response[q] = cycle;
        end
      end
      q_rd_busy[q] = reads[q].size() != 0;
      q_wr_busy[q] = writes[q].size() != 0;
    end

    // Ring idle per queue: no poll and no walk of the queue
    for (int q = 0; q < NQ; q++) begin
      bit walking = 0;
      if (q_stop[q]) ring_polling[q] = 0;
      for (int c = 0; c < NC; c++) begin
        if (ctx_busy[c] && int'(job[c].qid) == q && !unit_idle[U_RING][c]) walking = 1;
      end
      q_ring_idle[q] = !walking && !ring_polling[q] && !(fault_at[q] != 0 && !fault_from_cmpl[q]);
    end

    // Completion: return finalised heads in order after a write round. After a used-ring
    // failure the records are held; a queue reset retries them once, and if that fails
    // too each one is dropped with a not-returned event, as abx_cmpl does.
    for (int q = 0; q < NQ; q++) begin
      if (q_clear[q]) begin
        check(records[q].size() == 0, $sformatf("queue %0d records gone at the reset end", q));
        records[q].delete();
        used_ring_failed[q] = 0;
        fail_used_ring_next[q] = 0;
        cmpl_write_until[q] = 0;
        retry_round[q] = 0;
        dropping[q] = 0;
      end
      if (used_ring_failed[q] && !retry_round[q] && q_stop[q]) begin
        used_ring_failed[q] = 0;
        retry_round[q] = 1;
      end
      if (dropping[q]) begin
        if (records[q].size() != 0 && record_ready(records[q][0]) && !cmpl_qerr_valid) begin
          int id = records[q].pop_front();
          jobs[id].not_returned = 1;
          cmpl_qerr_valid = 1'b1;
          cmpl_qerr = '{
              qid: qid_t'(q),
              head: jobs[id].head,
              code: LOG_NOT_RETURNED,
              addr: 64'h0
          };
        end
      end else if (!used_ring_failed[q] && cmpl_write_until[q] == 0 && records[q].size() != 0 &&
                   record_ready(
              records[q][0]
          )) begin
        cmpl_write_until[q] = cycle + $urandom_range(4, 30);
      end else if (cmpl_write_until[q] != 0 && cmpl_write_until[q] <= cycle &&
                   !cmpl_qerr_valid) begin
        cmpl_write_until[q] = 0;
        last_response[q] = cycle;
        if (fail_used_ring_next[q] && !retry_round[q]) begin
          fail_used_ring_next[q] = 0;
          used_ring_failed[q] = 1;
          foreach (records[q][k]) jobs[records[q][k]].ring_fail_cycle = cycle;
          cmpl_qerr_valid = 1'b1;
          cmpl_qerr = '{
              qid: qid_t'(q),
              head: 16'h0,
              code: LOG_RING_WRITE_ERROR,
              addr: 64'h8000 + 64'(q)
          };
        end else if (retry_round[q] && retry_fails[q]) begin
          dropping[q] = 1;
          cmpl_qerr_valid = 1'b1;
          cmpl_qerr = '{
              qid: qid_t'(q),
              head: 16'h0,
              code: LOG_RING_WRITE_ERROR,
              addr: 64'h8000 + 64'(q)
          };
        end else begin
          returned[q].push_back(records[q].pop_front());
          q_done_valid[q] = 1'b1;
          q_done_count[q] = 3'd1;
        end
      end
      q_cmpl_idle[q] = cmpl_write_until[q] == 0 && records[q].size() == 0 &&
          !(fault_at[q] != 0 && fault_from_cmpl[q]);
    end
    for (int q = 0; q < NQ; q++) stop_prev[q] = q_stop[q];

    log_ready = $urandom_range(1, 100) <= log_ready_pct;
    observe_log();
  endtask

  // Observe finals, the log and the counters in the middle of each cycle
  task automatic observe();
    begin
      if (final_valid) begin
        int c = int'(final_result.ctx);
        int id = job_id[c];
        check(ctx_busy[c], $sformatf("final for free context %0d", c));
        check(jobs.exists(id) && !jobs[id].finalised, $sformatf("second final for job %0d", id));
        for (int u = 0; u < UNITS; u++) begin
          check(unit_idle[u][c], $sformatf("final of context %0d with unit %0d busy", c, u));
        end
        check(ctx_release == (NC'(1) << c), "release goes with the final");
        if (jobs.exists(id)) begin
          jobs[id].finalised = 1;
          jobs[id].result = final_result;
          jobs[id].final_cycle = cycle;
          jobs[id].own = own_code[c];
          jobs[id].queue_aborted = queue_aborted[c];
          jobs[id].stored = stored_sent[c];
          jobs[id].budget_job = job[c].cmd.budget != 0;
          jobs[id].run_counted = run_counted[c];
        end
      end else begin
        check(ctx_release == '0, "release without a final");
      end
      for (int c = 0; c < NC; c++) begin
        if (ctx_abort[c]) begin
          int q = int'(job[c].qid);
          check(ctx_busy[c], $sformatf("abort of free context %0d", c));
          check(failed_by_unit[c] || queue_aborted[c] || q_stop[q] || budget_possible(c), $sformatf(
                "abort of context %0d of queue %0d without cause", c, q));
        end
      end
      if (cnt_retry) retry_counted++;
    end
  endtask

  // A log transfer happens at the next rising edge, with the ready just driven
  task automatic observe_log();
    #1;
    if (log_valid && log_ready) log_seen.push_back(log_entry);
  endtask

  function automatic bit budget_possible(int c);
    return job[c].cmd.budget != 0 && run_counted[c] >= 256 * job[c].cmd.budget;
  endfunction

  task automatic block_reset();
    step();
    rst_n = 1'b0;
    q_cfg = '0;
    q_reset_req = '0;
    quiesce = 1'b0;
    ctx_busy = '0;
    job = '0;
    for (int c = 0; c < NC; c++) begin
      phase[c] = P_FREE;
      abort_seen[c] = 0;
      release_seen[c] = 0;
      for (int u = 0; u < UNITS; u++) hold_until[u][c] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      reads[q].delete();
      writes[q].delete();
      records[q].delete();
      returned[q].delete();
      cmpl_write_until[q] = 0;
      used_ring_failed[q] = 0;
      fail_used_ring_next[q] = 0;
      retry_round[q] = 0;
      retry_fails[q] = 0;
      dropping[q] = 0;
      ring_polling[q] = 0;
      last_response[q] = 0;
      fault_at[q] = 0;
      fault_raised[q] = 0;
      reset_at[q] = 0;
      reset_pulse[q] = 0;
      stop_prev[q] = 0;
    end
    jobs.delete();
    log_seen.delete();
    log_ready_pct = 100;
    step(5);
    rst_n = 1'b1;
    step(2);
    retry_counted = 0;
    retry_sent = 0;
  endtask

  task automatic enable_queue(int q);
    q_cfg[q].enable = 1'b1;
    step();
  endtask

  // Request a queue reset, as the register block does
  task automatic request_reset(int q);
    q_cfg[q].enable = 1'b0;
    q_reset_req[q]  = 1'b1;
    step();
    q_reset_req[q] = 1'b0;
  endtask

  // Wait until every allocated job is final and returned, or a limit passes
  task automatic wait_quiet(int limit = 20000);
    int waited = 0;
    forever begin
      bit busy = ctx_busy != '0;
      for (int q = 0; q < NQ; q++) begin
        if (records[q].size() != 0 && !used_ring_failed[q]) busy = 1;
        if (cmpl_write_until[q] != 0 || reads[q].size() != 0) busy = 1;
      end
      if (!busy || waited >= limit) break;
      step();
      waited++;
    end
    check(waited < limit, "everything finishes");
    if (waited >= limit) begin
      for (int c = 0; c < NC; c++) begin
        if (ctx_busy[c]) begin
          $display("  context %0d queue %0d phase %0d abort %0d idle %b", c, job[c].qid, phase[c],
                   ctx_abort[c], {
                   unit_idle[6][c], unit_idle[5][c], unit_idle[4][c], unit_idle[3][c],
                   unit_idle[2][c], unit_idle[1][c], unit_idle[0][c]});
        end
      end
      for (int q = 0; q < NQ; q++) begin
        $display("  queue %0d state %0d records %0d failed %0d reads %0d writes %0d cmpl %0d", q,
                 q_status[q].state, records[q].size(), used_ring_failed[q], reads[q].size(),
                 writes[q].size(), cmpl_write_until[q]);
      end
    end
  endtask

  task automatic wait_clear(int q, int limit, output longint unsigned at);
    int waited = 0;
    while (!q_clear[q] && waited < limit) begin
      step();
      waited++;
    end
    at = cycle;
    check(q_clear[q], $sformatf("queue %0d reset ends", q));
  endtask

  function automatic bit [31:0] spec_used_len(job_rec_t r, status_e code);
    if (!r.status_valid) return 32'd0;
    if (code != ST_OK) return 32'd16;
    return 32'(r.m) * 32'(r.n) * 32'(out_bytes_of(r.out_fmt)) + 32'd16;
  endfunction

  // Check a finalised job's result against its expected code
  task automatic check_result(int id, status_e code, bit [7:0] detail = 0, bit [63:0] addr = 0);
    job_rec_t r = jobs[id];
    check(r.finalised, $sformatf("job %0d final", id));
    if (!r.finalised) return;
    check(r.result.code == code, $sformatf("job %0d code %h, expected %h", id, r.result.code, code
          ));
    check(r.result.detail == detail, $sformatf(
          "job %0d detail %0d, expected %0d", id, r.result.detail, detail));
    check(r.result.fault_addr == addr, $sformatf(
          "job %0d address %h, expected %h", id, r.result.fault_addr, addr));
    check(r.result.status_valid == r.status_valid && r.result.status_addr == r.status_addr,
          $sformatf("job %0d status buffer fields", id));
    check(r.result.used_len == spec_used_len(r, code), $sformatf(
          "job %0d used_len %0d, expected %0d", id, r.result.used_len, spec_used_len(r, code)));
  endtask

  // The log's job entries of one queue, in order
  function automatic void job_log_of(int q, output err_log_t entries[$]);
    entries.delete();
    foreach (log_seen[i]) begin
      if (int'(log_seen[i].qid) == q && log_seen[i].code < 8'h20) entries.push_back(log_seen[i]);
    end
  endfunction

  // Failed jobs of one queue in acceptance order must match the log. A job is logged when
  // it is returned, so a job dropped as not returned after a used-ring failure has no entry
  // of its own.
  task automatic check_job_log(int q);
    err_log_t entries[$];
    int ids[$];
    int k = 0;
    job_log_of(q, entries);
    foreach (jobs[id]) if (jobs[id].q == q) ids.push_back(id);
    ids.sort();
    foreach (ids[i]) begin
      job_rec_t r = jobs[ids[i]];
      bit must;
      if (!r.finalised || r.result.code == ST_OK) continue;
      must = !r.not_returned;
      if (k < entries.size() && entries[k].code == 8'(r.result.code) && entries[k].head == r.head &&
          entries[k].addr == r.result.fault_addr && must) begin
        k++;
      end else begin
        check(!must, $sformatf(
              "queue %0d: job %0d (code %h head %h) not at log entry %0d",
              q,
              ids[i],
              r.result.code,
              r.head,
              k
              ));
      end
    end
    check(k == entries.size(), $sformatf(
          "queue %0d: %0d of %0d job log entries matched", q, k, entries.size()));
    if (k != entries.size()) begin
      foreach (entries[e]) begin
        $display("    entry %0d: code %h head %h", e, entries[e].code, entries[e].head);
      end
      foreach (ids[i]) begin
        $display("    job %0d: code %h head %h final %0d failed ring %0d not returned %0d", ids[i],
                 jobs[ids[i]].result.code, jobs[ids[i]].head, jobs[ids[i]].final_cycle,
                 jobs[ids[i]].ring_fail_cycle, jobs[ids[i]].not_returned);
      end
    end
  endtask

  `include "ras_tests.svh"

  initial begin
    for (int c = 0; c < NC; c++) begin
      phase[c] = P_FREE;
      for (int u = 0; u < UNITS; u++) hold_until[u][c] = 0;
    end
    unit_idle = '1;
    q_ring_idle = '1;
    q_cmpl_idle = '1;
    q_rd_busy = '0;
    q_wr_busy = '0;
    rst_n = 1'b0;
    step(8);
    test_idle_after_reset();
    test_success();
    test_walk_failures();
    test_error_priority();
    test_budget();
    test_lifecycle();
    test_queue_reset();
    test_needs_reset();
    test_ring_fault();
    test_fault_code_with_status();
    test_log_sources();
    test_reused_context();
    test_two_faulted_queues();
    test_fault_meets_reset();
    test_random();
    $display("tb_ras: %0d tests passed, %0d failed", passes, fails);
    $display("DONE tb_ras");
    $finish;
  end

  initial begin
    #(200_000_000);
    $display("FAIL tb_ras: time-out");
    $display("DONE tb_ras");
    $finish;
  end

endmodule
