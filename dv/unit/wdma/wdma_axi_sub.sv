// AXI4 write subordinate model

// W beats are matched to AW bursts in AW order, also when they arrive first.
// B responses of one ID keep their order, and a randomly chosen ready ID
// answers each cycle, so responses of different IDs overtake each other.
module wdma_axi_sub
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import tb_wdma_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [    AXI_ID_W-1:0] awid,
    input  logic [  AXI_ADDR_W-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [             3:0] awcache,
    input  logic [             2:0] awprot,
    input  logic [     QUEUE_W-1:0] awuser,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [  AXI_DATA_W-1:0] wdata,
    input  logic [AXI_DATA_W/8-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [    AXI_ID_W-1:0] bid,
    output logic [             1:0] bresp
);

  localparam int NUM_ID = 1 << AXI_ID_W;
  localparam int LB = AXI_DATA_W / 8;
  localparam int NQ = NUM_QUEUES;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint          ready_at;
    bit              stray;
    bit              err;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic                    last;
  } wbeat_t;

  // Knobs set by the test
  int                    aw_ready_pct = 100;
  int                    w_ready_pct = 100;
  int                    b_valid_pct = 100;
  int                    lat_min = 1;
  int                    lat_max = 1;
  bit                    err_enable = 1'b0;
  bit                    hold_id             [NUM_ID];

  // Memory image and statistics
  logic            [7:0] mem                 [longint unsigned];
  longint                write_cycle         [longint unsigned];
  longint                cycle = 0;
  int                    errors = 0;
  int                    outstanding = 0;
  int                    id_outstanding      [NUM_ID];
  int                    max_outstanding = 0;
  int                    max_d_total = 0;
  int                    max_q_d             [    NQ];
  longint                beats_written = 0;
  longint unsigned       aw_log_addr         [     $];
  int                    aw_log_id           [     $];
  bit                    w_in_burst = 1'b0;
  longint unsigned       beat_log_addr       [     $];
  longint                beat_log_cycle      [     $];
  wbyte_t                strobe_log          [     $];

  burst_t                aw_order            [     $];
  wbeat_t                w_early             [     $];
  burst_t                b_wait              [NUM_ID]           [$];
  bit                    cur_valid;
  int                    cur_id;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR wdma_axi_sub @%0d: %s", cycle, msg);
  endfunction

  function automatic void inject_stray(int id);
    burst_t b;
    b.id = id;
    b.addr = 0;
    b.len = 0;
    b.beat = 0;
    b.ready_at = cycle;
    b.stray = 1'b1;
    b.err = 1'b0;
    b_wait[id].push_back(b);
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : background(addr);
  endfunction

  function automatic int d_total();
    int total;
    total = 0;
    for (int i = NQ; i < 2 * NQ; i++) total += id_outstanding[i];
    return total;
  endfunction

  // Apply W beats to the oldest bursts that still want beats
  function automatic void match_beats();
    while (w_early.size() != 0 && aw_order.size() != 0) begin
      wbeat_t w;
      burst_t b;
      longint unsigned base;
      w = w_early.pop_front();
      b = aw_order[0];
      base = b.addr + longint'(b.beat * LB);
      if (w.last != (b.beat == b.len))
        fail($sformatf("WLAST wrong on beat %0d of burst %h", b.beat, b.addr));
      for (int i = 0; i < LB; i++) begin
        if (w.strb[i] && !b.err) begin
          mem[base+longint'(i)] = w.data[8*i+:8];
          write_cycle[base+longint'(i)] = cycle;
        end
        if (w.strb[i]) begin
          strobe_log.push_back('{addr: base + longint'(i), data: w.data[8*i+:8], id: b.id});
        end
      end
      beats_written++;
      if (w.strb != '0) begin
        beat_log_addr.push_back(base);
        beat_log_cycle.push_back(cycle);
      end
      aw_order[0].beat++;
      if (b.beat == b.len) begin
        b = aw_order.pop_front();
        b.ready_at = cycle + longint'($urandom_range(lat_max, lat_min));
        b_wait[b.id].push_back(b);
      end
    end
  endfunction

  initial begin
    for (int i = 0; i < NUM_ID; i++) begin
      hold_id[i] = 1'b0;
      id_outstanding[i] = 0;
    end
    for (int q = 0; q < NQ; q++) max_q_d[q] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      cur_valid = 1'b0;
      aw_order.delete();
      w_early.delete();
      strobe_log.delete();
      for (int i = 0; i < NUM_ID; i++) begin
        b_wait[i].delete();
        id_outstanding[i] = 0;
      end
      outstanding = 0;
      w_in_burst  = 1'b0;
    end else begin
      cycle++;

      // Accept a write burst and check its shape
      if (awvalid && awready) begin
        burst_t b;
        if (awburst != 2'b01) fail("AWBURST not INCR");
        if (awsize != 3'($clog2(LB))) fail("AWSIZE not the bus width");
        if (awcache != 4'b0011) fail("AWCACHE not 0011");
        if (awprot != 3'b000) fail("AWPROT not 000");
        if (awaddr % LB != 0) fail($sformatf("AWADDR %h not beat aligned", awaddr));
        if ((awaddr >> 12) != ((awaddr + (longint'(awlen) + 1) * LB - 1) >> 12)) begin
          fail($sformatf("burst %h len %0d crosses 4 KiB", awaddr, awlen));
        end
        if (int'(arid_queue(awid)) != int'(awuser)) fail("AWUSER differs from the queue of the ID");
        if (int'(awid) >= 2 * NQ) fail($sformatf("unused AWID %0d", awid));
        b.id = int'(awid);
        b.addr = awaddr;
        b.len = int'(awlen);
        b.beat = 0;
        b.ready_at = 0;
        b.stray = 1'b0;
        b.err = page_resp(awaddr, err_enable) != 2'b00;
        aw_order.push_back(b);
        aw_log_addr.push_back(awaddr);
        aw_log_id.push_back(int'(awid));
        outstanding++;
        id_outstanding[awid]++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > AXI_MAX_WR) fail("more than the allowed writes outstanding");
        if (d_total() > max_d_total) max_d_total = d_total();
        for (int q = 0; q < NQ; q++) begin
          if (id_outstanding[NQ+q] > max_q_d[q]) max_q_d[q] = id_outstanding[NQ+q];
        end
      end

      // Take a W beat; inside a burst the beats must come back to back
      if (wvalid && wready) begin
        w_early.push_back('{data: wdata, strb: wstrb, last: wlast});
        w_in_burst = !wlast;
      end else if (w_in_burst && !wvalid) begin
        fail("W beats of a burst not back to back");
      end
      match_beats();

      // Retire a delivered response
      if (bvalid && bready) begin
        burst_t b;
        b = b_wait[cur_id].pop_front();
        if (!b.stray) begin
          outstanding--;
          id_outstanding[cur_id]--;
        end
        cur_valid = 1'b0;
      end

      // Offer the next response from a random ready ID
      if (!cur_valid && $urandom_range(99) < b_valid_pct) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < NUM_ID; i++) begin
          if (b_wait[i].size() != 0 && !hold_id[i] && b_wait[i][0].ready_at <= cycle) begin
            ready_ids.push_back(i);
          end
        end
        if (ready_ids.size() != 0) begin
          burst_t b;
          cur_id = ready_ids[$urandom_range(ready_ids.size()-1)];
          cur_valid = 1'b1;
          b = b_wait[cur_id][0];
          bid   <= AXI_ID_W'(cur_id);
          bresp <= b.stray ? 2'b00 : page_resp(b.addr, err_enable);
        end
      end
      bvalid  <= cur_valid;

      awready <= $urandom_range(99) < aw_ready_pct;
      wready  <= $urandom_range(99) < w_ready_pct;
    end
  end

  function automatic int arid_queue(logic [AXI_ID_W-1:0] id);
    return int'(id) < NQ ? int'(id) : int'(id) - NQ;
  endfunction

endmodule
