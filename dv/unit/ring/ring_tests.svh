// Directed and random tests

task automatic reset_dut();
  rst_n <= 1'b0;
  q_cfg <= '0;
  q_accept_en <= '0;
  q_stop <= '0;
  ctx_abort <= '0;
  repeat (5) @(posedge clk);
  reads.delete();
  jobs.delete();
  job_final.delete();
  err_block.delete();
  for (int q = 0; q < NQ; q++) begin
    nn_pend[q].delete();
    posted[q].delete();
    records[q].delete();
    disp_order[q].delete();
    db_req[q] = 0;
    clear_req[q] = 0;
    notify_mode[q] = 0;
    q_faulted[q] = 0;
    exp_qerr_code[q] = 0;
    qerr_seen[q] = 0;
    data_slot[q] = 0;
  end
  for (int c = 0; c < NC; c++) begin
    ctx_phase[c]   = PH_FREE;
    abort_drop[c]  = 0;
    abort_cycle[c] = -10;
  end
  rd_ready_pct = 70;
  lat_min = 2;
  lat_max = 30;
  lat_long_pct = 2;
  accept_ready_pct = 80;
  nn_ready_pct = 80;
  nn_delay_max = 20;
  take_pct = 50;
  compute_max = 60;
  done_pct = 50;
  fail_release_max = 10;
  hook_nn_clear = 0;
  max_outstanding = 0;
  stream_gap = 200;
  skipped_rings = 0;
  kind_count = '{default: 0};
  code_count = '{default: 0};
  detail_count = '{default: 0};
  @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic begin_test(string name);
  test_name = name;
  errors = 0;
  $display("Running %s", name);
  $fflush();
  test_start = cycle;
  reset_dut();
endtask

task automatic end_test();
  if (errors == 0) begin
    $display("PASS %s (%0d cycles)", test_name, cycle - test_start);
    passed++;
  end else begin
    $display("FAIL %s (%0d errors)", test_name, errors);
    failed++;
  end
  $fflush();
endtask

// One process publishes for every queue, in random batches with random gaps
task automatic stream_all();
  int ids[NQ][$];
  longint next_cycle[NQ];
  int next_kind[NQ];
  for (int q = 0; q < NQ; q++) next_kind[q] = -1;
  forever begin
    @(posedge clk);
    for (int q = 0; q < NQ; q++) begin
      int kind;
      if (!stream_go[q] || cycle < next_cycle[q]) continue;
      if (stream_count[q] == 0) begin
        if (ids[q].size() > 0) publish(q, ids[q]);
        ids[q].delete();
        stream_go[q] = 0;
        continue;
      end
      // Keep the drawn kind until it fits, so that large chains are not starved
      if (next_kind[q] < 0)
        next_kind[q] = stream_kinds[q][$urandom_range(stream_kinds[q].size()-1)];
      kind = next_kind[q];
      if (!job_fits(q, kind)) begin
        // Publish what is built before waiting for room it holds
        if (ids[q].size() > 0) publish(q, ids[q]);
        ids[q].delete();
        continue;
      end
      ids[q].push_back(make_job(q, kind));
      next_kind[q] = -1;
      stream_count[q]--;
      if (pct(50) || ids[q].size() >= qsize[q] || stream_count[q] == 0) begin
        publish(q, ids[q]);
        ids[q].delete();
        next_cycle[q] = cycle + $urandom_range(pct(20) ? stream_gap : 5);
      end
    end
  end
endtask

task automatic stream_start(int q, int kinds[$], int count);
  stream_kinds[q] = kinds;
  stream_count[q] = count;
  stream_go[q] = 1;
endtask

task automatic stream(int q, int kinds[$], int count);
  stream_start(q, kinds, count);
  wait (!stream_go[q]);
endtask

task automatic wait_queue(int q, longint timeout);
  longint start = cycle;
  while (posted[q].size() != 0 || records[q].size() != 0 || !q_idle[q]) begin
    @(posedge clk);
    if (cycle - start > timeout) begin
      error($sformatf("q%0d did not drain", q));
      return;
    end
  end
endtask

task automatic t_direct();
  int kinds[$] = '{K_DIRECT};
  begin_test("direct_chains");
  queue_init(0, 4, 2 * $urandom_range(31));
  stream(0, kinds, 40);
  wait_quiet(40000);
  end_test();
endtask

task automatic t_indirect();
  int kinds[$] = '{K_INDIRECT, K_INDIRECT, K_INDIRECT, K_IND_BIG};
  begin_test("indirect_next");
  queue_init(0, 3, 2 * $urandom_range(31));
  stream(0, kinds, 60);
  wait_quiet(60000);
  end_test();
endtask

task automatic t_multi_d();
  int kinds[$] = '{K_MULTI_D, K_STATUS_LAST};
  begin_test("d_over_descriptors");
  queue_init(0, 5, 2 * $urandom_range(31));
  queue_init(1, 2, 2 * $urandom_range(31));
  fork
    stream(0, kinds, 40);
    stream(1, kinds, 20);
  join
  wait_quiet(80000);
  end_test();
endtask

task automatic t_malformed();
  int kinds[$];
  begin_test("malformed_chains");
  for (int k = K_HEAD_RANGE; k < K_KINDS; k++) begin
    if (k != K_DESC_ERR && k != K_IND_BIG && k != K_STATUS_LAST) kinds.push_back(k);
  end
  for (int i = 0; i < 8; i++) kinds.push_back(K_INVALID);
  queue_init(0, 4, 2 * $urandom_range(31));
  queue_init(1, 6, 2 * $urandom_range(31));
  fork
    stream(0, kinds, 150);
    stream(1, kinds, 150);
  join
  wait_quiet(100000);
  for (int code = 'h05; code <= 'h17; code++) begin
    if ((code == 'h05 || code >= 'h10) && code_count[code] == 0) begin
      error($sformatf("no job failed with code %02x", code));
    end
  end
  for (int detail = 1; detail <= 9; detail++) begin
    if (detail_count[detail] == 0 && !(detail == 3 && FP_ENABLE)) begin
      error($sformatf("no command failed check %0d", detail));
    end
  end
  end_test();
endtask

// Chains longer than the queue, from a queue of one descriptor up
task automatic t_chain_loop();
  int kinds[$] = '{K_LOOP, K_IND_LOOP, K_LEN11, K_STATUS_LAST, K_DIRECT};
  begin_test("chain_longer_than_queue");
  for (int q = 0; q < NQ; q++) queue_init(q, q == NQ - 1 ? 4 : q, 2 * $urandom_range(31));
  fork
    begin
      for (int q = 0; q < NQ; q++) begin
        automatic int fq = q;
        fork
          stream(fq, kinds, 25);
        join_none
      end
      wait fork;
    end
  join
  wait_quiet(100000);
  end_test();
endtask

task automatic t_multi_queue();
  int kinds[$];
  begin_test("several_queues");
  for (int k = 0; k < K_KINDS; k++) begin
    if (k != K_DESC_ERR) kinds.push_back(k);
  end
  for (int i = 0; i < 40; i++) kinds.push_back(K_DIRECT);
  for (int i = 0; i < 20; i++) kinds.push_back(K_INDIRECT);
  lat_max = 80;
  lat_long_pct = 5;
  for (int q = 0; q < NQ; q++) begin
    notify_mode[q] = 1;
    queue_init(q, 2 + $urandom_range(5), 2 * $urandom_range(31));
  end
  fork
    begin
      for (int q = 0; q < NQ; q++) begin
        automatic int fq = q;
        fork
          stream(fq, kinds, 60);
        join_none
      end
      wait fork;
    end
  join
  wait_quiet(200000);
  if (max_outstanding < 4)
    error($sformatf("only %0d reads were ever outstanding", max_outstanding));
  end_test();
endtask

// Four unreturned jobs per queue, eight contexts in all
task automatic t_job_limit();
  int kinds[$] = '{K_INDIRECT, K_INDIRECT, K_INDIRECT, K_DIRECT};
  int max_records[NQ];
  int max_busy = 0;
  bit stop_watch = 0;
  begin_test("four_job_limit");
  compute_max = 20;
  done_pct = 1;
  for (int q = 0; q < NQ; q++) begin
    max_records[q] = 0;
    queue_init(q, 5, 2 * $urandom_range(31));
  end
  fork
    begin
      // Two queues fill their limit with returns held back, the rest share contexts
      fork
        stream(0, kinds, 16);
        stream(1, kinds, 16);
      join
      done_pct = 20;
      compute_max = 300;
      for (int q = 0; q < NQ; q++) begin
        automatic int fq = q;
        fork
          stream(fq, kinds, 8);
        join_none
      end
      wait fork;
      wait_quiet(200000);
      stop_watch = 1;
    end
    while (!stop_watch) begin
      int busy = 0;
      @(posedge clk);
      for (int q = 0; q < NQ; q++) begin
        if (records[q].size() > max_records[q]) max_records[q] = records[q].size();
      end
      for (int c = 0; c < NC; c++) busy += ctx_busy[c];
      if (busy > max_busy) max_busy = busy;
    end
  join
  for (int q = 0; q < 2; q++) begin
    if (max_records[q] != MAX_JOBS_PER_QUEUE) begin
      error($sformatf("q%0d reached %0d unreturned jobs, not the limit", q, max_records[q]));
    end
  end
  if (max_busy != NC) error($sformatf("at most %0d contexts were busy", max_busy));
  end_test();
endtask

// Post right after NO_NOTIFY is cleared and before the clear lands in memory
task automatic t_nn_race();
  int kinds[$] = '{K_DIRECT, K_HEAD_RANGE};
  begin_test("no_notify_race");
  nn_delay_max   = 80;
  notify_mode[0] = 1;
  notify_mode[1] = 1;
  queue_init(0, 4, 2 * $urandom_range(31));
  queue_init(1, 4, 2 * $urandom_range(31));
  fork
    stream(1, kinds, 40);
    for (int i = 0; i < 60; i++) begin
      int id;
      int ids[$];
      build_job(0, kinds[$urandom_range(1)], id);
      ids.push_back(id);
      hook_queue = 0;
      hook_nn_clear = 1;
      fork
        wait (!hook_nn_clear);
        repeat (3000) @(posedge clk);
      join_any
      disable fork;
      // Post at once, or after the engine may have read avail.idx again but
      // before the clear has landed
      if (pct(50)) repeat ($urandom_range(100)) @(posedge clk);
      publish(0, ids);
      // The entry must be taken without another doorbell
      fork
        wait (posted[0].size() == 0);
        repeat (3000) @(posedge clk);
      join_any
      disable fork;
      if (posted[0].size() != 0) error($sformatf("entry %0d was not noticed", i));
    end
  join
  wait_quiet(100000);
  if (skipped_rings < 10) error($sformatf("race hit only %0d times", skipped_rings));
  end_test();
endtask

// Aborts in mid-walk, and a queue reset while chains are in flight
task automatic t_abort();
  int kinds[$] = '{K_DIRECT, K_INDIRECT, K_MULTI_D, K_INVALID, K_SHORT_STATUS};
  bit stop_abort = 0;
  int aborted = 0;
  begin_test("abort_mid_walk");
  lat_min = 20;
  lat_max = 150;
  for (int q = 0; q < NQ; q++) queue_init(q, 4, 2 * $urandom_range(31));
  fork
    begin
      fork
        stream(0, kinds, 40);
        stream(1, kinds, 40);
      join
      wait_quiet(200000);
      stop_abort = 1;
    end
    while (!stop_abort) begin
      @(posedge clk);
      if (pct(3)) begin
        int c = $urandom_range(NC - 1);
        if (ctx_phase[c] == PH_WALK && !ctx_release[c]) begin
          abort_ctx(c);
          aborted++;
        end
      end
    end
  join
  if (aborted < 5) error($sformatf("only %0d walks aborted", aborted));

  // Reset queue 0 with walks in flight while queue 1 goes on
  fork
    stream(1, kinds, 30);
    begin
      stream(0, kinds, 6);
      repeat (40) @(posedge clk);
      queue_reset(0);
      queue_init(0, 3, 2 * $urandom_range(31));
      stream(0, kinds, 20);
    end
  join
  wait_quiet(200000);
  end_test();
endtask

// Corrupt avail.idx, ring read errors and descriptor-table errors
task automatic t_queue_faults();
  int kinds[$] = '{K_DIRECT, K_INDIRECT};
  begin_test("queue_faults");
  queue_init(1, 4, 2 * $urandom_range(31));
  fork
    stream(1, kinds, 150);
    for (int fault = 0; fault < 7; fault++) begin
      int id;
      // Entry slot 3 of a ring at offset 56 lies in the block after avail.idx
      if (fault == 0 || fault == 3) begin
        if (fault == 3) queue_reset(0);
        queue_init(0, 3, fault == 3 ? 56 : 2 * $urandom_range(31));
      end
      stream(0, kinds, 3);
      wait (posted[0].size() == 0 && records[0].size() == 0);
      repeat (50) @(posedge clk);
      case (fault)
        0, 1: begin
          // Backwards, then further ahead than the queue size
          exp_qerr_code[0] = LOG_RING_CORRUPT;
          exp_qerr_addr[0] = avail_base[0] + 2;
          exp_qerr_head[0] = (fault == 0 ? avail_shadow[0] - 1 : avail_shadow[0] + qsize[0] + 1) & 'hFFFF;
          mem_wr(avail_base[0] + 2, 2, 512'(exp_qerr_head[0]));
          db_req[0] = 1;
        end
        2, 3: begin
          // Error on the avail.idx block, or on the block of the next entry
          longint blk = fault == 2 ? avail_base[0] + 2 :
                avail_base[0] + 4 + 2 * (avail_shadow[0] % qsize[0]);
          longint idx_blk = (avail_base[0] + 2) & ~longint'(63);
          err_block[blk>>>6] = 1;
          exp_qerr_code[0] = LOG_RING_READ_ERROR;
          exp_qerr_addr[0] = (fault == 2 || (blk & ~longint'(63)) == idx_blk) ? idx_blk :
                blk & ~longint'(63);
          if (fault == 3) begin
            int ids[$];
            build_job(0, K_DIRECT, id);
            ids.push_back(id);
            publish(0, ids);
          end else begin
            db_req[0] = 1;
          end
        end
        4, 5: begin
          int ids[$];
          build_job(0, K_DESC_ERR, id);
          ids.push_back(id);
          publish(0, ids);
        end
        default: begin
          // Behind the previous read but not behind LAST_AVAIL, seen when polling resumes
          // Six entries in one index step, so that the engine has read all six
          int held = accepted[0];
          int ids[$];
          done_pct = 0;
          for (int i = 0; i < 6; i++) begin
            build_job(0, K_INDIRECT, id);
            ids.push_back(id);
          end
          publish(0, ids);
          wait (accepted[0] == held + MAX_JOBS_PER_QUEUE);
          repeat (400) @(posedge clk);
          q_accept_en[0] <= 1'b0;
          repeat (20) @(posedge clk);
          exp_qerr_code[0] = LOG_RING_CORRUPT;
          exp_qerr_addr[0] = avail_base[0] + 2;
          exp_qerr_head[0] = (avail_shadow[0] - 1) & 'hFFFF;
          mem_wr(avail_base[0] + 2, 2, 512'(exp_qerr_head[0]));
          q_accept_en[0] <= 1'b1;
          db_req[0] = 1;
        end
      endcase
      fork
        begin
          wait (qerr_seen[0] != 0);
        end
        begin
          repeat (5000) @(posedge clk);
        end
      join_any
      disable fork;
      if (qerr_seen[0] != 1)
        error($sformatf("fault %0d raised %0d queue faults", fault, qerr_seen[0]));
      done_pct = 50;
      queue_reset(0);
      err_block.delete();
      queue_init(0, 3, 2 * $urandom_range(31));
      stream(0, kinds, 4);
      wait_queue(0, 50000);
    end
  join
  wait_quiet(100000);
  end_test();
endtask

// Disable and quiesce in mid-stream, then run on, also on a moved ring
task automatic t_disable();
  int kinds[$] = '{K_DIRECT, K_INDIRECT, K_INVALID};
  bit stop_toggle = 0;
  begin_test("disable_and_resume");
  notify_mode[0] = 1;
  queue_init(0, 4, 2 * $urandom_range(31));
  fork
    begin
      stream(0, kinds, 60);
      stop_toggle = 1;
    end
    while (!stop_toggle) begin
      repeat ($urandom_range(300)) @(posedge clk);
      q_accept_en[0] <= 1'b0;
      repeat ($urandom_range(100)) @(posedge clk);
      q_accept_en[0] <= 1'b1;
      if (pct(50)) db_req[0] = 1;
    end
  join
  q_accept_en[0] <= 1'b1;
  wait_quiet(100000);

  // Drain, move the avail ring, enable again
  q_accept_en[0] <= 1'b0;
  wait_quiet(10000);
  begin
    longint old_base = avail_base[0];
    avail_base[0] = old_base + 64'h1000 + 2 * $urandom_range(31);
    for (int b = 0; b < 4 + 2 * qsize[0]; b++) mem[avail_base[0]+b] = mem_rd8(old_base + b);
    q_cfg[0].avail_addr <= avail_base[0];
  end
  @(posedge clk);
  q_accept_en[0] <= 1'b1;
  db_req[0] = 1;
  stream(0, kinds, 20);
  wait_quiet(100000);

  // Work posted while disabled, its doorbells dropped, is found at the next enable
  for (int round = 0; round < 2; round++) begin
    int tables[$] = '{K_INDIRECT};
    int start_count = accepted[0];
    if (round == 1) begin
      // Disable in mid-stream, with NO_NOTIFY set
      notify_mode[0] = 1;
      stream_start(0, tables, 6);
      wait (accepted[0] >= start_count + 2);
    end
    q_accept_en[0] <= 1'b0;
    notify_mode[0] = 2;
    wait (!stream_go[0]);
    repeat (20) @(posedge clk);
    start_count = accepted[0];
    stream(0, tables, 3);
    repeat (300) @(posedge clk);
    if (accepted[0] != start_count) error("entries accepted while the queue was disabled");
    notify_mode[0] = 1;
    q_accept_en[0] <= 1'b1;
    db_req[0] = 1;
    wait_quiet(100000);
  end
  end_test();
endtask

// avail.idx and LAST_AVAIL past 65,535
task automatic t_wrap();
  int fast [$] = '{K_HEAD_RANGE};
  int mixed[$] = '{K_HEAD_RANGE, K_DIRECT, K_INDIRECT, K_SHORT_CMD};
  begin_test("avail_index_wrap");
  lat_min = 1;
  lat_max = 4;
  lat_long_pct = 0;
  rd_ready_pct = 100;
  accept_ready_pct = 100;
  take_pct = 100;
  compute_max = 2;
  done_pct = 100;
  fail_release_max = 0;
  stream_gap = 0;
  queue_init(0, 3, 2 * $urandom_range(31));
  stream(0, fast, 65520);
  stream(0, mixed, 60);
  wait_quiet(20000);
  if (submitted[0] < 65580) error("the run did not pass index 65,535");
  end_test();
endtask

task automatic run_all();
  passed = 0;
  failed = 0;
  cycle = 0;
  next_job = 0;
  max_outstanding = 0;
  t_direct();
  t_indirect();
  t_multi_d();
  t_malformed();
  t_chain_loop();
  t_multi_queue();
  t_job_limit();
  t_nn_race();
  t_abort();
  t_queue_faults();
  t_disable();
  t_wrap();
endtask
