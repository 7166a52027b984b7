// AXI4 read subordinate model

// Bursts of one ID return in order. Each cycle a ready burst of a randomly
// chosen ID supplies the next beat, so bursts of different IDs interleave
// beat by beat and overtake each other when their latencies differ.
module rdma_axi_sub
  import abx_cfg_pkg::*;
  import abx_pkg::*;
  import tb_rdma_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic [   QUEUE_W-1:0] aruser,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  localparam int NUM_ID = 1 << AXI_ID_W;
  localparam int LB = AXI_DATA_W / 8;

  typedef struct {
    longint unsigned addr;
    int              len;
    int              beat;
    longint          ready_at;
    bit              stray;
  } burst_t;

  // Knobs set by the test
  int              ar_ready_pct = 100;
  int              r_valid_pct = 100;
  int              lat_min = 1;
  int              lat_max = 1;
  bit              err_enable = 1'b0;
  bit              hold_id             [NUM_ID];
  int              extra_lat           [NUM_ID];

  // Statistics and limits seen
  longint          cycle = 0;
  int              outstanding = 0;
  int              id_outstanding      [NUM_ID];
  int              max_outstanding = 0;
  int              max_id_outstanding  [NUM_ID];
  int              errors = 0;
  int              ar_count = 0;
  longint          beats_sent = 0;
  longint unsigned ar_log_addr         [     $];
  int              ar_log_id           [     $];

  burst_t          pending             [NUM_ID] [$];
  bit              cur_valid;
  int              cur_id;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR rdma_axi_sub @%0d: %s", cycle, msg);
  endfunction

  // Queue a stray beat on an ID that has nothing outstanding
  function automatic void inject_stray(int id);
    burst_t b;
    b.addr = 0;
    b.len = 0;
    b.beat = 0;
    b.ready_at = cycle;
    b.stray = 1'b1;
    pending[id].push_back(b);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(longint unsigned addr);
    logic [AXI_DATA_W-1:0] data;
    for (int i = 0; i < LB; i++) begin
      data[8*i+:8] = mem_byte(addr + longint'(i));
    end
    return data;
  endfunction

  initial begin
    for (int i = 0; i < NUM_ID; i++) begin
      hold_id[i] = 1'b0;
      extra_lat[i] = 0;
      id_outstanding[i] = 0;
      max_id_outstanding[i] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      cur_valid = 1'b0;
      for (int i = 0; i < NUM_ID; i++) begin
        pending[i].delete();
        id_outstanding[i] = 0;
      end
      outstanding = 0;
    end else begin
      cycle++;

      // Accept a read and check its shape
      if (arvalid && arready) begin
        burst_t b;
        ar_count++;
        if (arburst != 2'b01) fail("ARBURST not INCR");
        if (arsize != 3'($clog2(LB))) fail("ARSIZE not the bus width");
        if (arcache != 4'b0011) fail("ARCACHE not 0011");
        if (arprot != 3'b000) fail("ARPROT not 000");
        if (araddr % LB != 0) fail($sformatf("ARADDR %h not beat aligned", araddr));
        if ((araddr >> 12) != ((araddr + (longint'(arlen) + 1) * LB - 1) >> 12)) begin
          fail($sformatf("burst %h len %0d crosses 4 KiB", araddr, arlen));
        end
        if (int'(arid) < NUM_QUEUES) begin
          if (int'(aruser) != int'(arid)) fail("ring ARUSER differs from ID");
          if (int'(arlen) != 64 / LB - 1) fail("ring read is not one 64-byte block");
        end else if (int'(arid) < 2 * NUM_QUEUES) begin
          if (int'(aruser) != int'(arid) - NUM_QUEUES) fail("operand ARUSER differs from queue");
        end else begin
          fail($sformatf("unused ARID %0d", arid));
        end
        b.addr = araddr;
        b.len = int'(arlen);
        b.beat = 0;
        b.ready_at = cycle + longint'($urandom_range(lat_max, lat_min)) + longint'(extra_lat[arid]);
        b.stray = 1'b0;
        pending[arid].push_back(b);
        ar_log_addr.push_back(araddr);
        ar_log_id.push_back(int'(arid));
        outstanding++;
        id_outstanding[arid]++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (id_outstanding[arid] > max_id_outstanding[arid]) begin
          max_id_outstanding[arid] = id_outstanding[arid];
        end
        if (outstanding > AXI_MAX_RD) fail("more than the allowed reads outstanding");
      end

      // Retire a transferred beat
      if (rvalid && rready) begin
        beats_sent++;
        pending[cur_id][0].beat++;
        if (pending[cur_id][0].beat > pending[cur_id][0].len) begin
          if (!pending[cur_id][0].stray) begin
            outstanding--;
            id_outstanding[cur_id]--;
          end
          void'(pending[cur_id].pop_front());
        end
        cur_valid = 1'b0;
      end

      // Offer the next beat from a random ready ID
      if (!cur_valid && $urandom_range(99) < r_valid_pct) begin
        int ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < NUM_ID; i++) begin
          if (pending[i].size() != 0 && !hold_id[i] && pending[i][0].ready_at <= cycle) begin
            ready_ids.push_back(i);
          end
        end
        if (ready_ids.size() != 0) begin
          burst_t b;
          cur_id = ready_ids[$urandom_range(ready_ids.size()-1)];
          cur_valid = 1'b1;
          b = pending[cur_id][0];
          rid   <= AXI_ID_W'(cur_id);
          rdata <= beat_data(b.addr + longint'(b.beat * LB));
          rlast <= b.beat == b.len;
          if (b.stray) begin
            rresp <= 2'b00;
          end else begin
            logic [1:0] resp;
            resp = page_resp(b.addr, err_enable);
            // SLVERR pages flag only the last beat, DECERR pages every beat
            if (resp == 2'b10 && b.beat != b.len) resp = 2'b00;
            rresp <= resp;
          end
        end
      end
      rvalid  <= cur_valid;

      arready <= $urandom_range(99) < ar_ready_pct;
    end
  end

endmodule
