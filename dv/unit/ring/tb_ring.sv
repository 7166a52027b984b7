// Ring unit testbench

module tb_ring;
  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int NQ = NUM_QUEUES;
  localparam int NC = NUM_CTX;

  logic clk;
  logic rst_n;

  q_cfg_t [NQ-1:0] q_cfg;
  logic [NQ-1:0] q_doorbell;
  logic [NQ-1:0] q_accept_en;
  logic [NQ-1:0] q_stop;
  logic [NQ-1:0] q_clear;
  logic [NQ-1:0][15:0] q_last_avail;
  logic [NQ-1:0] q_idle;
  logic rd_valid;
  logic rd_ready;
  ring_rd_req_t rd_req;
  logic rsp_valid;
  ring_rd_rsp_t rsp;
  logic accept_valid;
  logic accept_ready;
  accept_t accept;
  logic [NQ-1:0] done_valid;
  logic [NQ-1:0][2:0] done_count;
  logic nn_valid;
  logic nn_ready;
  qid_t nn_qid;
  logic nn_set;
  logic [NQ-1:0] nn_done;
  job_t [NC-1:0] job;
  logic [NC-1:0] ctx_busy;
  logic [NQ-1:0] disp_valid;
  ctx_t [NQ-1:0] disp_ctx;
  logic [NQ-1:0] disp_take;
  logic [NQ-1:0] take_mask;
  logic walk_fail_valid;
  job_err_t walk_fail;
  logic qerr_valid;
  q_err_t qerr;
  logic [NC-1:0] ctx_abort;
  logic [NC-1:0] ctx_release;
  logic [NC-1:0] ctx_idle;

  abx_ring dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_q_cfg          (q_cfg),
      .i_q_doorbell     (q_doorbell),
      .i_q_accept_en    (q_accept_en),
      .i_q_stop         (q_stop),
      .i_q_clear        (q_clear),
      .o_q_last_avail   (q_last_avail),
      .o_q_idle         (q_idle),
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd_req         (rd_req),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp),
      .o_accept_valid   (accept_valid),
      .i_accept_ready   (accept_ready),
      .o_accept         (accept),
      .i_q_done_valid   (done_valid),
      .i_q_done_count   (done_count),
      .o_nn_valid       (nn_valid),
      .i_nn_ready       (nn_ready),
      .o_nn_qid         (nn_qid),
      .o_nn_set         (nn_set),
      .i_nn_done        (nn_done),
      .o_job            (job),
      .o_ctx_busy       (ctx_busy),
      .o_disp_valid     (disp_valid),
      .o_disp_ctx       (disp_ctx),
      .i_disp_take      (disp_take),
      .o_walk_fail_valid(walk_fail_valid),
      .o_walk_fail      (walk_fail),
      .o_qerr_valid     (qerr_valid),
      .o_qerr           (qerr),
      .i_ctx_abort      (ctx_abort),
      .i_ctx_release    (ctx_release),
      .o_ctx_idle       (ctx_idle)
  );

  // The sequencer takes an offer in the cycle it sees it
  assign disp_take = disp_valid & take_mask;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  `include "ring_model.svh"

  // Test bookkeeping
  int errors;
  int passed;
  int failed;
  longint cycle;
  string test_name;
  longint test_start;
  longint test_limit = 3_000_000;

  function automatic void error(string msg);
    errors++;
    if (errors <= 12) begin
      $display("  error at cycle %0d: %s", cycle, msg);
      $fflush();
    end
  endfunction

  // Knobs of the port models
  int rd_ready_pct;
  int lat_min;
  int lat_max;
  int lat_long_pct;
  int accept_ready_pct;
  int nn_ready_pct;
  int nn_delay_max;
  int take_pct;
  int compute_max;
  int done_pct;
  int fail_release_max;

  // Jobs by id
  expect_t jobs[int];
  int next_job;
  bit job_final[int];
  bit job_aborted[int];

  // Per queue: driver shadow and bookkeeping
  longint desc_base[NQ];
  longint avail_base[NQ];
  longint used_base[NQ];
  longint data_base[NQ];
  int qsize[NQ];
  int avail_shadow[NQ];
  int posted[NQ][$];
  int records[NQ][$];
  int disp_order[NQ][$];
  int free_desc[NQ][$];
  int desc_owner[NQ][int];
  int accepted[NQ];
  int returned[NQ];
  int submitted[NQ];
  int stream_kinds[NQ][$];
  int stream_count[NQ];
  bit stream_go[NQ];
  int stream_gap;
  int pending[NQ];
  int notify_mode[NQ];
  bit db_req[NQ];
  bit clear_req[NQ];
  int data_slot[NQ];
  bit q_faulted[NQ];
  int exp_qerr_code[NQ];
  longint exp_qerr_addr[NQ];
  int exp_qerr_head[NQ];
  int qerr_seen[NQ];

  // Per context
  localparam int PH_FREE = 0;
  localparam int PH_WALK = 1;
  localparam int PH_FAILED = 2;
  localparam int PH_DISP = 3;
  localparam int PH_ABORT = 4;
  int ctx_phase[NC];
  int ctx_job[NC];
  longint ctx_due[NC];
  bit abort_drop[NC];

  // Outstanding reads of the port model
  typedef struct {
    int     tag;
    int     qid;
    longint addr;
    longint due;
    bit     dead;
  } read_t;
  read_t reads[$];
  int max_outstanding;

  // NO_NOTIFY writes in flight, per queue in order
  typedef struct {
    bit     set;
    longint due;
  } nn_t;
  nn_t nn_pend[NQ][$];
  int nn_clear_events;
  int skipped_rings;
  int kind_count[32];
  int code_count[256];
  int detail_count[16];
  bit prev_rd_valid;
  int prev_rd_tag;
  longint abort_cycle[NC];
  bit hook_nn_clear;
  int hook_queue;

  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  function automatic bit ctx_read_live(int c);
    foreach (reads[i]) begin
      if (reads[i].tag == c && !reads[i].dead) return 1;
    end
    return 0;
  endfunction

  function automatic bit queue_reads(int q);
    foreach (reads[i]) begin
      if (reads[i].qid == q) return 1;
    end
    return 0;
  endfunction

  // Check a finished walk against the model
  function automatic void check_dispatch(int c, int q);
    expect_t e = jobs[ctx_job[c]];
    if (e.outcome != OUT_OK) begin
      error($sformatf(
            "q%0d head %0d dispatched, model expects code %02x detail %0d",
            q,
            e.head,
            e.code,
            e.detail
            ));
      return;
    end
    if (job[c].qid != qid_t'(q) || int'(job[c].head) != e.head) begin
      error($sformatf("ctx %0d job table names q%0d head %0d", c, job[c].qid, job[c].head));
    end
    if (job[c].cmd != e.cmd) error($sformatf("q%0d head %0d command block differs", q, e.head));
    if (!job[c].status_valid || job[c].status_addr != e.status_addr) begin
      error($sformatf(
            "q%0d head %0d status buffer %0d %x, expected %x",
            q,
            e.head,
            job[c].status_valid,
            job[c].status_addr,
            e.status_addr
            ));
    end
    if (int'(job[c].dbuf_count) != e.dcount) begin
      error($sformatf(
            "q%0d head %0d has %0d D buffers, expected %0d", q, e.head, job[c].dbuf_count, e.dcount
            ));
    end
    for (int j = 0; j < e.dcount && j < MAX_DBUFS; j++) begin
      if (job[c].dbuf[j].addr != e.daddr[j]) begin
        error($sformatf(
              "q%0d head %0d D buffer %0d address %x, expected %x",
              q,
              e.head,
              j,
              job[c].dbuf[j].addr,
              e.daddr[j]
              ));
      end
      // First rows are exact below M and only need to be at or past M beyond it
      if (e.dfirst[j] < longint'(job[c].cmd.m)) begin
        if (longint'(job[c].dbuf[j].first_row) != e.dfirst[j]) begin
          error($sformatf(
                "q%0d head %0d D buffer %0d first row %0d, expected %0d",
                q,
                e.head,
                j,
                job[c].dbuf[j].first_row,
                e.dfirst[j]
                ));
        end
      end else if (job[c].dbuf[j].first_row < job[c].cmd.m) begin
        error($sformatf(
              "q%0d head %0d D buffer %0d first row %0d below M",
              q,
              e.head,
              j,
              job[c].dbuf[j].first_row
              ));
      end
    end
  endfunction

  function automatic void check_fail(int c);
    expect_t e = jobs[ctx_job[c]];
    if (e.outcome != OUT_FAIL) begin
      error($sformatf(
            "q%0d head %0d failed with %02x detail %0d, model expects outcome %0d",
            e.qid,
            e.head,
            walk_fail.code,
            walk_fail.detail,
            e.outcome
            ));
      return;
    end
    if (int'(walk_fail.code) != e.code || int'(walk_fail.detail) != e.detail ||
        walk_fail.addr != e.addr) begin
      error($sformatf(
            "q%0d head %0d failed with %02x/%0d/%x, expected %02x/%0d/%x",
            e.qid,
            e.head,
            walk_fail.code,
            walk_fail.detail,
            walk_fail.addr,
            e.code,
            e.detail,
            e.addr
            ));
    end
    if (job[c].status_valid != e.status_valid ||
        (e.status_valid && job[c].status_addr != e.status_addr)) begin
      error($sformatf(
            "q%0d head %0d status buffer %0d %x, expected %0d %x",
            e.qid,
            e.head,
            job[c].status_valid,
            job[c].status_addr,
            e.status_valid,
            e.status_addr
            ));
    end
  endfunction

  // Port models: read port, completion unit, sequencer and ras
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      rd_ready <= 1'b0;
      rsp_valid <= 1'b0;
      accept_ready <= 1'b0;
      nn_ready <= 1'b0;
      nn_done <= '0;
      done_valid <= '0;
      ctx_release <= '0;
      take_mask <= '0;
      q_doorbell <= '0;
      q_clear <= '0;
    end else begin
      // Stop a test that hangs
      if (cycle - test_start > test_limit) begin
        error($sformatf("test %s hung", test_name));
        for (int q = 0; q < NQ; q++) begin
          $display(
              "  q%0d: submitted %0d accepted %0d returned %0d posted %0d records %0d free %0d idle %0d last_avail %0d",
              q, submitted[q], accepted[q], returned[q], posted[q].size(), records[q].size(),
              free_desc[q].size(), q_idle[q], q_last_avail[q]);
        end
        for (int c = 0; c < NC; c++)
        $display("  ctx %0d phase %0d busy %0d", c, ctx_phase[c], ctx_busy[c]);
        $display("FAIL %s (hung)", test_name);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
      end

      // Context occupancy agrees with the model
      for (int c = 0; c < NC; c++) begin
        if (ctx_busy[c] != (ctx_phase[c] != PH_FREE) && !ctx_release[c]) begin
          error($sformatf("context %0d busy %0d in phase %0d", c, ctx_busy[c], ctx_phase[c]));
        end
      end

      // Read requests and their responses in random order
      if (rd_valid && rd_ready) begin
        automatic read_t r;
        r.tag = rd_req.tag;
        r.qid = rd_req.qid;
        r.addr = rd_req.addr;
        r.due = cycle + (pct(lat_long_pct) ? 200 + $urandom_range(300) :
                         lat_min + $urandom_range(lat_max - lat_min));
        r.dead = 0;
        reads.push_back(r);
        if (rd_req.addr[5:0] != 0) error("ring read not 64-byte aligned");
        foreach (reads[i]) begin
          if (i < reads.size() - 1 && reads[i].tag == r.tag && !reads[i].dead) begin
            error($sformatf("second live read on tag %0d", r.tag));
          end
        end
        if (rd_req.tag[CTX_W] && int'(rd_req.tag[CTX_W-1:0]) != int'(rd_req.qid)) begin
          error("poll tag and queue differ");
        end
        // An aborted context may only finish handing over a read it had already offered
        if (!rd_req.tag[CTX_W]) begin
          automatic int c = rd_req.tag[CTX_W-1:0];
          automatic
          bit
          offered = (prev_rd_valid && prev_rd_tag == c) || cycle <= abort_cycle[c] + 2;
          if (!(ctx_phase[c] == PH_WALK || (ctx_phase[c] == PH_ABORT && offered)) ||
              int'(job[c].qid) != int'(rd_req.qid)) begin
            error($sformatf("read for context %0d in phase %0d", c, ctx_phase[c]));
          end
        end
      end
      if (reads.size() > max_outstanding) max_outstanding = reads.size();
      prev_rd_valid = rd_valid && !rd_ready;
      prev_rd_tag   = rd_req.tag;
      rd_ready <= pct(rd_ready_pct);

      // Kill reads of aborted contexts and stopped queues
      foreach (reads[i]) begin
        if (reads[i].tag < NC && ctx_abort[reads[i].tag]) reads[i].dead = 1;
        if (reads[i].tag >= NC && q_stop[reads[i].tag-NC]) reads[i].dead = 1;
        if (q_stop[reads[i].qid]) reads[i].dead = 1;
      end
      begin
        automatic int pick[$];
        automatic int n;
        foreach (reads[i]) begin
          if (reads[i].due <= cycle && !reads[i].dead) pick.push_back(i);
        end
        rsp_valid <= 1'b0;
        if (pick.size() > 0) begin
          n = pick[$urandom_range(pick.size()-1)];
          rsp_valid <= 1'b1;
          rsp.tag   <= RING_TAG_W'(reads[n].tag);
          rsp.err   <= block_err(reads[n].addr);
          rsp.data  <= mem_rd(reads[n].addr, 64);
          reads.delete(n);
        end
        for (int i = reads.size() - 1; i >= 0; i--) begin
          if (reads[i].dead && reads[i].due <= cycle) reads.delete(i);
        end
      end

      // Accept records
      accept_ready <= pct(accept_ready_pct);
      if (accept_valid && accept_ready) begin
        automatic int q = accept.qid;
        automatic int c = accept.ctx;
        if (posted[q].size() == 0) begin
          error($sformatf("q%0d accepted head %0d that was never made available", q, accept.head));
        end else begin
          automatic int id = posted[q].pop_front();
          if (int'(accept.head) != jobs[id].head) begin
            error($sformatf(
                  "q%0d accepted head %0d, avail ring holds %0d", q, accept.head, jobs[id].head));
          end
          if (int'(q_last_avail[q]) != (accepted[q] & 16'hFFFF)) begin
            error($sformatf(
                  "q%0d LAST_AVAIL %0d, expected %0d", q, q_last_avail[q], accepted[q] & 16'hFFFF));
          end
          if (ctx_phase[c] != PH_FREE || ctx_busy[c]) error($sformatf("context %0d reused", c));
          accepted[q]++;
          records[q].push_back(id);
          if (records[q].size() > MAX_JOBS_PER_QUEUE) begin
            error($sformatf("q%0d holds %0d unreturned jobs", q, records[q].size()));
          end
          ctx_phase[c] = PH_WALK;
          ctx_job[c]   = id;
          disp_order[q].push_back(c);
        end
      end

      // NO_NOTIFY writes complete in order and land in memory
      nn_ready <= pct(nn_ready_pct);
      if (nn_valid && nn_ready) begin
        automatic nn_t w;
        w.set = nn_set;
        w.due = cycle + 1 + $urandom_range(nn_delay_max);
        if (nn_pend[nn_qid].size() > 0 && nn_pend[nn_qid][$].due > w.due) begin
          w.due = nn_pend[nn_qid][$].due;
        end
        nn_pend[nn_qid].push_back(w);
        if (!nn_set) begin
          nn_clear_events++;
          if (hook_nn_clear && int'(nn_qid) == hook_queue) hook_nn_clear = 0;
        end
      end
      for (int q = 0; q < NQ; q++) begin
        nn_done[q] <= 1'b0;
        if (nn_pend[q].size() > 0 && nn_pend[q][0].due <= cycle) begin
          automatic nn_t w = nn_pend[q].pop_front();
          mem_wr(used_base[q], 2, 512'(w.set));
          nn_done[q] <= 1'b1;
        end
      end

      // Walk failures
      if (walk_fail_valid) begin
        automatic int c = walk_fail.ctx;
        if (ctx_phase[c] == PH_WALK) begin
          if (!ctx_idle[c]) error($sformatf("context %0d not idle at its walk failure", c));
          check_fail(c);
          ctx_phase[c] = PH_FAILED;
          ctx_due[c]   = cycle + 1 + $urandom_range(fail_release_max);
          foreach (disp_order[jobs[ctx_job[c]].qid][i]) begin
            if (disp_order[jobs[ctx_job[c]].qid][i] == c) begin
              disp_order[jobs[ctx_job[c]].qid].delete(i);
              break;
            end
          end
        end else if (ctx_phase[c] != PH_ABORT) begin
          error($sformatf("walk failure for context %0d in phase %0d", c, ctx_phase[c]));
        end
      end

      // Dispatch in acceptance order
      for (int q = 0; q < NQ; q++) begin
        if (disp_take[q]) begin
          automatic int c = disp_ctx[q];
          if (disp_order[q].size() == 0 || disp_order[q][0] != c) begin
            error($sformatf("q%0d dispatched context %0d out of order", q, c));
          end else begin
            void'(disp_order[q].pop_front());
          end
          if (ctx_phase[c] != PH_WALK) begin
            error($sformatf("q%0d dispatched context %0d in phase %0d", q, c, ctx_phase[c]));
          end else begin
            check_dispatch(c, q);
            ctx_phase[c] = PH_DISP;
            ctx_due[c]   = cycle + 1 + $urandom_range(compute_max);
          end
        end
      end
      for (int q = 0; q < NQ; q++) begin
        take_mask[q] <= pct(take_pct);
      end

      // Releases, once the walker is idle for the context
      for (int c = 0; c < NC; c++) begin
        ctx_release[c] <= 1'b0;
        if (abort_drop[c]) begin
          ctx_abort[c] <= 1'b0;
          abort_drop[c] = 0;
        end
        if ((ctx_phase[c] == PH_FAILED || ctx_phase[c] == PH_DISP || ctx_phase[c] == PH_ABORT) &&
            ctx_due[c] <= cycle && ctx_idle[c] && !ctx_release[c] &&
            !(ctx_phase[c] == PH_ABORT && ctx_read_live(
                c
            ))) begin
          ctx_release[c] <= 1'b1;
          job_final[ctx_job[c]] = 1;
          if (ctx_phase[c] == PH_ABORT) abort_drop[c] = 1;
          ctx_phase[c] = PH_FREE;
        end
      end

      // Returns: leading finished records of a queue share one used.idx write
      for (int q = 0; q < NQ; q++) begin
        done_valid[q] <= 1'b0;
        if (records[q].size() > 0 && job_final[records[q][0]] && pct(done_pct)) begin
          automatic int n = 0;
          while (n < records[q].size() && n < 4 && job_final[records[q][n]]) n++;
          for (int i = 0; i < n; i++) begin
            automatic int id = records[q].pop_front();
            for (int j = 0; j < jobs[id].ndesc; j++) begin
              free_desc[q].push_back(jobs[id].descs[j]);
`ifdef TB_DEBUG
              if (desc_owner[q][jobs[id].descs[j]] != id)
                $display(
                    "c%0d FREE q%0d desc %0d by job %0d owned by %0d ndesc %0d descs %p",
                    cycle,
                    q,
                    jobs[id].descs[j],
                    id,
                    desc_owner[q][jobs[id].descs[j]],
                    jobs[id].ndesc,
                    jobs[id].descs
                );
`endif
              desc_owner[q].delete(jobs[id].descs[j]);
            end
            jobs.delete(id);
            job_final.delete(id);
          end
          done_valid[q] <= 1'b1;
          done_count[q] <= 3'(n);
          returned[q] += n;
        end
      end

      // Queue faults
      if (qerr_valid) begin
        automatic int q = qerr.qid;
        qerr_seen[q]++;
        if (exp_qerr_code[q] == 0) begin
          error($sformatf(
                "unexpected queue fault on q%0d code %02x addr %x", q, qerr.code, qerr.addr));
        end else if (int'(qerr.code) != exp_qerr_code[q] || qerr.addr != exp_qerr_addr[q]) begin
          error($sformatf(
                "q%0d fault %02x at %x, expected %02x at %x",
                q,
                qerr.code,
                qerr.addr,
                exp_qerr_code[q],
                exp_qerr_addr[q]
                ));
        end
        // RING_CORRUPT names the avail.idx it read
        if (int'(qerr.code) == LOG_RING_CORRUPT && int'(qerr.head) != exp_qerr_head[q]) begin
          error($sformatf("q%0d RING_CORRUPT head %0d, expected %0d", q, qerr.head,
                          exp_qerr_head[q]));
        end
        q_faulted[q] = 1;
      end

      // Doorbell pulses
      for (int q = 0; q < NQ; q++) begin
        q_doorbell[q] <= db_req[q];
        db_req[q] = 0;
        q_clear[q] <= clear_req[q];
        clear_req[q] = 0;
      end
    end
  end

`ifdef TB_DEBUG
  `include "debug.svh"
`endif
  `include "ring_driver.svh"
  `include "ring_tests.svh"

  initial stream_all();

  initial begin
    run_all();
    $display("%0d passed, %0d failed", passed, failed);
    $display("DONE tb_ring");
    $finish;
  end

endmodule : tb_ring
