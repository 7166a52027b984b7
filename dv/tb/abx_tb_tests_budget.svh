// Cycle budget start and span tests

// Span of one job at the ports, in memory-model cycles
typedef struct {
  longint unsigned first_ar;
  longint unsigned last_ar;
  longint unsigned last_aw;
  longint unsigned last_b;
  longint unsigned status_issue;
  int unsigned reads;
  int unsigned writes;
  longint unsigned span;
} budget_span_t;

// Job shape of one run
typedef struct {
  string name;
  int unsigned m;
  int unsigned n;
  int unsigned k;
  int unsigned out_format;
  int unsigned activation;
  bit a_transposed;
  bit b_transposed;
  bit bias_enable;
  bit scale_enable;
  int unsigned d_parts;
} budget_shape_t;

// Address presentation at the ports. An AR or AW that waits for its ready is
// recorded at its handshake, keyed by the memory model's cycle of that handshake,
// with the cycles it was valid before.
bit budget_watching = 1'b0;
bit budget_ar_held = 1'b0;
bit budget_aw_held = 1'b0;
longint unsigned budget_ar_from;
longint unsigned budget_aw_from;
longint unsigned budget_ar_wait[longint unsigned];
longint unsigned budget_aw_wait[longint unsigned];
longint unsigned budget_ar_addr[longint unsigned];
longint unsigned budget_aw_addr[longint unsigned];

// The testbench cycle reads one lower than the memory model's in the same edge
always @(posedge clk) begin
  if (!rst_n || !budget_watching) begin
    budget_ar_held = 1'b0;
    budget_aw_held = 1'b0;
  end else begin
    if (dut_arvalid) begin
      if (!budget_ar_held) budget_ar_from = cycle;
      budget_ar_held = !dut_arready;
      if (dut_arready) begin
        budget_ar_wait[cycle+1] = cycle - budget_ar_from;
        budget_ar_addr[cycle+1] = longint'(dut_araddr);
      end
    end
    if (dut_awvalid) begin
      if (!budget_aw_held) budget_aw_from = cycle;
      budget_aw_held = !dut_awready;
      if (dut_awready) begin
        budget_aw_wait[cycle+1] = cycle - budget_aw_from;
        budget_aw_addr[cycle+1] = longint'(dut_awaddr);
      end
    end
  end
end

function automatic void budget_watch_start();
  budget_ar_wait.delete();
  budget_aw_wait.delete();
  budget_ar_addr.delete();
  budget_aw_addr.delete();
  budget_watching = 1'b1;
endfunction

// First valid cycle of a logged AR or AW, from its handshake cycle
function automatic longint unsigned budget_ar_valid(abx_axi_rlog read);
  if (!budget_ar_wait.exists(read.ar_cycle) || budget_ar_addr[read.ar_cycle] != read.addr) begin
    abx_tb_report::error(
        $sformatf("AR %h of cycle %0d has no matching record at the ports", read.addr, read.ar_cycle
        ));
    return read.ar_cycle;
  end
  return read.ar_cycle - budget_ar_wait[read.ar_cycle];
endfunction

function automatic longint unsigned budget_aw_valid(abx_axi_wlog write);
  if (!budget_aw_wait.exists(write.aw_cycle) || budget_aw_addr[write.aw_cycle] != write.addr) begin
    abx_tb_report::error(
        $sformatf(
        "AW %h of cycle %0d has no matching record at the ports", write.addr, write.aw_cycle));
    return write.aw_cycle;
  end
  return write.aw_cycle - budget_aw_wait[write.aw_cycle];
endfunction

function automatic bit budget_overlap(longint unsigned low, longint unsigned high,
                                      longint unsigned first, longint unsigned last);
  return low <= high && first <= high && last >= low;
endfunction

// Byte ranges of the job's A, B, MX scales, bias and scale vectors
function automatic void budget_operand_ranges(abx_job job, ref longint unsigned low[$],
                                              ref longint unsigned high[$]);
  abx_cmd cmd = job.cmd;
  longint unsigned a_bytes = stored_bytes(cmd, cmd.a_rows(), cmd.lda);
  longint unsigned b_bytes = stored_bytes(cmd, cmd.b_rows(), cmd.ldb);
  if (cmd.in_format == ABX_IN_MXFP4) begin
    a_bytes += mx_scale_bytes(cmd, 0);
    b_bytes += mx_scale_bytes(cmd, 1);
  end
  low.delete();
  high.delete();
  if (a_bytes != 0) begin
    low.push_back(cmd.a_addr);
    high.push_back(cmd.a_addr + a_bytes - 1);
  end
  if (b_bytes != 0) begin
    low.push_back(cmd.b_addr);
    high.push_back(cmd.b_addr + b_bytes - 1);
  end
  if (cmd.bias_enable) begin
    low.push_back(cmd.bias_addr);
    high.push_back(cmd.bias_addr + 4 * longint'(cmd.n) - 1);
  end
  if (cmd.scale_enable) begin
    low.push_back(cmd.scale_addr);
    high.push_back(cmd.scale_addr + 4 * longint'(cmd.n) - 1);
  end
endfunction

// Measure a job from the memory log: operand reads by address, D writes by address
// on the queue's operand ID, and the status block write
function automatic budget_span_t budget_measure(abx_job job);
  budget_span_t span = '{default: 0};
  longint unsigned low[$];
  longint unsigned high[$];
  int unsigned q = job.queue;
  budget_operand_ranges(job, low, high);

  // Operand reads
  foreach (u_mem.log.reads[i]) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    bit operand = 0;
    foreach (low[r])
    operand |= budget_overlap(low[r], high[r], read.first_byte(), read.last_byte());
    if (operand) begin
      longint unsigned valid = budget_ar_valid(read);
      if (span.reads == 0 || valid < span.first_ar) span.first_ar = valid;
      if (valid > span.last_ar) span.last_ar = valid;
      span.reads++;
    end
  end

  // D writes and the status block
  foreach (u_mem.log.writes[i]) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    longint unsigned last = write.beat_addr(write.len) + write.beat_bytes - 1;
    bit d_write = 0;
    bit status;
    if (!write.aw_done) continue;
    if (write.id == NUM_QUEUES + q)
      foreach (job.d_addr[p])
      d_write |= budget_overlap(job.d_addr[p], job.d_addr[p] + job.d_len[p] - 1, write.addr, last);
    if (d_write) begin
      longint unsigned valid = budget_aw_valid(write);
      if (valid > span.last_aw) span.last_aw = valid;
      if (write.b_done && write.b_cycle > span.last_b) span.last_b = write.b_cycle;
      span.writes++;
    end
    status = write.id == q && write.touches(job.status_addr, job.status_addr + 15);
    if (status && (span.status_issue == 0 || write.issue_cycle() < span.status_issue))
      span.status_issue = write.issue_cycle();
  end
  if (span.reads != 0 && span.last_b > span.first_ar) span.span = span.last_b - span.first_ar;
  return span;
endfunction

function automatic bit [31:0] budget_cycles_used(abx_job job);
  return {job.status[7], job.status[6], job.status[5], job.status[4]};
endfunction

// Judge one returned job against the cycle budget rule. Expected OK or BUDGET comes
// from T of the same run without a budget; cycles used of an OK job from its own T.
function automatic void budget_judge(string what, abx_job job, budget_span_t span,
                                     int unsigned budget, int expected);
  bit [31:0] used = budget_cycles_used(job);
  $display(
      "[%0t] %s: budget %0d, code %h, cycles used %0d, T %0d (%0d operand reads, %0d D writes)",
      $time, what, budget, job.status[0], used, span.span, span.reads, span.writes);
  if (expected >= 0)
    abx_tb_report::check(job.status[0] == 8'(expected), $sformatf(
                         "%s: code %h with budget %0d, the rule expects %h",
                         what,
                         job.status[0],
                         budget,
                         8'(expected)
                         ));

  // An OK job: cycles used from its own span
  if (job.status[0] == ABX_ST_OK) begin
    abx_tb_report::check(span.reads != 0 && span.span != 0, $sformatf(
                         "%s: no span from an operand read to a D write response", what));
    abx_tb_report::check(used >= span.span / 256 && used <= (span.span + 24) / 256, $sformatf(
                         "%s: cycles used %0d, T %0d allows %0d to %0d",
                         what,
                         used,
                         span.span,
                         span.span / 256,
                         (span.span + 24) / 256
                         ));
  end

  // A BUDGET job: the count starts with its first operand read and ends at the budget
  if (job.status[0] == ABX_ST_BUDGET) begin
    longint unsigned earliest = span.first_ar + 256 * longint'(budget) - 16;
    longint unsigned latest = span.first_ar + 256 * longint'(budget) + 16;
    abx_tb_report::check(budget != 0 && used == budget, $sformatf(
                         "%s: BUDGET with budget %0d reports cycles used %0d", what, budget, used));
    abx_tb_report::check(job.used_len == 16, $sformatf(
                         "%s: BUDGET job used len %0d", what, job.used_len));
    if (span.reads == 0) begin
      abx_tb_report::error($sformatf("%s: BUDGET without any operand read", what));
      return;
    end
    abx_tb_report::check(span.status_issue >= earliest, $sformatf(
                         "%s: status written at cycle %0d, the budget of %0d from the first operand AR at %0d cannot run out before %0d",
                         what,
                         span.status_issue,
                         budget,
                         span.first_ar,
                         earliest
                         ));
    abx_tb_report::check(span.last_ar <= latest && span.last_aw <= latest, $sformatf(
                         "%s: operand AR at cycle %0d, D AW at %0d, budget from %0d allows none after %0d",
                         what,
                         span.last_ar,
                         span.last_aw,
                         span.first_ar,
                         latest
                         ));
  end
endfunction

// Write a queue's ring registers from its layout and enable it
task automatic budget_enable(abx_ring_drv ring);
  int unsigned q = ring.geom.queue;
  qwrite(q, ABX_Q_DESC_LO, ring.geom.desc_base[31:0]);
  qwrite(q, ABX_Q_DESC_HI, ring.geom.desc_base[63:32]);
  qwrite(q, ABX_Q_AVAIL_LO, ring.geom.avail_base[31:0]);
  qwrite(q, ABX_Q_AVAIL_HI, ring.geom.avail_base[63:32]);
  qwrite(q, ABX_Q_USED_LO, ring.geom.used_base[31:0]);
  qwrite(q, ABX_Q_USED_HI, ring.geom.used_base[63:32]);
  qwrite(q, ABX_Q_SIZE, ring.geom.size);
  qwrite(q, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
endtask

function automatic abx_job budget_job(budget_shape_t shape, int unsigned budget);
  abx_job job = gemm_job(shape.name, shape.m, shape.n, shape.k, ABX_IN_INT8, shape.out_format);
  job.cmd.activation = shape.activation;
  job.cmd.a_transposed = shape.a_transposed;
  job.cmd.b_transposed = shape.b_transposed;
  job.cmd.bias_enable = shape.bias_enable;
  job.cmd.scale_enable = shape.scale_enable;
  job.cmd.budget = budget;
  place_operands(job);
  return job;
endfunction

// Run a job alone on queue 0 after a block reset. Every run of one shape and seed
// reuses the same host addresses and random stream, so the runs differ only in the
// budget field and a run without a budget gives the T of the others. With at_once
// set, queue 0 is enabled and the job posted right after the reset, before the
// scratchpad is ready.
task automatic budget_run(budget_shape_t shape, int unsigned budget, int unsigned run_seed,
                          bit at_once, longint unsigned heap, output abx_job job,
                          output budget_span_t span);
  abx_ring_drv ring;
  abx_job returned[$];
  bit [31:0] value;
  longint unsigned reset_end;
  longint unsigned ready_at;

  // Block reset, then a fresh environment at the same addresses and seed
  wait_cycles(1);
  reset_all(8);
  reset_end = u_mem.stats.cycle;
  rebuild_env();
  budget_watch_start();
  u_mem.store.heap_next = heap;
  void'($urandom(run_seed));
  ring = rings[0];
  ring.honor_no_notify = 0;

  // Post the job, at once or once the scratchpad is ready
  if (at_once) begin
    ring.prepare(16);
    job = budget_job(shape, budget);
    ring.build(job, shape.d_parts);
    ring.post(job);
    budget_enable(ring);
    axil.read32(16'(ABX_STATUS), value);
    abx_tb_report::check(
        (value & 32'(ABX_STATUS_SPAD_READY)) == 0, $sformatf(
        "%s: SPAD_READY already set when the job was posted, STATUS %h", shape.name, value));
    wait_spad_ready();
    ready_at = u_mem.stats.cycle;
  end else begin
    ring.setup(16);
    wait_spad_ready();
    ready_at = u_mem.stats.cycle;
    job = budget_job(shape, budget);
    ring.build(job, shape.d_parts);
    ring.post(job);
    ring.notify(1);
  end

  // Collect the return, BUDGET allowed, and measure at the ports
  drain_returns(ring, 0, returned, 400_000, ABX_ST_BUDGET);
  if (ring.pending.size() != 0)
    abx_tb_report::error($sformatf(
                         "%s with budget %0d did not return, %s", shape.name, budget, mem_state()));
  wait_block_idle(shape.name);
  monitor.final_check();
  budget_watching = 1'b0;
  span = budget_measure(job);
  $display("[%0t] %s: SPAD_READY seen %0d cycles after the reset, first operand AR after %0d",
           $time, shape.name, ready_at - reset_end,
           span.reads != 0 ? span.first_ar - reset_end : 0);
endtask

// Runs of one shape: none, just above and at or below its T, from one seed. With
// tune set, the D write responses of queue 0 are delayed until T sits 25 cycles
// below a multiple of 256, where a count that starts early or stops late already
// shows in cycles used and in the budget verdict.
task automatic budget_three_runs(budget_shape_t shape, int unsigned run_seed, bit at_once,
                                 longint unsigned heap, bit tune = 0);
  abx_job job;
  budget_span_t reference;
  budget_span_t span;
  int unsigned above;
  int unsigned below;
  int unsigned delay = 0;
  string tag = at_once ? "posted at reset" : "posted when ready";

  // Learn T without a budget
  u_mem.cfg.id_write_delay[NUM_QUEUES] = 0;
  budget_run(shape, 0, run_seed, at_once, heap, job, reference);
  budget_judge($sformatf("%s %s, no budget", shape.name, tag), job, reference, 0, ABX_ST_OK);

  // Move T up to the next value 25 cycles below a multiple of 256
  for (int step = 0; tune && step < 6 && job.status[0] == ABX_ST_OK; step++) begin
    int unsigned add = (256 + 231 - int'(reference.span % 256)) % 256;
    if (add == 0) break;
    delay += add;
    u_mem.cfg.id_write_delay[NUM_QUEUES] = delay;
    budget_run(shape, 0, run_seed, at_once, heap, job, reference);
    budget_judge($sformatf("%s %s, D responses %0d cycles later, no budget", shape.name, tag, delay
                 ), job, reference, 0, ABX_ST_OK);
  end
  if (job.status[0] != ABX_ST_OK || reference.span == 0) begin
    abx_tb_report::error($sformatf("%s %s: no T without a budget", shape.name, tag));
    return;
  end
  if (tune)
    $display(
        "[%0t] %s: T %0d, %0d cycles below a multiple of 256, with D responses %0d cycles later",
        $time,
        shape.name,
        reference.span,
        256 - reference.span % 256,
        delay
    );
  above = int'((reference.span + 24) / 256) + 1;
  below = int'(reference.span / 256);

  // 256 x budget > T + 24 must end OK
  budget_run(shape, above, run_seed, at_once, heap, job, span);
  budget_judge($sformatf("%s %s, budget above T %0d", shape.name, tag, reference.span), job, span,
               above, ABX_ST_OK);
  if (job.status[0] == ABX_ST_OK && span.span != reference.span)
    $display(
        "[%0t] %s %s: T %0d with budget %0d, %0d without",
        $time,
        shape.name,
        tag,
        span.span,
        above,
        reference.span
    );

  // 256 x budget <= T must end BUDGET
  if (below == 0) begin
    abx_tb_report::error(
        $sformatf("%s %s: T %0d is too short for a BUDGET run", shape.name, tag, reference.span));
    return;
  end
  budget_run(shape, below, run_seed, at_once, heap, job, span);
  budget_judge($sformatf("%s %s, budget below T %0d", shape.name, tag, reference.span), job, span,
               below, ABX_ST_BUDGET);
  u_mem.cfg.id_write_delay.delete(NUM_QUEUES);
endtask

// A job posted right after a block reset waits for SPAD_READY; its count starts
// only with its first operand read
task automatic test_top_budget_before_spad_ready();
  budget_shape_t shape = '{
      name: "spad_wait",
      m: 16,
      n: 16,
      k: 32,
      out_format: ABX_OUT_INT32,
      activation: ABX_ACT_NONE,
      d_parts: 1,
      default: 0
  };
  longint unsigned heap;
  int unsigned latency[4];
  abx_job job;
  budget_span_t span;
  build_env();
  dut_memory();
  heap = u_mem.store.heap_next;

  // Posted at reset, then after SPAD_READY, each without, above and below T
  budget_three_runs(shape, seed * 16 + 1, 1, heap);
  budget_three_runs(shape, seed * 16 + 2, 0, heap);

  // Answer reads at once, so the walk ends long before SPAD_READY, and move T to
  // just below a multiple of 256
  shape.name = "spad_wait_fast";
  latency = '{
      u_mem.cfg.read_latency_min,
      u_mem.cfg.read_latency_max,
      u_mem.cfg.write_latency_min,
      u_mem.cfg.write_latency_max
  };
  u_mem.cfg.set_fixed_latency(2);
  u_mem.cfg.write_latency_min = 2;
  u_mem.cfg.write_latency_max = 2;
  budget_three_runs(shape, seed * 16 + 4, 1, heap, 1);
  u_mem.cfg.read_latency_min = latency[0];
  u_mem.cfg.read_latency_max = latency[1];
  u_mem.cfg.write_latency_min = latency[2];
  u_mem.cfg.write_latency_max = latency[3];

  // A job that fails its field check issues no operand read and uses 0 cycles
  shape.name = "spad_wait_k0";
  shape.k = 0;
  budget_run(shape, 1, seed * 16 + 3, 1, heap, job, span);
  expect_model_code(job, ABX_ST_CMD_INVALID, 1);
  $display("[%0t] %s: code %h detail %h, cycles used %0d", $time, shape.name, job.status[0],
           job.status[1], budget_cycles_used(job));
  abx_tb_report::check(job.status[0] == ABX_ST_CMD_INVALID && budget_cycles_used(job
                       ) == 0 && !saw_operand_read(0, 0), $sformatf(
                       "%s: code %h, cycles used %0d, operand read %0d",
                       shape.name,
                       job.status[0],
                       budget_cycles_used(
                           job
                       ),
                       saw_operand_read(
                           0, 0
                       )
                       ));
endtask

// Jobs alone with the read address channel stalled at random
task automatic test_top_budget_ar_backpressure();
  localparam int unsigned R = abx_cfg_pkg::ARRAY_ROWS;
  localparam int unsigned C = abx_cfg_pkg::ARRAY_COLS;
  localparam int unsigned KS = abx_cfg_pkg::K_STEP;
  budget_shape_t shapes[$];
  longint unsigned heap;
  int unsigned latency[2];
  int unsigned count = 6;
  abx_ring_drv ring;
  abx_job returned[$];
  void'($value$plusargs("SHAPES=%d", count));
  build_env();
  dut_memory();
  u_mem.cfg.ar_backpressure = 60;
  latency = '{u_mem.cfg.read_latency_min, u_mem.cfg.read_latency_max};
  heap = u_mem.store.heap_next;

  // Shapes with every operand kind, orientation and a few D splits
  shapes.push_back('{name: "ar_small", m: 16, n: 16, k: 32, out_format: ABX_OUT_INT32,
                   d_parts: 1, default: 0});
  shapes.push_back('{name: "ar_scaled", m: R, n: C, k: 64, out_format: ABX_OUT_INT8,
                   activation: ABX_ACT_RELU, bias_enable: 1, scale_enable: 1, d_parts: 2,
                   default: 0});
  shapes.push_back('{name: "ar_a_transposed", m: 2 * R + 3, n: C + 5, k: 100,
                   out_format: ABX_OUT_INT32, a_transposed: 1, d_parts: 1, default: 0});
  shapes.push_back('{name: "ar_b_transposed_bias", m: R / 2 + 1, n: 3 * C, k: KS,
                   out_format: ABX_OUT_FP32, b_transposed: 1, bias_enable: 1, d_parts: 3,
                   default: 0});
  shapes.push_back('{name: "ar_both_transposed", m: 37, n: 23, k: 150,
                   out_format: ABX_OUT_INT32, a_transposed: 1, b_transposed: 1, d_parts: 2,
                   default: 0});
  shapes.push_back('{name: "ar_scale_only", m: 3 * R, n: 2 * C, k: KS + 17,
                   out_format: ABX_OUT_INT8, scale_enable: 1, d_parts: 1, default: 0});
  while (shapes.size() > count) void'(shapes.pop_back());

  // Each shape alone from a block reset, posted at once and when the scratchpad is
  // ready, without, above and below its T. Every other shape posted at once gets its
  // reads answered at once, so that its walk ends long before SPAD_READY.
  foreach (shapes[i]) begin
    if (i % 2 == 1) u_mem.cfg.set_fixed_latency(2);
    budget_three_runs(shapes[i], seed * 16 + 2 * i + 1, 1, heap, 1);
    u_mem.cfg.read_latency_min = latency[0];
    u_mem.cfg.read_latency_max = latency[1];
    budget_three_runs(shapes[i], seed * 16 + 2 * i + 2, 0, heap, 1);
  end

  // The same shapes one after another without a reset between them
  u_mem.cfg.id_write_delay.delete();
  wait_cycles(1);
  reset_all(8);
  rebuild_env();
  budget_watch_start();
  ring = rings[0];
  ring.honor_no_notify = 0;
  ring.setup(16);
  wait_spad_ready();
  foreach (shapes[i]) begin
    abx_job job;
    budget_span_t span;
    job = budget_job(shapes[i], 0);
    job.name = {shapes[i].name, "_queued"};
    ring.build(job, shapes[i].d_parts);
    ring.post(job);
    ring.notify(1);
    drain_returns(ring, 0, returned, 400_000);
    wait_block_idle(job.name);
    span = budget_measure(job);
    budget_judge({job.name, ", no budget"}, job, span, 0, ABX_ST_OK);
  end
  finish_rings(100_000);
  budget_watching = 1'b0;
endtask
