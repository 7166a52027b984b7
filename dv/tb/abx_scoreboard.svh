// Job result scoreboard

class abx_scoreboard;
  abx_model_hook model;
  abx_host_mem mem;
  abx_axi_mem_stats clock;
  int unsigned checked;
  int unsigned failed;
  longint unsigned bytes_compared;
  bit expect_no_retry = 1;

  function new(abx_model_hook model, abx_host_mem mem, abx_axi_mem_stats clock);
    this.model = model;
    this.mem   = mem;
    this.clock = clock;
  endfunction

  function void queue_setup(abx_queue_geom geom);
    model.queue_setup(geom);
  endfunction

  // Ask the model for the outcome before the job is visible to the engine
  function void predict(abx_job job, abx_queue_geom geom);
    string reason;
    job.predicted = model.predict(job, mem, geom, reason);
    if (!job.predicted) job.predict_note = reason;
  endfunction

  function void mismatch(abx_job job, string message);
    abx_tb_report::error($sformatf("%s: %s", job.describe(), message));
  endfunction

  function void check(abx_job job, abx_queue_geom geom);
    int unsigned errors_before = abx_tb_report::errors;
    checked++;
    if (!job.predicted) begin
      mismatch(job, {"result cannot be checked: ", job.predict_note});
      failed++;
      return;
    end
    if (job.exp_ring_fault) begin
      mismatch(job, "returned although the model puts its queue into needs-reset");
      failed++;
      return;
    end
    if (job.used_len != job.exp_used_len)
      mismatch(job, $sformatf("used len %0d, model %0d", job.used_len, job.exp_used_len));
    check_status(job);
    check_writes(job);
    if (abx_tb_report::errors != errors_before) failed++;
  endfunction

  // Status bytes the model knows, and bounds on the others
  function void check_status(abx_job job);
    bit [63:0] fault_addr;
    bit [31:0] cycles_used;
    if (!job.exp_status_valid || job.exp_status_write_failed) return;
    if (job.exp_status_addr != job.status_addr)
      mismatch(job, $sformatf(
               "model writes status at %h, chain has %h", job.exp_status_addr, job.status_addr));
    for (int i = 0; i < 16; i++) begin
      if (job.exp_status_known[i] && job.status[i] != job.exp_status[i])
        mismatch(job, $sformatf(
                 "status byte %0d is %h, model %h (code %h detail %h)",
                 i,
                 job.status[i],
                 job.exp_status[i],
                 job.status[0],
                 job.status[1]
                 ));
    end
    fault_addr = {
      job.status[15],
      job.status[14],
      job.status[13],
      job.status[12],
      job.status[11],
      job.status[10],
      job.status[9],
      job.status[8]
    };
    cycles_used = {job.status[7], job.status[6], job.status[5], job.status[4]};
    if (!job.exp_status_known[8] &&
        (fault_addr < job.exp_fault_burst || fault_addr > job.exp_fault_beat))
      mismatch(
          job, $sformatf(
          "fault address %h outside %h..%h", fault_addr, job.exp_fault_burst, job.exp_fault_beat));
    if (!job.exp_status_known[2] && expect_no_retry && job.status[2] != 0)
      mismatch(job, $sformatf("%0d pass retries without injected faults", job.status[2]));
    if (!job.exp_status_known[4] &&
        longint'(cycles_used) * 256 > job.used_cycle - job.post_cycle + 256)
      mismatch(
          job, $sformatf(
          "%0d x 256 cycles used within %0d cycles", cycles_used, job.used_cycle - job.post_cycle));
  endfunction

  function bit is_status_write(abx_job job, abx_expect_write write);
    return job.exp_status_valid && write.addr == job.exp_status_addr && write.len == 16;
  endfunction

  // Written bytes against the model, and untouched bytes around them
  function void check_writes(abx_job job);
    int unsigned reported = 0;
    abx_expect_write ranges[$];

    foreach (job.exp_writes[w]) begin
      abx_expect_write write = job.exp_writes[w];
      ranges.push_back(write);
      if (is_status_write(job, write)) continue;
      for (longint unsigned i = 0; i < write.len; i++) begin
        bit [7:0] seen = mem.read8(write.addr + i);
        if (seen != write.data[i] && reported < 8) begin
          mismatch(job, $sformatf("D byte %h is %h, model %h", write.addr + i, seen, write.data[i]
                   ));
          reported++;
        end
      end
      bytes_compared += write.len;
    end
    foreach (job.exp_unspecified[u]) ranges.push_back(job.exp_unspecified[u]);

    // Bytes of the job's buffers that nothing may write keep the fill pattern
    foreach (job.d_addr[i]) check_untouched(job, job.d_addr[i], job.d_len[i], ranges, reported);
    check_untouched(job, job.status_addr, job.status_len, ranges, reported);
  endfunction

  function void check_untouched(abx_job job, longint unsigned base, longint unsigned len,
                                const ref abx_expect_write ranges[$], ref int unsigned reported);
    longint unsigned addr = base;
    while (addr < base + len) begin
      longint unsigned next_start = base + len;
      bit covered = 0;
      foreach (ranges[r]) begin
        if (addr >= ranges[r].addr && addr < ranges[r].addr + ranges[r].len) begin
          addr = ranges[r].addr + ranges[r].len;
          covered = 1;
          break;
        end
        if (ranges[r].addr > addr && ranges[r].addr < next_start) next_start = ranges[r].addr;
      end
      if (covered) continue;
      for (; addr < next_start; addr++) begin
        bit [7:0] seen = mem.read8(addr);
        if (seen != job.canary && reported < 8) begin
          mismatch(job, $sformatf("byte %h outside every expected write changed to %h", addr, seen
                   ));
          reported++;
        end
      end
    end
  endfunction
endclass
