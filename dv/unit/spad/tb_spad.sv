// Scratchpad unit testbench

module tb_spad;
  import abx_cfg_pkg::*;
  import abx_pkg::*;

  // Read latency and the longest wait of a request, in cycles. A request that has waited
  // AGE_LIMIT cycles is urgent, and then loses at most one cycle to each port of higher
  // priority and LAT cycles to one scrub read's hold and write-back.
  localparam int LAT = SPAD_RD_LAT;
  localparam int AGE_LIMIT = 16;
  localparam int WAIT_BOUND = AGE_LIMIT + LAT + SP_PORTS - 1;
  localparam int HOT_LINES = 48;
  localparam int NEVER = 32'h7fff_ffff;

  typedef enum int {
    M_IDLE,
    M_DIRECTED,
    M_RANDOM,
    M_STREAM,
    M_CONFLICT,
    M_HOLD
  } mode_e;

  typedef enum int {
    CW_CLEAN,
    CW_SINGLE,
    CW_POISON
  } cw_state_e;

  typedef enum int {
    BD_FLIP,
    BD_POKE,
    BD_PEEK
  } bd_op_e;

  typedef struct {
    line_t                data;
    int unsigned          addr;
    int                   accept;
    bit                   poison;
    bit                   single;
    bit [CW_PER_LINE-1:0] poisoned_cw;
  } expect_t;

  // Clock, reset and the device under test
  logic                   clk;
  logic                   rst_n;
  logic    [SP_PORTS-1:0] req_valid;
  logic    [SP_PORTS-1:0] req_ready;
  sp_req_t [SP_PORTS-1:0] req;
  logic    [SP_PORTS-1:0] rsp_valid;
  sp_rsp_t [SP_PORTS-1:0] rsp;
  logic                   scrub_en;
  logic    [        23:0] scrub_interval;
  logic                   scrub_pass;
  logic                   scrub_corr;
  logic                   scrub_uncorr;
  logic                   ecc_corr;
  logic                   ecc_uncorr;
  logic                   spad_ready;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  abx_spad u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_scrub_en      (scrub_en),
      .i_scrub_interval(scrub_interval),
      .o_scrub_pass    (scrub_pass),
      .o_scrub_corr    (scrub_corr),
      .o_scrub_uncorr  (scrub_uncorr),
      .o_ecc_corr      (ecc_corr),
      .o_ecc_uncorr    (ecc_uncorr),
      .o_ready         (spad_ready)
  );

  // Reference memory and corruption state
  line_t              model_mem          [SPAD_LINES];
  cw_state_e          cw_state           [SPAD_LINES] [CW_PER_LINE];
  int                 first_flip         [SPAD_LINES];

  // Traffic state
  mode_e              mode;
  int                 cycle;
  int                 valid_percent;
  bit                 strict_corr;
  int                 target_bank;
  int unsigned        hot_base;
  int unsigned        hold_lines         [         4];
  expect_t            expq               [  SP_PORTS] [          $];
  sp_req_t            dirq               [  SP_PORTS] [          $];
  sp_rsp_t            dir_rsp            [  SP_PORTS] [          $];
  int                 wait_now           [  SP_PORTS];
  int                 wait_max           [  SP_PORTS];
  longint             accepted           [  SP_PORTS];
  int unsigned        stream_step        [  SP_PORTS];
  int                 errors;
  int                 reads_checked;
  int                 corr_pulses;
  int                 uncorr_pulses;
  int                 scrub_corr_pulses;
  int                 scrub_uncorr_pulses;
  int                 scrub_grant_cycle;
  int                 scrub_grant_gap;
  int                 spad_ready_cycle;
  int                 scrub_passes;
  int                 last_pass_cycle;
  int                 pass_period;
  int                 passed;
  int                 failed;

  // Reset and clear timing, sampled with the other outputs
  int                 release_cycle;
  int                 ready_cycle;
  bit                 ready_seen;
  int                 first_accept_cycle;
  int                 clear_events;

  // Backdoor access to the codeword RAMs
  logic               bd_valid;
  bd_op_e             bd_op;
  int                 bd_bank;
  int                 bd_cw;
  int                 bd_index;
  int                 bd_bit;
  logic        [71:0] bd_value;
  logic        [71:0] bd_peek_value      [ NUM_BANKS] [CW_PER_LINE];

  //--------------------------------------------------------------------------
  // Independent hash and SECDED encoder
  //--------------------------------------------------------------------------

  // Fold address bit i into bank bit i mod BANK_W
  function automatic int tb_bank(int unsigned line);
    int bank = 0;
    for (int i = 0; i < SPAD_LINE_W; i++) begin
      if (line[i]) bank ^= 1 << (i % BANK_W);
    end
    return bank;
  endfunction

  function automatic int tb_index(int unsigned line);
    return int'(line >> BANK_W);
  endfunction

  // Find the line that lands at one row of one bank
  function automatic int unsigned tb_line_at(int bank, int index);
    int unsigned upper = int'(index) << BANK_W;
    return upper | (bank ^ tb_bank(upper));
  endfunction

  // Check bits from the column table, data columns then address columns
  function automatic logic [71:0] tb_encode(logic [63:0] data, int unsigned line);
    logic [7:0] check = '0;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) check ^= abx_secded_pkg::DATA_COLUMN[i];
    end
    for (int i = 0; i < SPAD_LINE_W; i++) begin
      if (line[i]) check ^= abx_secded_pkg::ADDR_COLUMN[i];
    end
    return {check, data};
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < LINE_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic logic [CW_PER_LINE-1:0] random_cw_en();
    logic [CW_PER_LINE-1:0] mask;
    if ($urandom_range(2) != 0) return '1;
    do begin
      mask = CW_PER_LINE'($urandom());
    end while (mask == '0);
    return mask;
  endfunction

  //--------------------------------------------------------------------------
  // Backdoor dispatch, one block per codeword RAM
  //--------------------------------------------------------------------------

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bd_bank
    for (genvar c = 0; c < CW_PER_LINE; c++) begin : g_bd_cw
      always @(negedge clk) begin
        if (bd_valid && bd_bank == b && bd_cw == c) begin
          case (bd_op)
            BD_FLIP: u_dut.g_bank[b].u_bank.g_cw[c].u_ram.flip_bit(bd_index, bd_bit);
            BD_POKE: u_dut.g_bank[b].u_bank.g_cw[c].u_ram.poke(bd_index, bd_value);
            default: bd_peek_value[b][c] = u_dut.g_bank[b].u_bank.g_cw[c].u_ram.peek(bd_index);
          endcase
        end
      end
    end
  end

  // Run one backdoor operation at the next falling edge
  task automatic bd_access(bd_op_e op, int unsigned line, int cw, int bit_index, logic [71:0] value,
                           output logic [71:0] result);
    @(posedge clk);
    bd_op    = op;
    bd_bank  = tb_bank(line);
    bd_cw    = cw;
    bd_index = tb_index(line);
    bd_bit   = bit_index;
    bd_value = value;
    bd_valid = 1'b1;
    @(negedge clk);
    if (op == BD_FLIP && first_flip[line] == NEVER) first_flip[line] = cycle;
    @(posedge clk);
    bd_valid = 1'b0;
    result   = bd_peek_value[tb_bank(line)][cw];
  endtask

  task automatic bd_flip(int unsigned line, int cw, int bit_index);
    logic [71:0] unused_result;
    bd_access(BD_FLIP, line, cw, bit_index, '0, unused_result);
  endtask

  task automatic bd_poke(int unsigned line, int cw, logic [71:0] value);
    logic [71:0] unused_result;
    bd_access(BD_POKE, line, cw, 0, value, unused_result);
  endtask

  task automatic bd_peek(int unsigned line, int cw, output logic [71:0] value);
    bd_access(BD_PEEK, line, cw, 0, '0, value);
  endtask

  //--------------------------------------------------------------------------
  // Request generators
  //--------------------------------------------------------------------------

  function automatic sp_req_t gen_random();
    sp_req_t r = '0;
    r.we = $urandom_range(99) < 40;
    if ($urandom_range(1) == 0) begin
      r.addr = line_addr_t'(hot_base + $urandom_range(HOT_LINES - 1));
    end else begin
      r.addr = line_addr_t'($urandom_range(SPAD_LINES - 1));
    end
    if (r.we) begin
      r.cw_en = random_cw_en();
      r.wdata = random_line();
    end
    return r;
  endfunction

  // Walk the operand, partial-sum and staging regions as one pass does
  function automatic sp_req_t gen_stream(int port);
    sp_req_t     r = '0;
    int unsigned step = stream_step[port];
    int unsigned row;
    int unsigned column;
    case (port)
      SP_FEED_A: begin
        row    = step % ARRAY_ROWS;
        column = (step / ARRAY_ROWS) % A_PITCH_NT;
        r.addr = line_addr_t'(A_BASE + row * A_PITCH_NT + column);
      end
      SP_FEED_B: begin
        row    = step % (K_STEP / 4);
        column = (step / (K_STEP / 4)) % B_PITCH_NT;
        r.addr = line_addr_t'(B_BASE + row * B_PITCH_NT + column);
      end
      SP_FEED_MX: begin
        r.addr = line_addr_t'(MX_BASE + step % (MX_HALF_LINES > 0 ? MX_HALF_LINES : 1));
      end
      SP_ACC: begin
        r.addr = line_addr_t'(PSUM_BASE + step % PSUM_TILE_LINES);
        r.we   = 1'b1;
      end
      SP_ACC_PRE: begin
        r.addr = line_addr_t'(PSUM_BASE + PSUM_TILE_LINES + step % PSUM_TILE_LINES);
      end
      SP_POST: begin
        row    = step % ARRAY_ROWS;
        column = (step / ARRAY_ROWS) % STAGE_ROW_LINES;
        r.addr = line_addr_t'(STAGE_BASE + row * STAGE_ROW_LINES + column);
        r.we   = 1'b1;
      end
      SP_WDMA: begin
        r.addr = line_addr_t'(STAGE_BASE + STAGE_SLOT_LINES + step % STAGE_SLOT_LINES);
      end
      default: begin
        r.addr = line_addr_t'(A_BASE + PANEL_A_LINES + step % PANEL_A_LINES);
        r.we   = 1'b1;
      end
    endcase
    if (r.we) begin
      r.cw_en = '1;
      r.wdata = random_line();
    end
    stream_step[port] = step + 1;
    return r;
  endfunction

  function automatic sp_req_t gen_conflict();
    sp_req_t r = '0;
    r.we   = $urandom_range(1);
    r.addr = line_addr_t'(tb_line_at(target_bank, $urandom_range(BANK_LINES - 1)));
    if (r.we) begin
      r.cw_en = random_cw_en();
      r.wdata = random_line();
    end
    return r;
  endfunction

  function automatic sp_req_t gen_hold(int port);
    sp_req_t r = '0;
    r.addr = line_addr_t'(hold_lines[$urandom_range(3)]);
    if (port == SP_RDMA) begin
      r.we    = 1'b1;
      r.cw_en = random_cw_en();
      r.wdata = random_line();
    end
    return r;
  endfunction

  //--------------------------------------------------------------------------
  // Port drivers, reference model and response checks
  //--------------------------------------------------------------------------

  task automatic report_error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Apply an accepted request to the model
  task automatic model_accept(int port, sp_req_t r);
    int unsigned line = int'(r.addr);
    expect_t     e;
    if (r.we) begin
      for (int cw = 0; cw < CW_PER_LINE; cw++) begin
        if (r.cw_en[cw]) begin
          model_mem[line][cw*64+:64] = r.wdata[cw*64+:64];
          cw_state[line][cw] = CW_CLEAN;
        end
      end
    end else begin
      e.data = model_mem[line];
      e.addr = line;
      e.accept = cycle;
      e.poison = 1'b0;
      e.single = 1'b0;
      e.poisoned_cw = '0;
      for (int cw = 0; cw < CW_PER_LINE; cw++) begin
        if (cw_state[line][cw] == CW_POISON) begin
          e.poison = 1'b1;
          e.poisoned_cw[cw] = 1'b1;
        end
        if (cw_state[line][cw] == CW_SINGLE) e.single = 1'b1;
      end
      expq[port].push_back(e);
    end
  endtask

  task automatic check_response(int port, sp_rsp_t r);
    expect_t e;
    bit      corr_allowed;
    if (expq[port].size() == 0) begin
      report_error($sformatf("port %0d response with no read outstanding", port));
      return;
    end
    e = expq[port].pop_front();
    reads_checked++;
    if (cycle != e.accept + LAT) begin
      report_error($sformatf(
                   "port %0d line %0d answered after %0d cycles", port, e.addr, cycle - e.accept));
    end
    if (r.poison != e.poison) begin
      report_error($sformatf(
                   "port %0d line %0d poison %0b, expected %0b", port, e.addr, r.poison, e.poison));
    end
    corr_allowed = e.single || first_flip[e.addr] <= e.accept;
    if (strict_corr ? (r.corrected != e.single) : (r.corrected && !corr_allowed)) begin
      report_error(
          $sformatf(
          "port %0d line %0d corrected %0b, expected %0b", port, e.addr, r.corrected, e.single));
    end
    for (int cw = 0; cw < CW_PER_LINE; cw++) begin
      if (!e.poisoned_cw[cw] && r.rdata[cw*64+:64] !== e.data[cw*64+:64]) begin
        report_error($sformatf(
                     "port %0d line %0d codeword %0d data %h, expected %h",
                     port,
                     e.addr,
                     cw,
                     r.rdata[cw*64+:64],
                     e.data[cw*64+:64]
                     ));
      end
    end
    if (mode == M_DIRECTED) dir_rsp[port].push_back(r);
  endtask

  // Drop everything in flight when the block is reset
  task automatic model_reset();
    for (int line = 0; line < SPAD_LINES; line++) begin
      model_mem[line]  = '0;
      first_flip[line] = NEVER;
      for (int cw = 0; cw < CW_PER_LINE; cw++) cw_state[line][cw] = CW_CLEAN;
    end
    for (int port = 0; port < SP_PORTS; port++) begin
      expq[port].delete();
      dir_rsp[port].delete();
      wait_now[port] = 0;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (req_ready != '0) report_error("ready while in reset");
      if (spad_ready) report_error("SPAD_READY while in reset");
      spad_ready_cycle = -1;
      if (rsp_valid != '0) report_error("response while in reset");
      for (int port = 0; port < SP_PORTS; port++) begin
        expq[port].delete();
        wait_now[port] = 0;
      end
      release_cycle = -1;
      ready_seen = 1'b0;
      first_accept_cycle = -1;
    end else begin
      if (release_cycle < 0) release_cycle = cycle;
      if (!ready_seen) begin
        if (rsp_valid != '0 || ecc_corr || ecc_uncorr) clear_events++;
        if (req_ready != '0) begin
          ready_seen  = 1'b1;
          ready_cycle = cycle;
        end
      end
      if (ecc_corr) corr_pulses++;
      if (ecc_uncorr) uncorr_pulses++;
      if (scrub_corr) scrub_corr_pulses++;
      if (scrub_uncorr) scrub_uncorr_pulses++;
      if (spad_ready && spad_ready_cycle < 0) spad_ready_cycle = cycle;
      if (!spad_ready && spad_ready_cycle >= 0) report_error("SPAD_READY fell without a reset");
      if (u_dut.u_scrub.i_grant) begin
        scrub_grant_gap = cycle - scrub_grant_cycle;
        scrub_grant_cycle = cycle;
      end
      if (scrub_pass) begin
        scrub_passes++;
        pass_period = cycle - last_pass_cycle;
        last_pass_cycle = cycle;
      end

      // Check responses
      for (int port = 0; port < SP_PORTS; port++) begin
        if (rsp_valid[port]) check_response(port, rsp[port]);
      end

      // Take accepted requests and present the next ones
      for (int port = 0; port < SP_PORTS; port++) begin
        bit      free;
        sp_req_t next;
        free = !req_valid[port];
        if (req_valid[port] && req_ready[port]) begin
          model_accept(port, req[port]);
          accepted[port]++;
          if (first_accept_cycle < 0) first_accept_cycle = cycle;
          if (wait_now[port] > wait_max[port]) wait_max[port] = wait_now[port];
          wait_now[port] = 0;
          free = 1'b1;
        end else if (req_valid[port]) begin
          wait_now[port]++;
        end
        if (free) begin
          req_valid[port] <= 1'b0;
          if (mode == M_DIRECTED && dirq[port].size() != 0) begin
            req_valid[port] <= 1'b1;
            req[port] <= dirq[port].pop_front();
          end else if (mode != M_IDLE && mode != M_DIRECTED && $urandom_range(
                  99
              ) < valid_percent) begin
            case (mode)
              M_RANDOM: next = gen_random();
              M_STREAM: next = gen_stream(port);
              M_CONFLICT: next = gen_conflict();
              default: next = gen_hold(port);
            endcase
            // Integer-only builds have no scale lines to read
            if ((mode != M_HOLD || port == SP_RDMA || port == SP_FEED_A) &&
                (mode != M_STREAM || port != SP_FEED_MX || FP_ENABLE)) begin
              req_valid[port] <= 1'b1;
              req[port] <= next;
            end
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Sequencer helpers
  //--------------------------------------------------------------------------

  task automatic check(bit ok, string name);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Check and clear the error count of one phase
  task automatic phase_result(string name);
    check(errors == 0, $sformatf("%s (%0d reads checked, %0d errors)", name, reads_checked, errors
          ));
    errors = 0;
    reads_checked = 0;
  endtask

  task automatic clear_stats();
    for (int port = 0; port < SP_PORTS; port++) begin
      wait_max[port] = 0;
      accepted[port] = 0;
      stream_step[port] = 0;
    end
  endtask

  // Wait until nothing is queued or in flight
  task automatic drain();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int port = 0; port < SP_PORTS; port++) begin
        if (req_valid[port] || dirq[port].size() != 0 || expq[port].size() != 0) busy = 1'b1;
      end
    end while (busy);
    repeat (LAT + 4) @(posedge clk);
    for (int port = 0; port < SP_PORTS; port++) dir_rsp[port].delete();
  endtask

  task automatic stop_traffic();
    mode = M_DIRECTED;
    drain();
  endtask

  task automatic write_line(int port, int unsigned line, line_t data,
                            logic [CW_PER_LINE-1:0] cw_en);
    sp_req_t r = '0;
    r.we    = 1'b1;
    r.addr  = line_addr_t'(line);
    r.cw_en = cw_en;
    r.wdata = data;
    dirq[port].push_back(r);
  endtask

  task automatic read_line(int port, int unsigned line, output sp_rsp_t result);
    sp_req_t r = '0;
    r.addr = line_addr_t'(line);
    dirq[port].push_back(r);
    while (dir_rsp[port].size() == 0) @(posedge clk);
    result = dir_rsp[port].pop_front();
  endtask

  // Reset the block and wait until its clear is done
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    @(posedge clk);
    wait (ready_seen);
  endtask

  task automatic check_clear(string name);
    int clear_cycles = ready_cycle - release_cycle;
    check(clear_cycles >= BANK_LINES && clear_cycles <= BANK_LINES + 4, $sformatf(
          "%s: clear takes %0d cycles for %0d rows a bank", name, clear_cycles, BANK_LINES));
    check(clear_events == 0, $sformatf("%s: no response or ECC event during the clear", name));
    check(spad_ready_cycle == ready_cycle, $sformatf(
          "%s: SPAD_READY rises in cycle %0d, ports open in cycle %0d", name, spad_ready_cycle,
          ready_cycle));
  endtask

  // Flip one bit of a codeword that holds no earlier upset
  task automatic flip_clean(int unsigned line, int cw, int bit_index);
    if (cw_state[line][cw] != CW_CLEAN) return;
    bd_flip(line, cw, bit_index);
    cw_state[line][cw] = CW_SINGLE;
  endtask

  task automatic random_flip();
    int unsigned line;
    line = ($urandom_range(1) == 0) ? hot_base + $urandom_range(HOT_LINES - 1) :
        $urandom_range(SPAD_LINES - 1);
    flip_clean(line, $urandom_range(CW_PER_LINE - 1), $urandom_range(71));
  endtask

  task automatic read_line_issue(int port, int unsigned line);
    sp_req_t r = '0;
    r.addr = line_addr_t'(line);
    dirq[port].push_back(r);
  endtask

  function automatic longint total_accepted();
    longint total = 0;
    for (int port = 0; port < SP_PORTS; port++) total += accepted[port];
    return total;
  endfunction

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // Clear after reset, an access in its first ready cycle, a full read sweep
  task automatic test_clear();
    sp_rsp_t r;
    mode = M_DIRECTED;
    strict_corr = 1'b1;
    clear_events = 0;
    clear_stats();

    // Present a write and a read before the clear ends
    write_line(SP_RDMA, 5, random_line(), '1);
    read_line_issue(SP_FEED_A, 0);
    apply_reset(4);
    check_clear("power-up");
    while (dir_rsp[SP_FEED_A].size() == 0) @(posedge clk);
    r = dir_rsp[SP_FEED_A].pop_front();
    check(first_accept_cycle == ready_cycle && accepted[SP_FEED_A] == 1 && accepted[SP_RDMA] == 1,
          "requests held through the clear are accepted in its first ready cycle");
    check(r.rdata == '0 && !r.poison && !r.corrected,
          "read in the first ready cycle returns zeros");

    // Read every line back through all ports
    for (int line = 0; line < SPAD_LINES; line++) read_line_issue(line % SP_PORTS, line);
    drain();
    check(corr_pulses == 0 && uncorr_pulses == 0, "no ECC event from contents before the clear");
    phase_result("every line reads as written or zero after the clear");
  endtask

  // Scrubber repairs single errors, leaves double errors, counts both
  task automatic test_scrub();
    int unsigned        lines         [4];
    int                 cws           [4];
    int                 corr_before;
    int                 uncorr_before;
    int                 start;
    logic        [71:0] word;
    logic        [71:0] poisoned_word;
    sp_rsp_t            r;
    bit                 repaired;
    mode = M_DIRECTED;
    strict_corr = 1'b1;

    // Corrupt three lines with single errors and one with a double error
    // beside a single one, so that its write-back must skip the bad codeword
    for (int i = 0; i < 4; i++) begin
      lines[i] = SPAD_LINES / 8 + i * (SPAD_LINES / 8) + $urandom_range(SPAD_LINES / 16);
      cws[i]   = $urandom_range(CW_PER_LINE - 1);
      write_line(SP_RDMA, lines[i], random_line(), '1);
    end
    drain();
    for (int i = 0; i < 3; i++) flip_clean(lines[i], cws[i], $urandom_range(71));
    bd_flip(lines[3], cws[3], 0);
    bd_flip(lines[3], cws[3], 40);
    cw_state[lines[3]][cws[3]] = CW_POISON;
    flip_clean(lines[3], (cws[3] + 1) % CW_PER_LINE, $urandom_range(71));
    bd_peek(lines[3], cws[3], poisoned_word);

    // Run one full sweep as fast as the banks allow
    corr_before = corr_pulses;
    uncorr_before = uncorr_pulses;
    scrub_corr_pulses = 0;
    scrub_uncorr_pulses = 0;
    scrub_passes = 0;
    start = cycle;
    scrub_interval <= '0;
    scrub_en <= 1'b1;
    while (scrub_passes == 0 && cycle - start < 4 * SPAD_LINES) @(posedge clk);
    scrub_en <= 1'b0;
    $display("INFO sweep at interval 0 took %0d cycles for %0d lines", cycle - start, SPAD_LINES);
    repeat (LAT + 40) @(posedge clk);
    check(scrub_passes == 1 && cycle - start < 2 * SPAD_LINES,
          "one sweep at interval 0 visits every line");
    check(corr_pulses - corr_before == 4 && uncorr_pulses - uncorr_before == 1, $sformatf(
          "scrubber counts %0d corrected and %0d uncorrectable codewords",
          corr_pulses - corr_before,
          uncorr_pulses - uncorr_before
          ));
    check(scrub_corr_pulses == 4 && scrub_uncorr_pulses == 1, $sformatf(
          "scrubber's own counts %0d corrected and %0d uncorrectable codewords",
          scrub_corr_pulses,
          scrub_uncorr_pulses
          ));

    // Check the repair in the RAMs against the testbench encoder
    repaired = 1'b1;
    for (int i = 0; i < 4; i++) begin
      int c = (i == 3) ? (cws[3] + 1) % CW_PER_LINE : cws[i];
      bd_peek(lines[i], c, word);
      if (word !== tb_encode(model_mem[lines[i]][c*64+:64], lines[i])) repaired = 1'b0;
      cw_state[lines[i]][c] = CW_CLEAN;
    end
    check(repaired, "scrubber wrote corrected codewords back");
    bd_peek(lines[3], cws[3], word);
    check(word === poisoned_word, "scrubber leaves an uncorrectable codeword alone");
    scrub_corr_pulses = 0;
    for (int i = 0; i < 4; i++) read_line(i, lines[i], r);
    drain();
    check(scrub_corr_pulses == 0, "port reads do not reach the scrubber's counts");
    phase_result("scrubbed lines read back");

    // Measure the sweep period at a set interval
    scrub_interval <= 24'd5;
    scrub_passes = 0;
    scrub_en <= 1'b1;
    start = cycle;
    while (scrub_passes < 2 && cycle - start < 16 * SPAD_LINES) @(posedge clk);
    scrub_en <= 1'b0;
    $display("INFO sweep period at interval 5: %0d cycles", pass_period);
    check(scrub_passes == 2 && pass_period == 5 * SPAD_LINES, $sformatf(
          "sweep at interval 5 takes %0d cycles", pass_period));
    repeat (LAT + 40) @(posedge clk);

    // An interval past 16 bits spaces two reads exactly
    scrub_interval <= 24'd70_001;
    scrub_grant_gap = 0;
    scrub_en <= 1'b1;
    start = cycle;
    while (scrub_grant_gap == 0 && cycle - start < 300_000) @(posedge clk);
    scrub_grant_gap = 0;
    while (scrub_grant_gap == 0 && cycle - start < 300_000) @(posedge clk);
    scrub_en <= 1'b0;
    check(scrub_grant_gap == 70_001, $sformatf(
          "scrub reads %0d cycles apart at interval 70001", scrub_grant_gap));
    repeat (LAT + 40) @(posedge clk);
  endtask

  // Corrected, poisoned and wrong-address reads from corrupted RAM contents
  task automatic test_ecc();
    sp_rsp_t            r;
    int unsigned        line;
    int unsigned        other;
    int                 corr_before;
    int                 uncorr_before;
    int                 corr_expect;
    int                 uncorr_expect;
    int                 cw;
    int                 first_bit;
    line_t              data;
    logic        [71:0] word;
    mode = M_DIRECTED;
    strict_corr = 1'b1;
    corr_expect = 0;
    uncorr_expect = 0;
    corr_before = corr_pulses;
    uncorr_before = uncorr_pulses;

    // Single data bit, then single check bit, in every codeword position
    for (int i = 0; i < 2 * CW_PER_LINE; i++) begin
      line = $urandom_range(SPAD_LINES - 1);
      cw   = i % CW_PER_LINE;
      write_line($urandom_range(SP_PORTS - 1), line, random_line(), '1);
      drain();
      flip_clean(line, cw, (i < CW_PER_LINE) ? $urandom_range(63) : 64 + $urandom_range(7));
      read_line($urandom_range(SP_PORTS - 1), line, r);
      read_line($urandom_range(SP_PORTS - 1), line, r);
      corr_expect += 2;
    end
    drain();
    phase_result("single-bit errors corrected on every read");

    // Double-bit errors poison the line, with a single error beside some
    for (int i = 0; i < CW_PER_LINE; i++) begin
      line = $urandom_range(SPAD_LINES - 1);
      write_line($urandom_range(SP_PORTS - 1), line, random_line(), '1);
      drain();
      first_bit = $urandom_range(71);
      bd_flip(line, i, first_bit);
      bd_flip(line, i, (first_bit + 1 + $urandom_range(70)) % 72);
      cw_state[line][i] = CW_POISON;
      if (i % 2 == 1) begin
        flip_clean(line, (i + 1) % CW_PER_LINE, $urandom_range(71));
        corr_expect++;
      end
      read_line($urandom_range(SP_PORTS - 1), line, r);
      uncorr_expect++;
    end
    drain();
    phase_result("double-bit errors poison the line");

    // Two single errors in one line count twice
    line = $urandom_range(SPAD_LINES - 1);
    write_line(SP_ACC, line, random_line(), '1);
    drain();
    flip_clean(line, 0, 3);
    flip_clean(line, CW_PER_LINE - 1, 70);
    read_line(SP_POST, line, r);
    corr_expect += 2;
    drain();
    phase_result("two corrected codewords in one line");

    // A line copied to a row one or two address bits away reads as poisoned
    for (int k = 0; k < SPAD_LINE_W + 4; k++) begin
      line = $urandom_range(SPAD_LINES - 1);
      if (k < SPAD_LINE_W) begin
        other = line ^ (1 << k);
      end else begin
        first_bit = $urandom_range(SPAD_LINE_W - 1);
        other = line ^ (1 << first_bit) ^
            (1 << ((first_bit + 1 + $urandom_range(SPAD_LINE_W - 2)) % SPAD_LINE_W));
      end
      write_line(SP_RDMA, line, random_line(), '1);
      write_line(SP_RDMA, other, random_line(), '1);
      drain();
      for (int c = 0; c < CW_PER_LINE; c++) begin
        bd_peek(line, c, word);
        bd_poke(other, c, word);
        cw_state[other][c] = CW_POISON;
      end
      read_line($urandom_range(SP_PORTS - 1), other, r);
      uncorr_expect += CW_PER_LINE;
      read_line($urandom_range(SP_PORTS - 1), line, r);
    end
    drain();
    phase_result("lines read through a wrong address are poisoned");

    // A codeword encoded for another line poisons, one for its own line is clean
    for (int i = 0; i < 16; i++) begin
      line = $urandom_range(SPAD_LINES - 1);
      other = line ^ (1 << $urandom_range(SPAD_LINE_W - 1));
      cw = $urandom_range(CW_PER_LINE - 1);
      data = random_line();
      write_line(SP_WDMA, line, data, '1);
      drain();
      data[cw*64+:64] = {$urandom(), $urandom()};
      bd_poke(line, cw, tb_encode(data[cw*64+:64], line));
      model_mem[line][cw*64+:64] = data[cw*64+:64];
      read_line(SP_FEED_B, line, r);
      bd_poke(line, cw, tb_encode(data[cw*64+:64], other));
      cw_state[line][cw] = CW_POISON;
      read_line(SP_FEED_A, line, r);
      uncorr_expect++;
    end
    drain();
    phase_result("codewords encoded for another line are poisoned, own line clean");

    // A partial write replaces only its own codewords
    line = $urandom_range(SPAD_LINES - 1);
    write_line(SP_RDMA, line, random_line(), '1);
    drain();
    bd_flip(line, 0, 5);
    bd_flip(line, 0, 9);
    cw_state[line][0] = CW_POISON;
    flip_clean(line, 1, 17);
    write_line(SP_ACC, line, random_line(), CW_PER_LINE'(1));
    drain();
    read_line(SP_POST, line, r);
    check(!r.poison && r.corrected, "partial write replaces a poisoned codeword alone");
    corr_expect++;
    drain();
    phase_result("codeword-granular writes");

    repeat (40) @(posedge clk);
    check(corr_pulses - corr_before == corr_expect, $sformatf(
          "corrected codewords counted (%0d of %0d)", corr_pulses - corr_before, corr_expect));
    check(
        uncorr_pulses - uncorr_before == uncorr_expect, $sformatf(
        "uncorrectable codewords counted (%0d of %0d)", uncorr_pulses - uncorr_before, uncorr_expect
        ));
  endtask

  // Every port at once against the model, with scrubbing and upsets
  task automatic test_random(int cycles);
    int start;
    mode = M_RANDOM;
    strict_corr = 1'b0;
    valid_percent = 90;
    hot_base = $urandom_range(SPAD_LINES - HOT_LINES);
    scrub_interval <= '0;
    scrub_en <= 1'b1;
    clear_stats();
    start = cycle;
    while (cycle - start < cycles) begin
      random_flip();
      repeat ($urandom_range(200, 1)) @(posedge clk);
    end
    $display("INFO random traffic: %0.2f accesses a cycle",
             real'(total_accepted()) / real'(cycle - start));
    stop_traffic();
    scrub_en <= 1'b0;
    phase_result("random traffic on all ports against the model");
  endtask

  // Sustained bandwidth of the access pattern of a pass: the feeder reads A, B and scale
  // lines while the accumulator writes back one tile and preloads the next
  task automatic test_stream(int cycles);
    int  start;
    int  worst;
    real rate;
    real feeder;
    real scales;
    mode = M_STREAM;
    strict_corr = 1'b0;
    valid_percent = 100;
    clear_stats();
    start = cycle;
    repeat (cycles) @(posedge clk);
    worst = 0;
    for (int port = 0; port < SP_PORTS; port++) begin
      $display("INFO pass pattern port %0d: %0.2f lines a cycle, worst wait %0d cycles", port,
               real'(accepted[port]) / real'(cycle - start), wait_max[port]);
      if (wait_max[port] > worst) worst = wait_max[port];
    end
    rate   = real'(total_accepted()) / real'(cycle - start);
    feeder = real'(accepted[SP_FEED_A] + accepted[SP_FEED_B]) / real'(cycle - start);
    $display("INFO pass pattern total: %0.2f lines a cycle", rate);
    stop_traffic();
    check(feeder >= 1.5, $sformatf("feeder ports get %0.2f lines a cycle (need 1.5)", feeder));
    scales = real'(accepted[SP_FEED_MX]) / real'(cycle - start);
    check(rate - feeder - scales >= 1.5, $sformatf(
          "ports other than the feeder get %0.2f lines a cycle (need 1.5)", rate - feeder - scales));
    check(accepted[SP_ACC] != 0 && accepted[SP_ACC_PRE] != 0 &&
          (accepted[SP_FEED_MX] != 0) == FP_ENABLE, $sformatf(
          "writeback, preload and scale reads are served (%0d, %0d, %0d lines)",
          accepted[SP_ACC], accepted[SP_ACC_PRE], accepted[SP_FEED_MX]));
    check(worst <= WAIT_BOUND, $sformatf(
          "pass pattern worst wait %0d is within the bound of %0d cycles", worst, WAIT_BOUND));
    phase_result("pass access pattern data");
  endtask

  // Every requester on one bank, scrubber included
  task automatic test_conflict(int cycles);
    int start;
    int worst;
    bit served;
    mode = M_CONFLICT;
    strict_corr = 1'b0;
    valid_percent = 100;
    target_bank = $urandom_range(NUM_BANKS - 1);
    scrub_interval <= '0;
    scrub_en <= 1'b1;
    clear_stats();
    start = cycle;
    while (cycle - start < cycles) begin
      flip_clean(tb_line_at(target_bank, $urandom_range(BANK_LINES - 1)), $urandom_range(
                 CW_PER_LINE - 1), $urandom_range(71));
      repeat (30) @(posedge clk);
    end
    stop_traffic();
    scrub_en <= 1'b0;
    worst  = 0;
    served = 1'b1;
    for (int port = 0; port < SP_PORTS; port++) begin
      $display("INFO conflict port %0d: %0d accepted, worst wait %0d cycles", port, accepted[port],
               wait_max[port]);
      if (wait_max[port] > worst) worst = wait_max[port];
      if (accepted[port] == 0) served = 1'b0;
    end
    check(served, "every port is served under full conflict on one bank");
    check(worst <= WAIT_BOUND, $sformatf(
          "worst wait %0d is within the bound of %0d cycles", worst, WAIT_BOUND));
    phase_result("conflict traffic data");
  endtask

  // Writes and upsets on a few lines of one bank while the scrubber runs
  task automatic test_hold(int cycles);
    int start;
    mode = M_HOLD;
    strict_corr = 1'b0;
    valid_percent = 70;
    target_bank = $urandom_range(NUM_BANKS - 1);
    for (int i = 0; i < 4; i++) begin
      hold_lines[i] = tb_line_at(target_bank, $urandom_range(BANK_LINES - 1));
    end
    scrub_interval <= '0;
    scrub_en <= 1'b1;
    clear_stats();
    start = cycle;
    while (cycle - start < cycles) begin
      flip_clean(hold_lines[$urandom_range(3)], $urandom_range(CW_PER_LINE - 1), $urandom_range(71
                 ));
      @(posedge clk);
    end
    stop_traffic();
    scrub_en <= 1'b0;
    phase_result("writes are never lost to a scrub write-back");
  endtask

  // Reset in mid-traffic and in mid-clear, then access in the first ready cycle
  task automatic test_reset(int rounds);
    for (int i = 0; i < rounds; i++) begin
      mode = M_RANDOM;
      strict_corr = 1'b0;
      valid_percent = 90;
      scrub_interval <= '0;
      scrub_en <= 1'b1;
      repeat ($urandom_range(300, 50)) @(posedge clk);
      if (i == rounds - 1) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        repeat ($urandom_range(BANK_LINES - 1, 1)) @(posedge clk);
      end
      clear_events = 0;
      apply_reset($urandom_range(6, 1));
      check_clear($sformatf("reset %0d", i));
      check(first_accept_cycle == ready_cycle, $sformatf(
            "reset %0d: a request is accepted in the first ready cycle", i));
      repeat (500) @(posedge clk);
      stop_traffic();
      scrub_en <= 1'b0;
      phase_result($sformatf("reset %0d in mid-traffic", i));
    end
  endtask

  //--------------------------------------------------------------------------
  // Main sequence
  //--------------------------------------------------------------------------

  int run_cycles;

  initial begin
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    scrub_en = 1'b0;
    scrub_interval = '0;
    bd_valid = 1'b0;
    cycle = 0;
    errors = 0;
    reads_checked = 0;
    corr_pulses = 0;
    uncorr_pulses = 0;
    scrub_corr_pulses = 0;
    scrub_uncorr_pulses = 0;
    scrub_grant_cycle = 0;
    scrub_grant_gap = 0;
    spad_ready_cycle = -1;
    scrub_passes = 0;
    last_pass_cycle = 0;
    pass_period = 0;
    passed = 0;
    failed = 0;
    release_cycle = -1;
    ready_seen = 1'b0;
    first_accept_cycle = -1;
    clear_events = 0;
    strict_corr = 1'b1;
    mode = M_IDLE;
    clear_stats();
    model_reset();
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    $display("INFO build %s: %0d lines, %0d banks of %0d rows, %0d codewords a line", BUILD_NAME,
             SPAD_LINES, NUM_BANKS, BANK_LINES, CW_PER_LINE);
    repeat (3) @(posedge clk);

    $display("TEST clear after reset");
    test_clear();
    $display("TEST scrubber");
    test_scrub();
    $display("TEST corrected, poisoned and wrong-address reads");
    test_ecc();
    $display("TEST random traffic on all ports");
    test_random(run_cycles);
    $display("TEST pass access pattern");
    test_stream(4000);
    $display("TEST bank conflict fairness");
    test_conflict(run_cycles / 2);
    $display("TEST scrub hold against writes");
    test_hold(run_cycles / 2);
    $display("TEST reset in mid-traffic");
    test_reset(3);

    $display("%0d passed, %0d failed", passed, failed);
    $display("DONE tb_spad");
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd40_000_000);
    $display("FAIL time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule : tb_spad
