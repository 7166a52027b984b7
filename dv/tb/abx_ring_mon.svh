// Ring ordering monitor over the memory model logs

class abx_ring_mon;
  typedef struct {
    longint unsigned cycle;
    bit [15:0] value;
    abx_axi_rlog read;
  } sample_t;

  // Latest returned avail.idx read of a queue
  typedef struct {
    longint unsigned ar_cycle;
    longint unsigned last_cycle;
    bit [15:0] value;
  } idx_return_t;

  // Earliest entry read of a job that an avail.idx value covered
  typedef struct {
    abx_job job;
    bit found;
    longint unsigned ar_cycle;
    longint unsigned last_cycle;
    idx_return_t avail;
  } take_t;

  typedef struct {
    abx_axi_wlog write;
    bit [15:0]   value;
  } flag_write_t;

  abx_axi_mem_log log;
  abx_axi_mem_stats clock;
  abx_queue_geom geoms[int unsigned];
  longint unsigned since[int unsigned];

  // Posted jobs by queue and sequence number
  abx_job jobs[int unsigned][int unsigned];
  int unsigned covered[int unsigned];
  bit [15:0] used_value[int unsigned];

  // Observed ring accesses by queue
  sample_t avail_reads[int unsigned][$];
  sample_t used_writes[int unsigned][$];
  flag_write_t flag_writes[int unsigned][$];
  idx_return_t idx_returns[int unsigned][$];
  take_t untaken[int unsigned][$];
  bit no_notify[int unsigned];

  // Jobs and used rings by 4 KiB page, and writes already sorted to them
  abx_job page_jobs[longint unsigned][$];
  abx_axi_wlog job_writes[int unsigned][$];
  abx_axi_wlog ring_writes[int unsigned][$];

  abx_axi_wlog last_used_write[int unsigned];

  int unsigned watch_cursor;
  int unsigned read_cursor;
  int unsigned write_cursor;
  int unsigned stray_writes;
  int unsigned checked_used_writes;
  int unsigned checked_entry_reads;
  int unsigned checked_rereads;
  int unsigned checked_jobs;

  function new(abx_axi_mem_log log, abx_axi_mem_stats clock);
    this.log   = log;
    this.clock = clock;
  endfunction

  // Start a new epoch for a queue after setup or reset
  function void queue_setup(abx_queue_geom geom);
    int unsigned q = geom.queue;
    geoms[q] = geom;
    last_used_write.delete(q);
    since[q] = clock.cycle;
    jobs[q].delete();
    covered[q] = 0;
    used_value[q] = 0;
    avail_reads[q].delete();
    used_writes[q].delete();
    flag_writes[q].delete();
    idx_returns[q].delete();
    untaken[q].delete();
    no_notify[q] = 0;
    log.watch(geom.avail_idx_addr());
    log.watch(geom.used_flags_addr());
    log.watch(geom.used_idx_addr());
  endfunction

  function void add_pages(abx_job job, longint unsigned addr, longint unsigned bytes);
    for (longint unsigned page = addr >> 12; page <= (addr + bytes - 1) >> 12; page++)
    page_jobs[page].push_back(job);
  endfunction

  function void job_posted(abx_job job, abx_queue_geom geom);
    take_t take;
    take.job = job;
    take.found = 0;
    jobs[geom.queue][job.seq] = job;
    untaken[geom.queue].push_back(take);
    job_writes[job.uid] = {};
    foreach (job.d_addr[i]) add_pages(job, job.d_addr[i], job.d_len[i]);
    add_pages(job, job.status_addr, job.status_len);
  endfunction

  function void job_returned(abx_job job);
  endfunction

  function bit is_status_write(abx_job job, abx_axi_wlog write);
    return write.touches(job.status_addr, job.status_addr + 15);
  endfunction

  // Writes that belong to a job's D and status buffers
  function bit job_touched_by(abx_job job, abx_axi_wlog write);
    foreach (job.d_addr[i]) begin
      if (write.touches(job.d_addr[i], job.d_addr[i] + job.d_len[i] - 1)) return 1;
    end
    return write.touches(job.status_addr, job.status_addr + 15);
  endfunction

  // used.idx may move only after every write of the jobs it covers has its B response
  function void check_used_write(int unsigned q, abx_axi_wlog write, bit [15:0] value);
    abx_queue_geom geom = geoms[q];
    bit [15:0] delta = value - used_value[q];
    longint unsigned issued = write.issue_cycle();
    checked_used_writes++;
    if (int'(covered[q]) + int'(delta) > jobs[q].size()) begin
      abx_tb_report::error($sformatf(
                           "queue %0d used.idx %0d covers %0d jobs, only %0d posted",
                           q,
                           value,
                           covered[q] + delta,
                           jobs[q].size()
                           ));
      return;
    end
    // One used.idx write of a queue at a time
    if (last_used_write.exists(q)) begin
      abx_axi_wlog previous = last_used_write[q];
      if (!previous.b_done || previous.b_cycle >= issued)
        abx_tb_report::error(
            $sformatf("queue %0d used.idx write at cycle %0d while another is open", q, issued));
    end
    last_used_write[q] = write;

    for (int unsigned s = covered[q]; s < covered[q] + delta; s++) begin
      abx_job job = jobs[q][s];
      longint unsigned elem = geom.used_elem_addr(job.avail_index);
      longint unsigned d_done = 0;
      bit elem_written = 0;
      job.used_idx_cycle = issued;

      // Completed writes of the job and of its used element
      foreach (job_writes[job.uid][i]) begin
        abx_axi_wlog other = job_writes[job.uid][i];
        if (other.issue_cycle() > issued)
          abx_tb_report::error($sformatf(
                               "write %h at cycle %0d lands in %s after its used.idx",
                               other.addr,
                               other.issue_cycle(),
                               job.describe()
                               ));
        else require_b(q, value, issued, job, other);
        if (!is_status_write(job, other) && other.b_cycle > d_done) d_done = other.b_cycle;
      end
      for (int i = ring_writes[q].size() - 1; i >= 0; i--) begin
        abx_axi_wlog other = ring_writes[q][i];
        if (other.aw_cycle < job.post_cycle) break;
        if (other == write || !other.touches(elem, elem + 7)) continue;
        elem_written = 1;
        require_b(q, value, issued, job, other);
        if (other.issue_cycle() <= d_done)
          abx_tb_report::error(
              $sformatf(
              "used element of %s issued before its D writes were answered", job.describe()));
      end

      // The status block waits for every D response of its job
      foreach (job_writes[job.uid][i]) begin
        abx_axi_wlog other = job_writes[job.uid][i];
        if (is_status_write(job, other) && other.issue_cycle() <= d_done)
          abx_tb_report::error($sformatf(
                               "status of %s issued at cycle %0d before D answered at %0d",
                               job.describe(),
                               other.issue_cycle(),
                               d_done
                               ));
      end

      // Writes still open cannot have their response yet
      for (int unsigned i = write_cursor; i < log.writes.size(); i++) begin
        abx_axi_wlog other = log.writes[i];
        longint unsigned last = other.beat_addr(other.len) + other.beat_bytes - 1;
        check_open_write(q, value, issued, job, write, other, elem, last);
        if (other != write && other.w_done && other.touches(elem, elem + 7)) elem_written = 1;
      end
      if (!elem_written)
        abx_tb_report::error($sformatf(
                             "queue %0d used.idx -> %0d covers %s with no used element write",
                             q,
                             value,
                             job.describe()
                             ));
    end
    covered[q] += delta;
    used_value[q] = value;
  endfunction

  function void require_b(int unsigned q, bit [15:0] value, longint unsigned issued, abx_job job,
                          abx_axi_wlog other);
    if (other.dropped || other.issue_cycle() > issued) return;
    if (!other.b_done || other.b_cycle >= issued)
      abx_tb_report::error($sformatf(
                           "queue %0d used.idx -> %0d at cycle %0d before B of write %h (%s, B %s)",
                           q,
                           value,
                           issued,
                           other.addr,
                           job.describe(),
                           other.b_done ? $sformatf(
                               "%0d", other.b_cycle
                           ) : "pending"
                           ));
  endfunction

  function void check_open_write(int unsigned q, bit [15:0] value, longint unsigned issued,
                                 abx_job job, abx_axi_wlog write, abx_axi_wlog other,
                                 longint unsigned elem, longint unsigned last);
    bit hit = other.addr <= elem + 7 && last >= elem;
    if (other == write || other.dropped || other.issue_cycle() > issued) return;
    foreach (job.d_addr[i])
    hit |= other.addr < job.d_addr[i] + job.d_len[i] && last >= job.d_addr[i];
    hit |= other.addr < job.status_addr + 16 && last >= job.status_addr;
    if (hit && other.w_started)
      abx_tb_report::error($sformatf(
                           "queue %0d used.idx -> %0d at cycle %0d while write %h of %s is open",
                           q,
                           value,
                           issued,
                           other.addr,
                           job.describe()
                           ));
  endfunction

  // Sort a finished write to its jobs, late and stray writes being errors
  function void file_write(abx_axi_wlog write);
    bit allowed = 0;
    abx_job seen[$];
    if (write.dropped || write.resp != ABX_AXI_OKAY || write.last_byte < write.first_byte) return;
    foreach (geoms[q]) begin
      abx_queue_geom geom = geoms[q];
      if (write.aw_cycle >= since[q] && write.first_byte >= geom.used_base &&
          write.last_byte < geom.used_elem_addr(
              0
          ) + 8 * longint'(geom.size)) begin
        ring_writes[q].push_back(write);
        allowed = 1;
      end
    end
    for (
        longint unsigned page = write.first_byte >> 12; page <= write.last_byte >> 12; page++
    ) begin
      if (!page_jobs.exists(page)) continue;
      foreach (page_jobs[page][j]) begin
        abx_job job = page_jobs[page][j];
        bit dup = 0;
        foreach (seen[k]) dup |= seen[k] == job;
        if (dup || write.issue_cycle() < job.post_cycle || !job_touched_by(job, write)) continue;
        seen.push_back(job);
        if (job_region(job, write)) allowed = 1;
        if (job.used_idx_cycle != 0 && write.issue_cycle() > job.used_idx_cycle)
          abx_tb_report::error($sformatf(
                               "write %h at cycle %0d lands in %s after its used.idx",
                               write.addr,
                               write.issue_cycle(),
                               job.describe()
                               ));
        job_writes[job.uid].push_back(write);
      end
    end
    if (!allowed) begin
      stray_writes++;
      abx_tb_report::error($sformatf(
                           "stray write id %0d addr %h bytes %h..%h",
                           write.id,
                           write.addr,
                           write.first_byte,
                           write.last_byte
                           ));
    end
  endfunction

  // Ring entries must be covered by an avail.idx value already returned
  function void check_entry_read(int unsigned q, abx_axi_rlog read);
    abx_queue_geom geom = geoms[q];
    bit [15:0] avail = 0;
    bit [15:0] used = 0;
    bit have_avail = 0;
    bit hit = 0;
    checked_entry_reads++;
    for (int i = avail_reads[q].size() - 1; i >= 0; i--) begin
      if (avail_reads[q][i].cycle < read.ar_cycle) begin
        avail = avail_reads[q][i].value;
        have_avail = 1;
        break;
      end
    end
    for (int i = used_writes[q].size() - 1; i >= 0; i--) begin
      if (used_writes[q][i].cycle < read.ar_cycle) begin
        used = used_writes[q][i].value;
        break;
      end
    end
    if (have_avail) begin
      for (bit [15:0] index = used; index != avail; index++) begin
        longint unsigned slot = geom.avail_slot_addr(index);
        if (slot + 1 >= read.first_byte() && slot <= read.last_byte()) begin
          hit = 1;
          break;
        end
        if (16'(index - used) > 16'(geom.size)) break;
      end
    end
    if (!hit)
      abx_tb_report::error($sformatf(
                           "queue %0d ring entry read %h at cycle %0d not covered by avail.idx (%s)",
                           q,
                           read.addr,
                           read.ar_cycle,
                           have_avail ? $sformatf(
                               "last %0d, used %0d", avail, used
                           ) : "none read"
                           ));
  endfunction

  // A read that also covers avail.idx may bring the entries along, but they can only be
  // used from a later read. So every job needs an entry read issued after an avail.idx
  // read covering its index had returned all its data, and answered before its command
  // block read. A read starting at the block is taken as that read, because a descriptor
  // read of an aligned line can also cover other structures.
  function void track_take(int unsigned q, abx_axi_rlog read, bit reads_idx);
    abx_queue_geom geom = geoms[q];
    bit ok = read.resp == ABX_AXI_OKAY || read.resp == ABX_AXI_EXOKAY;

    // Note entry reads that a returned avail.idx value covers
    foreach (untaken[q][t]) begin
      longint unsigned slot = geom.avail_slot_addr(untaken[q][t].job.avail_index);
      if (!ok || slot < read.first_byte() || slot + 1 > read.last_byte()) continue;
      for (int i = idx_returns[q].size() - 1; i >= 0; i--) begin
        idx_return_t avail = idx_returns[q][i];
        bit [15:0] ahead = avail.value - untaken[q][t].job.avail_index;
        if (avail.last_cycle >= read.ar_cycle || ahead == 0 || ahead > geom.size) continue;
        if (!untaken[q][t].found || read.last_r_cycle < untaken[q][t].last_cycle) begin
          untaken[q][t].found = 1;
          untaken[q][t].ar_cycle = read.ar_cycle;
          untaken[q][t].last_cycle = read.last_r_cycle;
          untaken[q][t].avail = avail;
        end
        break;
      end
    end

    // Keep the avail.idx value for later reads
    if (reads_idx && ok) begin
      for (int i = avail_reads[q].size() - 1; i >= 0; i--) begin
        if (avail_reads[q][i].read == read) begin
          idx_return_t avail;
          avail.ar_cycle = read.ar_cycle;
          avail.last_cycle = read.last_r_cycle;
          avail.value = avail_reads[q][i].value;
          idx_returns[q].push_back(avail);
          break;
        end
      end
    end

    // Check the oldest waiting job whose command block this read fetches
    foreach (untaken[q][t]) begin
      abx_job job = untaken[q][t].job;
      if (read.ar_cycle < job.post_cycle || read.first_byte() != job.cmd_addr) continue;
      checked_jobs++;
      if (!untaken[q][t].found || untaken[q][t].last_cycle >= read.ar_cycle)
        abx_tb_report::error($sformatf(
                             "%s command block read at cycle %0d before its entry was read after avail.idx (%s)",
                             job.describe(),
                             read.ar_cycle,
                             untaken[q][t].found ? $sformatf(
                                 "entry read at %0d answered at %0d after avail.idx %0d read at %0d answered at %0d",
                                 untaken[q][t].ar_cycle,
                                 untaken[q][t].last_cycle,
                                 untaken[q][t].avail.value,
                                 untaken[q][t].avail.ar_cycle,
                                 untaken[q][t].avail.last_cycle
                             ) : "no such entry read"
                             ));
      untaken[q].delete(t);
      break;
    end
  endfunction

  // Process log records that arrived since the last call
  function void update();
    while (write_cursor < log.writes.size() &&
           (log.writes[write_cursor].w_done || log.writes[write_cursor].dropped)) begin
      file_write(log.writes[write_cursor]);
      write_cursor++;
    end
    while (watch_cursor < log.watches.size()) begin
      abx_axi_watch seen = log.watches[watch_cursor];
      watch_cursor++;
      foreach (geoms[q]) begin
        abx_queue_geom geom = geoms[q];
        if (seen.is_write && seen.write.issue_cycle() < since[q]) continue;
        if (!seen.is_write && seen.read.ar_cycle < since[q]) continue;
        if (!seen.is_write && seen.addr == geom.avail_idx_addr()) begin
          sample_t sample;
          sample.cycle = seen.cycle;
          sample.value = seen.value;
          sample.read  = seen.read;
          avail_reads[q].push_back(sample);
        end
        if (seen.is_write && seen.addr == geom.used_idx_addr()) begin
          sample_t sample;
          sample.cycle = seen.write.issue_cycle();
          sample.value = seen.value;
          used_writes[q].push_back(sample);
          check_used_write(q, seen.write, seen.value);
        end
        if (seen.is_write && seen.addr == geom.used_flags_addr()) begin
          flag_write_t flag;
          flag.write = seen.write;
          flag.value = seen.value;
          flag_writes[q].push_back(flag);
        end
      end
    end
    while (read_cursor < log.reads.size() && log.reads[read_cursor].done) begin
      abx_axi_rlog read = log.reads[read_cursor];
      read_cursor++;
      foreach (geoms[q]) begin
        abx_queue_geom geom = geoms[q];
        longint unsigned ring_low = geom.avail_base + 4;
        longint unsigned ring_high = ring_low + 2 * longint'(geom.size) - 1;
        bit reads_idx;
        // A read of avail.idx may bring slots along in its beat, and those are discarded
        reads_idx = read.first_byte() <= geom.avail_idx_addr() &&
                   read.last_byte() >= geom.avail_idx_addr() + 1;
        if (read.ar_cycle >= since[q] && !reads_idx && read.first_byte() <= ring_high &&
            read.last_byte() >= ring_low)
          check_entry_read(q, read);
        if (read.ar_cycle >= since[q] && read.id == q) track_take(q, read, reads_idx);
      end
    end
  endfunction

  // After NO_NOTIFY is cleared, avail.idx must be read again after that write's B
  function void check_rereads(int unsigned q);
    bit flag_set = 0;
    foreach (flag_writes[q][i]) begin
      flag_write_t flag = flag_writes[q][i];
      bit now_set = (flag.value & ABX_USED_F_NO_NOTIFY) != 0;
      if (flag_set && !now_set) begin
        bit found = 0;
        checked_rereads++;
        if (!flag.write.b_done) begin
          abx_tb_report::error($sformatf("queue %0d NO_NOTIFY clear never answered", q));
          continue;
        end
        foreach (log.reads[r]) begin
          abx_axi_rlog read = log.reads[r];
          if (read.ar_cycle > flag.write.b_cycle && read.first_byte() <= geoms[q].avail_idx_addr() &&
              read.last_byte() >= geoms[q].avail_idx_addr() + 1) begin
            found = 1;
            break;
          end
        end
        if (!found)
          abx_tb_report::error($sformatf(
                               "queue %0d idled without reading avail.idx after the NO_NOTIFY clear at cycle %0d",
                               q,
                               flag.write.b_cycle
                               ));
      end
      flag_set = now_set;
    end
  endfunction

  // A job write stays inside the status buffer, or strobes only bytes of D rows.
  // One burst may cover several rows that follow each other in memory.
  function bit job_region(abx_job job, abx_axi_wlog write);
    longint unsigned stride = job.cmd.d_stride();
    longint unsigned row_bytes = job.cmd.d_row_bytes();
    if (write.first_byte >= job.status_addr && write.last_byte < job.status_addr + 16) return 1;
    if (stride == 0) return 0;
    foreach (write.strb[b]) begin
      longint unsigned base = write.beat_addr(b);
      for (int unsigned i = 0; i < write.beat_bytes; i++) begin
        longint unsigned byte_addr = base + i;
        bit in_row = 0;
        if (!write.strb[b][i]) continue;
        foreach (job.d_addr[d]) begin
          if (byte_addr >= job.d_addr[d] && byte_addr < job.d_addr[d] + job.d_len[d] &&
              (byte_addr - job.d_addr[d]) % stride < row_bytes)
            in_row = 1;
        end
        if (!in_row) return 0;
      end
    end
    return 1;
  endfunction

  // End-of-test checks, once the engine is idle
  function void final_check();
    update();
    if (write_cursor < log.writes.size())
      abx_tb_report::error($sformatf(
                           "%0d writes still open at the end", log.writes.size() - write_cursor));
    foreach (geoms[q]) begin
      if (covered[q] != jobs[q].size())
        abx_tb_report::error(
            $sformatf(
            "queue %0d: used.idx covers %0d of %0d posted jobs", q, covered[q], jobs[q].size()));
      check_rereads(q);
    end
  endfunction

  function string summary();
    return $sformatf(
        "ring monitor: %0d used.idx writes, %0d entry reads, %0d jobs taken, %0d re-reads, %0d writes checked",
        checked_used_writes,
        checked_entry_reads,
        checked_jobs,
        checked_rereads,
        write_cursor
    );
  endfunction
endclass
