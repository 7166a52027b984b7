// Ring checker self test

localparam int unsigned ENGINE_EARLY_USED_IDX = 1;
localparam int unsigned ENGINE_ENTRY_FIRST = 2;
localparam int unsigned ENGINE_NO_REREAD = 4;
localparam int unsigned ENGINE_CORRUPT_D = 8;
localparam int unsigned ENGINE_STRAY = 16;
localparam int unsigned ENGINE_JOIN_D = 32;
localparam int unsigned ENGINE_GAP_D = 64;
localparam int unsigned ENGINE_STALE_ENTRY = 128;

bit [15:0] engine_consumed[int unsigned];

task automatic engine_wait(int tags[$], longint unsigned timeout = 100_000);
  longint unsigned start = cycle;
  foreach (tags[i]) begin
    while (!u_mgr.tag_done[tags[i]]) begin
      @(posedge clk);
      if (cycle - start > timeout) begin
        abx_tb_report::error("engine transfer not answered");
        return;
      end
    end
  end
endtask

task automatic engine_read16(int unsigned q, longint unsigned addr, output bit [15:0] value);
  int tag = u_mgr.read_raw(q, q, addr, 2);
  int unsigned offset = int'(addr % (DATA_W / 8));
  engine_wait('{tag});
  value = {u_mgr.captured[tag][offset+1], u_mgr.captured[tag][offset]};
endtask

// Read avail.idx alone, or with the whole ring in the same burst
task automatic engine_read_avail(abx_queue_geom geom, bit with_ring, output bit [15:0] avail,
                                 output int tag);
  longint unsigned addr = geom.avail_idx_addr();
  int unsigned offset = int'(addr % (DATA_W / 8));
  tag = -1;
  if (!with_ring) begin
    engine_read16(geom.queue, addr, avail);
    return;
  end
  tag = u_mgr.read_raw(geom.queue, geom.queue, addr, 2 + 2 * geom.size);
  engine_wait('{tag});
  avail = {u_mgr.captured[tag][offset+1], u_mgr.captured[tag][offset]};
endtask

function automatic int engine_write_le(int unsigned q, longint unsigned addr, bit [63:0] value,
                                       int unsigned bytes);
  bit [7:0] data[$];
  for (int unsigned i = 0; i < bytes; i++) data.push_back(value[i*8+:8]);
  return u_mgr.write_raw(q, q, addr, data);
endfunction

// Write a range in bursts that stay inside 4 KiB pages
function automatic void engine_write_range(int unsigned id, int unsigned q, longint unsigned addr,
                                           const ref bit [7:0] data[$], ref int tags[$]);
  longint unsigned offset = 0;
  while (offset < data.size()) begin
    longint unsigned here = addr + offset;
    longint unsigned room = 4096 - (here % 4096);
    longint unsigned count = (data.size() - offset < room) ? data.size() - offset : room;
    bit [7:0] chunk[$];
    for (longint unsigned i = 0; i < count; i++) chunk.push_back(data[offset+i]);
    tags.push_back(u_mgr.write_raw(id, q, here, chunk));
    offset += count;
  end
endfunction

// Serve one queue's ring as the engine would, with optional faults
task automatic engine_run(abx_ring_drv ring, int unsigned mode);
  abx_queue_geom geom = ring.geom;
  int unsigned q = geom.queue;
  bit [15:0] consumed = engine_consumed.exists(q) ? engine_consumed[q] : 16'h0;
  bit [15:0] avail;
  int ring_tag;
  int tags[$];

  if (mode & ENGINE_ENTRY_FIRST) begin
    bit [15:0] early;
    engine_read16(q, geom.avail_slot_addr(consumed + geom.size / 2), early);
  end
  tags.push_back(engine_write_le(q, geom.used_flags_addr(), 1, 2));

  forever begin
    engine_read_avail(geom, (mode & ENGINE_STALE_ENTRY) != 0, avail, ring_tag);
    if (avail == consumed) begin
      engine_wait(tags);
      tags.delete();
      engine_wait('{engine_write_le(q, geom.used_flags_addr(), 0, 2)});
      if (mode & ENGINE_NO_REREAD) break;
      engine_read_avail(geom, (mode & ENGINE_STALE_ENTRY) != 0, avail, ring_tag);
      if (avail == consumed) break;
      tags.push_back(engine_write_le(q, geom.used_flags_addr(), 1, 2));
    end

    for (bit [15:0] index = consumed; index != avail; index++) begin
      bit [15:0] head;
      abx_job job;
      int d_tags[$];
      int c_tags[$];

      // Take the entry from its own read, or from the avail.idx burst
      if (mode & ENGINE_STALE_ENTRY) begin
        longint unsigned base = geom.avail_idx_addr() & ~longint'(DATA_W / 8 - 1);
        int unsigned offset = int'(geom.avail_slot_addr(index) - base);
        head = {u_mgr.captured[ring_tag][offset+1], u_mgr.captured[ring_tag][offset]};
      end else begin
        engine_read16(q, geom.avail_slot_addr(index), head);
      end
      foreach (ring.pending[i]) if (ring.pending[i].avail_index == index) job = ring.pending[i];
      if (job == null || job.head != head) begin
        abx_tb_report::error($sformatf("engine found head %0d at index %0d", head, index));
        continue;
      end
      engine_wait('{u_mgr.read_raw(q, q, job.cmd_addr, 64)});

      // D rows first, then status and used element once D is answered. ENGINE_JOIN_D
      // writes rows that follow each other in memory as one range, and ENGINE_GAP_D
      // also joins rows across the bytes between them.
      begin
        longint unsigned start = 0;
        bit [7:0] run[$];
        foreach (job.exp_writes[w]) begin
          bit [7:0] data[$] = job.exp_writes[w].data;
          longint unsigned addr = job.exp_writes[w].addr;
          longint unsigned run_end = start + run.size();
          if (job.exp_status_valid && addr == job.exp_status_addr) continue;
          if ((mode & ENGINE_CORRUPT_D) && w == 0) data[0] = ~data[0];
          if (run.size() != 0 && addr >= run_end &&
              (((mode & ENGINE_JOIN_D) && addr == run_end) || (mode & ENGINE_GAP_D))) begin
            while (start + run.size() < addr) run.push_back(8'h5A);
            foreach (data[i]) run.push_back(data[i]);
          end else begin
            if (run.size() != 0) engine_write_range(NUM_QUEUES + q, q, start, run, d_tags);
            start = addr;
            run   = data;
          end
        end
        if (run.size() != 0) engine_write_range(NUM_QUEUES + q, q, start, run, d_tags);
      end
      engine_wait(d_tags);
      if (job.exp_status_valid && !job.exp_status_write_failed) begin
        bit [7:0] status[$];
        foreach (job.exp_status[i]) status.push_back(job.exp_status[i]);
        c_tags.push_back(u_mgr.write_raw(q, q, job.exp_status_addr, status));
      end
      c_tags.push_back(engine_write_le(
                       q, geom.used_elem_addr(index), {32'(job.exp_used_len), 32'(job.head)}, 8));
      if (mode & ENGINE_STRAY)
        c_tags.push_back(engine_write_le(q, ring.mem.alloc(64, 64), 64'h5A5A, 2));
      if (!(mode & ENGINE_EARLY_USED_IDX)) engine_wait(c_tags);
      engine_wait('{engine_write_le(q, geom.used_idx_addr(), 64'(index + 1), 2)});
      engine_wait(c_tags);
    end
    consumed = avail;
  end
  engine_consumed[q] = consumed;
endtask

function automatic abx_job small_job(string name, int unsigned m, int unsigned n, int unsigned k);
  abx_job job = new(name);
  job.cmd.m = m;
  job.cmd.n = n;
  job.cmd.k = k;
  job.cmd.in_format = ABX_IN_INT8;
  job.cmd.out_format = ABX_OUT_INT32;
  return job;
endfunction

task automatic test_tb_ring_checks();
  abx_job job;
  string provoked[$] = '{
      "before B of write",
      "not covered by avail.idx",
      "idled without reading avail.idx",
      "before its entry was read after avail.idx",
      "D byte ",
      $sformatf("stray write id %0d addr", NUM_QUEUES + 3),
      "outside every expected write",
      "stray write"
  };
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);

  // A correct engine on queue 0 passes every check
  rings[0].prepare(16);
  job = small_job("direct", 5, 7, 9);
  rings[0].build(job);
  rings[0].post(job);
  job = small_job("indirect", 3, 4, 33);
  job.cmd.out_format = ABX_OUT_INT8;
  job.cmd.scale_enable = 1;
  job.cmd.bias_enable = 1;
  rings[0].build(job, 1, 1);
  rings[0].post(job);
  job = small_job("split_d", 6, 5, 4);
  job.cmd.ldd = 9;
  rings[0].build(job, 3);
  rings[0].post(job);
  job = small_job("joined_d", 9, 6, 4);
  rings[0].build(job, 2);
  rings[0].post(job);
  engine_run(rings[0], ENGINE_JOIN_D);
  rings[0].drain(50_000);
  monitor.update();
  abx_tb_report::check(
      abx_tb_report::errors == 0 && scoreboard.checked == 4 && monitor.checked_jobs == 4,
      "checks fail a correct engine");
  $display("[%0t] correct engine: %0d jobs checked, %0d bytes compared, %s", $time,
           scoreboard.checked, scoreboard.bytes_compared, monitor.summary());

  // Each fault must be caught
  foreach (provoked[i]) abx_tb_report::expect_error(provoked[i]);
  for (int q = 1; q < 4; q++) begin
    rings[q].prepare(q == 2 ? 64 : 4);
    job = small_job($sformatf("fault_q%0d", q), 2, 3, 4);
    // Queue 3 joins its rows across the bytes between them
    if (q == 3) job.cmd.ldd = 5;
    rings[q].build(job);
    rings[q].post(job);
  end
  job = small_job("corrupt", 4, 4, 8);
  job.cmd.ldd = 6;
  rings[0].build(job);
  rings[0].post(job);
  fork
    engine_run(rings[1], ENGINE_EARLY_USED_IDX | ENGINE_STALE_ENTRY);
    engine_run(rings[2], ENGINE_ENTRY_FIRST);
    engine_run(rings[3], ENGINE_NO_REREAD | ENGINE_GAP_D);
    engine_run(rings[0], ENGINE_CORRUPT_D | ENGINE_STRAY);
  join
  finish_rings(50_000);
  foreach (provoked[i]) begin
    $display("[%0t] provoked \"%s\" %0d times", $time, provoked[i],
             abx_tb_report::expected_hits[provoked[i]]);
    abx_tb_report::check(abx_tb_report::expected_hits[provoked[i]] > 0, $sformatf(
                         "provoked fault %0d was not caught", i));
  end
endtask
