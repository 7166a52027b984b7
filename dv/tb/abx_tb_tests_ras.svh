// Fault isolation, queue reset, interrupt and register race tests

// Cycle of the last B handshake of a queue's used.idx writes, 0 if none
function automatic longint unsigned last_used_idx_b(int unsigned q);
  longint unsigned addr = rings[q].geom.used_idx_addr();
  longint unsigned last = 0;
  foreach (u_mem.log.writes[i]) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    if (write.id == q && write.b_done && write.touches(addr, addr + 1) && write.b_cycle > last)
      last = write.b_cycle;
  end
  return last;
endfunction

// Last response to a transaction of a queue issued before a cycle, 0 if none
function automatic longint unsigned last_response_before(int unsigned q, longint unsigned mark);
  longint unsigned last = 0;
  foreach (u_mem.log.reads[i]) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.user == q && read.ar_cycle <= mark && read.done && read.last_r_cycle > last)
      last = read.last_r_cycle;
  end
  foreach (u_mem.log.writes[i]) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    if (write.user == q && write.issue_cycle() <= mark && write.b_done && write.b_cycle > last)
      last = write.b_cycle;
  end
  return last;
endfunction

// Transactions of a queue issued before a cycle that have no response yet
function automatic int unsigned open_before(int unsigned q, longint unsigned mark);
  int unsigned count = 0;
  foreach (u_mem.log.reads[i])
  if (u_mem.log.reads[i].user == q && u_mem.log.reads[i].ar_cycle <= mark &&
      !u_mem.log.reads[i].done)
    count++;
  foreach (u_mem.log.writes[i])
  if (u_mem.log.writes[i].user == q && u_mem.log.writes[i].aw_done &&
      u_mem.log.writes[i].aw_cycle <= mark && !u_mem.log.writes[i].b_done)
    count++;
  return count;
endfunction

// Operand span of a queue: first operand AR to last D write B, from log positions on
function automatic longint unsigned operand_span(int unsigned q, int unsigned reads_from,
                                                 int unsigned writes_from,
                                                 output longint unsigned first_ar,
                                                 output longint unsigned last_b);
  first_ar = 0;
  last_b   = 0;
  for (int unsigned i = reads_from; i < u_mem.log.reads.size(); i++) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.id == NUM_QUEUES + q && (first_ar == 0 || read.ar_cycle < first_ar))
      first_ar = read.ar_cycle;
  end
  for (int unsigned i = writes_from; i < u_mem.log.writes.size(); i++) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    if (write.id == NUM_QUEUES + q && write.b_done && write.b_cycle > last_b)
      last_b = write.b_cycle;
  end
  return last_b > first_ar ? last_b - first_ar : 0;
endfunction

// Give a job's status buffer beats of its own, so an error range on it hits nothing else
function automatic void isolate_status(abx_job job);
  longint unsigned addr = u_mem.store.alloc(3 * BEAT_BYTES, BEAT_BYTES) + BEAT_BYTES;
  job.status_addr = addr;
  job.chain[job.chain.size()-1].addr = addr;
  u_mem.store.fill_value(addr, job.status_len, job.canary);
endfunction

// Write a queue's CTRL.RESET and note the memory cycle it was answered in
task automatic start_queue_reset(int unsigned q, output longint unsigned reset_at);
  qwrite(q, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  reset_at = u_mem.stats.cycle;
endtask

// Wait until a queue has an outstanding read with the given ID
task automatic wait_open_read(int unsigned id, longint unsigned timeout, output bit seen);
  longint unsigned start = cycle;
  seen = 0;
  while (!seen && cycle - start < timeout) begin
    for (int i = u_mem.log.reads.size() - 1; i >= 0 && !seen; i--)
    if (u_mem.log.reads[i].id == id && !u_mem.log.reads[i].done) seen = 1;
    if (!seen) @(posedge clk);
  end
endtask

// Check that the monitor saw one used element for every job posted in the queue's epoch
function automatic void check_epoch_covered(int unsigned q, string what);
  monitor.update();
  if (monitor.covered[q] != rings[q].completed)
    abx_tb_report::error($sformatf(
                         "%s: queue %0d used.idx covers %0d jobs, %0d used elements collected",
                         what,
                         q,
                         monitor.covered[q],
                         rings[q].completed
                         ));
endfunction

// Reset a queue, wait for RESET_DONE and collect its returns; jobs left were never accepted
task automatic reset_and_collect(int unsigned q, string what, ref abx_job returned[$],
                                 input longint unsigned timeout = 200_000,
                                 input int other_code = -1);
  bit [31:0] value;
  bit [31:0] accepted;
  qread(q, ABX_Q_LAST_AVAIL, accepted);
  qwrite(q, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  wait_qstatus(q, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), {what, ": reset done"}, value, timeout);
  if (!value[4]) return;
  abx_tb_report::check(value[15:8] == 0, $sformatf(
                       "%s: queue %0d LAST_ERROR %h at RESET_DONE", what, q, value[15:8]));
  void'(collect_returns(rings[q], 1, returned, other_code));
  check_epoch_covered(q, what);
  abx_tb_report::check(
      rings[q].completed >= accepted, $sformatf(
      "%s: queue %0d returned %0d jobs, LAST_AVAIL was %0d", what, q, rings[q].completed, accepted
      ));

  // Entries the reset dropped were never accepted, so their status buffers are untouched
  foreach (rings[q].pending[i]) begin
    abx_job job = rings[q].pending[i];
    if (job.status_len >= 16 && job.status_addr > 64'hFFFF &&
        (u_mem.store.read8(job.status_addr) != job.canary ||
         u_mem.store.read8(job.status_addr + 15) != job.canary))
      abx_tb_report::error($sformatf(
                           "%s: %s has a status block but no used element", what, job.describe()));
  end
endtask

// Queue reset with ring and operand reads outstanding that memory answers late
task automatic test_top_queue_reset_late_reads();
  abx_ring_drv ring;
  abx_job returned[$];
  bit [31:0] value;
  bit seen;
  int unsigned rounds = 3;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  u_mem.cfg.write_latency_max = 60;
  ring = rings[0];
  rings[1].setup(16);
  for (int round = 0; round < rounds; round++) begin
    longint unsigned reset_at;
    longint unsigned done_at;
    longint unsigned last_response;
    longint unsigned last_used;
    int unsigned open_reads;
    resetup(0, 16);
    u_mem.cfg.id_read_delay.delete();
    for (int i = 0; i < 4; i++) begin
      abx_job job = gemm_job(
          $sformatf(
              "late_r%0d_%0d", round, i
          ),
          2 * abx_cfg_pkg::ARRAY_ROWS + 5 * i,
          abx_cfg_pkg::ARRAY_COLS + 3,
          60 + 20 * i
      );
      ring.build(job, 1, i % 2);
      ring.post(job);
    end
    ring.notify(1);
    for (int i = 0; i < 3; i++)
      post_and_ring(1, gemm_job($sformatf("late_bystander_r%0d_%0d", round, i), 24, 20, 50));

    // Slow down the queue once its operand reads started, then post more to get ring reads out
    wait_operand_read(0, u_mem.log.reads.size(), 200_000, seen);
    abx_tb_report::check(seen, "no operand read of queue 0");
    u_mem.cfg.id_read_delay[0] = 1500 + 500 * round;
    u_mem.cfg.id_read_delay[NUM_QUEUES] = 1500 + 700 * round;
    wait_cycles(20 + $urandom % 200);
    begin
      abx_job job = gemm_job($sformatf("late_r%0d_extra", round), 9, 9, 9);
      ring.build(job);
      ring.post(job);
      ring.notify(1);
    end
    wait_open_read(0, 4000, seen);
    wait_open_read(NUM_QUEUES, 4000, seen);
    open_reads = u_mem.outstanding_reads();
    start_queue_reset(0, reset_at);
    $display("[%0t] round %0d: queue reset with %0d reads outstanding, %0d of the queue", $time,
             round, open_reads, open_before(0, reset_at));
    abx_tb_report::check(open_before(0, reset_at) > 0, "no read of the queue open at the reset");

    // RESET_DONE only once every read issued before it has returned
    wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 60_000);
    done_at = cycle;
    if (!value[4]) return;
    abx_tb_report::check(value[15:8] == 0, $sformatf("LAST_ERROR %h at RESET_DONE", value[15:8]));
    foreach (u_mem.log.reads[i]) begin
      abx_axi_rlog read = u_mem.log.reads[i];
      if (read.user != 0) continue;
      if (read.ar_cycle > reset_at + 16)
        abx_tb_report::error($sformatf(
                             "queue 0 read %h issued at %0d after the reset at %0d",
                             read.addr,
                             read.ar_cycle,
                             reset_at
                             ));
      else if (!read.done || read.last_r_cycle > done_at)
        abx_tb_report::error($sformatf(
                             "read %h of cycle %0d still open when RESET_DONE was seen at %0d",
                             read.addr,
                             read.ar_cycle,
                             done_at
                             ));
    end
    void'(collect_returns(ring, 1, returned));
    check_epoch_covered(0, $sformatf("round %0d", round));
    last_response = last_response_before(0, reset_at);
    last_used = last_used_idx_b(0);
    $display("[%0t] round %0d: %0d returned, last old response %0d, last used.idx B %0d (%0d cycles)",
             $time, round, returned.size(), last_response, last_used,
             longint'(last_used) - longint'(last_response));
    abx_tb_report::check(
        returned.size() == 0 || last_used <= last_response + 1000, $sformatf(
        "queue idle %0d cycles after its last response, the limit is 1,000",
        longint'(last_used) - longint'(last_response)));

    // The neighbour never waited for the slow queue
    rings[1].drain(200_000);
    returned.delete();
  end
  u_mem.cfg.id_read_delay.delete();
  resetup(0, 8);
  post_and_ring(0, gemm_job("late_after", 7, 9, 11));
  finish_rings(300_000);
endtask

typedef enum int {
  KIND_A,
  KIND_B,
  KIND_BIAS,
  KIND_SCALE,
  KIND_D_WRITE,
  KIND_STATUS_WRITE,
  KIND_COMMAND,
  KIND_TABLE,
  KIND_DESCRIPTOR,
  KIND_COUNT
} fault_kind_e;

// Address of the first burst of an ID, from a log position on, that carried an error
function automatic bit failing_read(int unsigned id, int unsigned from,
                                    output longint unsigned addr);
  for (int unsigned i = from; i < u_mem.log.reads.size(); i++) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.id == id && read.done && read.resp != ABX_AXI_OKAY) begin
      addr = read.addr;
      return 1;
    end
  end
  addr = 0;
  return 0;
endfunction

function automatic bit failing_write(int unsigned id, int unsigned from,
                                     output longint unsigned addr);
  for (int unsigned i = from; i < u_mem.log.writes.size(); i++) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    if (write.id == id && write.w_done && write.resp != ABX_AXI_OKAY) begin
      addr = write.addr;
      return 1;
    end
  end
  addr = 0;
  return 0;
endfunction

function automatic bit [63:0] status_address(abx_job job);
  bit [63:0] address;
  for (int i = 0; i < 8; i++) address[i*8+:8] = job.status[8+i];
  return address;
endfunction

// SLVERR and DECERR on every kind of job read and write: code, detail, address and log entry
task automatic test_top_job_error_kinds();
  int unsigned checked_jobs = 0;
  bit dead[NUM_QUEUES];
  int unsigned turn = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    rings[q].setup(16);
    dead[q] = 0;
  end
  for (int c = 0; c < 2 * KIND_COUNT; c++) begin
    fault_kind_e kind = fault_kind_e'(c / 2);
    bit [1:0] resp = c % 2 ? ABX_AXI_DECERR : ABX_AXI_SLVERR;
    int unsigned q = turn % NUM_QUEUES;
    int unsigned reads_from = u_mem.log.reads.size();
    int unsigned writes_from = u_mem.log.writes.size();
    abx_job bad = gemm_job(
        $sformatf(
            "%s_%s", kind.name(), resp == ABX_AXI_DECERR ? "decerr" : "slverr"
        ),
        2 * abx_cfg_pkg::ARRAY_ROWS + 3,
        abx_cfg_pkg::ARRAY_COLS + 5,
        70
    );
    abx_cmd cmd = bad.cmd;
    abx_job good;
    log_entry_t entries[$];
    longint unsigned fault;
    longint unsigned burst;
    bit found;
    int code = ABX_ST_READ_ERROR;
    int detail = 0;
    int log_code;

    // A queue that could not be reset after a stall is left out
    for (int i = 0; i < NUM_QUEUES && dead[q]; i++) q = (q + 1) % NUM_QUEUES;
    if (dead[q]) return;
    turn = q + 1;
    cmd.a_transposed = c % 3 == 1;
    cmd.b_transposed = c % 3 == 2;
    if (kind == KIND_BIAS || kind == KIND_SCALE) begin
      cmd.out_format   = ABX_OUT_INT8;
      cmd.bias_enable  = 1;
      cmd.scale_enable = 1;
      make_vectors(cmd, 0);
    end
    if (kind == KIND_D_WRITE) cmd.ldd = cmd.n + 2 * BEAT_BYTES;
    place_operands(bad, 4, 40);
    rings[q].build(bad);
    isolate_status(bad);
    u_mem.store.fill_value(u_mem.store.alloc(BEAT_BYTES, BEAT_BYTES), BEAT_BYTES, 8'h00);

    // One byte inside the buffer of this kind answers with an error
    case (kind)
      KIND_A: begin
        bit high;
        if (cmd.a_transposed)
          element_place(cmd, cmd.a_addr, cmd.lda, cmd.k / 2, cmd.m / 2, fault, high);
        else element_place(cmd, cmd.a_addr, cmd.lda, cmd.m / 2, cmd.k / 2, fault, high);
        detail = ABX_RD_A;
      end
      KIND_B: begin
        bit high;
        if (cmd.b_transposed)
          element_place(cmd, cmd.b_addr, cmd.ldb, cmd.n - 1, cmd.k - 1, fault, high);
        else element_place(cmd, cmd.b_addr, cmd.ldb, cmd.k - 1, cmd.n - 1, fault, high);
        detail = ABX_RD_B;
      end
      KIND_BIAS: begin
        fault  = cmd.bias_addr + 4 * (cmd.n - 1);
        detail = ABX_RD_BIAS;
      end
      KIND_SCALE: begin
        fault  = cmd.scale_addr + 8;
        detail = ABX_RD_SCALE;
      end
      KIND_D_WRITE: begin
        fault  = bad.d_row_addr(1 + $urandom % (cmd.m - 2)) + $urandom % cmd.d_row_bytes();
        code   = ABX_ST_WRITE_ERROR;
        detail = ABX_WR_D;
      end
      KIND_STATUS_WRITE: begin
        fault = bad.status_addr + $urandom % 16;
        code  = ABX_ST_OK;
      end
      KIND_COMMAND: begin
        fault  = bad.cmd_addr + 8 + $urandom % 48;
        detail = ABX_RD_COMMAND;
      end
      KIND_TABLE: begin
        write_indirect(rings[q], bad, 1);
        fault  = bad.table_addr + 16 + $urandom % 16;
        detail = ABX_RD_INDIRECT;
      end
      default: begin
        write_direct(rings[q], bad);
        fault = rings[q].geom.desc_base + 16 * longint'(bad.desc_index[2]) + 4;
        code  = -1;
      end
    endcase
    u_mem.store.fill_value(u_mem.store.alloc(BEAT_BYTES, BEAT_BYTES), BEAT_BYTES, 8'h00);
    if (kind == KIND_D_WRITE || kind == KIND_STATUS_WRITE)
      u_mem.cfg.add_error(fault, fault, resp, 0, 1);
    else u_mem.cfg.add_error(fault, fault, resp, 1, 0);
    if (kind == KIND_TABLE || kind == KIND_DESCRIPTOR) publish(rings[q], bad);
    else rings[q].post(bad);
    if (code >= 0) expect_model_code(bad, code, code == ABX_ST_OK ? -1 : detail);
    else
      abx_tb_report::check(bad.exp_ring_fault, $sformatf(
                           "%s: the model does not expect a ring fault", bad.describe()));
    $display("[%0t] %s: error response %0d at %h", $time, bad.describe(), resp, fault);
    rings[q].notify(1);

    // A descriptor-table error puts the queue into needs-reset
    if (kind == KIND_DESCRIPTOR) begin
      bit [31:0] value;
      abx_job returned[$];
      int index;
      wait_qstatus(q, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
                   value, 100_000);
      if (!value[2]) return;
      abx_tb_report::check(value[15:8] == ABX_LOG_RING_READ_ERROR, $sformatf(
                           "LAST_ERROR %h after a descriptor read error", value[15:8]));
      found = failing_read(q, reads_from, burst);
      abx_tb_report::check(found, "no descriptor read carried the error");
      read_error_log(entries);
      index = find_log(entries, ABX_LOG_RING_READ_ERROR, q);
      if (index < 0)
        abx_tb_report::error($sformatf("no RING_READ_ERROR, log holds%s", log_text(entries)));
      else
        abx_tb_report::check(entries[index].addr == burst, $sformatf(
                             "RING_READ_ERROR address %h, burst %h", entries[index].addr, burst));
      u_mem.cfg.errors.delete();
      reset_and_collect(q, bad.name, returned, 40_000);
      read_error_log(entries);
      resetup(q, 16);
      good = gemm_job($sformatf("after_%s", bad.name), 5, 6, 7);
      post_and_ring(q, good);
      rings[q].drain(150_000);
      checked_jobs += 2;
      continue;
    end

    good = gemm_job($sformatf("after_%s", bad.name), 5, 6, 7);
    rings[q].build(good);
    rings[q].post(good);
    rings[q].notify();
    rings[q].drain(60_000);
    u_mem.cfg.errors.delete();
    checked_jobs += 2;
    if (rings[q].pending.size() != 0) begin
      abx_job returned[$];
      bit [31:0] value;
      abx_tb_report::error(
          $sformatf("%s: queue %0d stopped, resetting it, %s", bad.describe(), q, mem_state()));
      reset_and_collect(q, bad.name, returned, 40_000);
      read_error_log(entries);
      checked_jobs -= 2 - returned.size();
      qread(q, ABX_Q_STATUS, value);
      if (!value[4]) begin
        dead[q] = 1;
        rings[q].pending.delete();
        rings[q].posted = rings[q].completed;
        monitor.queue_setup(rings[q].geom);
      end else resetup(q, 16);
      continue;
    end

    // The reported address is the burst that carried the error
    if (kind == KIND_D_WRITE || kind == KIND_STATUS_WRITE)
      found = failing_write(kind == KIND_D_WRITE ? NUM_QUEUES + q : q, writes_from, burst);
    else found = failing_read(kind == KIND_COMMAND || kind == KIND_TABLE ? q : NUM_QUEUES + q,
                              reads_from, burst);
    abx_tb_report::check(found, $sformatf("%s: no burst carried the error", bad.name));
    log_code = kind == KIND_STATUS_WRITE ? ABX_ST_WRITE_ERROR : code;
    if (kind != KIND_STATUS_WRITE && kind != KIND_TABLE)
      abx_tb_report::check(
          bad.status[0] == 8'(code) && bad.status[1] == 8'(detail) &&
          status_address(bad) == burst, $sformatf(
          "%s: status code %h detail %0d address %h, expected %h %0d %h",
          bad.name,
          bad.status[0],
          bad.status[1],
          status_address(bad),
          code,
          detail,
          burst
          ));
    if (kind == KIND_STATUS_WRITE)
      abx_tb_report::check(
          bad.used_len == cmd.m * cmd.n * cmd.out_bytes() + 16, $sformatf(
          "%s: used len %0d after a failed status write", bad.name, bad.used_len));

    // One log entry: the job's code, or WRITE_ERROR with the status burst
    read_error_log(entries);
    if (entries.size() != 1 || entries[0].code != 8'(log_code) || entries[0].queue != q ||
        entries[0].head != 16'(bad.head) || entries[0].addr != burst)
      abx_tb_report::error($sformatf(
                           "%s: error log holds%s, expected code %h queue %0d head %0d addr %h",
                           bad.name,
                           log_text(
                               entries
                           ),
                           log_code,
                           q,
                           bad.head,
                           burst
                           ));
  end
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == checked_jobs, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, checked_jobs));
endtask

// Cycle budget while another queue has work: the 1.25 T rule, then an abort and recovery
task automatic test_top_budget_shared();
  abx_ring_drv ring;
  abx_job returned[$];
  longint unsigned solo = 0;
  int unsigned budget[3];
  build_env();
  dut_memory();
  u_mem.cfg.set_fixed_latency(60);
  u_mem.cfg.write_latency_min = 20;
  u_mem.cfg.write_latency_max = 20;
  ring = rings[0];
  ring.setup(8);
  ring.honor_no_notify = 0;
  rings[1].setup(16);
  budget = '{0, 0, 0};
  for (int run = 0; run < 3; run++) begin
    int unsigned reads_from;
    int unsigned writes_from;
    longint unsigned first_ar;
    longint unsigned last_b;
    longint unsigned span;
    bit [31:0] used;
    abx_job job;
    bit seen;

    // Neighbour work first, so the measured job shares the array and the memory port
    if (run > 0) begin
      for (int i = 0; i < 3; i++)
        post_and_ring(1, gemm_job($sformatf("budget_neighbour_%0d_%0d", run, i),
                                  2 * abx_cfg_pkg::ARRAY_ROWS, abx_cfg_pkg::SUPER_N,
                                  abx_cfg_pkg::K_STEP));
      wait_operand_read(1, u_mem.log.reads.size(), 100_000, seen);
    end
    reads_from = u_mem.log.reads.size();
    writes_from = u_mem.log.writes.size();
    job = gemm_job($sformatf("budget_shared_%0d", run), 3 * abx_cfg_pkg::ARRAY_ROWS,
                   2 * abx_cfg_pkg::ARRAY_COLS, 2 * abx_cfg_pkg::K_STEP);
    job.cmd.budget = budget[run];
    place_operands(job);
    ring.build(job);
    ring.post(job);
    ring.notify(1);
    drain_returns(ring, 0, returned, 300_000, ABX_ST_BUDGET);
    if (ring.pending.size() != 0) begin
      abx_tb_report::error($sformatf("run %0d with budget %0d: the job did not return, %s", run,
                                     budget[run], mem_state()));
      return;
    end
    span = operand_span(0, reads_from, writes_from, first_ar, last_b);
    used = {job.status[7], job.status[6], job.status[5], job.status[4]};
    $display("[%0t] run %0d budget %0d: code %h, cycles used %0d, span %0d", $time, run,
             budget[run], job.status[0], used, span);
    case (run)
      0: begin
        solo = span;
        budget[1] = int'((solo * 5 / 4 + 24) / 256) + 1;
        budget[2] = solo / 1024 > 0 ? int'(solo / 1024) : 1;
      end
      1: begin
        abx_tb_report::check(job.status[0] == ABX_ST_OK, $sformatf(
                             "budget %0d over 1.25 x %0d + 24 cycles with work on another queue: code %h",
                             budget[1],
                             solo,
                             job.status[0]
                             ));
        abx_tb_report::check(used <= (span + 24) / 256, $sformatf(
                             "cycles used %0d for a shared span of %0d", used, span));
      end
      default: begin
        abx_tb_report::check(job.status[0] == ABX_ST_BUDGET && used == budget[2], $sformatf(
                             "budget %0d of a %0d-cycle job: code %h, cycles used %0d",
                             budget[2],
                             solo,
                             job.status[0],
                             used
                             ));
      end
    endcase
    rings[1].drain(300_000);
  end

  // The queue goes on after the abort
  post_and_ring(0, gemm_job("budget_shared_after", 9, 10, 11));
  finish_rings(200_000);
endtask

// Operand reads of one queue that memory answers very late, beside a streaming queue
task automatic test_top_dead_reads_isolation();
  localparam longint unsigned DEAD = 40_000;
  localparam int unsigned BUDGET = 8;
  abx_job returned[$];
  bit [31:0] value;
  bit seen;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(8);
  rings[1].setup(16);
  for (int round = 0; round < 2; round++) begin
    longint unsigned dead_from;
    longint unsigned reset_at = 0;
    longint unsigned last_response;
    int unsigned streamed = rings[1].completed;

    // Queue 0 issues operand reads that stay unanswered; its budget bounds the stall
    u_mem.cfg.id_read_delay[NUM_QUEUES] = DEAD;
    begin
      abx_job job = gemm_job($sformatf("dead_%0d", round), 2 * abx_cfg_pkg::ARRAY_ROWS,
                             abx_cfg_pkg::ARRAY_COLS + 7, 90);
      if (round == 0) job.cmd.budget = BUDGET;
      post_and_ring(0, job);
    end
    wait_open_read(NUM_QUEUES, 100_000, seen);
    abx_tb_report::check(seen, "no operand read of queue 0");
    dead_from = u_mem.stats.cycle;
    u_mem.cfg.id_read_delay.delete();
    $display("[%0t] round %0d: queue 0 operand reads held for %0d cycles", $time, round, DEAD);

    // In the second round queue 0 is reset with its reads still out
    if (round == 1) begin
      wait_cycles(200);
      start_queue_reset(0, reset_at);
    end

    // The other queue streams its jobs meanwhile
    for (int i = 0; i < 6; i++)
      post_and_ring(1, gemm_job($sformatf("stream_%0d_%0d", round, i), 20 + i, 24, 64));
    rings[1].drain(DEAD);
    $display("[%0t] round %0d: %0d jobs streamed %0d cycles into the stall", $time, round,
             rings[1].completed - streamed, u_mem.stats.cycle - dead_from);
    abx_tb_report::check(
        rings[1].pending.size() == 0 && u_mem.stats.cycle < dead_from + DEAD / 2, $sformatf(
        "queue 1 needed %0d cycles for 6 jobs while queue 0 operand reads were held for %0d",
        u_mem.stats.cycle - dead_from, DEAD));
    if (round == 0) begin
      // The job ends with its budget long before its reads answer
      drain_returns(rings[0], 0, returned, DEAD + 100_000, ABX_ST_BUDGET);
      if (returned.size() > 0) begin
        abx_job job = returned[$];
        $display("[%0t] %s returned with code %h %0d cycles into the stall", $time,
                 job.describe(), job.status[0], job.used_cycle - dead_from);
        abx_tb_report::check(
            job.status[0] == ABX_ST_BUDGET && job.used_cycle < dead_from + DEAD / 2, $sformatf(
            "%s with budget %0d returned code %h %0d cycles into a %0d-cycle stall",
            job.describe(), BUDGET, job.status[0], job.used_cycle - dead_from, DEAD));
      end
      returned.delete();
    end else begin
      // The reset waits for the late reads, then the queue idles within the limit
      if (open_before(0, reset_at) > 0) begin
        qread(0, ABX_Q_STATUS, value);
        abx_tb_report::check(value[3] && !value[4], $sformatf(
                             "STATUS %h with reads of the queue still out", value));
      end
      wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, DEAD + 20_000);
      if (!value[4]) return;
      abx_tb_report::check(open_before(0, reset_at) == 0, "RESET_DONE with reads of the queue out");
      void'(collect_returns(rings[0], 1, returned));
      check_epoch_covered(0, "dead reads reset");
      last_response = last_response_before(0, reset_at);
      $display("[%0t] reset returned %0d jobs, used.idx B %0d cycles after the last response",
               $time, returned.size(), longint'(last_used_idx_b(0)) - longint'(last_response));
      abx_tb_report::check(last_used_idx_b(0) <= last_response + 1000, $sformatf(
                           "queue idle %0d cycles after its last response, the limit is 1,000",
                           longint'(last_used_idx_b(0)) - longint'(last_response)));
      resetup(0, 8);
    end
  end
  post_and_ring(0, gemm_job("dead_after", 8, 8, 8));
  finish_rings(300_000);
endtask

// A context freed by a needs-reset queue serves another queue, then the first queue is reset
task automatic test_top_context_reuse_isolation();
  abx_ring_drv faulty;
  abx_job returned[$];
  abx_job others[$];
  log_entry_t entries[$];
  longint unsigned used_base;
  longint unsigned rung;
  int unsigned in_flight = 0;
  bit [31:0] value;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  faulty = rings[0];

  // The first used element of queue 0 sits alone in a beat that answers DECERR
  used_base = u_mem.store.alloc(64 + 8 * 8 + BEAT_BYTES, BEAT_BYTES) + BEAT_BYTES - 4;
  setup_queue_at(0, 8, used_base);
  for (int q = 1; q < NUM_QUEUES; q++) rings[q].setup(16);
  u_mem.cfg.add_error(used_base + 4, used_base + 11, ABX_AXI_DECERR, 0, 1);
  for (int i = 0; i < 4; i++) begin
    abx_job job = gemm_job($sformatf("reuse_faulty_%0d", i), 6 + i, 7, 20);
    faulty.build(job, 1, i % 2);
    faulty.post(job);
  end
  faulty.notify(1);
  wait_qstatus(0, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
               value, 200_000);
  if (!value[2]) return;

  // Every context busy with long jobs of the other queues
  for (int i = 0; i < 8; i++) begin
    int unsigned q = 1 + i % (NUM_QUEUES - 1);
    abx_job job = gemm_job($sformatf("reuse_other_%0d", i), 2 * abx_cfg_pkg::ARRAY_ROWS + i,
                           abx_cfg_pkg::SUPER_N, abx_cfg_pkg::K_STEP + 8 * i);
    rings[q].build(job, 1 + i % 2, i % 3 == 0);
    rings[q].post(job);
    others.push_back(job);
  end
  rung = cycle;
  for (int q = 1; q < NUM_QUEUES; q++) rings[q].notify(1);

  // Wait until every job holds a context. The order in which queues reach the array
  // is free, so a queue may issue its first operand read only after the jobs of every
  // other queue. Acceptance needs only a free context and is what the reset must meet.
  for (int q = 1; q < NUM_QUEUES; q++) begin
    longint unsigned start = cycle;
    forever begin
      qread(q, ABX_Q_LAST_AVAIL, value);
      if (value[15:0] == rings[q].avail_idx || cycle - start > 100_000) break;
      wait_cycles(16);
    end
    abx_tb_report::check(value[15:0] == rings[q].avail_idx, $sformatf(
                         "queue %0d accepted %0d of %0d jobs", q, value[15:0], rings[q].avail_idx));
  end
  wait_cycles(200 + $urandom % 400);

  // Make sure the reset meets jobs in flight
  for (int q = 1; q < NUM_QUEUES; q++) void'(rings[q].collect());
  foreach (others[i]) if (!others[i].done) in_flight++;
  $display("[%0t] %0d of %0d jobs of other queues in flight %0d cycles after their doorbells",
           $time, in_flight, others.size(), cycle - rung);
  abx_tb_report::check(in_flight > 0, "every job of the other queues returned before the reset");

  // Reset the faulty queue while the others run on the contexts it gave up
  u_mem.cfg.errors.delete();
  $display("[%0t] resetting queue 0", $time);
  reset_and_collect(0, "reuse", returned);
  foreach (returned[i])
    abx_tb_report::check(returned[i].queue == 0, "a job of another queue returned on queue 0");
  read_error_log(entries);
  foreach (entries[i])
    abx_tb_report::check(entries[i].queue == 0, $sformatf(
                         "log entry of queue %0d code %h during the other queue's reset",
                         entries[i].queue,
                         entries[i].code
                         ));

  // The other jobs finish untouched, checked in full against the model
  for (int q = 1; q < NUM_QUEUES; q++) rings[q].drain(600_000);
  foreach (others[i])
    abx_tb_report::check(others[i].done && others[i].status[0] == ABX_ST_OK, $sformatf(
                         "%s came back with code %h", others[i].describe(), others[i].status[0]));

  // Show when each queue first read an operand
  for (int q = 1; q < NUM_QUEUES; q++)
    foreach (u_mem.log.reads[i])
    if (u_mem.log.reads[i].id == NUM_QUEUES + q && u_mem.log.reads[i].ar_cycle >= rung) begin
      $display("[%0t] queue %0d first operand read %0d cycles after the doorbells", $time, q,
               u_mem.log.reads[i].ar_cycle - rung);
      break;
    end
  resetup(0, 8);
  post_and_ring(0, gemm_job("reuse_after", 5, 9, 13));
  finish_rings(300_000);
endtask

// Drop the error ranges that cover exactly this span
function automatic void remove_error(longint unsigned low, longint unsigned high);
  for (int i = u_mem.cfg.errors.size() - 1; i >= 0; i--)
  if (u_mem.cfg.errors[i].low == low && u_mem.cfg.errors[i].high == high)
    u_mem.cfg.errors.delete(i);
endfunction

// Jobs on every queue with operand and D errors, budget expiries, used-ring faults and resets
task automatic test_top_ras_random_stress();
  int unsigned steps = 80;
  bit faulted[NUM_QUEUES];
  longint unsigned fault_at[NUM_QUEUES];
  longint unsigned fault_low[NUM_QUEUES];
  longint unsigned fault_high[NUM_QUEUES];
  int unsigned codes[int unsigned];
  int unsigned posted = 0;
  int unsigned resets = 0;
  int unsigned ring_faults = 0;
  int unsigned skipped = 0;
  abx_job returned[$];
  void'($value$plusargs("STEPS=%d", steps));
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    rings[q].setup(8);
    rings[q].verbose = 0;
    faulted[q] = 0;
  end

  for (int unsigned step = 0; step < steps; step++) begin
    int unsigned q = $urandom % NUM_QUEUES;
    int unsigned action = $urandom % 100;
    abx_ring_drv ring = rings[q];

    // A faulted queue is reset some time after its used ring failed
    if (faulted[q]) begin
      if (cycle - fault_at[q] > 2000) begin
        remove_error(fault_low[q], fault_high[q]);
        reset_and_collect(q, $sformatf("step %0d", step), returned, 200_000, ABX_ST_BUDGET);
        resetup(q, 8);
        faulted[q] = 0;
        resets++;
      end
      action = 100;
    end

    if (action < 60 && ring.pending.size() < 6) begin
      abx_job job = gemm_job(
          $sformatf(
              "stress_%0d_q%0d", step, q
          ),
          4 + $urandom % (3 * abx_cfg_pkg::ARRAY_ROWS),
          4 + $urandom % (2 * abx_cfg_pkg::ARRAY_COLS),
          8 + $urandom % abx_cfg_pkg::K_STEP
      );
      int unsigned flavour = $urandom % 10;
      int unsigned d_parts;
      bit indirect;
      if (flavour == 2) job.cmd.ldd = job.cmd.n + BEAT_BYTES;
      if (flavour == 3) job.cmd.budget = 1 + $urandom % 3;
      d_parts = 1 + $urandom % 2;
      indirect = 1'($urandom % 2);

      // Leave the job out while the queue's descriptor table has no room for its chain
      if (ring.desc_free >= (indirect ? 1 : d_parts + 2)) begin
        ring.build(job, d_parts, indirect);
        if (flavour < 2) begin
          longint unsigned addr = job.cmd.a_addr + $urandom % (job.cmd.m * job.cmd.k);
          u_mem.cfg.add_error(addr, addr, $urandom % 2 ? ABX_AXI_DECERR : ABX_AXI_SLVERR, 1, 0);
        end
        if (flavour == 2) begin
          longint unsigned addr = job.d_row_addr($urandom % job.cmd.m) + $urandom % job.cmd.d_row_bytes();
          u_mem.cfg.add_error(addr, addr, $urandom % 2 ? ABX_AXI_DECERR : ABX_AXI_SLVERR, 0, 1);
        end
        ring.post(job);
        ring.notify();
        posted++;
      end else skipped++;
    end else if (action < 72 && ring.posted != ring.completed) begin
      reset_and_collect(q, $sformatf("step %0d", step), returned, 200_000, ABX_ST_BUDGET);
      resetup(q, 8);
      resets++;
    end else if (action < 77) begin
      // Every used-ring write of the queue fails from now on
      fault_low[q] = ring.geom.used_base;
      fault_high[q] = ring.geom.used_elem_addr(ring.geom.size - 1) + 7;
      u_mem.cfg.add_error(fault_low[q], fault_high[q], ABX_AXI_DECERR, 0, 1);
      faulted[q] = 1;
      fault_at[q] = cycle;
      ring_faults++;
    end
    for (int p = 0; p < NUM_QUEUES; p++)
      if (!faulted[p]) void'(collect_returns(rings[p], 1, returned, ABX_ST_BUDGET));
    wait_cycles(50 + $urandom % 600);
    if (step % 20 == 19)
      $display("[%0t] step %0d: %0d jobs posted, %0d returned, %0d resets, %0d used-ring faults",
               $time, step + 1, posted, returned.size(), resets, ring_faults);
  end

  // Faulted queues are reset, the others drain
  for (int q = 0; q < NUM_QUEUES; q++) begin
    if (faulted[q]) begin
      remove_error(fault_low[q], fault_high[q]);
      reset_and_collect(q, "final", returned, 200_000, ABX_ST_BUDGET);
      resetup(q, 8);
      resets++;
    end
  end
  for (int q = 0; q < NUM_QUEUES; q++) begin
    drain_returns(rings[q], 1, returned, 600_000, ABX_ST_BUDGET);
    check_epoch_covered(q, "end");
  end
  wait_block_idle("end of stress");
  foreach (returned[i]) codes[returned[i].status[0]]++;
  foreach (codes[c]) $display("[%0t] returned with code %h: %0d", $time, c, codes[c]);
  $display("[%0t] %0d jobs posted, %0d returned, %0d queue resets, %0d used-ring faults, %0d jobs left out for a full descriptor table", $time,
           posted, returned.size(), resets, ring_faults, skipped);
  abx_tb_report::check(returned.size() > posted / 2, "fewer than half the jobs returned");
  finish_rings(100_000);
endtask

// Performance figures of a faulted and a reset queue beside a job on another queue
task automatic test_top_fault_isolation_figures();
  int unsigned dim = BUILD_NAME == "server" ? 256 : (BUILD_NAME == "edge" ? 128 : 64);
  longint unsigned span[2];
  longint fault_idle = 0;
  longint reset_idle = 0;
  bit reset_done = 1;
  real ratio;
  abx_job returned[$];
  void'($value$plusargs("DIM=%d", dim));
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = 20;
  u_mem.cfg.read_latency_max = 120;
  u_mem.cfg.write_latency_min = 10;
  u_mem.cfg.write_latency_max = 100;
  u_mem.cfg.set_backpressure(5);
  rings[0].setup(8);
  rings[1].setup(8);
  $display("[%0t] %0d x %0d x %0d INT8 job on queue 1, solo then beside queue 0 faults", $time,
           dim, dim, dim);
  for (int run = 0; run < 2; run++) begin
    int unsigned reads_from = u_mem.log.reads.size();
    int unsigned writes_from = u_mem.log.writes.size();
    longint unsigned first_ar;
    longint unsigned last_b;
    abx_job job = gemm_job($sformatf("figure_job_%0d", run), dim, dim, dim);
    bit seen;
    rings[1].build(job);
    rings[1].post(job);
    rings[1].notify(1);
    if (run == 1) begin
      longint unsigned mark;
      longint unsigned fault_seen = 0;
      longint unsigned reset_at;
      longint unsigned burst;
      abx_job fault = gemm_job("figure_fault", 2 * abx_cfg_pkg::ARRAY_ROWS, abx_cfg_pkg::SUPER_N,
                               abx_cfg_pkg::K_STEP);
      wait_operand_read(1, reads_from, 100_000, seen);

      // A job of queue 0 fails on its first A rows
      rings[0].build(fault);
      begin
        longint unsigned addr = fault.cmd.a_addr + fault.cmd.k + 3;
        u_mem.cfg.add_error(addr, addr, ABX_AXI_DECERR, 1, 0);
      end
      rings[0].post(fault);
      rings[0].notify(1);
      rings[0].drain(200_000);
      wait_cycles(300);
      mark = 0;
      foreach (u_mem.log.reads[i]) begin
        abx_axi_rlog read = u_mem.log.reads[i];
        if (read.id == NUM_QUEUES && read.done && read.resp != ABX_AXI_OKAY && mark == 0) begin
          mark = read.first_r_cycle;
          fault_seen = read.last_r_cycle;
        end
      end
      fault_idle = longint'(last_used_idx_b(0)) - longint'(last_response_before(0, mark));

      // The failed job issues nothing new after its error response
      foreach (u_mem.log.reads[i])
      if (u_mem.log.reads[i].id == NUM_QUEUES && u_mem.log.reads[i].ar_cycle > fault_seen + 32)
        abx_tb_report::error($sformatf("queue 0 read %h at cycle %0d after its fault at %0d",
                                       u_mem.log.reads[i].addr, u_mem.log.reads[i].ar_cycle,
                                       mark));
      u_mem.cfg.errors.delete();

      // Queue 0 is reset with three jobs started
      for (int i = 0; i < 3; i++)
        post_and_ring(0, gemm_job($sformatf("figure_reset_%0d", i), 2 * abx_cfg_pkg::ARRAY_ROWS,
                                  abx_cfg_pkg::SUPER_N, abx_cfg_pkg::K_STEP));
      wait_operand_read(0, u_mem.log.reads.size(), 100_000, seen);
      wait_cycles(100 + $urandom % 100);
      start_queue_reset(0, reset_at);
      begin
        bit [31:0] value;
        wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 100_000);
        reset_done = value[4];
      end
      if (reset_done) begin
        void'(collect_returns(rings[0], 1, returned));
        reset_idle = longint'(last_used_idx_b(0)) - longint'(last_response_before(0, reset_at));
      end
    end
    rings[1].drain(2_000_000);
    span[run] = operand_span(1, reads_from, writes_from, first_ar, last_b);
    $display("[%0t] run %0d: queue 1 span %0d cycles", $time, run, span[run]);
  end
  ratio = real'(span[1]) / real'(span[0] == 0 ? 1 : span[0]);
  $display("FIGURE faulted queue idle %0d cycles after its last response (target at most 1000)",
           fault_idle);
  if (reset_done)
    $display("FIGURE reset queue idle %0d cycles after its last response (target at most 1000)",
             reset_idle);
  else $display("FIGURE reset queue never reached RESET_DONE (target at most 1000 cycles)");
  $display("FIGURE other queue span %0d shared / %0d solo = %.3f (target at most 1.25)", span[1],
           span[0], ratio);
  abx_tb_report::check(fault_idle <= 1000, $sformatf(
                       "faulted queue idle after %0d cycles, the target is 1,000", fault_idle));
  abx_tb_report::check(reset_idle <= 1000, $sformatf(
                       "reset queue idle after %0d cycles, the target is 1,000", reset_idle));
  abx_tb_report::check(ratio <= 1.25, $sformatf(
                       "the other queue kept %.1f %% of its solo throughput, the target is 80 %%",
                       100.0 / ratio));
  if (!reset_done) return;
  resetup(0, 8);
  post_and_ring(0, gemm_job("figure_after", 6, 6, 6));
  finish_rings(300_000);
endtask

// B handshakes of a queue's used.idx writes and the completions each one covers
function automatic void used_idx_events(int unsigned q, ref longint unsigned b_cycles[$],
                                        ref int unsigned counts[$]);
  longint unsigned addr = rings[q].geom.used_idx_addr();
  bit [15:0] previous = 0;
  b_cycles.delete();
  counts.delete();
  foreach (u_mem.log.watches[i]) begin
    abx_axi_watch seen = u_mem.log.watches[i];
    if (!seen.is_write || seen.addr != addr || !seen.write.b_done) continue;
    if (seen.value == previous) continue;
    b_cycles.push_back(seen.write.b_cycle);
    counts.push_back(16'(seen.value - previous));
    previous = seen.value;
  end
endfunction

// Rises and falls of each interrupt line, in memory cycles, sampled between clock edges
longint unsigned irq_rises[NUM_QUEUES][$];
longint unsigned irq_falls[NUM_QUEUES][$];

task automatic watch_irq_lines();
  bit [NUM_QUEUES-1:0] previous = '0;
  fork
    forever begin
      @(negedge clk);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (irq[q] && !previous[q]) irq_rises[q].push_back(u_mem.stats.cycle);
        if (!irq[q] && previous[q]) irq_falls[q].push_back(u_mem.stats.cycle);
      end
      previous = irq;
    end
  join_none
endtask

// IRQ_STATUS fields of a queue
task automatic irq_status(int unsigned q, output int unsigned pending, output bit error,
                          output bit expired, output bit line);
  bit [31:0] value;
  qread(q, ABX_Q_IRQ_STATUS, value);
  pending = value[15:0];
  error = value[16];
  expired = value[17];
  line = value[18];
endtask

// Count and timer coalescing on four queues, acknowledgements racing completions
task automatic test_top_irq_coalescing();
  localparam int unsigned TIMER = 1500;
  localparam int unsigned JOBS = 5;
  int unsigned threshold[4] = '{1, 100, 3, 0};
  longint unsigned b_cycles[$];
  int unsigned counts[$];
  int unsigned pending;
  bit error;
  bit expired;
  bit line;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  u_mem.cfg.write_latency_min = 40;
  u_mem.cfg.write_latency_max = 160;
  watch_irq_lines();
  for (int q = 0; q < 4; q++) begin
    rings[q].setup(64);
    qwrite(q, ABX_Q_IRQ_TIMER, q == 3 ? TIMER : 0);
    qwrite(q, ABX_Q_IRQ_CTRL, (threshold[q] << ABX_Q_IRQ_CTRL_THRESHOLD_SHIFT) |
           ABX_Q_IRQ_CTRL_ENABLE);
  end

  // Jobs on every queue, no acknowledgement yet
  for (int i = 0; i < JOBS; i++) begin
    for (int q = 0; q < 4; q++)
      post_and_ring(q, gemm_job($sformatf("irq_q%0d_%0d", q, i), 3 + $urandom % 9,
                                2 + $urandom % 9, 1 + $urandom % 30));
    wait_cycles(100 + $urandom % 400);
  end
  for (int q = 0; q < 4; q++) rings[q].drain(200_000);
  wait_cycles(TIMER + 500);
  for (int q = 0; q < 4; q++) begin
    longint unsigned due = 0;
    int unsigned total = 0;
    used_idx_events(q, b_cycles, counts);
    foreach (counts[i]) begin
      total += counts[i];
      if (due == 0 && threshold[q] != 0 && total >= threshold[q]) due = b_cycles[i];
    end
    if (q == 3 && b_cycles.size() > 0) due = b_cycles[0] + TIMER;
    irq_status(q, pending, error, expired, line);
    $display("[%0t] queue %0d threshold %0d: %0d used.idx writes for %0d jobs, PENDING %0d, IRQ %0d, rises%s",
             $time, q, threshold[q], counts.size(), total, pending, line,
             irq_rises[q].size() > 0 ? $sformatf(" at %0d, due at %0d", irq_rises[q][0], due) : " none");
    abx_tb_report::check(total == JOBS && pending == JOBS, $sformatf(
                         "queue %0d: %0d completions in used.idx writes, PENDING %0d, %0d jobs",
                         q, total, pending, JOBS));
    abx_tb_report::check(!error, $sformatf("queue %0d ERROR set without a ring fault", q));
    abx_tb_report::check(line == irq[q], $sformatf("queue %0d IRQ_STATUS.IRQ %0d, line %0d", q,
                                                   line, irq[q]));
    abx_tb_report::check(expired == (q == 3), $sformatf("queue %0d TIMER_EXPIRED %0d", q, expired));
    if (due == 0) begin
      abx_tb_report::check(irq_rises[q].size() == 0 && !line, $sformatf(
                           "queue %0d interrupt raised with PENDING %0d below threshold %0d",
                           q, pending, threshold[q]));
      continue;
    end
    if (irq_rises[q].size() != 1 || irq_falls[q].size() != 0) begin
      abx_tb_report::error($sformatf("queue %0d interrupt rose %0d and fell %0d times", q,
                                     irq_rises[q].size(), irq_falls[q].size()));
      continue;
    end
    if (q == 3)
      abx_tb_report::check(
          irq_rises[q][0] + 2 >= due && irq_rises[q][0] <= due + 12, $sformatf(
          "queue 3 timer interrupt at %0d, PENDING left 0 at %0d with IRQ_TIMER %0d",
          irq_rises[q][0], b_cycles[0], TIMER));
    else
      abx_tb_report::check(
          irq_rises[q][0] >= due && irq_rises[q][0] <= due + 9, $sformatf(
          "queue %0d count interrupt at %0d, the used.idx B reaching the threshold at %0d",
          q, irq_rises[q][0], due));
  end

  // Acknowledgements lower PENDING and the line follows within 8 cycles
  qwrite(3, ABX_Q_IRQ_ACK, JOBS);
  wait_cycles(10);
  irq_status(3, pending, error, expired, line);
  abx_tb_report::check(pending == 0 && !expired && !line && !irq[3], $sformatf(
                       "queue 3 after a full acknowledgement: PENDING %0d TIMER_EXPIRED %0d line %0d",
                       pending, expired, irq[3]));
  qwrite(2, ABX_Q_IRQ_ACK, 2);
  wait_cycles(10);
  irq_status(2, pending, error, expired, line);
  abx_tb_report::check(pending == JOBS - 2 && irq[2], $sformatf(
                       "queue 2 at threshold after acknowledging 2: PENDING %0d line %0d", pending,
                       irq[2]));
  qwrite(2, ABX_Q_IRQ_ACK, 1);
  wait_cycles(10);
  irq_status(2, pending, error, expired, line);
  abx_tb_report::check(pending == JOBS - 3 && !irq[2], $sformatf(
                       "queue 2 below threshold: PENDING %0d line %0d", pending, irq[2]));
  qwrite(1, ABX_Q_IRQ_ACK, 32'hFFFF);
  irq_status(1, pending, error, expired, line);
  abx_tb_report::check(pending == 0, $sformatf("queue 1 PENDING %0d after acknowledging 65,535",
                                               pending));

  // Acknowledgements of what was read race new completions on queue 0
  begin
    int unsigned acked = 0;
    int unsigned jobs = 12;
    int unsigned rises_before = irq_rises[0].size();
    longint unsigned start = cycle;
    for (int i = 0; i < jobs; i++) begin
      abx_job job = gemm_job($sformatf("irq_race_%0d", i), 1 + $urandom % 4, 1 + $urandom % 4,
                             1 + $urandom % 8);
      rings[0].build(job);
      rings[0].post(job);
    end
    rings[0].notify(1);
    while ((rings[0].pending.size() > 0 || acked < JOBS + jobs) && cycle - start < 200_000) begin
      irq_status(0, pending, error, expired, line);
      if (pending != 0) begin
        wait_cycles($urandom % 30);
        qwrite(0, ABX_Q_IRQ_ACK, pending);
        acked += pending;
      end
      void'(rings[0].collect());
    end
    rings[0].drain(10_000);
    wait_cycles(20);
    irq_status(0, pending, error, expired, line);
    $display("[%0t] queue 0: %0d acknowledged against %0d completions, PENDING %0d, %0d rises",
             $time, acked, JOBS + jobs, pending, irq_rises[0].size() - rises_before);
    abx_tb_report::check(acked == JOBS + jobs && pending == 0 && !irq[0], $sformatf(
                         "queue 0: %0d acknowledged, %0d completions, PENDING %0d, line %0d",
                         acked, JOBS + jobs, pending, irq[0]));

    // Every rise follows the B of a used.idx write by at most 9 cycles
    used_idx_events(0, b_cycles, counts);
    foreach (irq_rises[0][r]) begin
      bit explained = 0;
      foreach (b_cycles[b]) explained |= irq_rises[0][r] >= b_cycles[b] && irq_rises[0][r] <= b_cycles[b] + 9;
      abx_tb_report::check(explained, $sformatf(
                           "queue 0 interrupt rose at %0d with no used.idx B in the 9 cycles before",
                           irq_rises[0][r]));
    end
  end

  // Clearing IRQ_CTRL.ENABLE drops a raised line
  qwrite(2, ABX_Q_IRQ_CTRL, (1 << ABX_Q_IRQ_CTRL_THRESHOLD_SHIFT) | ABX_Q_IRQ_CTRL_ENABLE);
  wait_cycles(10);
  abx_tb_report::check(irq[2], "queue 2 line low with threshold 1 and PENDING 2");
  qwrite(2, ABX_Q_IRQ_CTRL, 1 << ABX_Q_IRQ_CTRL_THRESHOLD_SHIFT);
  wait_cycles(10);
  irq_status(2, pending, error, expired, line);
  abx_tb_report::check(!irq[2] && !line && pending == JOBS - 3, $sformatf(
                       "queue 2 with IRQ_CTRL.ENABLE clear: line %0d, PENDING %0d", irq[2], pending));
  finish_rings(100_000);
endtask

// The error log filled past its depth by failed jobs of four queues at once
task automatic test_top_error_log_multi_queue();
  localparam int unsigned PER_QUEUE = 6;
  abx_job failed[4][$];
  int unsigned next[4];
  log_entry_t entries[$];
  bit [31:0] value;
  int unsigned events = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  for (int q = 0; q < 4; q++) begin
    rings[q].setup(64);
    next[q] = 0;
  end

  // Failing jobs between good ones, every queue started at once
  for (int i = 0; i < PER_QUEUE; i++) begin
    for (int q = 0; q < 4; q++) begin
      int code;
      int detail;
      abx_job bad = malformed_job(rings[q], (i + q) % 2 ? BAD_COMMAND_ALIGN : BAD_HEAD_RANGE, code,
                                  detail);
      expect_model_code(bad, code);
      failed[q].push_back(bad);
      events++;
      if (i % 2 == 0) begin
        abx_job good = gemm_job($sformatf("log_good_q%0d_%0d", q, i), 2 + $urandom % 6,
                                2 + $urandom % 6, 1 + $urandom % 20);
        rings[q].build(good);
        rings[q].post_when_free(good);
      end
    end
  end
  for (int q = 0; q < 4; q++) rings[q].notify(1);
  for (int q = 0; q < 4; q++) rings[q].drain(200_000);
  wait_cycles(100);

  // LAST_ERROR keeps the latest code of each queue even where the entry was dropped
  for (int q = 0; q < 4; q++) begin
    qread(q, ABX_Q_STATUS, value);
    abx_tb_report::check(value[15:8] == failed[q][$].exp_code, $sformatf(
                         "queue %0d LAST_ERROR %h, its last failed job has code %h", q,
                         value[15:8], failed[q][$].exp_code));
  end
  axil.read32(16'(ABX_ERR_OVERFLOW), value);
  read_error_log(entries);
  $display("[%0t] %0d failed jobs: %0d log entries, ERR_OVERFLOW %0d", $time, events,
           entries.size(), value);
  abx_tb_report::check(entries.size() == ABX_ERR_LOG_DEPTH && value == events - ABX_ERR_LOG_DEPTH,
                       $sformatf("%0d entries and ERR_OVERFLOW %0d after %0d events",
                                 entries.size(), value, events));

  // Entries of one queue are its first failures in completion order
  foreach (entries[i]) begin
    int unsigned q = entries[i].queue;
    abx_job job;
    bit [63:0] address = '0;
    if (q >= 4 || next[q] >= failed[q].size()) begin
      abx_tb_report::error($sformatf("log entry %0d names queue %0d beyond its failures", i, q));
      continue;
    end
    job = failed[q][next[q]];
    next[q]++;
    if (job.exp_status_valid) for (int b = 0; b < 8; b++) address[b*8+:8] = job.exp_status[8+b];
    abx_tb_report::check(
        entries[i].code == 8'(job.exp_code) && entries[i].head == 16'(job.head) &&
        entries[i].addr == address, $sformatf(
        "log entry %0d: code %h head %0d addr %h, expected %s code %h addr %h", i,
        entries[i].code, entries[i].head, entries[i].addr, job.describe(), job.exp_code, address));
  end
  axil.read32(16'(ABX_ERR_OVERFLOW), value);
  abx_tb_report::check(value == 0, $sformatf("ERR_OVERFLOW %0d after its read", value));
  finish_rings(100_000);
endtask

// AXI-Lite write and read of one register with the AR handshake offset from the write
task automatic same_cycle_access(bit [15:0] addr, bit [31:0] data, int unsigned ar_delay,
                                 int unsigned w_delay, output bit [31:0] read_value,
                                 output longint unsigned ar_at, output longint unsigned write_at);
  virtual abx_axil_if vif = axil.vif;
  longint unsigned aw_at = 0;
  longint unsigned w_at = 0;
  axil.lock();
  fork
    begin
      vif.awvalid <= 1'b1;
      vif.awaddr <= addr;
      do @(posedge clk); while (!(vif.awvalid && vif.awready));
      aw_at = u_mem.stats.cycle;
      vif.awvalid <= 1'b0;
    end
    begin
      repeat (w_delay) @(posedge clk);
      vif.wvalid <= 1'b1;
      vif.wdata <= data;
      vif.wstrb <= 4'hF;
      do @(posedge clk); while (!(vif.wvalid && vif.wready));
      w_at = u_mem.stats.cycle;
      vif.wvalid <= 1'b0;
    end
    begin
      repeat (ar_delay) @(posedge clk);
      vif.arvalid <= 1'b1;
      vif.araddr <= addr;
      do @(posedge clk); while (!(vif.arvalid && vif.arready));
      ar_at = u_mem.stats.cycle;
      vif.arvalid <= 1'b0;
    end
  join
  fork
    begin
      vif.bready <= 1'b1;
      do @(posedge clk); while (!(vif.bvalid && vif.bready));
      vif.bready <= 1'b0;
    end
    begin
      vif.rready <= 1'b1;
      do @(posedge clk); while (!(vif.rvalid && vif.rready));
      read_value = vif.rdata;
      vif.rready <= 1'b0;
    end
  join
  write_at = aw_at > w_at ? aw_at : w_at;
  axil.busy = 0;
endtask

// Ring register writes that must be refused, each logged as REG_LOCKED with its offset
task automatic check_locked(int unsigned q, string state);
  int unsigned offsets[4] = '{ABX_Q_DESC_LO, ABX_Q_AVAIL_HI, ABX_Q_USED_LO, ABX_Q_SIZE};
  bit [31:0] old_values[4];
  bit [31:0] value;
  log_entry_t entries[$];
  read_error_log(entries);
  entries.delete();
  foreach (offsets[i]) begin
    qread(q, offsets[i], old_values[i]);
    qwrite(q, offsets[i], old_values[i] ^ 32'h0000_0100);
    qread(q, offsets[i], value);
    abx_tb_report::check(value == old_values[i], $sformatf(
                         "queue %0d %s: register %h written, %h -> %h", q, state, offsets[i],
                         old_values[i], value));
  end
  read_error_log(entries);
  foreach (offsets[i]) begin
    bit found = 0;
    foreach (entries[e])
    found |= entries[e].code == ABX_LOG_REG_LOCKED && entries[e].queue == q &&
        entries[e].head == 16'(offsets[i]);
    abx_tb_report::check(found, $sformatf("queue %0d %s: no REG_LOCKED for offset %h, log holds%s",
                                          q, state, offsets[i], log_text(entries)));
  end
endtask

// Requests that meet on one register: locked rings, same-cycle access, reset with enable, bad enables
task automatic test_top_register_races();
  bit [31:0] value;
  bit [31:0] old_value;
  bit [1:0] resp;
  log_entry_t entries[$];
  abx_job returned[$];
  longint unsigned quiet_since;
  bit seen;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);

  // A read in the cycle of a write returns the old value, a later one the new
  for (int round = 0; round < 12; round++) begin
    bit [31:0] data = $urandom;
    longint unsigned ar_at;
    longint unsigned write_at;
    bit [15:0] addr = round % 2 ? qaddr(round % 4, ABX_Q_IRQ_TIMER) : qaddr(round % 4, ABX_Q_DESC_LO);
    if (round % 2 == 0) data[3:0] = 0;
    qread(round % 4, round % 2 ? ABX_Q_IRQ_TIMER : ABX_Q_DESC_LO, old_value);
    same_cycle_access(addr, data, round % 3, round / 3 % 2, value, ar_at, write_at);
    $display("[%0t] round %0d: write at %0d, read at %0d returned %h (old %h, new %h)", $time,
             round, write_at, ar_at, value, old_value, data);
    abx_tb_report::check(value == (ar_at > write_at ? data : old_value), $sformatf(
                         "read of %h at cycle %0d, write at %0d: got %h, old %h, new %h", addr,
                         ar_at, write_at, value, old_value, data));
    qread(round % 4, round % 2 ? ABX_Q_IRQ_TIMER : ABX_Q_DESC_LO, value);
    abx_tb_report::check(value == data, $sformatf("register %h reads %h after writing %h", addr,
                                                  value, data));
  end

  // A partial-strobe write changes nothing and is answered SLVERR
  qwrite(0, ABX_Q_IRQ_TIMER, 32'h0000_1111);
  axil.write(qaddr(0, ABX_Q_IRQ_TIMER), 32'h2222_2222, resp, 4'b0011);
  qread(0, ABX_Q_IRQ_TIMER, value);
  abx_tb_report::check(resp == ABX_AXI_SLVERR && value == 32'h0000_1111, $sformatf(
                       "partial write answered %0d, IRQ_TIMER %h", resp, value));
  qwrite(0, ABX_Q_IRQ_TIMER, 0);

  // Ring registers are locked while running, in needs-reset and while resetting
  for (int q = 0; q < 3; q++) rings[q].setup(8);
  wait_cycles(500);
  check_locked(0, "running idle");
  u_mem.store.write16(rings[1].geom.avail_idx_addr(), 16'(rings[1].geom.size + 1));
  qwrite(1, ABX_Q_DOORBELL, 1);
  wait_qstatus(1, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
               value, 50_000);
  abx_tb_report::check(value[15:8] == ABX_LOG_RING_CORRUPT, $sformatf(
                       "LAST_ERROR %h after a corrupt avail.idx", value[15:8]));
  read_error_log(entries);
  if (entries.size() != 1 || entries[0].code != ABX_LOG_RING_CORRUPT || entries[0].queue != 1 ||
      entries[0].head != 16'(rings[1].geom.size + 1) ||
      entries[0].addr != rings[1].geom.avail_idx_addr())
    abx_tb_report::error($sformatf("after a corrupt avail.idx the log holds%s", log_text(entries)));
  check_locked(1, "needs-reset");
  qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  qread(1, ABX_Q_STATUS, value);
  abx_tb_report::check(value[2] && !value[0], $sformatf("enable in needs-reset: STATUS %h", value));
  qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  wait_qstatus(1, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 50_000);
  quiet_since = cycle;

  // Keep only the entries logged from here on, which must be none
  entries.delete();
  read_error_log(entries);

  // A slow avail.idx read keeps queue 2 resetting
  u_mem.cfg.id_read_delay[2] = 4000;
  qwrite(2, ABX_Q_DOORBELL, 1);
  wait_open_read(2, 2000, seen);
  abx_tb_report::check(seen, "no avail.idx read of queue 2");
  qwrite(2, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  qread(2, ABX_Q_STATUS, value);
  abx_tb_report::check(value[3], $sformatf("queue 2 not resetting with a read out: %h", value));
  check_locked(2, "resetting");
  qwrite(2, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  qwrite(2, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  qwrite(2, ABX_Q_DOORBELL, 1);
  qread(2, ABX_Q_STATUS, value);
  abx_tb_report::check(value[3] && !value[0], $sformatf(
                       "enable, reset and doorbell while resetting: STATUS %h", value));
  wait_qstatus(2, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 50_000);
  u_mem.cfg.id_read_delay.delete();
  wait_cycles(500);
  begin
    longint unsigned since = cycle;
    wait_cycles(1000);
    abx_tb_report::check(ring_traffic_since(2, since) == 0, $sformatf(
                         "%0d queue 2 transactions after its reset", ring_traffic_since(2, since)));
  end

  // RESET and ENABLE written together: the reset runs and the queue ends disabled
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET | ABX_Q_CTRL_ENABLE);
  wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset with enable", value, 50_000);
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET | ABX_Q_CTRL_ENABLE);
  wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset with enable on a done queue",
               value, 50_000);
  read_error_log(entries);
  abx_tb_report::check(entries.size() == 0, $sformatf("resets logged%s", log_text(entries)));

  // Enables with a bad size or misaligned rings fail and are logged
  for (int c = 0; c < 7; c++) begin
    abx_ring_drv ring = rings[3];
    longint unsigned since;
    int unsigned offset;
    bit [31:0] bad;
    bit [31:0] good;
    ring.prepare(8);
    case (c)
      0: begin offset = ABX_Q_SIZE; good = 8; bad = 0; end
      1: begin offset = ABX_Q_SIZE; good = 8; bad = 3; end
      2: begin offset = ABX_Q_SIZE; good = 8; bad = 24; end
      3: begin offset = ABX_Q_SIZE; good = 8; bad = 32'hFFFF; end
      4: begin offset = ABX_Q_DESC_LO; good = ring.geom.desc_base[31:0]; bad = good + 8; end
      5: begin offset = ABX_Q_AVAIL_LO; good = ring.geom.avail_base[31:0]; bad = good + 1; end
      default: begin offset = ABX_Q_USED_LO; good = ring.geom.used_base[31:0]; bad = good + 2; end
    endcase
    qwrite(3, ABX_Q_DESC_LO, ring.geom.desc_base[31:0]);
    qwrite(3, ABX_Q_DESC_HI, ring.geom.desc_base[63:32]);
    qwrite(3, ABX_Q_AVAIL_LO, ring.geom.avail_base[31:0]);
    qwrite(3, ABX_Q_AVAIL_HI, ring.geom.avail_base[63:32]);
    qwrite(3, ABX_Q_USED_LO, ring.geom.used_base[31:0]);
    qwrite(3, ABX_Q_USED_HI, ring.geom.used_base[63:32]);
    qwrite(3, ABX_Q_SIZE, 8);
    qwrite(3, offset, bad);
    since = cycle;
    qwrite(3, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
    wait_cycles(300);
    qread(3, ABX_Q_STATUS, value);
    abx_tb_report::check(!value[0] && value[5] && value[15:8] == ABX_LOG_ENABLE_FAILED, $sformatf(
                         "enable with register %h = %h: STATUS %h", offset, bad, value));
    abx_tb_report::check(ring_traffic_since(3, since) == 0, $sformatf(
                         "a failed enable moved %0d transactions", ring_traffic_since(3, since)));
    read_error_log(entries);
    if (entries.size() != 1 || entries[0].code != ABX_LOG_ENABLE_FAILED || entries[0].queue != 3 ||
        entries[0].addr != 0)
      abx_tb_report::error($sformatf("failed enable %0d: log holds%s", c, log_text(entries)));
    entries.delete();
    qwrite(3, offset, good);
  end
  qwrite(3, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  qread(3, ABX_Q_STATUS, value);
  abx_tb_report::check(value[0] && !value[5] && !value[4], $sformatf(
                       "enable after failed ones: STATUS %h", value));

  // Enable while enabled changes nothing, and the queue runs
  wait_cycles(1000);
  begin
    longint unsigned since = cycle;
    qwrite(3, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
    wait_cycles(500);
    abx_tb_report::check(ring_traffic_since(3, since) == 0, $sformatf(
                         "enable on an enabled idle queue moved %0d transactions",
                         ring_traffic_since(3, since)));
  end
  abx_tb_report::check(ring_traffic_since(1, quiet_since) == 0, $sformatf(
                       "%0d transactions of queue 1 after its reset from needs-reset",
                       ring_traffic_since(1, quiet_since)));
  post_and_ring(3, gemm_job("races_after", 5, 7, 9));
  for (int q = 0; q < 3; q++) resetup(q, 8);
  for (int q = 0; q < 3; q++) post_and_ring(q, gemm_job($sformatf("races_q%0d", q), 6, 5, 4));
  finish_rings(200_000);
endtask

// Accesses in the first cycles after a queue reset ends
task automatic test_top_queue_reset_first_access();
  bit [31:0] value;
  bit seen;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  for (int round = 0; round < 4; round++) begin
    int unsigned q = round % NUM_QUEUES;
    int unsigned writes = 0;
    longint unsigned reset_at;
    longint unsigned since;
    resetup(q, 8);
    wait_cycles(500);

    // An avail.idx read that returns late holds the queue in RESETTING
    u_mem.cfg.id_read_delay[q] = 1500 + $urandom % 1000;
    qwrite(q, ABX_Q_DOORBELL, 1);
    wait_open_read(q, 2000, seen);
    abx_tb_report::check(seen, "no avail.idx read after the doorbell");
    start_queue_reset(q, reset_at);
    u_mem.cfg.id_read_delay.delete();
    value = 32'(ABX_Q_STATUS_RESETTING);
    axil.max_valid_delay = 0;
    axil.max_ready_delay = 0;

    // Back-to-back writes: the first one after RESET_DONE is served normally
    // Enables repeat until one is taken, doorbells go on for one more write after the reset
    do begin
      bit resetting = value[3];
      if (round % 2 == 0) qwrite(q, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
      else qwrite(q, ABX_Q_DOORBELL, 1);
      writes++;
      qread(q, ABX_Q_STATUS, value);
      if (round % 2 == 1 && !resetting) break;
    end while ((round % 2 == 0 ? !value[0] : 1) && cycle - reset_at < 20_000);
    axil.max_valid_delay = 3;
    axil.max_ready_delay = 3;
    since = cycle;
    $display("[%0t] round %0d: %0d writes until the reset ended, STATUS %h", $time, round, writes,
             value);
    if (round % 2 == 0) begin
      abx_tb_report::check(value[0] && !value[4] && value[15:8] == 0, $sformatf(
                           "enable right after RESET_DONE: STATUS %h", value));
      qread(q, ABX_Q_LAST_AVAIL, value);
      abx_tb_report::check(value == 0, $sformatf("LAST_AVAIL %0d", value));
    end else begin
      abx_tb_report::check(value[4] && !value[0], $sformatf(
                           "doorbell right after RESET_DONE: STATUS %h", value));
      wait_cycles(500);
      abx_tb_report::check(ring_traffic_since(q, since) == 0, $sformatf(
                           "a doorbell to a reset queue moved %0d transactions",
                           ring_traffic_since(q, since)));
      qwrite(q, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
    end

    // The queue takes new work on the same rings, the stale read unused
    begin
      abx_job job = gemm_job($sformatf("first_access_%0d", round), 4 + round, 6, 9);
      rings[q].build(job);
      rings[q].post(job);
      rings[q].notify(1);
      rings[q].drain(100_000);
    end
  end
  finish_rings(200_000);
endtask

// Wait up to a number of cycles for a queue's interrupt line to reach a level
task automatic wait_irq_level(int unsigned q, bit level, longint unsigned timeout,
                              output bit reached);
  longint unsigned start = cycle;
  reached = 0;
  while (cycle - start <= timeout) begin
    if (irq[q] == level) begin
      reached = 1;
      return;
    end
    @(posedge clk);
  end
endtask

// A queue error alone raises the interrupt, and only an ERROR acknowledgement lowers it
task automatic test_top_irq_on_queue_error();
  bit [31:0] value;
  bit reached;
  log_entry_t entries[$];
  int unsigned pending;
  bit error;
  bit expired;
  bit line;
  build_env();
  dut_memory();
  rings[0].setup(8);
  rings[1].setup(8);
  qwrite(0, ABX_Q_IRQ_CTRL, ABX_Q_IRQ_CTRL_ENABLE);
  qwrite(0, ABX_Q_IRQ_TIMER, 0);
  qwrite(1, ABX_Q_IRQ_CTRL, 0);
  wait_cycles(200);
  abx_tb_report::check(irq == '0, $sformatf("interrupt lines %b before any event", irq));

  // Make avail.idx of queues 0 and 1 run ahead by more than the queue size
  for (int q = 0; q < 2; q++) begin
    u_mem.store.write16(rings[q].geom.avail_idx_addr(), 16'(rings[q].geom.size + 1));
    qwrite(q, ABX_Q_DOORBELL, 1);
  end

  // Queue 0 raises its line within 8 cycles of showing needs-reset
  wait_qstatus(0, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
               value, 100_000);
  wait_irq_level(0, 1, 8, reached);
  abx_tb_report::check(reached, $sformatf(
                       "queue 0 shows needs-reset at cycle %0d but o_irq[0] is low 8 cycles later",
                       cycle));
  $display("[%0t] queue 0 in needs-reset, STATUS %h, o_irq %b", $time, value, irq);
  abx_tb_report::check(value[15:8] == ABX_LOG_RING_CORRUPT, $sformatf(
                       "LAST_ERROR %h after a corrupt avail.idx", value[15:8]));
  irq_status(0, pending, error, expired, line);
  abx_tb_report::check(error && line && !expired && pending == 0, $sformatf(
                       "queue 0 IRQ_STATUS pending %0d error %0d expired %0d irq %0d", pending,
                       error, expired, line));

  // Queue 1 has the same error with its interrupt disabled
  wait_qstatus(1, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
               value, 100_000);
  irq_status(1, pending, error, expired, line);
  abx_tb_report::check(error && !line && !irq[1], $sformatf(
                       "queue 1 with interrupts off: IRQ_STATUS error %0d irq %0d, o_irq %0d",
                       error, line, irq[1]));

  // The line holds through a count acknowledgement and a queue reset
  for (int i = 0; i < 500; i++) begin
    @(posedge clk);
    if (!irq[0]) begin
      abx_tb_report::error($sformatf("o_irq[0] fell at cycle %0d without an acknowledgement",
                                     cycle));
      break;
    end
  end
  qwrite(0, ABX_Q_IRQ_ACK, 32'hFFFF);
  wait_cycles(16);
  irq_status(0, pending, error, expired, line);
  abx_tb_report::check(irq[0] && error, $sformatf(
                       "a COUNT acknowledgement lowered the error interrupt (error %0d, o_irq %0d)",
                       error, irq[0]));
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 100_000);
  irq_status(0, pending, error, expired, line);
  abx_tb_report::check(irq[0] && error, $sformatf(
                       "the queue reset changed the interrupt (error %0d, o_irq %0d)", error,
                       irq[0]));

  // An ERROR acknowledgement lowers the line within 8 cycles
  qwrite(0, ABX_Q_IRQ_ACK, ABX_Q_IRQ_ACK_ERROR);
  wait_irq_level(0, 0, 8, reached);
  abx_tb_report::check(reached, "o_irq[0] still high 8 cycles after the ERROR acknowledgement");
  irq_status(0, pending, error, expired, line);
  abx_tb_report::check(!error && !line, $sformatf(
                       "after the ERROR acknowledgement: error %0d irq %0d", error, line));

  // Enabling queue 1's interrupt shows the error it already holds
  qwrite(1, ABX_Q_IRQ_CTRL, ABX_Q_IRQ_CTRL_ENABLE);
  wait_irq_level(1, 1, 8, reached);
  abx_tb_report::check(reached, "o_irq[1] low 8 cycles after enabling it with ERROR set");
  qwrite(1, ABX_Q_IRQ_CTRL, 0);
  wait_irq_level(1, 0, 8, reached);
  abx_tb_report::check(reached, "o_irq[1] high 8 cycles after disabling it");
  qwrite(1, ABX_Q_IRQ_ACK, ABX_Q_IRQ_ACK_ERROR);
  qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  wait_qstatus(1, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 100_000);

  // One RING_CORRUPT entry per queue
  read_error_log(entries);
  for (int q = 0; q < 2; q++) begin
    int index = find_log(entries, ABX_LOG_RING_CORRUPT, q);
    if (index < 0)
      abx_tb_report::error($sformatf("no RING_CORRUPT entry of queue %0d, log holds%s", q,
                                     log_text(entries)));
    else
      abx_tb_report::check(entries[index].head == 16'(rings[q].geom.size + 1) &&
                           entries[index].addr == rings[q].geom.avail_idx_addr(), $sformatf(
                           "queue %0d RING_CORRUPT head %0d address %h", q, entries[index].head,
                           entries[index].addr));
  end

  // Both queues work again on fresh rings
  for (int q = 0; q < 2; q++) begin
    resetup(q, 8);
    post_and_ring(q, gemm_job($sformatf("after_error_q%0d", q), 9, 11, 13));
  end
  finish_rings(300_000);
endtask

// Second register write and read presented before the first one's response
task automatic test_top_axil_back_to_back();
  bit [15:0] addr[2] = '{qaddr(0, ABX_Q_IRQ_TIMER), qaddr(1, ABX_Q_IRQ_TIMER)};
  bit [31:0] data[2] = '{32'h0000_1234, 32'h0005_6789};
  bit [31:0] value;
  bit aw_done;
  bit w_done;
  int unsigned early = 0;
  int unsigned waited;
  build_env();
  dut_memory();
  axil.lock();

  // Send the first write and keep its response waiting
  @(posedge clk);
  axil_bus.bready  <= 1'b0;
  axil_bus.rready  <= 1'b0;
  axil_bus.awvalid <= 1'b1;
  axil_bus.awaddr  <= addr[0];
  axil_bus.wvalid  <= 1'b1;
  axil_bus.wdata   <= data[0];
  axil_bus.wstrb   <= 4'hF;
  aw_done = 0;
  w_done = 0;
  waited = 0;
  while (!(aw_done && w_done) && waited < 100) begin
    @(posedge clk);
    waited++;
    if (axil_bus.awvalid && axil_bus.awready) begin
      aw_done = 1;
      axil_bus.awvalid <= 1'b0;
    end
    if (axil_bus.wvalid && axil_bus.wready) begin
      w_done = 1;
      axil_bus.wvalid <= 1'b0;
    end
  end
  abx_tb_report::check(aw_done && w_done, "the first register write was not taken");

  // Present the second write while the first response waits
  @(posedge clk);
  axil_bus.awvalid <= 1'b1;
  axil_bus.awaddr  <= addr[1];
  axil_bus.wvalid  <= 1'b1;
  axil_bus.wdata   <= data[1];
  aw_done = 0;
  w_done = 0;
  repeat (24) begin
    @(posedge clk);
    if (axil_bus.awvalid && axil_bus.awready || axil_bus.wvalid && axil_bus.wready) early++;
  end
  abx_tb_report::check(early == 0, $sformatf(
                       "the second write was taken in %0d cycles before the first response", early));
  abx_tb_report::check(axil_bus.bvalid, "the first write response is not offered");

  // Take the first response, then the second write goes through
  axil_bus.bready <= 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    if (axil_bus.awvalid && axil_bus.awready) begin
      aw_done = 1;
      axil_bus.awvalid <= 1'b0;
    end
    if (axil_bus.wvalid && axil_bus.wready) begin
      w_done = 1;
      axil_bus.wvalid <= 1'b0;
    end
  end while (!(axil_bus.bvalid && axil_bus.bready) && waited < 100);
  abx_tb_report::check(axil_bus.bresp == ABX_AXI_OKAY, "first write answered with an error");
  axil_bus.bready <= 1'b0;
  waited = 0;
  while (!(aw_done && w_done) && waited < 100) begin
    @(posedge clk);
    waited++;
    if (axil_bus.awvalid && axil_bus.awready) begin
      aw_done = 1;
      axil_bus.awvalid <= 1'b0;
    end
    if (axil_bus.wvalid && axil_bus.wready) begin
      w_done = 1;
      axil_bus.wvalid <= 1'b0;
    end
  end
  abx_tb_report::check(aw_done && w_done, "the second write was not taken after the first response");
  axil_bus.bready <= 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(axil_bus.bvalid && axil_bus.bready) && waited < 100);
  abx_tb_report::check(waited < 100 && axil_bus.bresp == ABX_AXI_OKAY,
                       "no OKAY response to the second write");
  axil_bus.bready <= 1'b0;

  // Send the first read and keep its data waiting, then present the second
  @(posedge clk);
  axil_bus.arvalid <= 1'b1;
  axil_bus.araddr  <= addr[0];
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(axil_bus.arvalid && axil_bus.arready) && waited < 100);
  axil_bus.araddr <= addr[1];
  early = 0;
  repeat (24) begin
    @(posedge clk);
    if (axil_bus.arvalid && axil_bus.arready) early++;
  end
  abx_tb_report::check(early == 0, $sformatf(
                       "the second read was taken in %0d cycles before the first data", early));
  for (int r = 0; r < 2; r++) begin
    axil_bus.rready <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (axil_bus.arvalid && axil_bus.arready) axil_bus.arvalid <= 1'b0;
    end while (!(axil_bus.rvalid && axil_bus.rready) && waited < 100);
    value = axil_bus.rdata;
    axil_bus.rready <= 1'b0;
    abx_tb_report::check(waited < 100 && value == data[r], $sformatf(
                         "read %0d of the pair returned %h, expected %h", r, value, data[r]));
    @(posedge clk);
  end
  axil_bus.arvalid <= 1'b0;
  axil.busy = 0;
  finish_rings(10_000);
endtask

// Queue reset while every used-element write fails: each accepted job is logged as not returned
task automatic test_top_reset_used_ring_dead();
  longint unsigned used_base;
  longint unsigned low;
  longint unsigned high;
  bit [31:0] value;
  bit [31:0] accepted;
  bit [31:0] used;
  log_entry_t entries[$];
  int unsigned not_returned = 0;
  bit head_seen[int unsigned];
  build_env();
  dut_memory();
  rings[1].setup(8);

  // Used elements start a beat of their own, so only they answer SLVERR
  used_base = u_mem.store.alloc(64 + 8 * 8 + BEAT_BYTES, BEAT_BYTES) + BEAT_BYTES - 4;
  setup_queue_at(0, 8, used_base);
  low = rings[0].geom.used_elem_addr(0);
  high = rings[0].geom.used_elem_addr(7) + 7;
  u_mem.cfg.add_error(low, high, ABX_AXI_SLVERR, 0, 1);
  for (int i = 0; i < 3; i++) begin
    abx_job job = gemm_job($sformatf("dead_used_%0d", i), 6 + i, 5, 7 + 3 * i);
    rings[0].build(job, 1, 1);
    rings[0].post(job);
  end
  rings[0].notify(1);
  post_and_ring(1, gemm_job("neighbour", 12, 9, 20));
  wait_qstatus(0, 32'(ABX_Q_STATUS_NEEDS_RESET), 32'(ABX_Q_STATUS_NEEDS_RESET), "needs-reset",
               value, 300_000);
  abx_tb_report::check(value[15:8] == ABX_LOG_RING_WRITE_ERROR, $sformatf(
                       "LAST_ERROR %h after a failed used-element write", value[15:8]));

  // Reset with the used ring still failing
  qread(0, ABX_Q_LAST_AVAIL, accepted);
  qread(0, ABX_Q_USED_IDX, used);
  $display("[%0t] queue 0 in needs-reset with %0d jobs accepted, USED_IDX %0d", $time,
           accepted[15:0], used[15:0]);
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
  wait_qstatus(0, 32'h3F, 32'(ABX_Q_STATUS_RESET_DONE), "reset done", value, 300_000);
  rings[1].drain(300_000);
  abx_tb_report::check(u_mem.store.read16(rings[0].geom.used_idx_addr()) == 16'(used),
                       "used.idx of the dead ring moved");

  // One NOT_RETURNED entry per accepted job left, with the heads in avail order
  read_error_log(entries);
  $display("[%0t] log:%s", $time, log_text(entries));
  abx_tb_report::check(find_log(entries, ABX_LOG_RING_WRITE_ERROR, 0) >= 0,
                       "no RING_WRITE_ERROR entry of queue 0");
  foreach (entries[i]) begin
    if (entries[i].code != ABX_LOG_NOT_RETURNED) continue;
    abx_tb_report::check(entries[i].queue == 0, $sformatf(
                         "NOT_RETURNED entry of queue %0d", entries[i].queue));
    if (not_returned + used[15:0] < rings[0].pending.size()) begin
      abx_job job = rings[0].pending[not_returned+used[15:0]];
      abx_tb_report::check(entries[i].head == 16'(job.head), $sformatf(
                           "NOT_RETURNED entry %0d names head %0d, expected %0d", not_returned,
                           entries[i].head, job.head));
    end
    abx_tb_report::check(!head_seen.exists(entries[i].head), $sformatf(
                         "head %0d logged twice as not returned", entries[i].head));
    head_seen[entries[i].head] = 1;
    not_returned++;
  end
  abx_tb_report::check(not_returned == 16'(accepted - used), $sformatf(
                       "%0d NOT_RETURNED entries for %0d accepted jobs not returned", not_returned,
                       16'(accepted - used)));

  // The queue works again on fresh rings
  u_mem.cfg.errors.delete();
  qwrite(0, ABX_Q_IRQ_ACK, ABX_Q_IRQ_ACK_ERROR);
  resetup(0, 8);
  post_and_ring(0, gemm_job("after_dead_ring", 7, 6, 5));
  finish_rings(300_000);
endtask
