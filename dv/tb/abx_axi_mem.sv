// AXI4 host memory model

module abx_axi_mem
  import abx_tb_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 64,
    parameter int unsigned USER_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [  ID_W-1:0] i_awid,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic [       7:0] i_awlen,
    input  logic [       2:0] i_awsize,
    input  logic [       1:0] i_awburst,
    input  logic [       3:0] i_awcache,
    input  logic [       2:0] i_awprot,
    input  logic [USER_W-1:0] i_awuser,

    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [DATA_W/8-1:0] i_wstrb,
    input  logic                i_wlast,

    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic [       3:0] i_arcache,
    input  logic [       2:0] i_arprot,
    input  logic [USER_W-1:0] i_aruser,

    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam bit [2:0] FULL_SIZE = 3'($clog2(BEAT_BYTES));

  typedef struct {
    bit [ABX_MAX_DATA_W-1:0] data;
    bit [ABX_MAX_STRB_W-1:0] strb;
    bit last;
    longint unsigned cycle;
  } wbeat_t;

  // Shared state, open to tests by hierarchical reference
  abx_host_mem store = new();
  abx_axi_mem_cfg cfg = new();
  abx_axi_mem_stats stats = new();
  abx_axi_mem_log log = new();

  wbeat_t w_early[$];
  abx_axi_wlog w_wait[$];
  abx_axi_wlog b_pending[NUM_IDS][$];
  abx_axi_rlog r_pending[NUM_IDS][$];
  bit r_unstarted[int unsigned];
  bit b_unsent[int unsigned];
  int unsigned read_seq;
  int unsigned write_seq;
  int unsigned reads_out;
  int unsigned writes_out;
  int r_current;
  longint unsigned cycle;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint unsigned pick_latency(int unsigned low, int unsigned high);
    if (high <= low) return longint'(low);
    return longint'(low + $urandom % (high - low + 1));
  endfunction

  // Check an address channel request
  function automatic void check_request(string channel, int unsigned id, longint unsigned addr,
                                        int unsigned len, bit [2:0] size, bit [1:0] burst,
                                        bit [3:0] cache, bit [2:0] prot, int unsigned user);
    longint unsigned first = addr;
    longint unsigned last = (addr & ~longint'(BEAT_BYTES - 1)) + longint'(len + 1) * BEAT_BYTES - 1;
    if (cfg.check_alignment && addr[$clog2(BEAT_BYTES)-1:0] != 0)
      stats.protocol("align", $sformatf(
                     "%s id %0d addr %h not aligned to the beat", channel, id, addr));
    if (burst != ABX_AXI_INCR)
      stats.protocol("burst", $sformatf("%s id %0d addr %h burst type %0d", channel, id, addr, burst
                     ));
    if (size != FULL_SIZE)
      stats.protocol("size", $sformatf("%s id %0d addr %h size %0d", channel, id, addr, size));
    if ((first >> 12) != (last >> 12))
      stats.protocol("4k", $sformatf(
                     "%s id %0d addr %h len %0d crosses 4 KiB", channel, id, addr, len));
    if (user >= cfg.num_queues)
      stats.protocol("user", $sformatf("%s id %0d addr %h user %0d", channel, id, addr, user));
    if (cfg.check_attributes && (cache != 4'b0011 || prot != 3'b000))
      stats.protocol("attributes", $sformatf(
                     "%s id %0d addr %h cache %b prot %b", channel, id, addr, cache, prot));
    if (cfg.check_id_map && id != user && id != cfg.num_queues + user)
      stats.protocol("id", $sformatf("%s id %0d does not belong to queue %0d", channel, id, user));
  endfunction

  // Accept a write address
  function automatic void accept_aw();
    abx_axi_wlog entry = new();
    entry.seq = write_seq;
    write_seq++;
    entry.id = i_awid;
    entry.user = i_awuser;
    entry.addr = i_awaddr;
    entry.len = i_awlen;
    entry.beat_bytes = BEAT_BYTES;
    entry.aw_cycle = cycle;
    entry.aw_done = 1;
    check_request("AW", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot,
                  i_awuser);
    writes_out++;
    if (writes_out > stats.max_writes_seen) stats.max_writes_seen = writes_out;
    if (writes_out > cfg.max_writes)
      stats.protocol("outstanding", $sformatf("%0d writes outstanding", writes_out));
    stats.aw_count++;
    b_unsent[entry.seq] = 1;
    log.writes.push_back(entry);
    w_wait.push_back(entry);
  endfunction

  // Check one W beat against its burst and collect it
  function automatic void take_beat(abx_axi_wlog entry, wbeat_t beat);
    int unsigned index = entry.data.size();
    longint unsigned base = entry.beat_addr(index);
    bit below = 0;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      if (beat.strb[i]) begin
        below |= base + i < entry.addr;
        if (base + i < entry.first_byte) entry.first_byte = base + i;
        if (base + i > entry.last_byte) entry.last_byte = base + i;
      end
    end
    if (below)
      stats.protocol("strobe", $sformatf(
                     "W id %0d addr %h beat %0d strobe below start", entry.id, entry.addr, index));
    if (index == 0) begin
      entry.w_first_cycle = beat.cycle;
      entry.w_started = 1;
    end
    entry.data.push_back(beat.data);
    entry.strb.push_back(beat.strb);
    if (beat.last && index != entry.len)
      stats.protocol(
          "wlast", $sformatf(
          "W id %0d addr %h WLAST on beat %0d of %0d", entry.id, entry.addr, index, entry.len + 1));
    if (!beat.last && index == entry.len)
      stats.protocol("wlast", $sformatf(
                     "W id %0d addr %h no WLAST on beat %0d", entry.id, entry.addr, index));
  endfunction

  // Commit a complete write burst and schedule its response
  function automatic void finish_write(abx_axi_wlog entry);
    entry.w_last_cycle = cycle;
    entry.w_done = 1;
    entry.resp = cfg.error_resp(entry.addr, entry.beat_addr(entry.len) + BEAT_BYTES - 1, 1);
    if (entry.resp == ABX_AXI_OKAY) begin
      foreach (entry.data[b])
      store.write_beat(entry.beat_addr(b), BEAT_BYTES, entry.data[b], entry.strb[b]);
      foreach (log.watch_addr[a]) begin
        if (entry.touches(a, a) && entry.touches(a + 1, a + 1)) begin
          abx_axi_watch seen = new();
          seen.addr = a;
          seen.value = store.read16(a);
          seen.is_write = 1;
          seen.cycle = cycle;
          seen.write = entry;
          log.watches.push_back(seen);
        end
      end
    end
    entry.data.delete();
    entry.due = cycle + pick_latency(cfg.write_latency_min, cfg.write_latency_max);
    if (cfg.id_write_delay.exists(entry.id)) entry.due += cfg.id_write_delay[entry.id];
    b_pending[entry.id].push_back(entry);
  endfunction

  // Match buffered W beats to bursts in AW order
  function automatic void match_writes();
    while (w_wait.size() > 0 && w_early.size() > 0) begin
      wbeat_t beat = w_early.pop_front();
      abx_axi_wlog entry = w_wait[0];
      take_beat(entry, beat);
      if (beat.last || entry.strb.size() == entry.len + 1) begin
        void'(w_wait.pop_front());
        finish_write(entry);
      end
    end
  endfunction

  // Accept a read address
  function automatic void accept_ar();
    abx_axi_rlog entry = new();
    longint unsigned base;
    entry.seq = read_seq;
    read_seq++;
    entry.id = i_arid;
    entry.user = i_aruser;
    entry.addr = i_araddr;
    entry.len = i_arlen;
    entry.beat_bytes = BEAT_BYTES;
    entry.ar_cycle = cycle;
    entry.beat = 0;
    entry.due = cycle + pick_latency(cfg.read_latency_min, cfg.read_latency_max);
    if (cfg.id_read_delay.exists(i_arid)) entry.due += cfg.id_read_delay[i_arid];
    check_request("AR", i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot,
                  i_aruser);
    base = i_araddr & ~longint'(BEAT_BYTES - 1);
    for (int unsigned b = 0; b <= i_arlen; b++) begin
      longint unsigned first = (b == 0) ? longint'(i_araddr) : base + longint'(b) * BEAT_BYTES;
      longint unsigned last = base + longint'(b + 1) * BEAT_BYTES - 1;
      entry.beat_resp.push_back(cfg.error_resp(first, last, 0));
    end
    entry.resp = ABX_AXI_OKAY;
    reads_out++;
    if (reads_out > stats.max_reads_seen) stats.max_reads_seen = reads_out;
    if (reads_out > cfg.max_reads)
      stats.protocol("outstanding", $sformatf("%0d reads outstanding", reads_out));
    stats.ar_count++;
    r_unstarted[entry.seq] = 1;
    log.reads.push_back(entry);
    r_pending[i_arid].push_back(entry);
  endfunction

  // Oldest request among ID heads, for in-order mode
  function automatic int oldest_read();
    int best = -1;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (r_pending[id].size() > 0 && (best < 0 || r_pending[id][0].seq < r_pending[best][0].seq))
        best = id;
    end
    return best;
  endfunction

  function automatic int oldest_write();
    int best = -1;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (b_pending[id].size() > 0 && (best < 0 || b_pending[id][0].seq < b_pending[best][0].seq))
        best = id;
    end
    return best;
  endfunction

  // Choose the ID of the next read beat, or -1
  function automatic int choose_read();
    int ready_ids[$];
    if (!cfg.reorder) begin
      int id = oldest_read();
      if (id >= 0 && r_pending[id][0].due <= cycle) return id;
      return -1;
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      if (r_pending[id].size() > 0 && r_pending[id][0].due <= cycle) ready_ids.push_back(id);
    end
    if (ready_ids.size() == 0) return -1;
    if (r_current >= 0 && r_pending[r_current].size() > 0 && r_pending[r_current][0].beat > 0 &&
        r_pending[r_current][0].due <= cycle && !chance(
            cfg.interleave
        ))
      return r_current;
    return ready_ids[$urandom%ready_ids.size()];
  endfunction

  function automatic int choose_write();
    int ready_ids[$];
    if (!cfg.reorder) begin
      int id = oldest_write();
      if (id >= 0 && b_pending[id][0].due <= cycle) return id;
      return -1;
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      if (b_pending[id].size() > 0 && b_pending[id][0].due <= cycle) ready_ids.push_back(id);
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom%ready_ids.size()];
  endfunction

  // Present the next beat of a read burst
  function automatic void present_read(int id);
    abx_axi_rlog entry = r_pending[id][0];
    int unsigned beat = entry.beat;
    longint unsigned addr = (entry.addr & ~longint'(BEAT_BYTES - 1)) + longint'(beat) * BEAT_BYTES;
    bit [1:0] resp = entry.beat_resp[beat];
    bit [ABX_MAX_DATA_W-1:0] data;
    if (resp == ABX_AXI_OKAY) data = store.read_beat(addr, BEAT_BYTES);
    else data = {(ABX_MAX_DATA_W / 32) {32'hDEAD_BEEF}};
    o_rvalid <= 1'b1;
    o_rid <= ID_W'(id);
    o_rdata <= data[DATA_W-1:0];
    o_rresp <= resp;
    o_rlast <= beat == entry.len;
  endfunction

  // Retire the beat the manager took
  function automatic void retire_read();
    int id = int'(o_rid);
    abx_axi_rlog entry = r_pending[id][0];
    int unsigned beat = entry.beat;
    longint unsigned addr = (entry.addr & ~longint'(BEAT_BYTES - 1)) + longint'(beat) * BEAT_BYTES;
    if (beat == 0) begin
      entry.first_r_cycle = cycle;
      entry.started = 1;
      r_unstarted.delete(entry.seq);
      if (r_unstarted.size() > 0) begin
        int unsigned oldest;
        void'(r_unstarted.first(oldest));
        if (oldest < entry.seq) stats.read_reorders++;
      end
    end
    if (r_current >= 0 && r_current != id && r_pending[r_current].size() > 0 &&
        r_pending[r_current][0].beat > 0)
      stats.interleaves++;
    r_current = id;
    if (o_rresp > entry.resp) entry.resp = o_rresp;
    stats.r_beats++;
    stats.r_resp_count[o_rresp]++;
    foreach (log.watch_addr[a]) begin
      if (a >= addr && a + 1 < addr + BEAT_BYTES && a >= entry.addr) begin
        abx_axi_watch seen = new();
        seen.addr = a;
        seen.value = o_rdata[(a-addr)*8+:16];
        seen.is_write = 0;
        seen.cycle = cycle;
        seen.read = entry;
        if (o_rresp == ABX_AXI_OKAY) log.watches.push_back(seen);
      end
    end
    if (o_rlast) begin
      entry.last_r_cycle = cycle;
      entry.done = 1;
      stats.r_bursts++;
      reads_out--;
      entry.beat_resp.delete();
      void'(r_pending[id].pop_front());
    end else begin
      entry.beat++;
    end
  endfunction

  function automatic void retire_write();
    int id = int'(o_bid);
    abx_axi_wlog entry = b_pending[id].pop_front();
    entry.b_cycle = cycle;
    entry.b_done  = 1;
    b_unsent.delete(entry.seq);
    if (b_unsent.size() > 0) begin
      int unsigned oldest;
      void'(b_unsent.first(oldest));
      if (oldest < entry.seq) stats.write_reorders++;
    end
    stats.b_count++;
    stats.b_resp_count[o_bresp]++;
    writes_out--;
  endfunction

  // Drop every transaction in flight at reset
  function automatic void reset_state();
    stats.reset_dropped += w_wait.size();
    foreach (w_wait[i]) w_wait[i].dropped = 1;
    for (int id = 0; id < NUM_IDS; id++) begin
      stats.reset_dropped += b_pending[id].size() + r_pending[id].size();
      foreach (b_pending[id][i]) b_pending[id][i].dropped = 1;
      foreach (r_pending[id][i]) r_pending[id][i].dropped = 1;
      b_pending[id].delete();
      r_pending[id].delete();
    end
    w_early.delete();
    w_wait.delete();
    r_unstarted.delete();
    b_unsent.delete();
    reads_out  = 0;
    writes_out = 0;
    r_current  = -1;
  endfunction

  initial r_current = -1;

  always @(posedge i_clk) begin
    cycle++;
    stats.cycle = cycle;
    if (!i_rst_n) begin
      reset_state();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid <= 1'b0;
      o_rvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
    end else begin
      automatic bit r_free = !o_rvalid || i_rready;
      automatic bit b_free = !o_bvalid || i_bready;

      // Take handshakes of this edge
      if (i_awvalid && !o_awready) stats.aw_stall_cycles++;
      if (i_wvalid && !o_wready) stats.w_stall_cycles++;
      if (i_arvalid && !o_arready) stats.ar_stall_cycles++;
      if (i_awvalid && o_awready) accept_aw();
      if (i_wvalid && o_wready) begin
        wbeat_t beat;
        beat.data  = ABX_MAX_DATA_W'(i_wdata);
        beat.strb  = ABX_MAX_STRB_W'(i_wstrb);
        beat.last  = i_wlast;
        beat.cycle = cycle;
        stats.w_beats++;
        w_early.push_back(beat);
      end
      match_writes();
      if (i_arvalid && o_arready) accept_ar();
      if (o_rvalid && i_rready) retire_read();
      if (o_bvalid && i_bready) retire_write();

      // Drive the next read beat
      if (r_free) begin
        automatic int id = choose_read();
        if (id >= 0 && chance(cfg.r_stall)) begin
          stats.r_withheld_cycles++;
          id = -1;
        end
        if (id >= 0) present_read(id);
        else o_rvalid <= 1'b0;
      end

      // Drive the next write response
      if (b_free) begin
        automatic int id = choose_write();
        if (id >= 0 && chance(cfg.b_stall)) begin
          stats.b_withheld_cycles++;
          id = -1;
        end
        if (id >= 0) begin
          o_bvalid <= 1'b1;
          o_bid <= ID_W'(id);
          o_bresp <= b_pending[id][0].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Draw ready backpressure
      o_awready <= !chance(cfg.aw_backpressure);
      o_wready  <= !chance(cfg.w_backpressure) && w_early.size() < cfg.early_w_limit;
      o_arready <= !chance(cfg.ar_backpressure);
    end
  end

  // Backdoor access for tests
  task automatic backdoor_write(longint unsigned addr, bit [7:0] data[$]);
    store.write_bytes(addr, data);
  endtask

  task automatic backdoor_read(longint unsigned addr, int unsigned count, ref bit [7:0] data[$]);
    store.read_bytes(addr, count, data);
  endtask

  function automatic int unsigned outstanding_reads();
    return reads_out;
  endfunction

  function automatic int unsigned outstanding_writes();
    return writes_out;
  endfunction

  // Manager holds requests stable until accepted
  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot, i_awuser}
  ))
  else abx_tb_report::error("AXI manager changed AW before AWREADY");

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else abx_tb_report::error("AXI manager changed W before WREADY");

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot, i_aruser}
  ))
  else abx_tb_report::error("AXI manager changed AR before ARREADY");

  // Own responses stay stable until taken
  r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ))
  else abx_tb_report::error("memory model changed R before RREADY");

  b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ))
  else abx_tb_report::error("memory model changed B before BREADY");

endmodule
