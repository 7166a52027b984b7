// AXI4-Lite manager driver

class abx_axil_drv;
  virtual abx_axil_if vif;

  // Random delays in cycles
  int unsigned max_valid_delay = 3;
  int unsigned max_ready_delay = 3;
  int unsigned timeout = 5000;

  longint unsigned reads;
  longint unsigned writes;
  bit busy;

  function new(virtual abx_axil_if vif);
    this.vif = vif;
  endfunction

  // Drive every manager output idle
  function void idle();
    vif.awvalid = 1'b0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 1'b0;
  endfunction

  task automatic lock();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task automatic send_aw(bit [15:0] addr, int unsigned delay, ref bit ok);
    int unsigned waited = 0;
    wait_cycles(delay);
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.awprot  <= 3'b000;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.awvalid && vif.awready) && waited < timeout);
    vif.awvalid <= 1'b0;
    if (waited >= timeout) ok = 0;
  endtask

  task automatic send_w(bit [31:0] data, bit [3:0] strb, int unsigned delay, ref bit ok);
    int unsigned waited = 0;
    wait_cycles(delay);
    vif.wvalid <= 1'b1;
    vif.wdata  <= data;
    vif.wstrb  <= strb;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.wvalid && vif.wready) && waited < timeout);
    vif.wvalid <= 1'b0;
    if (waited >= timeout) ok = 0;
  endtask

  // Write one register, returning the response
  task automatic write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hF);
    bit ok = 1;
    int unsigned waited = 0;
    lock();
    fork
      send_aw(addr, $urandom % (max_valid_delay + 1), ok);
      send_w(data, strb, $urandom % (max_valid_delay + 1), ok);
    join
    wait_cycles($urandom % (max_ready_delay + 1));
    vif.bready <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.bvalid && vif.bready) && waited < timeout);
    resp = vif.bresp;
    vif.bready <= 1'b0;
    if (!ok || waited >= timeout) begin
      abx_tb_report::error($sformatf("AXI-Lite write %h timed out", addr));
      resp = ABX_AXI_SLVERR;
    end
    writes++;
    busy = 0;
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited = 0;
    lock();
    wait_cycles($urandom % (max_valid_delay + 1));
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'b000;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.arvalid && vif.arready) && waited < timeout);
    vif.arvalid <= 1'b0;
    wait_cycles($urandom % (max_ready_delay + 1));
    vif.rready <= 1'b1;
    do begin
      @(posedge vif.clk);
      waited++;
    end while (!(vif.rvalid && vif.rready) && waited < 2 * timeout);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    if (waited >= timeout) begin
      abx_tb_report::error($sformatf("AXI-Lite read %h timed out", addr));
      data = '0;
      resp = ABX_AXI_SLVERR;
    end
    reads++;
    busy = 0;
  endtask

  // Register accesses that must answer OKAY
  task automatic write32(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != ABX_AXI_OKAY)
      abx_tb_report::error($sformatf("AXI-Lite write %h = %h answered %0d", addr, data, resp));
  endtask

  task automatic read32(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != ABX_AXI_OKAY)
      abx_tb_report::error($sformatf("AXI-Lite read %h answered %0d", addr, resp));
  endtask
endclass
