// Memory port limits under slow memory

// Peaks of outstanding transactions, in total and by ID, sampled every cycle
typedef struct {
  int unsigned reads;
  int unsigned writes;
  int unsigned reads_by_id[16];
  int unsigned writes_by_id[16];
  longint unsigned reads_cycle;
  longint unsigned writes_cycle;
  int unsigned reads_at_peak[16];
  int unsigned writes_at_peak[16];
  longint unsigned reads_at_limit;
  longint unsigned writes_at_limit;
  int unsigned ids_seen;
} port_peaks_t;

localparam int unsigned MAX_PORT_READS = 64;
localparam int unsigned MAX_PORT_WRITES = 32;

bit port_watch_active;
port_peaks_t port_peaks;

// Count outstanding reads and writes as the memory model holds them, from the
// address handshake to RLAST or to the B handshake
task automatic watch_port();
  bit id_seen[16];
  port_peaks = '{default: 0};
  port_watch_active = 1;
  while (port_watch_active) begin
    int unsigned reads = 0;
    int unsigned writes = 0;
    int unsigned by_id_writes[16];
    int unsigned by_id_reads [16];
    @(negedge clk);
    by_id_writes = '{default: 0};
    for (int id = 0; id < 16; id++) begin
      int unsigned open_reads = u_mem.r_pending[id].size();
      by_id_reads[id] = open_reads;
      reads += open_reads;
      by_id_writes[id] += u_mem.b_pending[id].size();
      if (open_reads > port_peaks.reads_by_id[id]) port_peaks.reads_by_id[id] = open_reads;
      if (open_reads != 0) id_seen[id] = 1;
    end
    foreach (u_mem.w_wait[i]) by_id_writes[u_mem.w_wait[i].id]++;
    for (int id = 0; id < 16; id++) begin
      writes += by_id_writes[id];
      if (by_id_writes[id] > port_peaks.writes_by_id[id])
        port_peaks.writes_by_id[id] = by_id_writes[id];
      if (by_id_writes[id] != 0) id_seen[id] = 1;
    end
    if (reads > port_peaks.reads) begin
      port_peaks.reads = reads;
      port_peaks.reads_cycle = cycle;
      port_peaks.reads_at_peak = by_id_reads;
    end
    if (writes > port_peaks.writes) begin
      port_peaks.writes = writes;
      port_peaks.writes_cycle = cycle;
      port_peaks.writes_at_peak = by_id_writes;
    end
    if (reads == MAX_PORT_READS) port_peaks.reads_at_limit++;
    if (writes == MAX_PORT_WRITES) port_peaks.writes_at_limit++;
  end
  foreach (id_seen[id]) if (id_seen[id]) port_peaks.ids_seen++;
endtask

function automatic string peaks_text();
  string text = $sformatf(
      "peak %0d reads at cycle %0d, %0d writes at cycle %0d; by ID r/w:",
      port_peaks.reads,
      port_peaks.reads_cycle,
      port_peaks.writes,
      port_peaks.writes_cycle
  );
  for (int id = 0; id < 2 * NUM_QUEUES; id++)
  text = {
    text, $sformatf(" %0d:%0d/%0d", id, port_peaks.reads_by_id[id], port_peaks.writes_by_id[id])
  };
  text = {text, "; at the read peak:"};
  for (int id = 0; id < 2 * NUM_QUEUES; id++)
  text = {text, $sformatf(" %0d", port_peaks.reads_at_peak[id])};
  text = {text, "; at the write peak:"};
  for (int id = 0; id < 2 * NUM_QUEUES; id++)
  text = {text, $sformatf(" %0d", port_peaks.writes_at_peak[id])};
  text = {
    text,
    $sformatf(
        "; %0d cycles at %0d reads, %0d cycles at %0d writes",
        port_peaks.reads_at_limit,
        MAX_PORT_READS,
        port_peaks.writes_at_limit,
        MAX_PORT_WRITES
    )
  };
  return text;
endfunction

// Every request carries the ID of its queue from the ID table
function automatic void check_port_ids();
  int unsigned bad = 0;
  string first = "";
  foreach (u_mem.log.reads[i]) begin
    abx_axi_rlog read = u_mem.log.reads[i];
    if (read.id != read.user && read.id != NUM_QUEUES + read.user) begin
      if (bad == 0) first = $sformatf("AR id %0d for queue %0d", read.id, read.user);
      bad++;
    end
  end
  foreach (u_mem.log.writes[i]) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    if (write.aw_done && write.id != write.user && write.id != NUM_QUEUES + write.user) begin
      if (bad == 0) first = $sformatf("AW id %0d for queue %0d", write.id, write.user);
      bad++;
    end
  end
  abx_tb_report::check(bad == 0, $sformatf("%0d requests off the ID table, first %s", bad, first));
  $display("[%0t] %0d IDs in use", $time, port_peaks.ids_seen);
endfunction

// Job whose operand rows each take their own bursts, because the pitch leaves a gap
function automatic abx_job padded_job(string name, int unsigned m, int unsigned n, int unsigned k,
                                      bit a_transposed, bit b_transposed);
  abx_job job = gemm_job(name, m, n, k);
  job.cmd.a_transposed = a_transposed;
  job.cmd.b_transposed = b_transposed;
  place_operands(job, 2 * BEAT_BYTES + 8, 2 * BEAT_BYTES + 8);
  return job;
endfunction

// Job whose D rows each take their own burst, spread over several descriptors
task automatic post_store_job(int unsigned q, string name, int unsigned m, int unsigned n,
                              int unsigned k, int unsigned parts);
  abx_job job = gemm_job(name, m, n, k);
  job.cmd.ldd = n + 2 * BEAT_BYTES / 4 + 3;
  post_and_ring(q, job, parts);
endtask

// Check the peaks against the limits, which the test must also reach
function automatic void check_port_limits(int unsigned jobs, bit want_reads, bit want_writes);
  $display("[%0t] %0d jobs: %s", $time, jobs, peaks_text());
  abx_tb_report::check(port_peaks.reads <= MAX_PORT_READS && port_peaks.writes <= MAX_PORT_WRITES,
                       $sformatf(
                       "%0d reads and %0d writes outstanding against %0d and %0d",
                       port_peaks.reads,
                       port_peaks.writes,
                       MAX_PORT_READS,
                       MAX_PORT_WRITES
                       ));
  if (want_reads)
    abx_tb_report::check(port_peaks.reads == MAX_PORT_READS, $sformatf(
                         "reads peak at %0d, the port allows %0d", port_peaks.reads, MAX_PORT_READS
                         ));
  if (want_writes)
    abx_tb_report::check(
        port_peaks.writes == MAX_PORT_WRITES, $sformatf(
        "writes peak at %0d, the port allows %0d", port_peaks.writes, MAX_PORT_WRITES));
  check_port_ids();
  abx_tb_report::check(scoreboard.checked == jobs, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, jobs));
endfunction

// Two queues load long operand panels behind slow reads, each row its own burst.
// Once their reads fill the port, small jobs arrive on the other queues, so that
// avail.idx, ring entry and chain reads meet the operand reads.
task automatic test_top_port_read_limit();
  int unsigned jobs = 0;
  int unsigned latency = 2000;
  int unsigned heavy_queues = 2;
  int unsigned k_steps = 4;
  int unsigned per_queue = 3;
  int unsigned wave_at = MAX_PORT_READS - 8;
  bit waved = 0;
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = latency;
  u_mem.cfg.read_latency_max = latency + latency / 5;
  fork
    watch_port();
  join_none
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(64);

  // Start the long loads
  for (int q = 0; q < heavy_queues; q++) begin
    post_and_ring(q, padded_job(
                  $sformatf(
                      "long_load_q%0d", q
                  ),
                  abx_cfg_pkg::SUPER_M,
                  abx_cfg_pkg::SUPER_N,
                  k_steps * abx_cfg_pkg::K_STEP,
                  1,
                  q % 2
                  ));
    jobs++;
  end

  // Wait for the operand reads to fill the port, then post the small jobs
  begin
    longint unsigned start = cycle;
    while (u_mem.outstanding_reads() < wave_at && cycle - start < 1_000_000) @(posedge clk);
    waved = u_mem.outstanding_reads() >= wave_at;
    $display("[%0t] %0d reads outstanding, posting %0d jobs on each other queue", $time,
             u_mem.outstanding_reads(), per_queue);
  end
  for (int q = heavy_queues; q < NUM_QUEUES; q++) begin
    for (int j = 0; j < per_queue; j++) begin
      abx_job job = gemm_job(
          $sformatf("walk_q%0d_%0d", q, j), 1 + $urandom % 12, 1 + $urandom % 12, 1 + $urandom % 24
      );
      rings[q].build(job);
      rings[q].post(job);
      jobs++;
    end
    rings[q].notify();
  end
  finish_rings(4_000_000);
  port_watch_active = 0;
  wait_cycles(2);
  abx_tb_report::check(waved, $sformatf("operand reads never reached %0d outstanding", wave_at));
  check_port_limits(jobs, 1, 0);
endtask

// Jobs of every queue store D rows that each take their own burst, behind slow
// write responses, while completions of earlier jobs take their own credits. Short
// stores come first, so that every queue completes a job about once a response
// time, then longer ones.
task automatic test_top_port_write_limit();
  int unsigned jobs = 0;
  int unsigned latency = 1500;
  int unsigned rows[2] = '{8, 16};
  int unsigned per_queue[2] = '{12, 6};
  build_env();
  dut_memory();
  u_mem.cfg.write_latency_min = latency;
  u_mem.cfg.write_latency_max = latency + latency / 5;
  fork
    watch_port();
  join_none
  for (int q = 0; q < NUM_QUEUES; q++) rings[q].setup(256);
  foreach (rows[phase]) begin
    for (int j = 0; j < per_queue[phase]; j++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        post_store_job(q, $sformatf("store_%0d_q%0d_%0d", rows[phase], q, j), rows[phase], 64, 16,
                       ABX_CHAIN_MAX_DBUF);
        jobs++;
      end
    end
    finish_rings(4_000_000);
    $display("[%0t] %0d-row stores done, %0d writes at most so far, %0d cycles at %0d", $time,
             rows[phase], port_peaks.writes, port_peaks.writes_at_limit, MAX_PORT_WRITES);
  end
  port_watch_active = 0;
  wait_cycles(2);
  check_port_limits(jobs, 0, 1);
endtask

// Job of one super-tile for the writeback upsets, every row block in the tile buffer
function automatic abx_job writeback_job(string name);
  abx_job job = gemm_job(
      name,
      abx_cfg_pkg::SUPER_M - $urandom % 4,
      abx_cfg_pkg::SUPER_N - $urandom % 4,
      40 + $urandom % 24
  );
  job.cmd.a_transposed = $urandom % 2;
  job.cmd.b_transposed = $urandom % 2;
  place_operands(job, $urandom % 4 * 2, $urandom % 4 * 2);
  return job;
endfunction

// One upset into a tile-buffer entry after its row passed the checksum and before
// it was written back: only that job fails, with CHECKSUM detail 2 and no retry.
// The upset time sweeps the store of a super-tile, and an upset that lands
// elsewhere must still leave an exact result or a detected failure.
task automatic test_top_tile_parity_writeback();
  int unsigned attempts = 120;
  int unsigned hits = 0;
  int unsigned exact = 0;
  int unsigned retried = 0;
  int found[$];
  string fragment = "buf_r";
  longint unsigned first_store;
  longint unsigned store_span;
  void'($value$plusargs("ATTEMPTS=%d", attempts));
  void'($value$plusargs("TARGET=%s", fragment));
  build_env();
  dut_memory();
  if (!fault_setup()) return;
  fault_find(fragment, found);
  if (found.size() == 0) begin
    abx_tb_report::error($sformatf("no register matches %s", fragment));
    return;
  end
  $display("[%0t] %0d registers match %s, first %s", $time, found.size(), fragment, flop_name(
           found[0]));

  // Time the store of an upset-free job, from its first operand read
  begin
    abx_job job;
    abx_job returned[$];
    bit seen;
    int unsigned reads_from;
    int unsigned writes_from;
    longint unsigned start;
    longint unsigned last = 0;
    fresh_block();
    job = writeback_job("timing");
    reads_from = u_mem.log.reads.size();
    writes_from = u_mem.log.writes.size();
    rings[0].build(job);
    rings[0].post(job);
    rings[0].notify();
    wait_operand_read(0, reads_from, 200_000, seen);
    start = cycle;
    drain_returns(rings[0], 0, returned, 400_000);
    first_store = 0;
    for (int unsigned i = writes_from; i < u_mem.log.writes.size(); i++) begin
      abx_axi_wlog write = u_mem.log.writes[i];
      if (write.id != NUM_QUEUES || write.aw_cycle < start) continue;
      if (first_store == 0 || write.aw_cycle - start < first_store)
        first_store = write.aw_cycle - start;
      if (write.aw_cycle - start > last) last = write.aw_cycle - start;
    end
    if (!seen || first_store == 0) begin
      abx_tb_report::error("the timing job read no operand or wrote no D");
      return;
    end
    store_span = last - first_store + 64;
    $display("[%0t] D stores from cycle %0d to %0d after the first operand read", $time,
             first_store, last);
  end

  for (int unsigned a = 0; a < attempts && hits == 0; a++) begin
    int flop = found[$urandom%found.size()];
    int bit_index = $urandom % flop_width(flop);
    longint unsigned offset;
    abx_job job;
    abx_job returned[$];
    bit seen;
    int unsigned from;
    bit [31:0] retries;

    // Sweep the upset over the store, starting a little before the first D write
    offset = first_store - first_store / 8 + (longint'(a) * store_span / attempts) % store_span;
    fresh_block();
    rings[1].setup(16);
    job  = writeback_job($sformatf("writeback_%0d", a));
    from = u_mem.log.reads.size();
    rings[0].build(job);
    rings[0].post(job);
    rings[0].notify();
    wait_operand_read(0, from, 200_000, seen);
    wait_cycles(int'(offset));
    upset(flop, bit_index);
    wait_single(job, 400_000, seen);
    if (!seen) begin
      abx_tb_report::error($sformatf(
                           "%s never returned after an upset of %s bit %0d at cycle %0d",
                           job.name,
                           flop_name(
                               flop
                           ),
                           bit_index,
                           offset
                           ));
      return;
    end
    $display("[%0t] attempt %0d: %s bit %0d at cycle %0d, code %h detail %h retries %0d", $time, a,
             flop_name(flop), bit_index, offset, job.status[0], job.status[1], job.status[2]);

    // Upsets elsewhere leave an exact result, after a retry or without one
    if (job.status[0] == ABX_ST_OK) begin
      bit charged;
      scoreboard.expect_no_retry = 0;
      drain_returns(rings[0], 0, returned, 1_000);
      check_upset_ok(job, charged);
      if (charged) retried++;
      else exact++;
      if (abx_tb_report::errors != 0) return;
      continue;
    end
    if (job.status[0] == ABX_ST_CHECKSUM && job.status[1] == ABX_CSUM_RETRY_MISMATCH) begin
      // A bit that a pass and its retry both read; detected, not the case aimed at
      abx_tb_report::check(job.status[2] == 1, $sformatf(
                           "%s: status retry count %0d, expected 1", job.name, job.status[2]));
      rings[0].used_seen++;
      rings[0].pending.delete();
      check_reliability(job, 2, 1, ABX_ST_CHECKSUM);
      if (abx_tb_report::errors != 0) return;
      continue;
    end
    hits++;
    abx_tb_report::check(
        job.status[0] == ABX_ST_CHECKSUM && job.status[1] == ABX_CSUM_WRITEBACK_PARITY, $sformatf(
        "%s: status %h detail %h after one tile-buffer upset, expected OK or CHECKSUM",
        job.name,
        job.status[0],
        job.status[1]
        ));
    begin
      bit [63:0] address = '0;
      int unsigned used_len = u_mem.store.read32(
          rings[0].geom.used_elem_addr(rings[0].used_seen) + 4
      );
      log_entry_t entries[$];
      for (int i = 0; i < 8; i++) address[i*8+:8] = job.status[8+i];
      abx_tb_report::check(job.status[2] == 0 && job.status[3] == 0 && address == 0, $sformatf(
                           "%s: retries %0d, byte 3 %h, address %h after a writeback parity error",
                           job.name,
                           job.status[2],
                           job.status[3],
                           address
                           ));
      abx_tb_report::check(used_len == 16, $sformatf(
                           "%s: used len %0d, expected 16", job.name, used_len));
      axil.read32(16'(ABX_TILE_RETRY), retries);
      abx_tb_report::check(retries == 0, $sformatf(
                           "%s: TILE_RETRY %0d for a parity error at writeback", job.name, retries
                           ));
      for (int poll = 0; poll < 40 && entries.size() == 0; poll++) begin
        read_error_log(entries);
        if (entries.size() == 0) wait_cycles(25);
      end
      abx_tb_report::check(
          entries.size() == 1 && entries[0].code == 8'(ABX_ST_CHECKSUM) && entries[0].queue == 0 &&
          entries[0].head == 16'(job.head),
          $sformatf(
          "%s: error log holds%s, expected one CHECKSUM entry for head %0d",
          job.name,
          log_text(
              entries
          ),
          job.head
          ));
    end
    rings[0].used_seen++;
    rings[0].pending.delete();

    // The same queue and another queue go on with exact results
    scoreboard.expect_no_retry = 1;
    post_and_ring(0, writeback_job($sformatf("after_%0d", a)));
    post_and_ring(1, writeback_job($sformatf("other_%0d", a)));
    drain_returns(rings[0], 0, returned, 400_000);
    drain_returns(rings[1], 0, returned, 400_000);
  end
  $display("[%0t] %0d exact without retry, %0d exact after a retry, %0d writeback parity failures",
           $time, exact, retried, hits);
  abx_tb_report::check(
      hits > 0, $sformatf(
      "no upset of %s in %0d attempts failed a job at writeback", fragment, attempts));
endtask
