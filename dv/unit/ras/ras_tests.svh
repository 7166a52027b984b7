// Lifecycle and error aggregation tests

// Wait for a context to reach a phase
task automatic wait_phase(int c, phase_e p, int limit = 20000);
  int waited = 0;
  while (phase[c] != p && waited < limit) begin
    step();
    waited++;
  end
  check(phase[c] == p, $sformatf("context %0d reaches phase %0d", c, p));
endtask

// Idle status from the first cycle after reset
task automatic test_idle_after_reset();
  int waited;
  begin_test("idle_after_reset");
  step();
  rst_n = 1'b0;
  step(3);
  check(
      q_accept_en == '0 && q_stop == '0 && q_clear == '0 && ctx_abort == '0 &&
        ctx_release == '0 && !final_valid && !log_valid,
      "outputs quiet in reset");
  rst_n = 1'b1;
  @(posedge clk);
  #1;
  check(idle, "idle in the first cycle after reset");
  step(2);
  for (int q = 0; q < NQ; q++) begin
    check(q_status[q] == '0 && !q_locked[q] && !q_accept_en[q], $sformatf(
          "queue %0d disabled after reset", q));
  end

  // Any activity takes idle away, and it returns when all is quiet
  ring_polling[0] = 1;
  step(3);
  check(!idle, "a poll is activity");
  ring_polling[0] = 0;
  waited = 0;
  while (!idle && waited < 10) begin
    step();
    waited++;
  end
  check(idle && waited <= 3, $sformatf("idle again %0d cycles after the poll", waited));
  reads[NQ-1].push_back(cycle + 20);
  step(2);
  check(!idle, "an outstanding read is activity");
  step(25);
  check(idle, "idle after the read returns");
  writes[0].push_back(cycle + 10);
  step(2);
  check(!idle, "an outstanding write is activity");
  step(15);
  check(idle, "idle after the write response");
  end_test();
endtask

// Successful jobs: results, lengths, cycles and retries
task automatic test_success();
  int ids[$];
  int c;
  script_t s;
  bit [15:0] m[4] = '{16'd64, 16'd7, 16'd65535, 16'd1};
  bit [15:0] n[4] = '{16'd32, 16'd300, 16'd65535, 16'd1};
  fmt_out_e f[4] = '{OUT_INT8, OUT_FP32, OUT_FP32, OUT_INT32};
  int unsigned tries[4] = '{0, 3, 0, 300};
  int unsigned runs[4] = '{40, 700, 300, 1400};
  begin_test("success");
  block_reset();
  enable_queue(0);
  check(q_accept_en[0] && !q_accept_en[1], "enable opens acceptance");
  for (int i = 0; i < 4; i++) begin
    c = free_ctx();
    s = quick_script(runs[i]);
    s.retries = tries[i];
    allocate(c, 0, s, 1, m[i], n[i], f[i]);
    ids.push_back(job_id[c]);
    step($urandom_range(1, 5));
  end
  step(20);
  check(q_status[0].state == QS_ACTIVE && q_locked[0] && !idle, "queue active with jobs");
  wait_quiet();
  step(4);
  foreach (ids[i]) begin
    job_rec_t r = jobs[ids[i]];
    int cc = r.ctx;
    check_result(ids[i], ST_OK);
    check(r.result.retries == 8'((tries[i] > 255) ? 255 : tries[i]), $sformatf(
          "job %0d retries %0d", ids[i], r.result.retries));
    check(r.result.cycles == r.run_counted / 256, $sformatf(
          "job %0d cycles %0d after %0d running cycles", ids[i], r.result.cycles, r.run_counted));
  end
  check(returned[0].size() == 4, "all four returned");
  check(retry_counted == retry_sent, $sformatf(
        "%0d retries counted of %0d", retry_counted, retry_sent));
  check(log_seen.size() == 0, "nothing logged for good jobs");
  check(q_status[0].state == QS_DISABLED && idle, "queue idle again");
  end_test();
endtask

// Walk failures: codes, masking, lengths and log order
task automatic test_walk_failures();
  int ids[4];
  script_t s;
  status_e codes[4] = '{ST_CHAIN_INDEX, ST_READ_ERROR, ST_CMD_ALIGN, ST_CMD_INVALID};
  int q = 1 % NQ;
  begin_test("walk_failures");
  block_reset();
  enable_queue(q);
  for (int i = 0; i < 4; i++) begin
    int c = free_ctx();
    s = quick_script();
    s.walk_cycles = 200 - 50 * i;
    s.walk_code = codes[i];
    s.walk_detail = 8'(i + 5);
    s.walk_addr = 64'h1234_0000_0000_0040 + 64'(i);
    s.walk_tail = 30;
    allocate(c, q, s, i != 0);
    ids[i] = job_id[c];
  end
  wait_quiet();
  check_result(ids[0], ST_CHAIN_INDEX, 0, 0);
  check_result(ids[1], ST_READ_ERROR, 8'd6, 64'h1234_0000_0000_0041);
  check_result(ids[2], ST_CMD_ALIGN, 0, 64'h1234_0000_0000_0042);
  check_result(ids[3], ST_CMD_INVALID, 8'd8, 0);
  for (int i = 0; i < 4; i++) check(jobs[ids[i]].result.cycles == 0, "no cycles for a walk");
  check(jobs[ids[3]].final_cycle < jobs[ids[0]].final_cycle, "last job failed first");
  step(10);
  check_job_log(q);
  end_test();
endtask

// Several errors for one context in one cycle, then later ones
task automatic test_error_priority();
  int ids[3];
  int cs[3];
  int q = 2 % NQ;
  begin_test("error_priority");
  block_reset();
  enable_queue(q);
  for (int i = 0; i < 3; i++) begin
    script_t s = quick_script(5000);
    cs[i] = free_ctx();
    allocate(cs[i], q, s);
    ids[i] = job_id[cs[i]];
  end
  for (int i = 0; i < 3; i++) wait_phase(cs[i], P_RUN);
  step(20);

  // Read error, write error and poison together: the read error wins
  inj_err[U_RDMA] = '{ctx: ctx_t'(cs[0]), code: ST_READ_ERROR, detail: 8'd3, addr: 64'hA000};
  inj_err[U_WDMA] = '{ctx: ctx_t'(cs[0]), code: ST_WRITE_ERROR, detail: 8'd1, addr: 64'hB000};
  inj_err[U_ACC] = '{ctx: ctx_t'(cs[0]), code: ST_POISON, detail: 8'd0, addr: 64'h0};
  // Checksum and poison together: the sequencer's checksum wins
  inj_err[U_SEQ] = '{ctx: ctx_t'(cs[1]), code: ST_CHECKSUM, detail: 8'd1, addr: 64'hC000};
  inj_err[U_POST] = '{ctx: ctx_t'(cs[1]), code: ST_POISON, detail: 8'd0, addr: 64'h0};
  inj_valid[U_RDMA] = 1;
  inj_valid[U_WDMA] = 1;
  inj_valid[U_ACC] = 1;
  inj_valid[U_SEQ] = 1;
  inj_valid[U_POST] = 1;
  step(2);

  // A later error of the first context is ignored
  inj_err[U_FEED]   = '{ctx: ctx_t'(cs[0]), code: ST_POISON, detail: 8'd0, addr: 64'h0};
  inj_valid[U_FEED] = 1;
  step(3);

  // A queue reset later keeps the earlier codes; the third job is aborted
  request_reset(q);
  wait_quiet();
  check_result(ids[0], ST_READ_ERROR, 8'd3, 64'hA000);
  check_result(ids[1], ST_CHECKSUM, 8'd1, 64'h0);
  check_result(ids[2], ST_ABORTED, 0, 0);
  step(10);
  check_job_log(q);
  end_test();
endtask

// The cycle budget watchdog
task automatic test_budget();
  int ids[4];
  int cs[4];
  int q = 3 % NQ;
  bit [31:0] budgets[4] = '{32'd2, 32'd3, 32'd4, 32'd0};
  int unsigned duty[4] = '{100, 50, 100, 100};
  int unsigned runs[4] = '{5000, 5000, 900, 3000};
  longint unsigned abort_at[4];
  int unsigned counted_at_abort[4];
  begin_test("budget");
  block_reset();
  enable_queue(q);
  for (int i = 0; i < 4; i++) begin
    script_t s = quick_script(runs[i]);
    s.run_duty = duty[i];
    cs[i] = free_ctx();
    allocate(cs[i], q, s, 1, 16'd16, 16'd16, OUT_INT8, budgets[i]);
    ids[i] = job_id[cs[i]];
    abort_at[i] = 0;
  end
  while (ctx_busy != '0) begin
    for (int i = 0; i < 4; i++) begin
      if (ctx_abort[cs[i]] && abort_at[i] == 0) begin
        abort_at[i] = cycle;
        counted_at_abort[i] = run_counted[cs[i]];
      end
    end
    step();
  end
  wait_quiet();
  check_result(ids[0], ST_BUDGET);
  check_result(ids[1], ST_BUDGET);
  check_result(ids[2], ST_OK);
  check_result(ids[3], ST_OK);
  check(jobs[ids[0]].result.cycles == 2 && jobs[ids[1]].result.cycles == 3,
        "cycles used equals the budget");
  for (int i = 2; i < 4; i++) begin
    check(
        jobs[ids[i]].result.cycles == jobs[ids[i]].run_counted / 256 &&
          jobs[ids[i]].result.cycles < budgets[i] || budgets[i] == 0,
        $sformatf(
        "cycles used %0d after %0d running cycles",
        jobs[ids[i]].result.cycles,
        jobs[ids[i]].run_counted
        ));
  end
  check(
      jobs[ids[3]].result.cycles == jobs[ids[3]].run_counted / 256 &&
        jobs[ids[3]].run_counted >= 2999,
      "unlimited job counts its cycles");
  for (int i = 0; i < 2; i++) begin
    check(counted_at_abort[i] >= 256 * budgets[i] && counted_at_abort[i] <= 256 * budgets[i] + 4,
          $sformatf("budget %0d aborted after %0d running cycles", budgets[i], counted_at_abort[i]
          ));
  end
  step(10);
  check_job_log(q);
  end_test();
endtask

// Enable, quiesce, drain and reset of an idle queue
task automatic test_lifecycle();
  int q = NQ - 1;
  int c;
  longint unsigned at;
  begin_test("lifecycle");
  block_reset();
  check(!q_accept_en[q] && !q_locked[q] && q_status[q].state == QS_DISABLED, "disabled");
  q_cfg[q].enable = 1'b1;
  step();
  check(q_accept_en[q], "enable opens acceptance the next cycle");
  step(2);
  check(q_locked[q], "enabled queue locked");
  quiesce = 1'b1;
  step();
  check(!q_accept_en[q], "quiesce closes acceptance the next cycle");
  step(3);
  quiesce = 1'b0;
  step();
  check(q_accept_en[q], "quiesce release opens acceptance the next cycle");

  // Disable with a job in flight: draining, then disabled once it is returned
  c = free_ctx();
  allocate(c, q, quick_script(400));
  wait_phase(c, P_RUN);
  q_cfg[q].enable = 1'b0;
  step();
  check(!q_accept_en[q], "disable closes acceptance the next cycle");
  step(3);
  check(q_status[q].state == QS_DRAINING && q_locked[q], "draining and locked");
  q_cfg[q].enable = 1'b1;
  step(3);
  check(q_status[q].state == QS_ACTIVE && q_accept_en[q], "enable while draining runs again");
  q_cfg[q].enable = 1'b0;
  step(3);
  check(q_status[q].state == QS_DRAINING, "draining again");
  wait_quiet();
  step(3);
  check(q_status[q].state == QS_DISABLED && !q_locked[q], "disabled after the last return");
  check(returned[q].size() == 1, "the job returned on its ring");

  // Disabling an idle queue unlocks it within two cycles
  q_cfg[q].enable = 1'b1;
  step(5);
  q_cfg[q].enable = 1'b0;
  step(2);
  check(!q_locked[q] && q_status[q].state == QS_DISABLED, "idle queue disabled at once");

  // Reset of an idle queue
  request_reset(q);
  check(q_status[q].state == QS_RESETTING && q_stop[q] && q_kill[q], "resetting");
  q_reset_req[q] = 1'b1;
  step();
  q_reset_req[q] = 1'b0;
  wait_clear(q, 50, at);
  check(q_force_disable[q], "force disable with the clear");
  step();
  check(q_status[q].reset_done && q_status[q].state == QS_DISABLED && !q_stop[q] && !q_locked[q],
        "reset done, disabled");
  step(20);
  check(!q_clear[q], "a reset while resetting adds nothing");
  q_cfg[q].enable = 1'b1;
  step(2);
  check(!q_status[q].reset_done, "enable clears RESET_DONE");
  end_test();
endtask

// Queue reset with jobs in every state while another queue computes
task automatic test_queue_reset();
  int q = 1 % NQ;
  int other = 2 % NQ;
  int a, b, cc, d, e, f;
  int ida, idb, idc, idd, ide, idf;
  script_t s;
  longint unsigned at;
  longint unsigned last;
  err_log_t entries[$];
  begin_test("queue_reset");
  block_reset();
  enable_queue(q);
  enable_queue(other);

  // Other queue: a long job that must never be aborted
  f = free_ctx();
  s = quick_script(3000);
  allocate(f, other, s);
  idf = job_id[f];

  // Returned already
  a   = free_ctx();
  allocate(a, q, quick_script(20));
  ida = job_id[a];
  wait_quiet_job(ida);

  // Stored, with units slow to let go
  b = free_ctx();
  s = quick_script(30);
  s.store_tail = 150;
  allocate(b, q, s);
  idb = job_id[b];
  // Computing with reads outstanding for long
  cc = free_ctx();
  s = quick_script(5000);
  s.read_latency_max = 300;
  s.drain_max = 80;
  allocate(cc, q, s);
  idc = job_id[cc];
  // Walking
  d = free_ctx();
  s = quick_script();
  s.walk_cycles = 5000;
  allocate(d, q, s);
  idd = job_id[d];
  wait_phase(b, P_STORED);

  // Walk failed just before the reset, not yet final
  e = free_ctx();
  s = quick_script();
  s.walk_cycles = 5;
  s.walk_code = ST_CHAIN_LENGTH;
  s.drain_max = 300;
  allocate(e, q, s);
  ide = job_id[e];
  wait_phase(e, P_WALK_FAILED);
  check(jobs[ida].finalised && !jobs[idb].finalised && !jobs[ide].finalised, $sformatf(
        "states before the reset: %0d %0d %0d",
        jobs[ida].finalised,
        jobs[idb].finalised,
        jobs[ide].finalised
        ));

  request_reset(q);
  step();
  check(q_status[q].state == QS_RESETTING && q_stop[q] && q_kill[q] && !q_accept_en[q],
        "resetting, stopped and killed");
  step(3);
  check(ctx_abort[cc] && ctx_abort[d] && !ctx_abort[b] && !ctx_abort[f],
        "aborts of the queue only");
  wait_clear(q, 5000, at);
  last = last_response[q];
  foreach (jobs[id])
    if (jobs[id].q == q && jobs[id].final_cycle > last) last = jobs[id].final_cycle;
  check(at - last <= 20, $sformatf("reset ends %0d cycles after the last response", at - last));
  check(reads[q].size() == 0 && records[q].size() == 0 && writes[q].size() == 0,
        "nothing outstanding at the end");
  for (int c = 0; c < NC; c++) begin
    check(!(ctx_busy[c] && int'(job[c].qid) == q), "no context of the queue left");
  end
  step();
  check(q_status[q].reset_done && q_status[q].state == QS_DISABLED && !q_stop[q],
        "reset done and disabled");
  check_result(ida, ST_OK);
  check_result(idb, ST_OK);
  check_result(idc, ST_ABORTED);
  check_result(idd, ST_ABORTED);
  check_result(ide, ST_CHAIN_LENGTH);
  check(returned[q].size() == 5, $sformatf("%0d of 5 jobs returned", returned[q].size()));
  for (int i = 1; i < returned[q].size(); i++) begin
    check(returned[q][i] > returned[q][i-1], "returned in acceptance order");
  end
  check(!jobs[idf].finalised && ctx_busy[f] && !abort_seen[f], "other queue untouched");
  wait_quiet();
  check_result(idf, ST_OK);
  step(10);
  check_job_log(q);
  check(q_status[q].last_error == 8'h00, "LAST_ERROR cleared by the reset");
  end_test();
endtask

task automatic wait_quiet_job(int id);
  int waited = 0;
  while (!(jobs[id].finalised && records[jobs[id].q].size() == 0) && waited < 20000) begin
    step();
    waited++;
  end
  check(waited < 20000, $sformatf("job %0d returned", id));
endtask

// A used-ring write error puts one queue into needs-reset
task automatic test_needs_reset();
  int q = 0;
  int other = 3 % NQ;
  int g, h, i, j;
  longint unsigned at;
  script_t s;
  err_log_t entries[$];
  int faults = 0;
  begin_test("needs_reset");
  block_reset();
  enable_queue(q);
  enable_queue(other);
  j = free_ctx();
  allocate(j, other, quick_script(3000));
  g = free_ctx();
  allocate(g, q, quick_script(10));
  h = free_ctx();
  s = quick_script(4000);
  s.read_latency_max = 200;
  allocate(h, q, s);
  i = free_ctx();
  s = quick_script();
  s.walk_cycles = 3000;
  allocate(i, q, s);
  fail_used_ring_next[q] = 1;
  wait_phase(h, P_RUN);

  // The first return fails: needs-reset, aborts of this queue only
  while (!used_ring_failed[q]) step();
  step(3);
  check(q_status[q].state == QS_NEEDS_RESET && !q_stop[q] && q_kill[q] && !q_accept_en[q],
        "needs-reset entered: killed, not stopped");
  check(ctx_abort[h] && ctx_abort[i] && !ctx_abort[j], "only the faulted queue is aborted");
  check(q_locked[q], "locked in needs-reset");

  // A status write error on the other queue is logged only
  inj_cmpl_qerr_value = '{
      qid: qid_t'(other),
      head: 16'h0,
      code: 8'(ST_WRITE_ERROR),
      addr: 64'h5550
  };
  inj_cmpl_qerr = 1;
  step(3);
  check(q_status[other].state == QS_ACTIVE && !q_stop[other], "status write error keeps running");

  // Aborted jobs drain; the records stay with the failed used ring
  while (ctx_busy[h] || ctx_busy[i]) step();
  step(5);
  check_result(job_id[h], ST_ABORTED);
  check_result(job_id[i], ST_ABORTED);
  check(q_status[q].state == QS_NEEDS_RESET, "needs-reset holds until a reset");
  check(!jobs[job_id[j]].finalised && !abort_seen[j], "other queue still computing");

  request_reset(q);
  step();
  check(q_status[q].state == QS_RESETTING, "reset from needs-reset");
  wait_clear(q, 3000, at);
  check(at - last_response[q] <= 1000, "idle within 1000 cycles of the last response");
  step();
  check(q_status[q].state == QS_DISABLED && q_status[q].reset_done, "needs-reset cleared");
  wait_quiet();
  check_result(job_id[j], ST_OK);
  foreach (log_seen[k]) begin
    if (log_seen[k].code == LOG_RING_WRITE_ERROR) begin
      faults++;
      check(int'(log_seen[k].qid) == q && log_seen[k].addr == 64'h8000 + 64'(q),
            "used-ring fault entry");
    end
    if (log_seen[k].code == 8'(ST_WRITE_ERROR)) begin
      check(int'(log_seen[k].qid) == other && log_seen[k].addr == 64'h5550,
            "status write error entry");
    end
  end
  check(faults == 1, "one used-ring fault logged");
  check_job_log(q);
  end_test();
endtask

// A corrupt ring, and a reset meeting a fault in one cycle
task automatic test_ring_fault();
  int q = 2 % NQ;
  int other = 1 % NQ;
  int a, b;
  longint unsigned at;
  script_t s;
  begin_test("ring_fault");
  block_reset();
  enable_queue(q);
  enable_queue(other);
  a = free_ctx();
  s = quick_script();
  s.walk_cycles = 2000;
  allocate(a, q, s);
  b = free_ctx();
  allocate(b, other, quick_script(600));
  ring_polling[q] = 1;
  step(10);
  inj_ring_qerr_value = '{qid: qid_t'(q), head: 16'h0, code: LOG_RING_CORRUPT, addr: 64'h7002};
  inj_ring_qerr = 1;
  step(3);
  check(q_status[q].state == QS_NEEDS_RESET && q_kill[q] && !q_stop[q],
        "corrupt ring: needs-reset");
  check(ctx_abort[a] && !ctx_abort[b], "corrupt ring aborts its own queue's job");
  while (ctx_busy[a]) step();
  check_result(job_id[a], ST_ABORTED);
  request_reset(q);
  wait_clear(q, 2000, at);
  step();

  // Reset and a fault in the same cycle: the reset runs and ends clear
  q_cfg[q].enable = 1'b1;
  step(2);
  inj_ring_qerr_value = '{
      qid: qid_t'(q),
      head: 16'h0,
      code: LOG_RING_READ_ERROR,
      addr: 64'h7040
  };
  inj_ring_qerr = 1;
  q_cfg[q].enable = 1'b0;
  q_reset_req[q] = 1'b1;
  step();
  q_reset_req[q] = 1'b0;
  step();
  check(q_status[q].state == QS_RESETTING, "reset wins over the fault");
  wait_clear(q, 2000, at);
  step();
  check(q_status[q].state == QS_DISABLED && q_status[q].reset_done, "ends without NEEDS_RESET");
  wait_quiet();
  check_result(job_id[b], ST_OK);
  step(10);
  begin
    int corrupt = 0;
    foreach (log_seen[k]) begin
      if (log_seen[k].code == LOG_RING_CORRUPT && int'(log_seen[k].qid) == q &&
          log_seen[k].addr == 64'h7002)
        corrupt++;
    end
    check(corrupt == 1, "corrupt ring logged");
  end
  end_test();
endtask

// A queue fault shows its code in LAST_ERROR no later than NEEDS_RESET, even behind a
// stalled log
task automatic test_fault_code_with_status();
  int q = 3 % NQ;
  int waited = 0;
  int logged = 0;
  longint unsigned at;
  begin_test("fault_code_with_status");
  block_reset();
  enable_queue(q);
  log_ready_pct = 0;
  step(5);
  inj_ring_qerr_value = '{
      qid: qid_t'(q),
      head: 16'h0,
      code: LOG_RING_READ_ERROR,
      addr: 64'h7180
  };
  inj_ring_qerr = 1;
  while (q_status[q].state != QS_NEEDS_RESET && waited < 10) begin
    step();
    waited++;
  end
  check(q_status[q].state == QS_NEEDS_RESET, "ring read error: needs-reset");
  check(q_status[q].last_error == 8'(LOG_RING_READ_ERROR), $sformatf(
        "LAST_ERROR %h when NEEDS_RESET shows", q_status[q].last_error));
  step(20);
  check(log_seen.size() == 0, "the stalled log holds the entry");
  check(q_status[q].last_error == 8'(LOG_RING_READ_ERROR), "LAST_ERROR held while the log stalls");
  log_ready_pct = 100;
  step(20);
  foreach (log_seen[k]) begin
    if (log_seen[k].code == LOG_RING_READ_ERROR && int'(log_seen[k].qid) == q) logged++;
  end
  check(logged == 1, $sformatf("fault logged %0d times", logged));
  request_reset(q);
  wait_clear(q, 2000, at);
  step();
  check(q_status[q].last_error == 8'h00, "LAST_ERROR cleared by the reset");
  end_test();
endtask

// Retries and a slow log
task automatic test_log_sources();
  int sent = 0;
  begin_test("log_sources");
  block_reset();
  log_ready_pct = 30;
  for (int i = 0; i < 6; i++) begin
    inj_retry = NC'($urandom);
    for (int c = 0; c < NC; c++) sent += int'(inj_retry[c]);
    step();
  end
  step(200);
  check(log_seen.size() == 0, $sformatf("%0d log entries from retries alone", log_seen.size()));
  check(retry_counted == sent, $sformatf("%0d of %0d retries counted", retry_counted, sent));

  // Job entries wait behind a stalled log and keep their order
  log_ready_pct = 0;
  enable_queue(0);
  for (int i = 0; i < 4; i++) begin
    script_t s = quick_script();
    s.walk_cycles = 40 - 10 * i;
    s.walk_code   = ST_CHAIN_SHORT;
    allocate(free_ctx(), 0, s);
  end
  step(300);
  check(log_valid, "an entry waits for the log");
  log_ready_pct = 50;
  wait_quiet();
  step(50);
  check_job_log(0);
  end_test();
endtask

// Random jobs, errors, budgets, resets and faults on every queue
task automatic test_random();
  int allocated = 0;
  int target = 240;
  int resets_done = 0;
  int faults_done = 0;
  longint unsigned limit;
  bit [31:0] budget;
  begin_test("random");
  block_reset();
  log_ready_pct = 70;
  for (int q = 0; q < NQ; q++) enable_queue(q);
  limit = cycle + 400000;
  while (allocated < target && cycle < limit) begin
    int c = free_ctx();
    int q = $urandom_range(0, NQ - 1);

    // Allocate where the queue accepts and has room
    if (c >= 0 && q_accept_en[q] && records[q].size() < MAX_JOBS_PER_QUEUE && $urandom_range(
            0, 3
        ) == 0) begin
      script_t s = quick_script($urandom_range(5, 600));
      int kind = $urandom_range(0, 99);
      budget = 0;
      s.retries = $urandom_range(0, 2);
      s.drain_max = $urandom_range(1, 60);
      s.read_latency_max = $urandom_range(5, 300);
      s.store_tail = $urandom_range(0, 20);
      s.walk_tail = $urandom_range(0, 20);
      s.run_duty = $urandom_range(40, 100);
      if (kind < 10) begin
        s.walk_code   = status_e'(8'h10 + 8'($urandom_range(0, 7)));
        s.walk_detail = 8'($urandom);
        s.walk_addr   = {$urandom, $urandom};
      end else if (kind < 25) begin
        int error_units[5] = '{U_RDMA, U_WDMA, U_SEQ, U_ACC, U_POST};
        status_e codes[5] = '{ST_READ_ERROR, ST_WRITE_ERROR, ST_CHECKSUM, ST_POISON, ST_POISON};
        int pick = $urandom_range(0, 4);
        s.err_at = $urandom_range(1, s.run_cycles);
        s.err_unit = error_units[pick];
        s.err_code = codes[pick];
        s.err_detail = 8'($urandom_range(1, 8));
        s.err_addr = {$urandom, $urandom};
      end else if (kind < 30) begin
        budget = 1;
        s.run_cycles = 1000;
      end
      allocate(c, q, s, $urandom_range(0, 9) != 0, 16'($urandom_range(1, 65535)),
               16'($urandom_range(1, 65535)), fmt_out_e'($urandom_range(0, 3)), budget);
      allocated++;
    end

    // Now and then a queue reset, a used-ring failure or a corrupt ring
    if ($urandom_range(0, 2999) == 0) begin
      int rq = $urandom_range(0, NQ - 1);
      if (q_status[rq].state != QS_RESETTING) begin
        request_reset(rq);
        resets_done++;
      end
    end
    if ($urandom_range(0, 5999) == 0) begin
      int fq = $urandom_range(0, NQ - 1);
      fail_used_ring_next[fq] = 1;
      retry_fails[fq] = 1'($urandom_range(0, 1));
      faults_done++;
    end
    if ($urandom_range(0, 5999) == 0) begin
      int fq = $urandom_range(0, NQ - 1);
      faults_done++;
      inj_ring_qerr_value = '{
          qid: qid_t'(fq),
          head: 16'h0,
          code: LOG_RING_CORRUPT,
          addr: 64'h100
      };
      inj_ring_qerr = 1;
    end

    // Recover faulted queues and re-enable reset ones
    for (int rq = 0; rq < NQ; rq++) begin
      if (q_status[rq].state == QS_NEEDS_RESET && $urandom_range(0, 199) == 0) request_reset(rq);
      if (q_status[rq].state == QS_DISABLED && !q_cfg[rq].enable && !q_locked[rq]) begin
        q_cfg[rq].enable = 1'b1;
      end
    end
    step();
  end
  check(allocated == target, $sformatf("%0d of %0d jobs allocated", allocated, target));

  // Settle: recover any faulted queue and let everything finish
  for (int k = 0; k < 4000 && ctx_busy != '0; k++) step();
  for (int rq = 0; rq < NQ; rq++) begin
    if (q_status[rq].state == QS_NEEDS_RESET) request_reset(rq);
  end
  log_ready_pct = 100;
  wait_quiet(40000);
  step(100);

  // Every job final once, with a code its history allows
  foreach (jobs[id]) begin
    job_rec_t r = jobs[id];
    int c = r.ctx;
    check(r.finalised, $sformatf("job %0d final", id));
    if (!r.finalised) continue;
    check(r.result.used_len == spec_used_len(r, r.result.code), $sformatf(
          "job %0d used_len %0d for code %h", id, r.result.used_len, r.result.code));
    check(
        (r.result.code == r.own && r.own != ST_OK) ||
          (r.result.code == ST_OK && r.own == ST_OK && r.stored) ||
          (r.result.code == ST_ABORTED && r.queue_aborted) ||
          (r.result.code == ST_BUDGET && r.budget_job && r.own == ST_OK),
        $sformatf(
        "job %0d code %h (own %h, queue abort %0d, stored %0d, budget %0d)",
        id,
        r.result.code,
        r.own,
        r.queue_aborted,
        r.stored,
        r.budget_job
        ));
    if (!r.queue_aborted && !r.budget_job) begin
      check(r.result.code == r.own, $sformatf(
            "job %0d code %h, expected %h", id, r.result.code, r.own));
    end
    check(r.result.code != ST_OK || r.result.cycles == r.run_counted / 256, $sformatf(
          "job %0d cycles %0d after %0d", id, r.result.cycles, r.run_counted));
  end
  for (int q = 0; q < NQ; q++) check_job_log(q);
  check(idle, "idle at the end");
  begin
    int by_code[int];
    string summary = "";
    foreach (jobs[id]) by_code[int'(jobs[id].result.code)]++;
    foreach (by_code[code]) summary = {summary, $sformatf(" %02h:%0d", code, by_code[code])};
    $display("  %0d jobs, %0d queue resets, %0d faults; codes%s", jobs.size(), resets_done,
             faults_done, summary);
  end
  end_test();
endtask

// A context released by a faulted queue carries another queue's job through the reset
task automatic test_reused_context();
  int q = 0;
  int other = 1 % NQ;
  int c;
  int idj;
  int idk;
  longint unsigned at;
  script_t s;
  begin_test("reused_context");
  block_reset();
  enable_queue(q);
  enable_queue(other);
  allocate(free_ctx(), q, quick_script(10));
  c = free_ctx();
  s = quick_script(3000);
  allocate(c, q, s);
  idj = job_id[c];
  fail_used_ring_next[q] = 1;

  // The used ring fails, job J is aborted and its context released with its record held
  while (!used_ring_failed[q]) step();
  while (ctx_busy[c] || phase[c] != P_FREE) step();
  check_result(idj, ST_ABORTED);
  check(records[q].size() != 0 && q_status[q].state == QS_NEEDS_RESET,
        "the aborted job's record is held");

  // Job K of the other queue takes the same context
  check(!ctx_busy[c] && phase[c] == P_FREE, "the released context is free again");
  allocate(c, other, quick_script(600));
  idk = job_id[c];
  wait_phase(c, P_RUN);

  // Resetting the faulted queue never touches K
  request_reset(q);
  wait_clear(q, 3000, at);
  check(!abort_seen[c] && ctx_busy[c], "the reset left the other queue's job alone");
  wait_quiet();
  check_result(idk, ST_OK);
  end_test();
endtask

// Two queues with failing used rings while a third computes
task automatic test_two_faulted_queues();
  int qa = 0;
  int qb = 1 % NQ;
  int qc = 2 % NQ;
  int busy_jobs[$];
  int idc;
  longint unsigned at;
  longint unsigned released;
  begin_test("two_faulted_queues");
  block_reset();
  enable_queue(qa);
  enable_queue(qb);
  enable_queue(qc);
  begin
    int c = free_ctx();
    allocate(c, qc, quick_script(4000));
    idc = job_id[c];
  end
  for (int k = 0; k < 2; k++) begin
    int fq = (k == 0) ? qa : qb;
    allocate(free_ctx(), fq, quick_script(10));
    for (int i = 0; i < 2; i++) begin
      script_t s = quick_script(5000);
      s.read_latency_max = 250;
      allocate(free_ctx(), fq, s);
    end
    fail_used_ring_next[fq] = 1;
  end

  // The reset's retry fails again on the first queue and works on the second
  retry_fails[qa] = 1;

  // Both enter needs-reset; their contexts drain and are released
  while (!(used_ring_failed[qa] && used_ring_failed[qb])) step();
  released = cycle;
  while (1) begin
    bit held = 0;
    for (int c = 0; c < NC; c++) begin
      if (ctx_busy[c] && (int'(job[c].qid) == qa || int'(job[c].qid) == qb)) held = 1;
    end
    if (!held || cycle - released > 1000) break;
    step();
  end
  check(cycle - released <= 1000, $sformatf(
        "faulted queues released their contexts in %0d cycles", cycle - released));
  check(q_status[qa].state == QS_NEEDS_RESET && q_status[qb].state == QS_NEEDS_RESET,
        "both queues in needs-reset");
  check(!jobs[idc].finalised && !abort_seen[jobs[idc].ctx], "the third queue still computes");

  // Every context not held by the third queue is free for other work
  begin
    int free_count = 0;
    for (int c = 0; c < NC; c++) if (!ctx_busy[c]) free_count++;
    check(free_count == NC - 1, $sformatf("%0d contexts free", free_count));
  end
  request_reset(qa);
  request_reset(qb);
  wait_clear(qb, 3000, at);
  wait_quiet();
  step(20);
  check_result(idc, ST_OK);
  check(q_status[qa].reset_done && q_status[qb].reset_done, "both queues reset");

  // Dropped jobs are logged as not returned and nothing else; returned ones with their code
  begin
    int dropped = 0;
    int logged_not_returned = 0;
    foreach (jobs[id]) if (jobs[id].not_returned) dropped++;
    foreach (log_seen[k]) if (log_seen[k].code == LOG_NOT_RETURNED) logged_not_returned++;
    check(dropped == 3 && logged_not_returned == dropped, $sformatf(
          "%0d jobs dropped, %0d not-returned entries", dropped, logged_not_returned));
    check(returned[qb].size() == 3, $sformatf(
          "%0d of 3 jobs returned by the second queue's reset", returned[qb].size()));
  end
  check_job_log(qa);
  check_job_log(qb);
  end_test();
endtask

// Count the log entries that match one queue event
function automatic int logged_count(q_err_t e);
  int n = 0;
  foreach (log_seen[k]) begin
    if (log_seen[k].qid == e.qid && log_seen[k].code == e.code && log_seen[k].addr == e.addr) n++;
  end
  return n;
endfunction

// Raise a queue fault and request the queue's reset offset cycles after it. The reset must
// end only once every fault that entered before it ended has been taken by the log, and a
// later fault must fault the queue and be logged once.
task automatic fault_meets_reset_case(int q, int offset, bit from_cmpl, logic [7:0] code,
                                      int unsigned stall = 0);
  q_err_t e;
  q_err_t later;
  longint unsigned raise_at;
  longint unsigned clear_at;
  int waited = 0;
  string source = from_cmpl ? "completion" : "ring";
  string tag = $sformatf("queue %0d, %s fault %02h, reset at %0d", q, source, code, offset);
  enable_queue(q);
  step(3);
  log_seen.delete();
  e = '{qid: qid_t'(q), head: 16'h0, code: code, addr: 64'h7000 + 64'(q * 64 + offset + 4)};
  raise_at = cycle + 8;
  fault_event[q] = e;
  fault_from_cmpl[q] = from_cmpl;
  fault_raised[q] = 0;
  fault_at[q] = raise_at;
  reset_at[q] = longint'(raise_at) + offset;
  if (stall != 0) log_ready_pct = 0;

  // Wait for the reset to end, and release a held log when its time is up
  while (!q_clear[q] && waited < 300) begin
    step();
    waited++;
    if (stall != 0 && cycle >= raise_at + stall) log_ready_pct = 100;
  end
  clear_at = cycle;
  check(q_clear[q], $sformatf("%s: the reset ends", tag));
  check(!from_cmpl || fault_raised[q], $sformatf("%s: the fault is raised", tag));
  if (fault_raised[q] && raise_at < clear_at) begin
    check(logged_count(e) == 1, $sformatf(
          "%s: a fault that arrived %0d cycles before the reset ended is logged before it",
          tag,
          clear_at - raise_at
          ));
  end
  if (stall != 0 && fault_raised[q]) begin
    check(clear_at > raise_at + stall, $sformatf(
          "%s: the reset waits for the held log (ended after %0d cycles, log held %0d)",
          tag,
          clear_at - raise_at,
          stall
          ));
  end
  step();
  check(q_status[q].reset_done && q_status[q].state == QS_DISABLED && q_status[q].last_error == 0,
        $sformatf("%s: reset done, disabled, LAST_ERROR clear", tag));
  step(10);
  check(logged_count(e) == (fault_raised[q] ? 1 : 0), $sformatf(
        "%s: logged %0d times", tag, logged_count(e)));

  // A later fault of the queue faults it again and is logged once
  enable_queue(q);
  step(2);
  later = '{qid: qid_t'(q), head: 16'h0, code: LOG_RING_CORRUPT, addr: 64'h7F00 + 64'(q)};
  fault_event[q] = later;
  fault_from_cmpl[q] = 0;
  fault_raised[q] = 0;
  fault_at[q] = cycle + 3;
  step(8);
  check(q_status[q].state == QS_NEEDS_RESET && q_status[q].last_error == LOG_RING_CORRUPT,
        $sformatf("%s: the next fault puts the queue into needs-reset", tag));
  check(logged_count(later) == 1, $sformatf("%s: the next fault is logged once", tag));
  request_reset(q);
  wait_clear(q, 200, clear_at);
  step(2);
endtask

// A queue fault enters the log in the cycle the reset finds its queue drained, and around it
task automatic test_fault_meets_reset();
  begin_test("fault_meets_reset");
  block_reset();

  // Ring read error with the reset request a cycle before the event, on every queue
  for (int q = 0; q < NQ; q++) fault_meets_reset_case(q, -1, 0, LOG_RING_READ_ERROR);

  // Reset from four cycles before the event to twelve after, from either source
  for (int offset = -4; offset <= 12; offset++) begin
    fault_meets_reset_case(0, offset, 0, LOG_RING_READ_ERROR);
    fault_meets_reset_case(0, offset, 1, LOG_RING_WRITE_ERROR);
    fault_meets_reset_case(0, offset, 1, 8'(ST_WRITE_ERROR));
  end

  // The same meeting behind a stalled log
  fault_meets_reset_case(NQ - 1, -1, 0, LOG_RING_READ_ERROR, 40);
  fault_meets_reset_case(NQ - 1, -1, 1, LOG_RING_WRITE_ERROR, 40);
  end_test();
endtask
