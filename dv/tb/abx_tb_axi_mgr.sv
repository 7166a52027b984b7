// AXI4 manager for memory model self tests

module abx_tb_axi_mgr
  import abx_tb_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 64,
    parameter int unsigned USER_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic              o_awvalid,
    input  logic              i_awready,
    output logic [  ID_W-1:0] o_awid,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [       7:0] o_awlen,
    output logic [       2:0] o_awsize,
    output logic [       1:0] o_awburst,
    output logic [       3:0] o_awcache,
    output logic [       2:0] o_awprot,
    output logic [USER_W-1:0] o_awuser,

    output logic                o_wvalid,
    input  logic                i_wready,
    output logic [  DATA_W-1:0] o_wdata,
    output logic [DATA_W/8-1:0] o_wstrb,
    output logic                o_wlast,

    input  logic            i_bvalid,
    output logic            o_bready,
    input  logic [ID_W-1:0] i_bid,
    input  logic [     1:0] i_bresp,

    output logic              o_arvalid,
    input  logic              i_arready,
    output logic [  ID_W-1:0] o_arid,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [       7:0] o_arlen,
    output logic [       2:0] o_arsize,
    output logic [       1:0] o_arburst,
    output logic [       3:0] o_arcache,
    output logic [       2:0] o_arprot,
    output logic [USER_W-1:0] o_aruser,

    input  logic              i_rvalid,
    output logic              o_rready,
    input  logic [  ID_W-1:0] i_rid,
    input  logic [DATA_W-1:0] i_rdata,
    input  logic [       1:0] i_rresp,
    input  logic              i_rlast
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam bit [2:0] FULL_SIZE = 3'($clog2(BEAT_BYTES));

  typedef struct {
    int unsigned seq;
    int unsigned id;
    int unsigned user;
    longint unsigned addr;
    int unsigned len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [1:0] exp_resp;
    // Write only: beats, and deliberate faults
    bit [ABX_MAX_DATA_W-1:0] data[$];
    bit [ABX_MAX_STRB_W-1:0] strb[$];
    int wlast_beat;
    int unsigned beat;
    // Raw transfers return data to the test by tag instead of checking a shadow
    int tag;
  } req_t;

  // Requests and shadow memory, filled by tests
  abx_host_mem shadow = new();
  req_t ar_queue[$];
  req_t aw_queue[$];
  req_t w_queue[$];
  req_t r_expect[NUM_IDS][$];
  req_t b_expect[NUM_IDS][$];
  bit r_open[int unsigned];
  bit b_open[int unsigned];
  int unsigned read_seq;
  int unsigned write_seq;
  int unsigned reads_out;
  int unsigned writes_out;

  // Raw transfers by tag
  int next_tag = 1;
  bit [7:0] captured[int][$];
  bit tag_done[int];

  // Limits and ready behaviour
  int unsigned max_reads = 64;
  int unsigned max_writes = 32;
  int unsigned rready_percent = 100;
  int unsigned bready_percent = 100;

  // What this side observed
  longint unsigned seen_r_beats;
  longint unsigned seen_b;
  longint unsigned seen_r_resp[4];
  longint unsigned seen_b_resp[4];
  longint unsigned seen_read_reorders;
  longint unsigned seen_write_reorders;
  longint unsigned seen_interleaves;
  longint unsigned seen_aw_stalls;
  longint unsigned seen_w_stalls;
  longint unsigned seen_ar_stalls;
  longint unsigned seen_first_latency_min = '1;
  longint unsigned seen_first_latency_max;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned ar_issue_cycle[int unsigned];
  int last_rid = -1;
  bit last_r_open;

  function automatic void fail(string message);
    errors++;
    abx_tb_report::error({"manager: ", message});
  endfunction

  // Queue a read burst, expecting exp_resp on every beat
  function automatic void read(int unsigned id, longint unsigned addr, int unsigned len,
                               int unsigned user = 0, bit [1:0] exp_resp = ABX_AXI_OKAY);
    req_t req;
    req.id = id;
    req.user = user;
    req.addr = addr;
    req.len = len;
    req.size = FULL_SIZE;
    req.burst = ABX_AXI_INCR;
    req.exp_resp = exp_resp;
    req.tag = 0;
    ar_queue.push_back(req);
  endfunction

  // Read whole beats covering [addr, addr + count) and keep them under a tag
  function automatic int read_raw(int unsigned id, int unsigned user, longint unsigned addr,
                                  int unsigned count);
    req_t req;
    longint unsigned base = addr & ~longint'(BEAT_BYTES - 1);
    longint unsigned last = addr + count - 1;
    req.id = id;
    req.user = user;
    req.addr = base;
    req.len = int'((last - base) / BEAT_BYTES);
    req.size = FULL_SIZE;
    req.burst = ABX_AXI_INCR;
    req.exp_resp = ABX_AXI_OKAY;
    req.tag = next_tag++;
    captured[req.tag] = {};
    tag_done[req.tag] = 0;
    ar_queue.push_back(req);
    return req.tag;
  endfunction

  // Write exactly the given bytes in one burst, strobes on those bytes only
  function automatic int write_raw(int unsigned id, int unsigned user, longint unsigned addr,
                                   bit [7:0] bytes[$]);
    req_t req;
    longint unsigned base = addr & ~longint'(BEAT_BYTES - 1);
    longint unsigned last = addr + bytes.size() - 1;
    req.id = id;
    req.user = user;
    req.addr = base;
    req.len = int'((last - base) / BEAT_BYTES);
    req.size = FULL_SIZE;
    req.burst = ABX_AXI_INCR;
    req.exp_resp = ABX_AXI_OKAY;
    req.wlast_beat = int'(req.len);
    req.tag = next_tag++;
    tag_done[req.tag] = 0;
    for (int unsigned b = 0; b <= req.len; b++) begin
      bit [ABX_MAX_DATA_W-1:0] data = '0;
      bit [ABX_MAX_STRB_W-1:0] strb = '0;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        longint unsigned byte_addr = base + b * BEAT_BYTES + i;
        if (byte_addr >= addr && byte_addr <= last) begin
          data[i*8+:8] = bytes[byte_addr-addr];
          strb[i] = 1'b1;
        end
      end
      req.data.push_back(data);
      req.strb.push_back(strb);
    end
    aw_queue.push_back(req);
    w_queue.push_back(req);
    return req.tag;
  endfunction

  // Queue a write burst of random data with full strobes from addr on
  function automatic void write(int unsigned id, longint unsigned addr, int unsigned len,
                                int unsigned user = 0, bit [1:0] exp_resp = ABX_AXI_OKAY);
    req_t req;
    longint unsigned base = addr & ~longint'(BEAT_BYTES - 1);
    req.id = id;
    req.user = user;
    req.addr = addr;
    req.len = len;
    req.size = FULL_SIZE;
    req.burst = ABX_AXI_INCR;
    req.exp_resp = exp_resp;
    req.tag = 0;
    req.wlast_beat = int'(len);
    for (int unsigned b = 0; b <= len; b++) begin
      bit [ABX_MAX_DATA_W-1:0] data;
      bit [ABX_MAX_STRB_W-1:0] strb = '0;
      for (int unsigned i = 0; i < ABX_MAX_DATA_W / 32; i++) data[i*32+:32] = $urandom;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) strb[i] = base + b * BEAT_BYTES + i >= addr;
      req.data.push_back(data);
      req.strb.push_back(strb);
    end
    aw_queue.push_back(req);
    w_queue.push_back(req);
  endfunction

  // Replace the last queued write's beat strobes or WLAST position
  function automatic void corrupt_last_write(int wlast_beat, bit [ABX_MAX_STRB_W-1:0] first_strb);
    aw_queue[$].wlast_beat = wlast_beat;
    w_queue[$].wlast_beat = wlast_beat;
    w_queue[$].strb[0] = first_strb;
    aw_queue[$].strb[0] = first_strb;
  endfunction

  function automatic void override_last(bit is_write, bit [2:0] size, bit [1:0] burst);
    if (is_write) begin
      aw_queue[$].size  = size;
      aw_queue[$].burst = burst;
    end else begin
      ar_queue[$].size  = size;
      ar_queue[$].burst = burst;
    end
  endfunction

  function automatic bit idle();
    if (ar_queue.size() || aw_queue.size() || w_queue.size() || reads_out || writes_out) return 0;
    return !o_awvalid && !o_wvalid && !o_arvalid;
  endfunction

  function automatic void check_beat();
    req_t req;
    int id = int'(i_rid);
    longint unsigned addr;
    if (r_expect[id].size() == 0) begin
      fail($sformatf("R beat on id %0d with no read outstanding", id));
      return;
    end
    req  = r_expect[id][0];
    addr = (req.addr & ~longint'(BEAT_BYTES - 1)) + longint'(req.beat) * BEAT_BYTES;
    if (req.beat == 0) begin
      longint unsigned latency = cycle - ar_issue_cycle[req.seq];
      if (latency < seen_first_latency_min) seen_first_latency_min = latency;
      if (latency > seen_first_latency_max) seen_first_latency_max = latency;
      r_open.delete(req.seq);
      if (r_open.size() > 0) begin
        int unsigned oldest;
        void'(r_open.first(oldest));
        if (oldest < req.seq) seen_read_reorders++;
      end
    end
    if (last_r_open && last_rid != id) seen_interleaves++;
    seen_r_beats++;
    seen_r_resp[i_rresp]++;
    if (i_rresp != req.exp_resp && (req.exp_resp == ABX_AXI_OKAY || i_rresp == ABX_AXI_OKAY))
      fail($sformatf(
           "read id %0d addr %h beat %0d resp %0d, expected %0d",
           id,
           req.addr,
           req.beat,
           i_rresp,
           req.exp_resp
           ));
    if (req.tag != 0) begin
      for (int unsigned i = 0; i < BEAT_BYTES; i++) captured[req.tag].push_back(i_rdata[i*8+:8]);
      if (req.beat == req.len) tag_done[req.tag] = 1;
    end else if (i_rresp == ABX_AXI_OKAY) begin
      bit [ABX_MAX_DATA_W-1:0] want = shadow.read_beat(addr, BEAT_BYTES);
      if (i_rdata != want[DATA_W-1:0])
        fail($sformatf("read id %0d addr %h beat %0d data mismatch", id, req.addr, req.beat));
    end
    if (i_rlast != (req.beat == req.len))
      fail($sformatf(
           "read id %0d addr %h RLAST %0d on beat %0d of %0d",
           id,
           req.addr,
           i_rlast,
           req.beat,
           req.len + 1
           ));
    last_rid = id;
    if (req.beat == req.len) begin
      void'(r_expect[id].pop_front());
      reads_out--;
      last_r_open = 0;
    end else begin
      r_expect[id][0].beat++;
      last_r_open = 1;
    end
  endfunction

  function automatic void check_b();
    req_t req;
    int   id = int'(i_bid);
    if (b_expect[id].size() == 0) begin
      fail($sformatf("B on id %0d with no write outstanding", id));
      return;
    end
    req = b_expect[id].pop_front();
    b_open.delete(req.seq);
    if (b_open.size() > 0) begin
      int unsigned oldest;
      void'(b_open.first(oldest));
      if (oldest < req.seq) seen_write_reorders++;
    end
    seen_b++;
    seen_b_resp[i_bresp]++;
    if (req.tag != 0) tag_done[req.tag] = 1;
    if (i_bresp != req.exp_resp)
      fail($sformatf(
           "write id %0d addr %h resp %0d, expected %0d", id, req.addr, i_bresp, req.exp_resp));
    writes_out--;
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        r_expect[id].delete();
        b_expect[id].delete();
      end
      r_open.delete();
      b_open.delete();
      reads_out   = 0;
      writes_out  = 0;
      last_r_open = 0;
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_arvalid <= 1'b0;
      o_rready  <= 1'b0;
      o_bready  <= 1'b0;
    end else begin
      if (o_awvalid && !i_awready) seen_aw_stalls++;
      if (o_wvalid && !i_wready) seen_w_stalls++;
      if (o_arvalid && !i_arready) seen_ar_stalls++;

      // Responses
      if (i_rvalid && o_rready) check_beat();
      if (i_bvalid && o_bready) check_b();
      o_rready <= ($urandom % 100) < rready_percent;
      o_bready <= ($urandom % 100) < bready_percent;

      // Read requests
      if (o_arvalid && i_arready) begin
        automatic req_t req = ar_queue.pop_front();
        o_arvalid <= 1'b0;
        req.seq = read_seq++;
        ar_issue_cycle[req.seq] = cycle;
        r_open[req.seq] = 1;
        r_expect[req.id].push_back(req);
      end else if (!o_arvalid && ar_queue.size() > 0 && reads_out < max_reads) begin
        o_arvalid <= 1'b1;
        o_arid <= ID_W'(ar_queue[0].id);
        o_araddr <= ar_queue[0].addr;
        o_arlen <= 8'(ar_queue[0].len);
        o_arsize <= ar_queue[0].size;
        o_arburst <= ar_queue[0].burst;
        o_arcache <= 4'b0011;
        o_arprot <= 3'b000;
        o_aruser <= USER_W'(ar_queue[0].user);
        reads_out++;
      end

      // Write addresses
      if (o_awvalid && i_awready) begin
        automatic req_t req = aw_queue.pop_front();
        o_awvalid <= 1'b0;
        req.seq = write_seq++;
        b_open[req.seq] = 1;
        b_expect[req.id].push_back(req);
        if (req.exp_resp == ABX_AXI_OKAY && req.tag == 0) begin
          foreach (req.data[b])
          shadow.write_beat((req.addr & ~longint'(BEAT_BYTES - 1)) + b * BEAT_BYTES, BEAT_BYTES,
                            req.data[b], req.strb[b]);
        end
      end else if (!o_awvalid && aw_queue.size() > 0 && writes_out < max_writes) begin
        o_awvalid <= 1'b1;
        o_awid <= ID_W'(aw_queue[0].id);
        o_awaddr <= aw_queue[0].addr;
        o_awlen <= 8'(aw_queue[0].len);
        o_awsize <= aw_queue[0].size;
        o_awburst <= aw_queue[0].burst;
        o_awcache <= 4'b0011;
        o_awprot <= 3'b000;
        o_awuser <= USER_W'(aw_queue[0].user);
        writes_out++;
      end

      // Write data, independent of the address channel
      begin
        automatic bit w_taken = o_wvalid && i_wready;
        if (w_taken) begin
          if (o_wlast || w_queue[0].beat + 1 == w_queue[0].data.size()) void'(w_queue.pop_front());
          else w_queue[0].beat++;
        end
        if (!o_wvalid || w_taken) begin
          if (w_queue.size() > 0 && ($urandom % 4) != 0) begin
            automatic int unsigned beat = w_queue[0].beat;
            o_wvalid <= 1'b1;
            o_wdata  <= w_queue[0].data[beat][DATA_W-1:0];
            o_wstrb  <= w_queue[0].strb[beat][DATA_W/8-1:0];
            o_wlast  <= int'(beat) == w_queue[0].wlast_beat;
          end else begin
            o_wvalid <= 1'b0;
          end
        end
      end
    end
  end

endmodule
