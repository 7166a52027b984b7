// C reference model behind the DPI package

class abx_model_dpi_hook extends abx_model_hook;
  localparam int unsigned PAGE_BYTES = 4096;

  // Codes of the model's job runner that are not device status codes
  localparam int MODEL_LIMIT = -2;
  localparam int MODEL_RING_FAULT = -1;

  abx_axi_mem_cfg mem_cfg;
  int unsigned jobs_predicted;

  function new(int unsigned build_id, abx_axi_mem_cfg mem_cfg);
    this.mem_cfg = mem_cfg;
    abx_model_init(int'(build_id));
  endfunction

  virtual function string name();
    return "C reference model";
  endfunction

  virtual function bit available();
    return 1;
  endfunction

  virtual function void queue_setup(abx_queue_geom geom);
    abx_model_queue_config(int'(geom.queue), longint'(geom.desc_base), longint'(geom.avail_base),
                           longint'(geom.used_base), int'(geom.size));
  endfunction

  // Copy testbench writes and error ranges into the model's memory image
  function void sync(abx_host_mem mem);
    byte page_data[PAGE_BYTES];
    foreach (mem.dirty[page]) begin
      longint unsigned base = page << 12;
      if (&mem.dirty[page]) begin
        for (int unsigned i = 0; i < PAGE_BYTES; i++) page_data[i] = byte'(mem.read8(base + i));
        abx_model_mem_load(longint'(base), page_data);
      end else begin
        for (int unsigned i = 0; i < PAGE_BYTES; i++) begin
          if (mem.dirty[page][i])
            abx_model_mem_write(longint'(base + i), byte'(mem.read8(base + i)));
        end
      end
    end
    mem.dirty.delete();
    abx_model_mem_clear_errors();
    foreach (mem_cfg.errors[i]) begin
      abx_axi_err_range range = mem_cfg.errors[i];
      abx_model_mem_error(longint'(range.low), longint'(range.high - range.low + 1),
                          int'(range.resp), (range.on_read ? 1 : 0) | (range.on_write ? 2 : 0));
    end
  endfunction

  virtual function bit predict(abx_job job, abx_host_mem mem, abx_queue_geom geom,
                               output string reason);
    int code;
    int detail;
    longint fault_burst;
    longint fault_beat;
    int used_id;
    int used_len;
    longint status_addr;
    byte status_data[16];
    byte status_known[16];
    int status_kind;
    byte chunk[PAGE_BYTES];

    sync(mem);
    code = abx_model_run_job(int'(job.queue), int'(job.head));
    if (code == MODEL_LIMIT) begin
      reason = "the job is too large for the reference model";
      return 0;
    end
    abx_model_job_result(code, detail, fault_burst, fault_beat, used_id, used_len);
    job.exp_ring_fault = code == MODEL_RING_FAULT;
    job.exp_code = code;
    job.exp_used_len = used_len;
    job.exp_fault_burst = fault_burst;
    job.exp_fault_beat = fault_beat;

    // Status block and which of its bytes the model knows
    status_kind = abx_model_job_status(status_addr, status_data, status_known);
    job.exp_status_valid = status_kind != 0;
    job.exp_status_write_failed = status_kind == 2;
    job.exp_status_addr = status_addr;
    foreach (status_data[i]) begin
      job.exp_status[i] = status_data[i];
      job.exp_status_known[i] = status_known[i] != 0;
    end

    // D rows and status written, and rows left unspecified
    job.exp_writes.delete();
    for (int i = 0; i < abx_model_job_write_count(); i++) begin
      longint address;
      int length;
      abx_expect_write write;
      abx_model_job_write(i, address, length);
      write = new(address, length);
      for (longint offset = 0; offset < length; offset += PAGE_BYTES) begin
        int count = abx_model_job_write_data(i, offset, chunk);
        for (int b = 0; b < count; b++) write.data.push_back(chunk[b]);
      end
      job.exp_writes.push_back(write);
    end
    job.exp_unspecified.delete();
    for (int i = 0; i < abx_model_job_unspecified_count(); i++) begin
      longint address;
      longint length;
      abx_expect_write range;
      abx_model_job_unspecified(i, address, length);
      range = new(address, length);
      job.exp_unspecified.push_back(range);
    end

    // Later jobs see this job's results, as they would in host memory
    abx_model_job_apply();
    jobs_predicted++;
    return 1;
  endfunction
endclass
