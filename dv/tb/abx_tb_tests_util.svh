// Helpers shared by the top-level tests

// Register address of a queue page
function automatic bit [15:0] qaddr(int unsigned q, longint unsigned offset);
  return 16'(ABX_PAGE_SIZE * (q + 1) + offset);
endfunction

task automatic qread(int unsigned q, longint unsigned offset, output bit [31:0] value);
  axil.read32(qaddr(q, offset), value);
endtask

task automatic qwrite(int unsigned q, longint unsigned offset, bit [31:0] value);
  axil.write32(qaddr(q, offset), value);
endtask

// Memory-side state, printed when something stops
function automatic string mem_state();
  return $sformatf(
      "memory: %0d reads and %0d writes outstanding, %0d AW waiting for W, %0d W beats early",
      u_mem.outstanding_reads(),
      u_mem.outstanding_writes(),
      u_mem.w_wait.size(),
      u_mem.w_early.size()
  );
endfunction

// Set a queue up again on fresh rings, numbering its jobs from zero for the monitor
task automatic resetup(int unsigned q, int unsigned size);
  if (monitor != null) monitor.update();
  rings[q].setup(size);
  rings[q].posted = 0;
  rings[q].completed = 0;
  rings[q].finished.delete();
endtask

// Poll a queue's STATUS until the masked bits match
task automatic wait_qstatus(int unsigned q, bit [31:0] mask, bit [31:0] want, string what,
                            output bit [31:0] value, input longint unsigned timeout = 200_000);
  longint unsigned start = cycle;
  forever begin
    axil.read32(qaddr(q, ABX_Q_STATUS), value);
    if ((value & mask) == want) return;
    if (cycle - start > timeout) begin
      abx_tb_report::error($sformatf(
                           "queue %0d: %s not reached after %0d cycles, STATUS %h, %s",
                           q,
                           what,
                           timeout,
                           value,
                           mem_state()
                           ));
      return;
    end
    wait_cycles(4);
  end
endtask

// Poll the global STATUS until IDLE
task automatic wait_block_idle(string what, longint unsigned timeout = 300_000);
  bit [31:0] value;
  longint unsigned start = cycle;
  forever begin
    axil.read32(16'(ABX_STATUS), value);
    if ((value & 32'(ABX_STATUS_IDLE)) != 0) return;
    if (cycle - start > timeout) begin
      abx_tb_report::error($sformatf("%s: STATUS.IDLE not set after %0d cycles", what, timeout));
      return;
    end
    wait_cycles(8);
  end
endtask

// Wait until the scratchpad initialization has finished
task automatic wait_spad_ready(longint unsigned timeout = 100_000);
  bit [31:0] value;
  longint unsigned start = cycle;
  do begin
    axil.read32(16'(ABX_STATUS), value);
    if (cycle - start > timeout) begin
      abx_tb_report::error("SPAD_READY not set");
      return;
    end
  end while ((value & 32'(ABX_STATUS_SPAD_READY)) == 0);
endtask

// One error-log entry
typedef struct {
  bit [7:0] code;
  int unsigned queue;
  bit [15:0] head;
  longint unsigned addr;
} log_entry_t;

// Pop every entry of the error log
task automatic read_error_log(ref log_entry_t entries[$]);
  bit [31:0] info;
  bit [31:0] low;
  bit [31:0] high;
  for (int i = 0; i < 64; i++) begin
    axil.read32(16'(ABX_ERR_INFO), info);
    if ((info & 32'(ABX_ERR_INFO_VALID)) == 0) return;
    axil.read32(16'(ABX_ERR_ADDR_LO), low);
    axil.read32(16'(ABX_ERR_ADDR_HI), high);
    entries.push_back('{info[7:0], int'(info[10:8]), info[31:16], {high, low}});
    axil.write32(16'(ABX_ERR_POP), 32'h1);
  end
  abx_tb_report::error("error log does not empty");
endtask

function automatic string log_text(const ref log_entry_t entries[$]);
  string text = "";
  foreach (entries[i])
  text = {
    text,
    $sformatf(
        " [code %h q%0d head %0d addr %h]",
        entries[i].code,
        entries[i].queue,
        entries[i].head,
        entries[i].addr
    )
  };
  return text == "" ? " none" : text;
endfunction

function automatic int find_log(const ref log_entry_t entries[$], input bit [7:0] code,
                                int unsigned queue);
  foreach (entries[i]) if (entries[i].code == code && entries[i].queue == queue) return i;
  return -1;
endfunction

// INT8 job with the given sizes
function automatic abx_job gemm_job(string name, int unsigned m, int unsigned n, int unsigned k,
                                    int unsigned in_format = ABX_IN_INT8,
                                    int unsigned out_format = ABX_OUT_INT32);
  abx_job job = new(name);
  job.cmd.m = m;
  job.cmd.n = n;
  job.cmd.k = k;
  job.cmd.in_format = in_format;
  job.cmd.out_format = out_format;
  return job;
endfunction

// Bytes of a stored matrix in the job's element format
function automatic longint unsigned stored_bytes(abx_cmd cmd, int unsigned rows, int unsigned ld);
  return cmd.matrix_bytes(rows, ld);
endfunction

// Bytes of the MXFP4 scale region that follows an operand
function automatic longint unsigned mx_scale_bytes(abx_cmd cmd, bit is_b);
  int unsigned blocks = (cmd.k + 31) / 32;
  if (!is_b)
    return cmd.a_transposed ? longint'(blocks) * cmd.lda : longint'(cmd.m) * ((cmd.lda + 31) / 32);
  return cmd.b_transposed ? longint'(cmd.n) * ((cmd.ldb + 31) / 32) : longint'(blocks) * cmd.ldb;
endfunction

// Address of an element of a stored matrix, and its nibble for four-bit formats
function automatic void element_place(abx_cmd cmd, longint unsigned base, int unsigned ld,
                                      int unsigned row, int unsigned column,
                                      output longint unsigned addr, output bit high);
  longint unsigned index = longint'(row) * ld + column;
  if (cmd.element_bits() == 8) begin
    addr = base + index;
    high = 0;
  end else begin
    addr = base + index / 2;
    high = column % 2;
  end
endfunction

function automatic void put_element(abx_cmd cmd, longint unsigned base, int unsigned ld,
                                    int unsigned row, int unsigned column, bit [7:0] code);
  longint unsigned addr;
  bit high;
  element_place(cmd, base, ld, row, column, addr, high);
  if (cmd.element_bits() == 8) u_mem.store.write8(addr, code);
  else begin
    bit [7:0] value = u_mem.store.read8(addr);
    if (high) value[7:4] = code[3:0];
    else value[3:0] = code[3:0];
    u_mem.store.write8(addr, value);
  end
endfunction

// A[m][k] and B[k][n] in their stored orientation
function automatic void put_a(abx_cmd cmd, int unsigned m, int unsigned k, bit [7:0] code);
  if (cmd.a_transposed) put_element(cmd, cmd.a_addr, cmd.lda, k, m, code);
  else put_element(cmd, cmd.a_addr, cmd.lda, m, k, code);
endfunction

function automatic void put_b(abx_cmd cmd, int unsigned k, int unsigned n, bit [7:0] code);
  if (cmd.b_transposed) put_element(cmd, cmd.b_addr, cmd.ldb, n, k, code);
  else put_element(cmd, cmd.b_addr, cmd.ldb, k, n, code);
endfunction

// Scale byte addresses of an MXFP4 operand
function automatic longint unsigned mx_scale_addr(abx_cmd cmd, bit is_b, int unsigned outer,
                                                  int unsigned block);
  if (!is_b) begin
    longint unsigned base = cmd.a_addr + longint'(cmd.a_rows()) * cmd.lda / 2;
    if (cmd.a_transposed) return base + longint'(block) * cmd.lda + outer;
    return base + longint'(outer) * ((cmd.lda + 31) / 32) + block;
  end else begin
    longint unsigned base = cmd.b_addr + longint'(cmd.b_rows()) * cmd.ldb / 2;
    if (cmd.b_transposed) return base + longint'(outer) * ((cmd.ldb + 31) / 32) + block;
    return base + longint'(block) * cmd.ldb + outer;
  end
endfunction

// Random E4M3 code that is not NaN, exponent limited to keep sums in range
function automatic bit [7:0] random_e4m3(int unsigned max_exponent = 15);
  bit [7:0] code;
  code[7]   = 1'($urandom);
  code[6:3] = 4'($urandom % (max_exponent + 1));
  code[2:0] = 3'($urandom);
  if (code[6:0] == 7'h7F) code[2:0] = 3'd6;
  return code;
endfunction

// Place operands inside random bytes, at unaligned addresses, with pad columns
function automatic void place_operands(abx_job job, int unsigned lda_pad = 0,
                                       int unsigned ldb_pad = 0);
  abx_cmd cmd = job.cmd;
  bit four_bit = cmd.element_bits() == 4;
  cmd.lda = cmd.a_row_extent() + lda_pad;
  cmd.ldb = cmd.b_row_extent() + ldb_pad;
  if (four_bit) begin
    cmd.lda += cmd.lda % 2;
    cmd.ldb += cmd.ldb % 2;
  end
  for (int operand = 0; operand < 2; operand++) begin
    int unsigned rows = operand == 0 ? cmd.a_rows() : cmd.b_rows();
    int unsigned ld = operand == 0 ? cmd.lda : cmd.ldb;
    longint unsigned bytes = stored_bytes(cmd, rows, ld);
    longint unsigned scales = 0;
    longint unsigned lead = 1 + $urandom % 95;
    longint unsigned base;
    if (cmd.in_format == ABX_IN_MXFP4) begin
      if (operand == 0) scales = mx_scale_bytes(cmd, 0);
      else scales = mx_scale_bytes(cmd, 1);
    end
    base = u_mem.store.alloc(lead + bytes + scales + 96, 64);
    u_mem.store.fill_random(base, int'(lead + bytes + scales + 96));
    if (operand == 0) cmd.a_addr = base + lead;
    else cmd.b_addr = base + lead;
  end

  // Elements inside the matrices are finite for E4M3, padding stays random
  if (cmd.in_format == ABX_IN_E4M3) begin
    for (int unsigned m = 0; m < cmd.m; m++)
    for (int unsigned k = 0; k < cmd.k; k++) put_a(cmd, m, k, random_e4m3());
    for (int unsigned k = 0; k < cmd.k; k++)
    for (int unsigned n = 0; n < cmd.n; n++) put_b(cmd, k, n, random_e4m3());
  end

  // Block scales in a moderate range, the unused pitch bytes random
  if (cmd.in_format == ABX_IN_MXFP4) begin
    int unsigned blocks = (cmd.k + 31) / 32;
    int unsigned same_scale;
    // A single scale value everywhere, for locating scale addressing faults
    if ($value$plusargs("MX_SCALE=%d", same_scale)) begin
      u_mem.store.fill_value(cmd.a_addr + stored_bytes(cmd, cmd.a_rows(), cmd.lda),
                             int'(mx_scale_bytes(cmd, 0)), 8'(same_scale));
      u_mem.store.fill_value(cmd.b_addr + stored_bytes(cmd, cmd.b_rows(), cmd.ldb),
                             int'(mx_scale_bytes(cmd, 1)), 8'(same_scale));
      blocks = 0;
    end
    for (int unsigned b = 0; b < blocks; b++) begin
      for (int unsigned m = 0; m < cmd.m; m++)
      u_mem.store.write8(mx_scale_addr(cmd, 0, m, b), 8'(118 + $urandom % 18));
      for (int unsigned n = 0; n < cmd.n; n++)
      u_mem.store.write8(mx_scale_addr(cmd, 1, n, b), 8'(118 + $urandom % 18));
    end
  end
endfunction

// Replace the D descriptors by parts holding the given rows, with slack tails
function automatic void split_d(abx_job job, int unsigned rows[$], bit slack = 1);
  abx_cmd cmd = job.cmd;
  abx_desc command = job.chain[0];
  abx_desc status = job.chain[job.chain.size()-1];
  longint unsigned width = cmd.d_row_bytes();
  longint unsigned pitch = cmd.d_stride();
  int unsigned first = 0;
  job.chain.delete();
  job.chain.push_back(command);
  job.d_addr.delete();
  job.d_len.delete();
  job.d_first_row.delete();
  foreach (rows[p]) begin
    longint unsigned len = longint'(rows[p] - 1) * pitch + width;
    longint unsigned addr;
    abx_desc desc;
    if (slack) len += $urandom % pitch;
    addr = u_mem.store.alloc(len + 64, 1 << ($urandom % 7));
    u_mem.store.fill_value(addr, int'(len), job.canary);
    desc = new(addr, int'(len), ABX_DESC_F_WRITE);
    job.chain.push_back(desc);
    job.d_addr.push_back(addr);
    job.d_len.push_back(len);
    job.d_first_row.push_back(first);
    first += rows[p];
  end
  job.chain.push_back(status);
endfunction

// Split M rows into parts of random size
function automatic void random_rows(int unsigned m, int unsigned parts, ref int unsigned rows[$]);
  int unsigned left = m;
  rows.delete();
  if (parts > m) parts = m;
  for (int unsigned p = 0; p < parts; p++) begin
    int unsigned room = left - (parts - p - 1);
    int unsigned take = (p == parts - 1) ? left : 1 + $urandom % room;
    rows.push_back(take);
    left -= take;
  end
endfunction

// Publish a chain written by the test, with the head index it chose
function automatic void publish(abx_ring_drv ring, abx_job job);
  job.queue = ring.geom.queue;
  if (ring.scoreboard != null) ring.scoreboard.predict(job, ring.geom);
  job.avail_index = ring.avail_idx;
  job.seq = ring.posted;
  job.post_cycle = ring.clock.cycle;
  ring.mem.write16(ring.geom.avail_slot_addr(ring.avail_idx), 16'(job.head));
  ring.avail_idx++;
  ring.mem.write16(ring.geom.avail_idx_addr(), ring.avail_idx);
  ring.posted++;
  ring.pending.push_back(job);
  if (ring.monitor != null) ring.monitor.job_posted(job, ring.geom);
  if (ring.verbose)
    abx_tb_report::info(
        $sformatf(
        "posted %s, model expects code %0h len %0d", job.describe(), job.exp_code, job.exp_used_len
        ));
endfunction

// Take n free descriptor slots of a queue
function automatic void take_slots(abx_ring_drv ring, int unsigned count,
                                   ref int unsigned slots[$]);
  slots.delete();
  for (int unsigned i = 0; i < count; i++) slots.push_back(ring.take_desc());
endfunction

// Post a job and ring its doorbell
task automatic post_and_ring(int unsigned q, abx_job job, int unsigned d_parts = 1,
                             bit indirect = 0);
  rings[q].build(job, d_parts, indirect);
  rings[q].post_when_free(job);
  rings[q].notify();
endtask

// Check that the model expects the code the test meant to provoke
function automatic void expect_model_code(abx_job job, int code, int detail = -1);
  if (!job.predicted) return;
  if (job.exp_code != code || (detail >= 0 && job.exp_status[1] != 8'(detail)))
    abx_tb_report::error($sformatf(
                         "%s: the model predicts code %0h detail %0d, the case is %0h detail %0d",
                         job.describe(),
                         job.exp_code,
                         job.exp_status[1],
                         code,
                         detail
                         ));
endfunction

// Collect returns that may be aborts: OK jobs get the full check, the others a status check
function automatic int unsigned collect_returns(abx_ring_drv ring, bit allow_abort,
                                                ref abx_job returned[$], input int other_code = -1);
  bit [15:0] used_idx = ring.mem.read16(ring.geom.used_idx_addr());
  int unsigned count = 0;
  if (ring.monitor != null) ring.monitor.update();
  while (ring.used_seen != used_idx) begin
    longint unsigned elem = ring.geom.used_elem_addr(ring.used_seen);
    abx_job job;
    if (ring.pending.size() == 0) begin
      abx_tb_report::error(
          $sformatf("queue %0d used.idx %0d passes the posted jobs", ring.geom.queue, used_idx));
      ring.used_seen = used_idx;
      break;
    end
    job = ring.pending.pop_front();
    job.used_id = ring.mem.read32(elem);
    job.used_len = ring.mem.read32(elem + 4);
    job.used_cycle = ring.clock.cycle;
    for (int i = 0; i < 16; i++) job.status[i] = ring.mem.read8(job.status_addr + i);
    job.done = 1;
    if (job.used_id != job.head)
      abx_tb_report::error($sformatf(
                           "queue %0d used element %0d names head %0d, expected %s",
                           ring.geom.queue,
                           ring.used_seen,
                           job.used_id,
                           job.describe()
                           ));
    foreach (job.desc_index[i]) begin
      ring.desc_busy[job.desc_index[i]] = 0;
      ring.desc_free++;
    end
    if (job.exp_status_valid && (allow_abort && job.status[0] == ABX_ST_ABORTED ||
                                 other_code >= 0 && job.status[0] == 8'(other_code))) begin
      bit [63:0] address = '0;
      for (int i = 0; i < 8; i++) address[i*8+:8] = job.status[8+i];
      ring.scoreboard.checked++;
      abx_tb_report::check(job.used_len == 16, $sformatf(
                           "%s aborted with used len %0d", job.describe(), job.used_len));
      abx_tb_report::check(
          job.status[1] == 0 && job.status[3] == 0 && address == 0, $sformatf(
          "%s aborted with detail %h address %h", job.describe(), job.status[1], address));
    end else if (allow_abort && job.used_len == 0 && job.status[0] == job.canary &&
                 job.status[15] == job.canary) begin
      // Aborted before its walk found the status buffer: no status, D unspecified
      ring.scoreboard.checked++;
    end else begin
      if (allow_abort && job.exp_code > 0 && job.status[0] == 0)
        abx_tb_report::error(
            $sformatf(
            "%s returned OK where the model expects code %0h", job.describe(), job.exp_code));
      ring.scoreboard.check(job, ring.geom);
    end
    if (ring.monitor != null) ring.monitor.job_returned(job);
    ring.finished.push_back(job);
    returned.push_back(job);
    ring.completed++;
    count++;
    ring.used_seen++;
  end
  return count;
endfunction

// Wait for every posted job of a queue, aborts allowed
task automatic drain_returns(abx_ring_drv ring, bit allow_abort, ref abx_job returned[$],
                             input longint unsigned timeout = 1_000_000, input int other_code = -1);
  longint unsigned start = cycle;
  void'(collect_returns(ring, allow_abort, returned, other_code));
  while (ring.pending.size() > 0) begin
    wait_cycles(16);
    void'(collect_returns(ring, allow_abort, returned, other_code));
    if (cycle - start > timeout) begin
      abx_tb_report::error($sformatf(
                           "queue %0d: %0d jobs not returned after %0d cycles",
                           ring.geom.queue,
                           ring.pending.size(),
                           timeout
                           ));
      return;
    end
  end
endtask

// First operand or D transaction of a queue logged after a point
function automatic bit saw_operand_read(int unsigned q, int unsigned from);
  for (int unsigned i = from; i < u_mem.log.reads.size(); i++)
  if (u_mem.log.reads[i].id == NUM_QUEUES + q) return 1;
  return 0;
endfunction

task automatic wait_operand_read(int unsigned q, int unsigned from, longint unsigned timeout,
                                 output bit seen);
  longint unsigned start = cycle;
  int unsigned cursor = from;
  seen = 0;
  while (!seen && cycle - start < timeout) begin
    for (; cursor < u_mem.log.reads.size(); cursor++)
    if (u_mem.log.reads[cursor].id == NUM_QUEUES + q) seen = 1;
    if (!seen) @(posedge clk);
  end
endtask

task automatic wait_d_write(int unsigned q, int unsigned from, int unsigned count,
                            longint unsigned timeout, output bit seen);
  longint unsigned start = cycle;
  int unsigned cursor = from;
  int unsigned found = 0;
  seen = 0;
  while (found < count && cycle - start < timeout) begin
    for (; cursor < u_mem.log.writes.size(); cursor++)
    if (u_mem.log.writes[cursor].id == NUM_QUEUES + q) found++;
    if (found < count) @(posedge clk);
  end
  seen = found >= count;
endtask

// Count transactions of a queue's ring ID issued at or after a cycle
function automatic int unsigned ring_traffic_since(int unsigned q, longint unsigned since);
  int unsigned count = 0;
  foreach (u_mem.log.reads[i])
  if (u_mem.log.reads[i].user == q && u_mem.log.reads[i].ar_cycle >= since) count++;
  foreach (u_mem.log.writes[i])
  if (u_mem.log.writes[i].user == q && u_mem.log.writes[i].aw_done &&
      u_mem.log.writes[i].aw_cycle >= since)
    count++;
  return count;
endfunction

// Lay out a queue's rings at given addresses and enable it
task automatic setup_queue_at(int unsigned q, int unsigned size, longint unsigned used_base,
                              bit enable = 1);
  abx_ring_drv ring = rings[q];
  ring.prepare(size);
  ring.geom.used_base = used_base;
  u_mem.store.fill_value(used_base, 4 + 8 * size, 8'h00);
  for (int unsigned i = 0; i < size; i++) u_mem.store.write32(ring.geom.used_elem_addr(i), '1);
  if (ring.scoreboard != null) ring.scoreboard.queue_setup(ring.geom);
  if (ring.monitor != null) ring.monitor.queue_setup(ring.geom);
  qwrite(q, ABX_Q_DESC_LO, ring.geom.desc_base[31:0]);
  qwrite(q, ABX_Q_DESC_HI, ring.geom.desc_base[63:32]);
  qwrite(q, ABX_Q_AVAIL_LO, ring.geom.avail_base[31:0]);
  qwrite(q, ABX_Q_AVAIL_HI, ring.geom.avail_base[63:32]);
  qwrite(q, ABX_Q_USED_LO, ring.geom.used_base[31:0]);
  qwrite(q, ABX_Q_USED_HI, ring.geom.used_base[63:32]);
  qwrite(q, ABX_Q_SIZE, size);
  if (enable) qwrite(q, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
endtask

// Start a fresh environment after a block reset
function automatic void rebuild_env();
  u_mem.log.clear();
  build_env();
  dut_memory();
endfunction

// Run one small job on each listed queue and check it
task automatic smoke_jobs(int unsigned queues[$], string tag);
  foreach (queues[i]) begin
    abx_job job = gemm_job(
        $sformatf(
            "%s_q%0d", tag, queues[i]
        ),
        5 + $urandom % 12,
        3 + $urandom % 20,
        1 + $urandom % 40
    );
    post_and_ring(queues[i], job);
  end
endtask
