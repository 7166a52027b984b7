// Gate-level top testbench

`timescale 1ns / 1ps

module abx_gl_tb;

  // Sizes of the build under test (gate-level build)
  localparam int DATA_W = 256;
  localparam int QUEUES = 2;
  localparam int USER_W = 1;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int MEM_BYTES = 65536;
  localparam int READ_LATENCY = 16;
  localparam int FIFO_DEPTH = 64;
  localparam int RESET_CYCLES = 8;
  localparam int ERROR_LIMIT = 100;

  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] Q0_DESC_LO = 16'h1000;
  localparam logic [15:0] Q0_AVAIL_LO = 16'h1008;
  localparam logic [15:0] Q0_USED_LO = 16'h1010;
  localparam logic [15:0] Q0_SIZE = 16'h1018;
  localparam logic [15:0] Q0_CTRL = 16'h1020;
  localparam logic [15:0] Q0_STATUS = 16'h1028;
  localparam logic [15:0] Q0_USED_IDX = 16'h1044;
  localparam int OPERAND_ADDRESS = 16'h5000;
  localparam int D_ADDRESS = 16'h8000;
  localparam int STATUS_ADDRESS = 16'h9000;
  localparam int CYCLES_USED_ADDRESS = STATUS_ADDRESS + 4;
  localparam int USED_FLAGS_ADDRESS = 16'h3000;
  localparam int USED_IDX_ADDRESS = 16'h3002;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Register port
  logic s_awvalid = 1'b0;
  logic s_awready;
  logic [15:0] s_awaddr = '0;
  logic s_wvalid = 1'b0;
  logic s_wready;
  logic [31:0] s_wdata = '0;
  logic s_bvalid;
  logic s_bready = 1'b0;
  logic [1:0] s_bresp;
  logic s_arvalid = 1'b0;
  logic s_arready;
  logic [15:0] s_araddr = '0;
  logic s_rvalid;
  logic s_rready = 1'b0;
  logic [31:0] s_rdata;
  logic [1:0] s_rresp;

  // Memory port
  logic m_awvalid;
  logic m_awready = 1'b0;
  logic [3:0] m_awid;
  logic [63:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [USER_W-1:0] m_awuser;
  logic m_wvalid;
  logic m_wready = 1'b0;
  logic [DATA_W-1:0] m_wdata;
  logic [BEAT_BYTES-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid = 1'b0;
  logic m_bready;
  logic [3:0] m_bid = '0;
  logic m_arvalid;
  logic m_arready = 1'b0;
  logic [3:0] m_arid;
  logic [63:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [USER_W-1:0] m_aruser;
  logic m_rvalid = 1'b0;
  logic m_rready;
  logic [3:0] m_rid = '0;
  logic [DATA_W-1:0] m_rdata = '0;
  logic m_rlast = 1'b0;
  logic [QUEUES-1:0] irq;

  abx_top u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(s_awvalid),
      .o_s_axil_awready(s_awready),
      .i_s_axil_awaddr (s_awaddr),
      .i_s_axil_awprot (3'b000),
      .i_s_axil_wvalid (s_wvalid),
      .o_s_axil_wready (s_wready),
      .i_s_axil_wdata  (s_wdata),
      .i_s_axil_wstrb  (4'hF),
      .o_s_axil_bvalid (s_bvalid),
      .i_s_axil_bready (s_bready),
      .o_s_axil_bresp  (s_bresp),
      .i_s_axil_arvalid(s_arvalid),
      .o_s_axil_arready(s_arready),
      .i_s_axil_araddr (s_araddr),
      .i_s_axil_arprot (3'b000),
      .o_s_axil_rvalid (s_rvalid),
      .i_s_axil_rready (s_rready),
      .o_s_axil_rdata  (s_rdata),
      .o_s_axil_rresp  (s_rresp),
      .o_m_axi_awvalid (m_awvalid),
      .i_m_axi_awready (m_awready),
      .o_m_axi_awid    (m_awid),
      .o_m_axi_awaddr  (m_awaddr),
      .o_m_axi_awlen   (m_awlen),
      .o_m_axi_awsize  (m_awsize),
      .o_m_axi_awburst (m_awburst),
      .o_m_axi_awcache (m_awcache),
      .o_m_axi_awprot  (m_awprot),
      .o_m_axi_awuser  (m_awuser),
      .o_m_axi_wvalid  (m_wvalid),
      .i_m_axi_wready  (m_wready),
      .o_m_axi_wdata   (m_wdata),
      .o_m_axi_wstrb   (m_wstrb),
      .o_m_axi_wlast   (m_wlast),
      .i_m_axi_bvalid  (m_bvalid),
      .o_m_axi_bready  (m_bready),
      .i_m_axi_bid     (m_bid),
      .i_m_axi_bresp   (2'b00),
      .o_m_axi_arvalid (m_arvalid),
      .i_m_axi_arready (m_arready),
      .o_m_axi_arid    (m_arid),
      .o_m_axi_araddr  (m_araddr),
      .o_m_axi_arlen   (m_arlen),
      .o_m_axi_arsize  (m_arsize),
      .o_m_axi_arburst (m_arburst),
      .o_m_axi_arcache (m_arcache),
      .o_m_axi_arprot  (m_arprot),
      .o_m_axi_aruser  (m_aruser),
      .i_m_axi_rvalid  (m_rvalid),
      .o_m_axi_rready  (m_rready),
      .i_m_axi_rid     (m_rid),
      .i_m_axi_rdata   (m_rdata),
      .i_m_axi_rresp   (2'b00),
      .i_m_axi_rlast   (m_rlast),
      .o_irq           (irq)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  int cycle_limit = 100000;
  bit verbose = 1'b0;
  logic [7:0] mem[MEM_BYTES];

  always @(posedge clk) cycle <= cycle + 1;

  // Control outputs that must be known from the end of reset on
  localparam int CONTROLS = 10 + QUEUES;
  string control_names[CONTROLS];

  initial begin
    control_names[0] = "o_s_axil_awready";
    control_names[1] = "o_s_axil_wready";
    control_names[2] = "o_s_axil_bvalid";
    control_names[3] = "o_s_axil_arready";
    control_names[4] = "o_s_axil_rvalid";
    control_names[5] = "o_m_axi_awvalid";
    control_names[6] = "o_m_axi_wvalid";
    control_names[7] = "o_m_axi_bready";
    control_names[8] = "o_m_axi_arvalid";
    control_names[9] = "o_m_axi_rready";
    for (int q = 0; q < QUEUES; q++) control_names[10+q] = $sformatf("o_irq[%0d]", q);
  end

  function automatic logic [CONTROLS-1:0] control_outputs();
    logic [CONTROLS-1:0] value;
    value[0] = s_awready;
    value[1] = s_wready;
    value[2] = s_bvalid;
    value[3] = s_arready;
    value[4] = s_rvalid;
    value[5] = m_awvalid;
    value[6] = m_wvalid;
    value[7] = m_bready;
    value[8] = m_arvalid;
    value[9] = m_rready;
    for (int q = 0; q < QUEUES; q++) value[10+q] = irq[q];
    return value;
  endfunction

  // Name the control outputs that are unknown, or not low in reset
  function automatic int control_errors(input string when, input bit in_reset);
    logic [CONTROLS-1:0] value;
    int count = 0;
    value = control_outputs();
    for (int i = 0; i < CONTROLS; i++) begin
      if (value[i] !== 1'b0 && (in_reset || value[i] !== 1'b1)) begin
        if (errors + count < 20) $display("gl: %s: %s is %b", when, control_names[i], value[i]);
        count++;
      end
    end
    return count;
  endfunction

  // Check the control outputs on every cycle from the end of reset on, once
  // the inputs driven on the falling edge have settled
  logic checking = 1'b0;
  int checked_cycles = 0;
  always @(negedge clk) begin
    #2;
    if (checking) begin
      errors += control_errors($sformatf("cycle %0d", cycle), 1'b0);
      checked_cycles++;
    end
  end

  // Check one read or write burst request. Unknown bits are found by reduction
  // XOR throughout, because Icarus gives $isunknown wrong on part selects and
  // concatenations.
  function automatic int burst_errors(input string kind, input logic [3:0] id,
                                      input logic [63:0] address, input logic [7:0] length,
                                      input logic [2:0] size, input logic [1:0] burst);
    if ((^{id, address, length, size, burst}) === 1'bx || burst !== 2'b01 ||
        size !== 3'($clog2(BEAT_BYTES)) || address >= 64'(MEM_BYTES) ||
        address + 64'((int'(length) + 1) * BEAT_BYTES) > 64'(MEM_BYTES)) begin
      $display("gl: bad %s burst id %h address %h len %h size %h burst %h", kind, id, address,
               length, size, burst);
      return 1;
    end
    return 0;
  endfunction

  // Read queue of the memory port
  logic [3:0] ar_id[FIFO_DEPTH];
  logic [63:0] ar_addr[FIFO_DEPTH];
  logic [7:0] ar_len[FIFO_DEPTH];
  int ar_time[FIFO_DEPTH];
  int ar_head = 0;
  int ar_tail = 0;
  int r_beat = 0;

  // Write queue and B queue of the memory port
  logic [3:0] aw_id[FIFO_DEPTH];
  logic [63:0] aw_addr[FIFO_DEPTH];
  logic [7:0] aw_len[FIFO_DEPTH];
  int aw_head = 0;
  int aw_tail = 0;
  int w_beat = 0;
  logic [3:0] b_id[FIFO_DEPTH];
  logic [63:0] b_addr[FIFO_DEPTH];
  int b_head = 0;
  int b_tail = 0;
  int reads = 0;
  int writes = 0;
  int first_operand_read = -1;
  int last_d_response = -1;

  // Memory port subordinate. It drives on the falling edge and then decides
  // the handshakes of the next rising edge, when both sides are settled.
  always @(negedge clk) begin
    logic [63:0] address;
    if (!rst_n) begin
      m_arready = 1'b0;
      m_awready = 1'b0;
      m_wready  = 1'b0;
      m_rvalid  = 1'b0;
      m_bvalid  = 1'b0;
    end else begin
      // Drive ready, the next read beat once its latency has passed and the next B
      m_arready = (ar_tail - ar_head) < FIFO_DEPTH;
      m_awready = (aw_tail - aw_head) < FIFO_DEPTH;
      m_wready  = aw_tail != aw_head;
      m_rvalid  = ar_head != ar_tail && cycle - ar_time[ar_head%FIFO_DEPTH] >= READ_LATENCY;
      if (m_rvalid) begin
        address = ar_addr[ar_head%FIFO_DEPTH] + 64'(r_beat * BEAT_BYTES);
        for (int i = 0; i < BEAT_BYTES; i++) begin
          m_rdata[8*i+:8] = mem[16'(address)+16'(i)];
        end
        m_rid   = ar_id[ar_head%FIFO_DEPTH];
        m_rlast = (r_beat == int'(ar_len[ar_head%FIFO_DEPTH]));
      end else begin
        m_rlast = 1'b0;
      end
      m_bvalid = b_head != b_tail;
      m_bid    = b_id[b_head%FIFO_DEPTH];
      #1;

      // Note the first operand read, where the job's cycle count starts
      if (m_arvalid === 1'b1 && first_operand_read < 0 && m_araddr >= 64'(OPERAND_ADDRESS) &&
          m_araddr < 64'(D_ADDRESS)) begin
        first_operand_read = cycle;
      end

      // Take read and write requests
      if (m_arvalid && m_arready) begin
        if (verbose) $display("gl: cycle %0d AR id %h address %h len %0d", cycle, m_arid, m_araddr, m_arlen);
        errors += burst_errors("read", m_arid, m_araddr, m_arlen, m_arsize, m_arburst);
        ar_id[ar_tail%FIFO_DEPTH]   = m_arid;
        ar_addr[ar_tail%FIFO_DEPTH] = m_araddr;
        ar_len[ar_tail%FIFO_DEPTH]  = m_arlen;
        ar_time[ar_tail%FIFO_DEPTH] = cycle;
        ar_tail++;
        reads++;
      end
      if (m_awvalid && m_awready) begin
        if (verbose) $display("gl: cycle %0d AW id %h address %h len %0d", cycle, m_awid, m_awaddr, m_awlen);
        errors += burst_errors("write", m_awid, m_awaddr, m_awlen, m_awsize, m_awburst);
        aw_id[aw_tail%FIFO_DEPTH]   = m_awid;
        aw_addr[aw_tail%FIFO_DEPTH] = m_awaddr;
        aw_len[aw_tail%FIFO_DEPTH]  = m_awlen;
        aw_tail++;
        writes++;
      end

      // Store a write beat with its strobes
      if (m_wvalid && m_wready) begin
        address = aw_addr[aw_head%FIFO_DEPTH] + 64'(w_beat * BEAT_BYTES);
        if ((^{m_wstrb, m_wlast}) === 1'bx) begin
          $display("gl: unknown WSTRB or WLAST on beat %0d of %h", w_beat,
                   aw_addr[aw_head%FIFO_DEPTH]);
          errors++;
        end
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (m_wstrb[i] === 1'b1) begin
            if ((^m_wdata[8*i+:8]) === 1'bx) begin
              $display("gl: unknown write data at %h", address + 64'(i));
              errors++;
            end
            mem[16'(address)+16'(i)] = m_wdata[8*i+:8];
          end
        end
        if (m_wlast !== (w_beat == int'(aw_len[aw_head%FIFO_DEPTH]))) begin
          $display("gl: WLAST wrong on beat %0d of %h", w_beat, aw_addr[aw_head%FIFO_DEPTH]);
          errors++;
        end
        if (w_beat == int'(aw_len[aw_head%FIFO_DEPTH])) begin
          b_id[b_tail%FIFO_DEPTH]   = aw_id[aw_head%FIFO_DEPTH];
          b_addr[b_tail%FIFO_DEPTH] = aw_addr[aw_head%FIFO_DEPTH];
          b_tail++;
          aw_head++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Retire the read beat and B response taken
      if (m_rvalid && m_rready) begin
        if (r_beat == int'(ar_len[ar_head%FIFO_DEPTH])) begin
          ar_head++;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (m_bvalid && m_bready) begin
        if (b_addr[b_head%FIFO_DEPTH] >= 64'(D_ADDRESS) &&
            b_addr[b_head%FIFO_DEPTH] < 64'(STATUS_ADDRESS)) begin
          last_d_response = cycle;
        end
        b_head++;
      end
    end
  end

  // Register writes and reads, driven like the memory port
  task automatic reg_write(input logic [15:0] address, input logic [31:0] data);
    logic aw_done = 1'b0;
    logic w_done = 1'b0;
    @(negedge clk);
    s_awaddr  = address;
    s_awvalid = 1'b1;
    s_wdata   = data;
    s_wvalid  = 1'b1;
    s_bready  = 1'b1;
    while (!aw_done || !w_done) begin
      #1;
      if (s_awvalid && s_awready) aw_done = 1'b1;
      if (s_wvalid && s_wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) s_awvalid = 1'b0;
      if (w_done) s_wvalid = 1'b0;
    end
    #1;
    while (s_bvalid !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    if (s_bresp !== 2'b00) begin
      $display("gl: register write %h answered %b", address, s_bresp);
      errors++;
    end
    @(negedge clk);
    s_bready = 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    s_araddr  = address;
    s_arvalid = 1'b1;
    s_rready  = 1'b1;
    #1;
    while (s_arready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_arvalid = 1'b0;
    #1;
    while (s_rvalid !== 1'b1) begin
      @(negedge clk);
      #1;
    end
    data = s_rdata;
    if (s_rresp !== 2'b00 || (^s_rdata) === 1'bx) begin
      $display("gl: register read %h answered %b with %h", address, s_rresp, s_rdata);
      errors++;
    end
    @(negedge clk);
    s_rready = 1'b0;
  endtask

  // Compare the bytes named in the check list with host memory
  task automatic compare(input string path);
    int file;
    int address;
    int value;
    int checked = 0;
    int wrong = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("gl: cannot open %s", path);
      errors++;
      return;
    end
    while ($fscanf(
        file, "%h %h\n", address, value
    ) == 2) begin
      checked++;
      if (mem[address] !== 8'(value)) begin
        if (wrong < 10)
          $display("gl: byte %04h is %02h, model %02h", address[15:0], mem[address], value[7:0]);
        wrong++;
      end
    end
    $fclose(file);
    $display("gl: %0d bytes compared with the model, %0d differ", checked, wrong);
    if (checked == 0) errors++;
    errors += wrong;
  endtask

  // Compare every byte of host memory with the model's image. The device
  // clears NO_NOTIFY in used.flags before it idles, and the model leaves the
  // flags alone, so that word is left out.
  task automatic compare_image(input string path);
    logic [7:0] expect_mem[MEM_BYTES];
    int wrong = 0;
    for (int i = 0; i < MEM_BYTES; i++) expect_mem[i] = 8'hxx;
    $readmemh(path, expect_mem);
    for (int i = 0; i < MEM_BYTES; i++) begin
      if (i == USED_FLAGS_ADDRESS || i == USED_FLAGS_ADDRESS + 1) continue;
      if (i >= CYCLES_USED_ADDRESS && i < CYCLES_USED_ADDRESS + 4) continue;
      if ((^expect_mem[i]) === 1'bx || mem[i] !== expect_mem[i]) begin
        if (wrong < 10) $display("gl: byte %04h is %02h, model image %02h", i, mem[i], expect_mem[i]);
        wrong++;
      end
    end
    $display("gl: %0d bytes of host memory compared with the model image, %0d differ", MEM_BYTES -
             6, wrong);
    errors += wrong;
  endtask

  // Check the status block's cycles used against the span seen at the port,
  // from the first operand read to the last D write's B response
  task automatic check_cycles_used();
    int span;
    logic [31:0] used;
    span = last_d_response - first_operand_read;
    used = {mem[CYCLES_USED_ADDRESS+3], mem[CYCLES_USED_ADDRESS+2], mem[CYCLES_USED_ADDRESS+1],
            mem[CYCLES_USED_ADDRESS]};
    $display("gl: cycles used %0d, port span %0d cycles", used, span);
    if (first_operand_read < 0 || last_d_response < 0 || (^used) === 1'bx ||
        used < 32'(span / 256) || used > 32'((span + 24) / 256)) begin
      $display("gl: cycles used must lie from %0d to %0d", span / 256, (span + 24) / 256);
      errors++;
    end
  endtask

  string image_path;
  string expect_path;
  string check_path;
  logic [31:0] value;

  initial begin
    if (!$value$plusargs("image=%s", image_path) || !$value$plusargs("expect=%s", expect_path) ||
        !$value$plusargs("checks=%s", check_path)) begin
      $display("gl: +image=, +expect= and +checks= are needed");
      $display("FAIL abx_gl_tb: no job image");
      $finish;
    end
    $readmemh(image_path, mem);
    if ($value$plusargs("cycles=%d", cycle_limit)) $display("gl: cycle limit %0d", cycle_limit);
    verbose = $test$plusargs("verbose");

    // Dump the nets between the units on request
    if ($test$plusargs("dump")) begin
      $dumpfile("abx_gl_tb.vcd");
      $dumpvars(1, u_dut);
    end

    // Apply reset from the unknown power-up state
    $display("gl: reset for %0d cycles from the unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    errors += control_errors("in reset", 1'b1);
    rst_n <= 1'b1;
    checking <= 1'b1;
    repeat (4) @(negedge clk);
    $display("gl: out of reset at cycle %0d, %0d control outputs checked on every cycle", cycle,
             CONTROLS);

    // Wait for the scratchpad clear
    value = '0;
    while (value[1] !== 1'b1 && cycle < cycle_limit) reg_read(REG_STATUS, value);
    $display("gl: SPAD_READY at cycle %0d", cycle);

    // Set up queue 0 and enable it, which also rings its doorbell
    reg_write(Q0_DESC_LO, 32'h0000_1000);
    reg_write(Q0_AVAIL_LO, 32'h0000_2000);
    reg_write(Q0_USED_LO, 32'h0000_3000);
    reg_write(Q0_SIZE, 32'd4);
    reg_write(Q0_CTRL, 32'd1);
    reg_read(Q0_STATUS, value);
    $display("gl: queue 0 enabled at cycle %0d, STATUS %h", cycle, value);

    // Wait for used.idx to reach 1
    while ({mem[USED_IDX_ADDRESS+1], mem[USED_IDX_ADDRESS]} !== 16'd1 && cycle < cycle_limit &&
           errors < ERROR_LIMIT) begin
      repeat (64) @(negedge clk);
      if (cycle % 1024 < 64) begin
        $display("gl: cycle %0d, %0d reads and %0d writes so far", cycle, reads, writes);
        $fflush();
      end
    end
    if (errors >= ERROR_LIMIT) begin
      $display("gl: stopped at cycle %0d after %0d errors", cycle, errors);
    end else if (cycle >= cycle_limit) begin
      $display("gl: used.idx not written within %0d cycles", cycle_limit);
      errors++;
    end else begin
      $display("gl: used.idx written by cycle %0d", cycle);
    end

    // Let the queue go idle, then check the result and the register view
    repeat (200) @(negedge clk);
    compare(check_path);
    compare_image(expect_path);
    check_cycles_used();
    reg_read(Q0_USED_IDX, value);
    if (value !== 32'd1) begin
      $display("gl: USED_IDX reads %h, expected 1", value);
      errors++;
    end
    $display("gl: %0d reads and %0d writes on the memory port, controls checked on %0d cycles",
             reads, writes, checked_cycles);
    if (errors == 0) $display("PASS abx_gl_tb");
    else $display("FAIL abx_gl_tb: %0d errors", errors);
    $finish;
  end

endmodule : abx_gl_tb
