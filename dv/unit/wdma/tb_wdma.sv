// Write engine testbench

module tb_wdma;

  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import tb_wdma_pkg::*;

  localparam int LB = LINE_BYTES;
  localparam int NQ = NUM_QUEUES;
  localparam int NUM_ID = 1 << AXI_ID_W;
  localparam int D_LIMIT = AXI_MAX_WR - WR_CMPL_RESERVED;
  localparam int QUEUE_CAP = 16;
  localparam int NUM_CW_TAGS = 1 << CW_TAG_W;

  typedef struct {
    bit              active;
    int              qid;
    int              rows;
    int              cols;
    fmt_out_e        fmt;
    int              elem;
    longint unsigned ldd;
    int              ndesc;
    longint unsigned desc_addr[MAX_DBUFS];
    int              desc_first[MAX_DBUFS];
    int              blocks_left;
    bit              aborted;
    longint          abort_cycle;
    bit              stored;
    int              stored_count;
    bit              last_sent;
  } job_tb_t;

  typedef struct {
    int  ctx;
    rb_t rb;
  } rb_item_t;

  typedef struct {
    bit              busy;
    int              qid;
    longint unsigned addr;
    int              nbytes;
    bit              want_err;
  } cw_out_t;

  logic                               clk;
  logic                               rst_n;
  longint                             cycle;

  // DUT ports
  logic                               awvalid;
  logic                               awready;
  logic            [    AXI_ID_W-1:0] awid;
  logic            [  AXI_ADDR_W-1:0] awaddr;
  logic            [             7:0] awlen;
  logic            [             2:0] awsize;
  logic            [             1:0] awburst;
  logic            [             3:0] awcache;
  logic            [             2:0] awprot;
  logic            [     QUEUE_W-1:0] awuser;
  logic                               wvalid;
  logic                               wready;
  logic            [  AXI_DATA_W-1:0] wdata;
  logic            [AXI_DATA_W/8-1:0] wstrb;
  logic                               wlast;
  logic                               bvalid;
  logic                               bready;
  logic            [    AXI_ID_W-1:0] bid;
  logic            [             1:0] bresp;
  logic                               rb_valid;
  logic                               rb_ready;
  rb_t                                rb;
  logic                               slot_free_valid;
  logic                               slot_free;
  logic                               sp_valid;
  logic                               sp_ready;
  sp_req_t                            sp_req;
  logic                               sp_rsp_valid;
  sp_rsp_t                            sp_rsp;
  logic                               cw_valid;
  logic                               cw_ready;
  cw_req_t                            cw;
  logic                               cwr_valid;
  cw_rsp_t                            cwr;
  job_t            [     NUM_CTX-1:0] job;
  logic            [     NUM_CTX-1:0] ctx_abort;
  logic                               stored_valid;
  ctx_t                               stored_ctx;
  logic            [     NUM_CTX-1:0] ctx_idle;
  logic            [          NQ-1:0] q_busy;
  logic                               err_valid;
  job_err_t                           err;
  logic                               stray;

  // Testbench state
  int                                 errors = 0;
  int                                 test_first_error = 0;
  int                                 passed = 0;
  int                                 failed = 0;
  int                                 sp_ready_pct = 100;
  job_tb_t                            jobs                 [    NUM_CTX];
  rb_item_t                           rb_queue             [          $];
  bit                                 slot_busy            [          2];
  logic            [      LINE_W-1:0] stage                [int];
  bit                                 poison_line          [int];
  logic            [             7:0] expect_mem           [longint unsigned];
  int                                 expect_ctx           [longint unsigned];
  bit                                 allowed              [longint unsigned];
  int                                 owner                [longint unsigned];
  cw_out_t                            cw_out               [NUM_CW_TAGS];
  cw_req_t                            cw_queue             [          $];
  int                                 cw_done = 0;
  longint                             cw_issue_cycle       [NUM_CW_TAGS];
  longint                             cw_max_wait = 0;
  longint unsigned                    err_addr_seen        [          $];
  int                                 err_ctx_seen         [          $];
  int                                 poison_seen          [          $];
  int                                 stray_count = 0;
  int                                 rsp_due              [          $];
  int                                 rsp_line             [          $];
  longint                             store_beats = 0;

  abx_wdma u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_m_axi_awvalid  (awvalid),
      .i_m_axi_awready  (awready),
      .o_m_axi_awid     (awid),
      .o_m_axi_awaddr   (awaddr),
      .o_m_axi_awlen    (awlen),
      .o_m_axi_awsize   (awsize),
      .o_m_axi_awburst  (awburst),
      .o_m_axi_awcache  (awcache),
      .o_m_axi_awprot   (awprot),
      .o_m_axi_awuser   (awuser),
      .o_m_axi_wvalid   (wvalid),
      .i_m_axi_wready   (wready),
      .o_m_axi_wdata    (wdata),
      .o_m_axi_wstrb    (wstrb),
      .o_m_axi_wlast    (wlast),
      .i_m_axi_bvalid   (bvalid),
      .o_m_axi_bready   (bready),
      .i_m_axi_bid      (bid),
      .i_m_axi_bresp    (bresp),
      .i_rb_valid       (rb_valid),
      .o_rb_ready       (rb_ready),
      .i_rb             (rb),
      .o_slot_free_valid(slot_free_valid),
      .o_slot_free      (slot_free),
      .o_sp_valid       (sp_valid),
      .i_sp_ready       (sp_ready),
      .o_sp_req         (sp_req),
      .i_sp_rsp_valid   (sp_rsp_valid),
      .i_sp_rsp         (sp_rsp),
      .i_cw_valid       (cw_valid),
      .o_cw_ready       (cw_ready),
      .i_cw             (cw),
      .o_cwr_valid      (cwr_valid),
      .o_cwr            (cwr),
      .i_job            (job),
      .i_ctx_abort      (ctx_abort),
      .o_stored_valid   (stored_valid),
      .o_stored_ctx     (stored_ctx),
      .o_ctx_idle       (ctx_idle),
      .o_q_busy         (q_busy),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_stray          (stray)
  );

  wdma_axi_sub u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .awuser (awuser),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void fail(string msg);
    errors++;
    if (errors - test_first_error < 12) $display("ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic int stage_line(int slot, int row, int line);
    return STAGE_BASE + slot * STAGE_SLOT_LINES + row * STAGE_ROW_LINES + line;
  endfunction

  // Host address of element (m, n) of a job's D
  function automatic longint unsigned d_addr(int ctx, int m, int n);
    int d;
    d = 0;
    for (int i = 0; i < jobs[ctx].ndesc; i++) begin
      if (jobs[ctx].desc_first[i] <= m) d = i;
    end
    return jobs[ctx].desc_addr[d]
           + longint'(m - jobs[ctx].desc_first[d]) * jobs[ctx].ldd * longint'(jobs[ctx].elem)
           + longint'(n * jobs[ctx].elem);
  endfunction

  // Set up a job's table entry and D descriptors
  task automatic make_job(input int ctx, input int qid, input int rows, input int cols,
                          input fmt_out_e fmt, input longint unsigned ldd, input int ndesc,
                          input longint unsigned base);
    job_tb_t j;
    job_t entry;
    int step;
    longint unsigned addr;
    j.active = 1'b1;
    j.qid = qid;
    j.rows = rows;
    j.cols = cols;
    j.fmt = fmt;
    j.elem = int'(out_bytes(fmt));
    j.ldd = ldd;
    j.ndesc = ndesc;
    j.aborted = 1'b0;
    j.abort_cycle = 0;
    j.stored = 1'b0;
    j.stored_count = 0;
    j.last_sent = 1'b0;
    j.blocks_left = 0;
    // Cut the rows at random points, one to eight descriptors
    addr = base;
    for (int d = 0; d < ndesc; d++) begin
      if (d == 0) begin
        j.desc_first[d] = 0;
      end else begin
        step = (rows - j.desc_first[d-1]) / (ndesc - d + 1);
        if (step < 1) step = 1;
        j.desc_first[d] = j.desc_first[d-1] + $urandom_range(step, 1);
        if (j.desc_first[d] > rows - (ndesc - d)) j.desc_first[d] = j.desc_first[d-1] + 1;
      end
    end
    for (int d = 0; d < ndesc; d++) begin
      int d_rows;
      d_rows = (d == ndesc - 1 ? rows : j.desc_first[d+1]) - j.desc_first[d];
      j.desc_addr[d] = addr + longint'($urandom_range(3 * LB));
      addr = j.desc_addr[d] + longint'(d_rows) * ldd * longint'(j.elem) + 64'd4096
             + longint'($urandom_range(8192));
    end
    jobs[ctx] = j;

    entry = '0;
    entry.qid = qid_t'(qid);
    entry.cmd.ldd = 32'(ldd);
    entry.cmd.m = 16'(rows);
    entry.cmd.n = 16'(cols);
    entry.dbuf_count = ($clog2(MAX_DBUFS) + 1)'(ndesc);
    for (int d = 0; d < MAX_DBUFS; d++) begin
      if (d < ndesc) begin
        entry.dbuf[d].addr = j.desc_addr[d];
        entry.dbuf[d].first_row = 16'(j.desc_first[d]);
      end else begin
        entry.dbuf[d].addr = 64'hDEAD_0000_0000 + 64'(d);
        entry.dbuf[d].first_row = 16'hFFFF;
      end
    end
    job[ctx] = entry;

    // Every D byte of the job may be written, and should be unless aborted
    for (int m = 0; m < rows; m++) begin
      for (int b = 0; b < cols * j.elem; b++) begin
        longint unsigned a;
        a = d_addr(ctx, m, 0) + longint'(b);
        if (allowed.exists(a)) fail($sformatf("job %0d overlaps another region at %h", ctx, a));
        allowed[a] = 1'b1;
        owner[a]   = ctx;
      end
    end
  endtask

  // Queue the row blocks of a job, in a random column band order
  task automatic queue_job_blocks(input int ctx);
    int n_bands;
    int m_bands;
    int order[$];
    n_bands = (jobs[ctx].cols + SUPER_N - 1) / SUPER_N;
    m_bands = (jobs[ctx].rows + ARRAY_ROWS - 1) / ARRAY_ROWS;
    for (int i = 0; i < n_bands * m_bands; i++) order.push_back(i);
    order.shuffle();
    jobs[ctx].blocks_left = order.size();
    foreach (order[k]) begin
      rb_item_t item;
      int nb;
      int mb;
      nb = order[k] % n_bands;
      mb = order[k] / n_bands;
      item.ctx = ctx;
      item.rb = '0;
      item.rb.ctx = ctx_t'(ctx);
      item.rb.m0 = 16'(mb * ARRAY_ROWS);
      item.rb.rows = (ROW_W + 1)'((jobs[ctx].rows - mb * ARRAY_ROWS) < ARRAY_ROWS
                                  ? jobs[ctx].rows - mb * ARRAY_ROWS : ARRAY_ROWS);
      item.rb.n0 = 16'(nb * SUPER_N);
      item.rb.cols = SUPER_N_W'((jobs[ctx].cols - nb * SUPER_N) < SUPER_N
                                ? jobs[ctx].cols - nb * SUPER_N : SUPER_N);
      item.rb.out_fmt = jobs[ctx].fmt;
      item.rb.job_last = k == order.size() - 1;
      rb_queue.push_back(item);
    end
  endtask

  // Post model: fill a free staging slot, then offer the row block
  always @(posedge clk) begin
    if (!rst_n) begin
      rb_valid <= 1'b0;
      slot_busy[0] = 1'b0;
      slot_busy[1] = 1'b0;
    end else begin
      if (slot_free_valid) begin
        if (!slot_busy[slot_free]) fail($sformatf("slot %0d freed twice", slot_free));
        slot_busy[slot_free] = 1'b0;
      end
      if (rb_valid && rb_ready) begin
        rb_valid <= 1'b0;
      end else if (!rb_valid && rb_queue.size() != 0 && $urandom_range(3) == 0) begin
        int s;
        s = slot_busy[0] ? (slot_busy[1] ? -1 : 1) : 0;
        // A job being aborted gets no new row blocks
        while (rb_queue.size() != 0 && jobs[rb_queue[0].ctx].aborted) void'(rb_queue.pop_front());
        if (s >= 0 && rb_queue.size() != 0) begin
          rb_item_t item;
          int ctx;
          item = rb_queue.pop_front();
          ctx = item.ctx;
          item.rb.slot = 1'(s);
          slot_busy[s] = 1'b1;
          for (int r = 0; r < int'(item.rb.rows); r++) begin
            int row_bytes;
            row_bytes = int'(item.rb.cols) * jobs[ctx].elem;
            for (int j = 0; j < STAGE_ROW_LINES; j++) begin
              logic [LINE_W-1:0] data;
              int line;
              line = stage_line(s, r, j);
              for (int i = 0; i < LB; i++) data[8*i+:8] = 8'($urandom);
              stage[line] = data;
              poison_line.delete(line);
              for (int i = 0; i < LB; i++) begin
                if (j * LB + i < row_bytes) begin
                  longint unsigned a;
                  a = d_addr(ctx, int'(item.rb.m0) + r, int'(item.rb.n0)) + longint'(j * LB + i);
                  expect_mem[a] = data[8*i+:8];
                  expect_ctx[a] = ctx;
                end
              end
            end
          end
          if (item.rb.job_last) jobs[ctx].last_sent = 1'b1;
          rb <= item.rb;
          rb_valid <= 1'b1;
        end
      end
    end
  end

  // Scratchpad read port with exact latency
  always @(posedge clk) begin
    if (!rst_n) begin
      sp_ready <= 1'b0;
      sp_rsp_valid <= 1'b0;
      rsp_due.delete();
      rsp_line.delete();
    end else begin
      if (sp_valid && sp_ready) begin
        if (sp_req.we) fail("wdma wrote the scratchpad");
        rsp_due.push_back(int'(cycle) + SPAD_RD_LAT - 1);
        rsp_line.push_back(int'(sp_req.addr));
      end
      sp_rsp_valid <= 1'b0;
      if (rsp_due.size() != 0 && rsp_due[0] == int'(cycle)) begin
        int line;
        void'(rsp_due.pop_front());
        line = rsp_line.pop_front();
        sp_rsp_valid <= 1'b1;
        sp_rsp.rdata <= stage.exists(line) ? stage[line] : 'x;
        sp_rsp.poison <= poison_line.exists(line);
        sp_rsp.corrected <= 1'b0;
      end
      sp_ready <= $urandom_range(99) < sp_ready_pct;
    end
  end

  // Completion writes
  always @(posedge clk) begin
    if (!rst_n) begin
      cw_valid <= 1'b0;
    end else begin
      if (cw_valid && cw_ready) begin
        cw_valid <= 1'b0;
        cw_issue_cycle[cw.tag] = cycle;
      end else if (!cw_valid && cw_queue.size() != 0 && $urandom_range(1) == 0) begin
        cw <= cw_queue.pop_front();
        cw_valid <= 1'b1;
      end
    end
  end

  task automatic submit_cw(input int qid, input longint unsigned addr, input int nbytes);
    int tag;
    cw_req_t req;
    forever begin
      tag = -1;
      for (int t = 0; t < NUM_CW_TAGS; t++) begin
        if (!cw_out[t].busy) begin
          tag = t;
          break;
        end
      end
      if (tag >= 0) break;
      @(posedge clk);
    end
    req = '0;
    req.tag = CW_TAG_W'(tag);
    req.qid = qid_t'(qid);
    req.addr = addr;
    req.nbytes = 7'(nbytes);
    cw_out[tag].busy = 1'b1;
    cw_out[tag].qid = qid;
    cw_out[tag].addr = addr;
    cw_out[tag].nbytes = nbytes;
    cw_out[tag].want_err = 1'b0;
    for (int i = 0; i < 64; i++) begin
      logic [7:0] value;
      value = 8'($urandom);
      req.data[8*i+:8] = value;
      if (i < nbytes) begin
        longint unsigned a;
        a = addr + longint'(i);
        if (allowed.exists(a) && !expect_ctx.exists(a) && expect_mem.exists(a)) begin
          fail("completion writes overlap");
        end
        allowed[a] = 1'b1;
        expect_mem[a] = value;
        expect_ctx[a] = -1;
        if (page_resp(a, u_mem.err_enable) != 2'b00) cw_out[tag].want_err = 1'b1;
      end
    end
    cw_queue.push_back(req);
  endtask

  // Watch completions, stores, errors and the idle flags
  always @(posedge clk) begin
    if (rst_n) begin
      if (cwr_valid) begin
        int tag;
        tag = int'(cwr.tag);
        if (!cw_out[tag].busy) begin
          fail($sformatf("completion answer for idle tag %0d", tag));
        end else begin
          if (cwr.err != cw_out[tag].want_err)
            fail($sformatf("completion tag %0d err %0b", tag, cwr.err));
          // Every byte must already be in memory unless its page failed
          for (int i = 0; i < cw_out[tag].nbytes; i++) begin
            longint unsigned a;
            a = cw_out[tag].addr + longint'(i);
            if (page_resp(
                    a, u_mem.err_enable
                ) == 2'b00 && u_mem.read_byte(
                    a
                ) !== expect_mem[a]) begin
              fail($sformatf("completion tag %0d answered before byte %h was written", tag, a));
              break;
            end
          end
          if (cycle - cw_issue_cycle[tag] > cw_max_wait) cw_max_wait = cycle - cw_issue_cycle[tag];
          cw_out[tag].busy = 1'b0;
          cw_done++;
        end
      end

      if (stored_valid) begin
        int c;
        c = int'(stored_ctx);
        if (!jobs[c].active) fail($sformatf("stored for idle context %0d", c));
        else if (jobs[c].aborted) fail($sformatf("stored for aborted context %0d", c));
        else begin
          jobs[c].stored_count++;
          jobs[c].stored = 1'b1;
          if (!jobs[c].last_sent || rb_valid && int'(rb.ctx) == c) begin
            fail($sformatf("context %0d stored before its last row block", c));
          end
          // Everything of the job must be in memory with its B response
          foreach (expect_ctx[a]) begin
            if (expect_ctx[a] == c && page_resp(
                    a, u_mem.err_enable
                ) == 2'b00 && u_mem.read_byte(
                    a
                ) !== expect_mem[a]) begin
              fail($sformatf("context %0d stored with byte %h missing", c, a));
              break;
            end
          end
          for (int id = NQ; id < 2 * NQ; id++) begin
            foreach (u_mem.b_wait[id][k]) begin
              if (expect_ctx.exists(
                      u_mem.b_wait[id][k].addr + longint'(LB - 1)
                  ) || expect_ctx.exists(
                      u_mem.b_wait[id][k].addr
                  )) begin
                longint unsigned a0;
                a0 = u_mem.b_wait[id][k].addr;
                for (int i = 0; i < LB; i++) begin
                  if (expect_ctx.exists(a0 + longint'(i)) && expect_ctx[a0+longint'(i)] == c) begin
                    fail($sformatf("context %0d stored with burst %h unanswered", c, a0));
                    break;
                  end
                end
              end
            end
          end
          foreach (u_mem.aw_order[k]) begin
            for (int i = 0; i < LB; i++) begin
              longint unsigned a;
              a = u_mem.aw_order[k].addr + longint'(i);
              if (expect_ctx.exists(a) && expect_ctx[a] == c) begin
                fail($sformatf(
                     "context %0d stored with burst %h still in W", c, u_mem.aw_order[k].addr));
                break;
              end
            end
          end
        end
      end

      if (err_valid) begin
        if (err.code == ST_WRITE_ERROR) begin
          // A D write error carries detail 1 (status code table)
          if (err.detail != 8'd1) fail($sformatf("WRITE_ERROR detail %0d", err.detail));
          err_addr_seen.push_back(err.addr);
          err_ctx_seen.push_back(int'(err.ctx));
        end else if (err.code == ST_POISON) begin
          poison_seen.push_back(int'(err.ctx));
        end else begin
          fail($sformatf("unexpected error code %h", err.code));
        end
      end

      if (stray) stray_count++;
      check_strobes();
    end
  end

  // Check every strobed byte when it is written: it must lie in a D row or a
  // completion, on its queue's ID, and carry the value staged for it. Bytes of
  // an aborted job may carry any value.
  function automatic void check_strobes();
    while (u_mem.strobe_log.size() != 0) begin
      wbyte_t w;
      int c;
      w = u_mem.strobe_log.pop_front();
      if (!allowed.exists(w.addr)) begin
        fail($sformatf("strobe on byte %h outside every D row and completion (ID %0d)", w.addr, w.id
             ));
        continue;
      end
      c = owner.exists(w.addr) ? owner[w.addr] : -1;
      if (c < 0) begin
        if (expect_mem.exists(w.addr) && w.data !== expect_mem[w.addr]) begin
          fail($sformatf(
               "completion byte %h written as %h, expected %h", w.addr, w.data, expect_mem[w.addr]
               ));
        end
        continue;
      end
      if (w.id != NQ + jobs[c].qid) begin
        fail($sformatf("D byte %h of context %0d written on ID %0d", w.addr, c, w.id));
      end
      if (jobs[c].aborted) continue;
      if (!expect_ctx.exists(w.addr) || expect_ctx[w.addr] != c) begin
        fail($sformatf(
             "strobe on D byte %h of context %0d before its row block was staged", w.addr, c));
      end else if (w.data !== expect_mem[w.addr]) begin
        fail($sformatf(
             "D byte %h written as %h, expected %h (context %0d)",
             w.addr,
             w.data,
             expect_mem[w.addr],
             c
             ));
      end
    end
  endfunction

  task automatic begin_test(input string name);
    $display("TEST %s at cycle %0d", name, cycle);
    $fflush();
    test_first_error = errors;
  endtask

  task automatic end_test(input string name, input int start_errors, input string note = "");
    if (errors + u_mem.errors == start_errors) begin
      passed++;
      $display("PASS %s%s", name, note);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors + u_mem.errors - start_errors);
    end
    $fflush();
  endtask

  task automatic set_mem(input int aw_pct, input int w_pct, input int b_pct, input int lat_lo,
                         input int lat_hi);
    u_mem.aw_ready_pct = aw_pct;
    u_mem.w_ready_pct = w_pct;
    u_mem.b_valid_pct = b_pct;
    u_mem.lat_min = lat_lo;
    u_mem.lat_max = lat_hi;
  endtask

  // Wait until every queued row block and completion write is done
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    forever begin
      bit busy;
      busy = rb_queue.size() != 0 || rb_valid || cw_queue.size() != 0 || cw_valid
             || u_mem.outstanding != 0 || slot_busy[0] || slot_busy[1];
      for (int t = 0; t < NUM_CW_TAGS; t++) if (cw_out[t].busy) busy = 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (jobs[c].active && !jobs[c].aborted && !jobs[c].stored) busy = 1'b1;
      end
      if (!busy) break;
      if (waited++ > limit) begin
        fail("timed out waiting for stores to finish");
        for (int c = 0; c < NUM_CTX; c++) begin
          if (jobs[c].active && !jobs[c].aborted && !jobs[c].stored) begin
            $display("  context %0d not stored, last sent %0b", c, jobs[c].last_sent);
          end
        end
        $display("  rb queue %0d, cw queue %0d, outstanding %0d, slots %0b%0b", rb_queue.size(),
                 cw_queue.size(), u_mem.outstanding, slot_busy[1], slot_busy[0]);
        break;
      end
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  // Compare memory with what the jobs and completions should have left
  task automatic check_memory();
    int bad;
    bad = 0;
    foreach (expect_mem[a]) begin
      int c;
      c = expect_ctx[a];
      if (c >= 0 && jobs[c].aborted) continue;
      if (page_resp(a, u_mem.err_enable) != 2'b00) continue;
      if (u_mem.read_byte(a) !== expect_mem[a]) begin
        if (bad++ < 8) begin
          fail($sformatf(
               "byte %h is %h, expected %h (context %0d)", a, u_mem.read_byte(a), expect_mem[a], c
               ));
        end
      end
    end
    foreach (u_mem.mem[a]) begin
      if (!allowed.exists(a)) begin
        if (bad++ < 8) fail($sformatf("byte %h written outside every D row and completion", a));
      end
    end
    if (bad != 0) $display("  %0d bad bytes", bad);
  endtask

  task automatic check_quiet();
    if (q_busy != '0) fail($sformatf("queues busy when drained: %b", q_busy));
    if (ctx_idle != '1) fail($sformatf("contexts not idle when drained: %b", ctx_idle));
    for (int c = 0; c < NUM_CTX; c++) begin
      if (jobs[c].active && !jobs[c].aborted && jobs[c].stored_count != 1) begin
        fail($sformatf("context %0d stored %0d times", c, jobs[c].stored_count));
      end
    end
  endtask

  // Forget finished jobs and memory so the next test starts clean
  task automatic clear_state();
    for (int c = 0; c < NUM_CTX; c++) jobs[c].active = 1'b0;
    expect_mem.delete();
    expect_ctx.delete();
    allowed.delete();
    owner.delete();
    u_mem.mem.delete();
    u_mem.write_cycle.delete();
    err_addr_seen.delete();
    err_ctx_seen.delete();
    poison_seen.delete();
    poison_line.delete();
  endtask

  function automatic longint unsigned rand_base();
    return {$urandom_range(32'h0FFF_FFFF), 6'b000000} + 64'h20_0000_0000;
  endfunction

  `include "tb_wdma_tests.svh"

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    ctx_abort = '0;
    job = '0;
    for (int c = 0; c < NUM_CTX; c++) jobs[c].active = 1'b0;
    for (int t = 0; t < NUM_CW_TAGS; t++) cw_out[t].busy = 1'b0;
    void'($urandom(32'd20261221));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("wdma testbench: %s build, %0d-byte lines, %0d queues", BUILD_NAME, LB, NQ);

    run_tests();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    wait (cycle > 64'd3_000_000);
    $display("FAIL timeout at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
