// Read engine testbench

module tb_rdma;

  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import tb_rdma_pkg::*;

  localparam int LB = LINE_BYTES;
  localparam int NQ = NUM_QUEUES;
  localparam int NUM_LINES = SPAD_LINES;
  localparam int QUEUE_CAP = 32;
  localparam int OPERAND_LIMIT = AXI_MAX_RD - RD_RING_RESERVED;
  localparam int NUM_TAGS = 1 << LD_TAG_W;
  localparam int NUM_RING_TAGS = 1 << RING_TAG_W;

  typedef struct {
    int              tag;
    int              ctx;
    int              qid;
    longint unsigned addr;
    longint unsigned stride;
    int              row_bytes;
    int              rows;
    int              dst;
    int              pitch;
    int              span;
    bit              accepted;
    longint          accept_cycle;
    bit              killed;
    longint          kill_cycle;
    bit              done;
    int              lines_expected;
    int              lines_written;
  } load_t;

  typedef struct {
    int                req;
    logic [LINE_W-1:0] data;
    bit                written;
  } line_exp_t;

  typedef struct {
    bit              busy;
    int              qid;
    longint unsigned addr;
    bit              killed;
  } ring_out_t;

  typedef struct {
    int              tag;
    int              qid;
    longint unsigned addr;
  } ring_item_t;

  logic                             clk;
  logic                             rst_n;
  longint                           cycle;

  // DUT ports
  logic                             arvalid;
  logic                             arready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic            [           3:0] arcache;
  logic            [           2:0] arprot;
  logic            [   QUEUE_W-1:0] aruser;
  logic                             rvalid;
  logic                             rready;
  logic            [  AXI_ID_W-1:0] rid;
  logic            [AXI_DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;
  logic                             ring_valid;
  logic                             ring_ready;
  ring_rd_req_t                     ring_req;
  logic                             ring_rsp_valid;
  ring_rd_rsp_t                     ring_rsp;
  logic                             ld_valid;
  logic                             ld_ready;
  ld_req_t                          ld;
  logic                             ld_done_valid;
  logic            [  LD_TAG_W-1:0] ld_done_tag;
  logic                             sp_valid;
  logic                             sp_ready;
  sp_req_t                          sp_req;
  logic            [   NUM_CTX-1:0] ctx_abort;
  logic            [        NQ-1:0] q_kill;
  logic                             err_valid;
  job_err_t                         err;
  logic            [        NQ-1:0] q_busy;
  logic            [   NUM_CTX-1:0] ctx_idle;
  logic            [   NUM_CTX-1:0] ctx_read_shown;
  logic                             stray;

  // Testbench state
  int                               errors = 0;
  int                               test_first_error = 0;
  int                               passed = 0;
  int                               failed = 0;
  int                               sp_ready_pct = 100;
  int                               ld_gap_pct = 0;
  load_t                            loads                [int];
  int                               next_load = 0;
  int                               issue_queue          [            $];
  int                               tag_owner            [     NUM_TAGS];
  line_exp_t                        expected             [int];
  bit                               line_busy            [    NUM_LINES];
  int                               alloc_ptr = 0;
  ring_out_t                        ring_out             [NUM_RING_TAGS];
  ring_item_t                       ring_queue           [            $];
  int                               ring_responses = 0;
  int                               stray_count = 0;
  longint                           lines_total = 0;
  longint                           sp_present_start = 0;
  bit                               sp_present = 1'b0;
  longint unsigned                  err_seen             [            $];
  int                               err_ctx_seen         [            $];
  bit                               checking_busy = 1'b1;
  bit                               ctx_blocked          [      NUM_CTX];
  bit                               q_blocked            [           NQ];
  int                               model_q_out_d        [           NQ];
  bit                               ar_wait_prev = 1'b0;
  int                               reads_checked = 0;
  int                               reads_shown          [      NUM_CTX];
  longint                           first_ar_cycle       [      NUM_CTX];
  longint                           first_shown_cycle    [      NUM_CTX];

  abx_rdma u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_m_axi_arvalid (arvalid),
      .i_m_axi_arready (arready),
      .o_m_axi_arid    (arid),
      .o_m_axi_araddr  (araddr),
      .o_m_axi_arlen   (arlen),
      .o_m_axi_arsize  (arsize),
      .o_m_axi_arburst (arburst),
      .o_m_axi_arcache (arcache),
      .o_m_axi_arprot  (arprot),
      .o_m_axi_aruser  (aruser),
      .i_m_axi_rvalid  (rvalid),
      .o_m_axi_rready  (rready),
      .i_m_axi_rid     (rid),
      .i_m_axi_rdata   (rdata),
      .i_m_axi_rresp   (rresp),
      .i_m_axi_rlast   (rlast),
      .i_ring_valid    (ring_valid),
      .o_ring_ready    (ring_ready),
      .i_ring_req      (ring_req),
      .o_ring_rsp_valid(ring_rsp_valid),
      .o_ring_rsp      (ring_rsp),
      .i_ld_valid      (ld_valid),
      .o_ld_ready      (ld_ready),
      .i_ld            (ld),
      .o_ld_done_valid (ld_done_valid),
      .o_ld_done_tag   (ld_done_tag),
      .o_sp_valid      (sp_valid),
      .i_sp_ready      (sp_ready),
      .o_sp_req        (sp_req),
      .i_ctx_abort     (ctx_abort),
      .i_q_kill        (q_kill),
      .o_err_valid     (err_valid),
      .o_err           (err),
      .o_q_busy        (q_busy),
      .o_ctx_idle      (ctx_idle),
      .o_ctx_read_shown(ctx_read_shown),
      .o_stray         (stray)
  );

  rdma_axi_sub u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .aruser (aruser),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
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

  // Expected content of one scratchpad line of a load
  function automatic logic [LINE_W-1:0] expect_line(load_t l, int row, int line);
    logic [LINE_W-1:0] data;
    for (int i = 0; i < LB; i++) begin
      int index;
      index = line * LB + i;
      data[8*i+:8] = index < l.row_bytes ?
          mem_byte(l.addr + longint'(row) * l.stride + longint'(index)) : 8'h00;
    end
    return data;
  endfunction

  // Claim a free run of scratchpad lines
  function automatic int try_alloc(int span);
    for (int attempt = 0; attempt < 2; attempt++) begin
      int base;
      bit clear;
      base = alloc_ptr;
      if (base + span > NUM_LINES) base = 0;
      clear = 1'b1;
      for (int i = 0; i < span; i++) begin
        if (line_busy[base+i]) begin
          clear = 1'b0;
          break;
        end
      end
      if (clear) begin
        for (int i = 0; i < span; i++) line_busy[base+i] = 1'b1;
        alloc_ptr = base + span;
        return base;
      end
      alloc_ptr = 0;
    end
    return -1;
  endfunction

  function automatic int free_tag();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_owner[t] < 0) return t;
    end
    return -1;
  endfunction

  // Release a finished load's lines and tag
  function automatic void retire(int id);
    load_t l;
    l = loads[id];
    for (int r = 0; r < l.rows; r++) begin
      for (int j = 0; j < (l.row_bytes + LB - 1) / LB; j++) begin
        expected.delete((l.dst + r * l.pitch + j) % NUM_LINES);
      end
    end
    for (int i = 0; i < l.span; i++) line_busy[(l.dst+i)%NUM_LINES] = 1'b0;
    loads.delete(id);
  endfunction

  // Each context loads one kind, so an error's detail is known from its context
  function automatic ld_kind_e load_kind(int ctx);
    return ld_kind_e'(ctx % 6);
  endfunction

  // READ_ERROR detail of each load kind, from the status code table
  function automatic int kind_detail(ld_kind_e kind);
    case (kind)
      LD_A: return 2;
      LD_B: return 3;
      LD_MX_A: return 4;
      LD_MX_B: return 5;
      LD_BIAS: return 6;
      default: return 7;
    endcase
  endfunction

  // Queue one load for the driver
  task automatic submit_load(input int qid, input int ctx, input longint unsigned addr,
                             input longint unsigned stride, input int row_bytes, input int rows,
                             input int pitch, output int id);
    load_t l;
    int lines;
    int tag;
    int base;
    // A killed job issues nothing new
    id = -1;
    if (ctx_blocked[ctx] || q_blocked[qid]) return;
    lines = (row_bytes + LB - 1) / LB;
    if (pitch < lines) pitch = lines;
    l.span = (rows - 1) * pitch + lines;
    forever begin
      if (ctx_blocked[ctx] || q_blocked[qid]) return;
      tag  = free_tag();
      base = -1;
      if (tag >= 0) base = try_alloc(l.span);
      if (tag >= 0 && base >= 0) break;
      @(posedge clk);
    end
    l.tag = tag;
    l.ctx = ctx;
    l.qid = qid;
    l.addr = addr;
    l.stride = stride;
    l.row_bytes = row_bytes;
    l.rows = rows;
    l.dst = base;
    l.pitch = pitch;
    l.accepted = 1'b0;
    l.accept_cycle = 0;
    l.killed = 1'b0;
    l.kill_cycle = 0;
    l.done = 1'b0;
    l.lines_expected = rows * lines;
    l.lines_written = 0;
    id = next_load++;
    loads[id] = l;
    tag_owner[tag] = id;
    for (int r = 0; r < rows; r++) begin
      for (int j = 0; j < lines; j++) begin
        line_exp_t e;
        e.req = id;
        e.data = expect_line(l, r, j);
        e.written = 1'b0;
        expected[base+r*pitch+j] = e;
      end
    end
    issue_queue.push_back(id);
  endtask

  // Drive load requests with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
    end else begin
      bit busy;
      busy = ld_valid;
      if (ld_valid && ld_ready) begin
        int id;
        id = issue_queue.pop_front();
        loads[id].accepted = 1'b1;
        loads[id].accept_cycle = cycle;
        busy = 1'b0;
      end
      if (!busy) begin
        ld_valid <= 1'b0;
        // Skip requests of contexts or queues being killed
        while (issue_queue.size() != 0 && loads[issue_queue[0]].killed) begin
          int id;
          id = issue_queue.pop_front();
          tag_owner[loads[id].tag] = -1;
          retire(id);
        end
        if (issue_queue.size() != 0 && $urandom_range(99) >= ld_gap_pct) begin
          load_t l;
          l = loads[issue_queue[0]];
          ld_valid <= 1'b1;
          ld.tag <= LD_TAG_W'(l.tag);
          ld.ctx <= ctx_t'(l.ctx);
          ld.qid <= qid_t'(l.qid);
          ld.kind <= load_kind(l.ctx);
          ld.addr <= l.addr;
          ld.stride <= 36'(l.stride);
          ld.row_bytes <= 16'(l.row_bytes);
          ld.rows <= 16'(l.rows);
          ld.dst <= line_addr_t'(l.dst);
          ld.dst_pitch <= 8'(l.pitch);
          ld.pair_rows <= 1'b0;
        end
      end
    end
  end

  // Drive ring reads
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_valid <= 1'b0;
    end else begin
      bit busy;
      busy = ring_valid;
      if (ring_valid && ring_ready) begin
        ring_item_t item;
        item = ring_queue.pop_front();
        busy = 1'b0;
      end
      if (!busy) begin
        ring_valid <= 1'b0;
        if (ring_queue.size() != 0 && !q_kill[ring_queue[0].qid] && $urandom_range(3) != 0) begin
          ring_valid <= 1'b1;
          ring_req.tag <= RING_TAG_W'(ring_queue[0].tag);
          ring_req.qid <= qid_t'(ring_queue[0].qid);
          ring_req.addr <= ring_queue[0].addr;
        end
      end
    end
  end

  task automatic submit_ring(input int qid, input longint unsigned addr);
    int tag;
    if (q_blocked[qid]) return;
    forever begin
      tag = -1;
      for (int t = 0; t < NUM_RING_TAGS; t++) begin
        // A walker never reads for a context that is being aborted
        if (!ring_out[t].busy && !(t < NUM_CTX && ctx_abort[t % NUM_CTX])) begin
          tag = t;
          break;
        end
      end
      if (tag >= 0) break;
      @(posedge clk);
    end
    ring_out[tag].busy = 1'b1;
    ring_out[tag].qid = qid;
    ring_out[tag].addr = addr;
    ring_out[tag].killed = 1'b0;
    ring_queue.push_back('{tag: tag, qid: qid, addr: addr});
  endtask

  // Scratchpad ready with backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      sp_ready <= 1'b0;
    end else begin
      sp_ready <= $urandom_range(99) < sp_ready_pct;
    end
  end

  // Check scratchpad writes, completions, ring responses and errors
  always @(posedge clk) begin
    if (rst_n) begin
      if (sp_valid && !sp_present) begin
        sp_present = 1'b1;
        sp_present_start = cycle;
      end

      if (sp_valid && sp_ready) begin
        int line;
        line = int'(sp_req.addr);
        sp_present = 1'b0;
        lines_total++;
        if (!sp_req.we || sp_req.cw_en != '1) fail("scratchpad write without we or full cw_en");
        if (!expected.exists(line)) begin
          fail($sformatf("write to line %0d that no load owns", line));
        end else begin
          int id;
          id = expected[line].req;
          if (loads[id].killed && loads[id].kill_cycle < sp_present_start) begin
            fail($sformatf(
                 "line %0d of killed load %0d written, presented @%0d, killed @%0d",
                 line,
                 id,
                 sp_present_start,
                 loads[id].kill_cycle
                 ));
          end else if (!loads[id].killed) begin
            if (expected[line].written) fail($sformatf("line %0d written twice", line));
            if (sp_req.wdata !== expected[line].data) begin
              fail($sformatf(
                   "line %0d of load %0d: got %h expected %h",
                   line,
                   id,
                   sp_req.wdata,
                   expected[line].data
                   ));
            end
            expected[line].written = 1'b1;
            loads[id].lines_written++;
          end
        end
      end

      if (ld_done_valid) begin
        int id;
        id = tag_owner[ld_done_tag];
        if (id < 0) begin
          fail($sformatf("done for tag %0d with no load", ld_done_tag));
        end else begin
          if (!loads[id].killed && loads[id].lines_written != loads[id].lines_expected) begin
            fail($sformatf(
                 "load %0d done with %0d of %0d lines",
                 id,
                 loads[id].lines_written,
                 loads[id].lines_expected
                 ));
          end
          loads[id].done = 1'b1;
          tag_owner[ld_done_tag] = -1;
          if (!loads[id].killed) retire(id);
        end
      end

      if (ring_rsp_valid) begin
        int tag;
        tag = int'(ring_rsp.tag);
        ring_responses++;
        if (!ring_out[tag].busy) begin
          fail($sformatf("ring response for idle tag %0d", tag));
        end else if (ring_out[tag].killed) begin
          fail($sformatf("ring response for killed tag %0d", tag));
        end else begin
          logic [511:0] want;
          logic want_err;
          for (int i = 0; i < 64; i++) want[8*i+:8] = mem_byte(ring_out[tag].addr + longint'(i));
          want_err = page_resp(ring_out[tag].addr, u_mem.err_enable) != 2'b00;
          if (ring_rsp.data !== want) fail($sformatf("ring tag %0d data mismatch", tag));
          if (ring_rsp.err !== want_err) fail($sformatf("ring tag %0d err %0b", tag, ring_rsp.err));
          ring_out[tag].busy = 1'b0;
        end
      end

      if (err_valid) begin
        if (err.code != ST_READ_ERROR) fail("error code is not READ_ERROR");
        if (int'(err.detail) != kind_detail(load_kind(int'(err.ctx))))
          fail($sformatf("context %0d read error detail %0d", err.ctx, err.detail));
        err_seen.push_back(err.addr);
        err_ctx_seen.push_back(int'(err.ctx));
      end

      if (stray) stray_count++;

      // Busy and idle flags against the testbench view
      if (checking_busy) begin
        for (int q = 0; q < NQ; q++) begin
          if (model_q_out_d[q] != 0 && !q_busy[q]) begin
            fail($sformatf("queue %0d not busy with %0d reads outstanding", q, model_q_out_d[q]));
          end
          model_q_out_d[q] = u_mem.id_outstanding[q] + u_mem.id_outstanding[NQ+q];
        end
        foreach (loads[id]) begin
          if (loads[id].accepted && !loads[id].done && !loads[id].killed
              && loads[id].accept_cycle < cycle && ctx_idle[loads[id].ctx]) begin
            fail($sformatf("context %0d idle with load %0d live", loads[id].ctx, id));
          end
        end
      end
    end
  end

  // Whether an AR address falls in the lines of one of a load's rows
  function automatic bit load_covers(load_t l, longint unsigned addr);
    for (int r = 0; r < l.rows; r++) begin
      longint unsigned start;
      start = l.addr + longint'(r) * l.stride;
      if (addr >= (start & ~longint'(LB - 1)) && addr < start + longint'(l.row_bytes)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check the operand read report against each AR in the first cycle it shows. A read of a
  // live load must be reported for its context in that cycle, and a report needs such a read,
  // or one of a load killed in the last three cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_prev = 1'b0;
    end else begin
      bit fresh;
      int live_ctx;
      bit mixed;
      bit killed_any;
      bit owner_ok[NUM_CTX];
      fresh = arvalid && !ar_wait_prev && int'(arid) >= NQ;
      if (!$onehot0(ctx_read_shown)) fail($sformatf("reads of contexts %b reported", ctx_read_shown));
      if (ctx_read_shown != '0 && !fresh) fail("operand read reported without a new operand AR");
      if (fresh) begin
        live_ctx = -1;
        mixed = 1'b0;
        killed_any = 1'b0;
        for (int c = 0; c < NUM_CTX; c++) owner_ok[c] = 1'b0;
        foreach (loads[id]) begin
          if (loads[id].qid != int'(arid) - NQ || !loads[id].accepted) continue;
          if (loads[id].done && !loads[id].killed) continue;
          if (!load_covers(loads[id], araddr)) continue;
          if (loads[id].killed) begin
            killed_any = 1'b1;
            if (loads[id].kill_cycle >= cycle - 3) owner_ok[loads[id].ctx] = 1'b1;
          end else begin
            owner_ok[loads[id].ctx] = 1'b1;
            if (live_ctx >= 0 && live_ctx != loads[id].ctx) mixed = 1'b1;
            live_ctx = loads[id].ctx;
          end
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (ctx_read_shown[c] && !owner_ok[c]) begin
            fail($sformatf("read of context %0d reported for AR %h of no live load", c, araddr));
          end
        end
        if (live_ctx >= 0 && !mixed && !killed_any) begin
          reads_checked++;
          if (!ctx_read_shown[live_ctx]) begin
            fail($sformatf("AR %h of context %0d shows without its read report", araddr, live_ctx));
          end
          if (first_ar_cycle[live_ctx] < 0) first_ar_cycle[live_ctx] = cycle;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_read_shown[c]) begin
          reads_shown[c]++;
          if (first_shown_cycle[c] < 0) first_shown_cycle[c] = cycle;
        end
      end
      ar_wait_prev = arvalid && !arready;
    end
  end

  // Wait until every load and ring read is finished
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    forever begin
      bit busy;
      busy = issue_queue.size() != 0 || ring_queue.size() != 0;
      foreach (loads[id]) if (!loads[id].done) busy = 1'b1;
      for (int t = 0; t < NUM_RING_TAGS; t++)
      if (ring_out[t].busy && !ring_out[t].killed) busy = 1'b1;
      if (!busy) break;
      if (waited++ > limit) begin
        fail("timed out waiting for loads to finish");
        foreach (loads[id]) begin
          if (!loads[id].done) begin
            $display("  load %0d q%0d ctx%0d lines %0d/%0d accepted %0b", id, loads[id].qid,
                     loads[id].ctx, loads[id].lines_written, loads[id].lines_expected,
                     loads[id].accepted);
          end
        end
        break;
      end
      @(posedge clk);
    end
  endtask

  // Wait for the memory model to have nothing outstanding
  task automatic settle(input int limit);
    int waited;
    waited = 0;
    while (u_mem.outstanding != 0 || sp_valid) begin
      if (waited++ > limit) begin
        fail("memory never drained");
        break;
      end
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
    // Drop killed loads whose regions can now be reused
    foreach (loads[id]) if (loads[id].done && loads[id].killed) retire(id);
    for (int t = 0; t < NUM_RING_TAGS; t++) if (ring_out[t].killed) ring_out[t].busy = 1'b0;
  endtask

  task automatic check_quiet();
    if (q_busy != '0) fail($sformatf("queues busy when drained: %b", q_busy));
    if (ctx_idle != '1) fail($sformatf("contexts not idle when drained: %b", ctx_idle));
  endtask

  task automatic set_mem(input int ar_pct, input int r_pct, input int lat_lo, input int lat_hi);
    u_mem.ar_ready_pct = ar_pct;
    u_mem.r_valid_pct = r_pct;
    u_mem.lat_min = lat_lo;
    u_mem.lat_max = lat_hi;
  endtask

  task automatic begin_test(input string name);
    $display("TEST %s at cycle %0d", name, cycle);
    test_first_error = errors;
    $fflush();
  endtask

  task automatic end_test(input string name, input int start_errors);
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s", name);
      $fflush();
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - start_errors);
      $fflush();
    end
  endtask

  // Random aligned address in a 1 GiB window
  function automatic longint unsigned rand_addr();
    return {$urandom_range(32'h3FFF_FFFF), 2'b00} + 64'h10_0000_0000;
  endfunction

  `include "tb_rdma_tests.svh"

  initial begin
    int start_errors;
    cycle = 0;
    rst_n = 1'b0;
    ctx_abort = '0;
    q_kill = '0;
    for (int t = 0; t < NUM_TAGS; t++) tag_owner[t] = -1;
    for (int t = 0; t < NUM_RING_TAGS; t++) ring_out[t].busy = 1'b0;
    for (int i = 0; i < NUM_LINES; i++) line_busy[i] = 1'b0;
    for (int q = 0; q < NQ; q++) model_q_out_d[q] = 0;
    for (int q = 0; q < NQ; q++) q_blocked[q] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) ctx_blocked[c] = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      reads_shown[c] = 0;
      first_ar_cycle[c] = -1;
      first_shown_cycle[c] = -1;
    end
    void'($urandom(32'd20261220));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("rdma testbench: %s build, %0d-byte lines, %0d queues", BUILD_NAME, LB, NQ);

    run_tests();

    $display("rdma: %0d operand reads checked against their report", reads_checked);
    if (reads_checked == 0) begin
      $display("FAIL no operand read was checked against its report");
      failed++;
    end
    $display("rdma: %0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Give up after a fixed number of cycles
  initial begin
    wait (cycle > 64'd3_000_000);
    $display("FAIL timeout at cycle %0d", cycle);
    $display("  issue queue %0d, ring queue %0d, memory outstanding %0d", issue_queue.size(),
             ring_queue.size(), u_mem.outstanding);
    foreach (loads[id]) begin
      if (!loads[id].done) begin
        $display("  load %0d q%0d ctx%0d lines %0d/%0d accepted %0b killed %0b", id, loads[id].qid,
                 loads[id].ctx, loads[id].lines_written, loads[id].lines_expected,
                 loads[id].accepted, loads[id].killed);
      end
    end
    for (int t = 0; t < NUM_RING_TAGS; t++) begin
      if (ring_out[t].busy)
        $display("  ring tag %0d q%0d killed %0b", t, ring_out[t].qid, ring_out[t].killed);
    end
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
