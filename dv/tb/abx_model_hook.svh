// Reference model hook

// The scoreboard asks this object for every job's expected outcome. The base
// class has no model behind it and refuses, so a test that needs the model
// fails instead of passing unchecked.
class abx_model_hook;
  virtual function string name();
    return "none";
  endfunction

  virtual function bit available();
    return 0;
  endfunction

  // Fill the job's exp_* fields from host memory as posted
  virtual function bit predict(abx_job job, abx_host_mem mem, abx_queue_geom geom,
                               output string reason);
    reason = "no reference model is built into this testbench";
    return 0;
  endfunction

  // Announce a queue's rings before its first job
  virtual function void queue_setup(abx_queue_geom geom);
  endfunction
endclass
