// Feeder unit testbench

module tb_feed;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int R = ARRAY_ROWS;
  localparam int C = ARRAY_COLS;
  localparam int LB = LINE_BYTES;
  localparam int DESKEW = (R - 1 > C) ? R - 1 : C;
  // Columns behind one drain tree of a row
  localparam int HALF = HALF_COLS;
  localparam int OCC = 128;

  // One expected slot before the skew
  typedef struct {
    bit                  first;
    bit                  last;
    bit                  pass_last;
    fmt_in_e             fmt;
    bit [PASS_SEQ_W-1:0] seq;
    bit [R-1:0][7:0]     a;
    bit [C-1:0][7:0]     b;
  } slot_t;

  typedef struct {
    bit [R-1:0][7:0] scale_a;
    bit [R-1:0]      nan_a;
    bit [C-1:0][7:0] scale_b;
    bit [C-1:0]      nan_b;
    bit              pass_last;
  } mx_t;

  // Expected pass: its slots, MX records and drains
  typedef struct {
    pass_t pass;
    bit    droppable;
    bit    dropped;
    int    slot_count;
    int    first_slot;
    int    first_mx;
    int    mx_count;
  } exp_pass_t;

  typedef struct {
    bit [PASS_SEQ_W-1:0] seq;
    bit                  pass_last;
    longint              value;
  } result_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic pass_valid;
  logic pass_ready;
  pass_t pass_in;
  logic acc_ready;
  // Scratchpad ports in the scratchpad's priority order
  localparam int SP_A = 0;
  localparam int SP_B = 1;
  localparam int SP_MX = 2;
  localparam int SP_COUNT = 3;
  logic sp_valid[SP_COUNT];
  logic sp_ready[SP_COUNT];
  sp_req_t sp_req[SP_COUNT];
  logic sp_rsp_valid[SP_COUNT];
  sp_rsp_t sp_rsp[SP_COUNT];
  logic busy;
  a_op_t [R-1:0] a_out;
  b_op_t [C-1:0] b_out;
  bsum_t bsum_out;
  logic mx_valid;
  mx_blk_t mx_out;
  logic [NUM_CTX-1:0] ctx_abort;
  logic [NUM_CTX-1:0] ctx_idle;
  logic err_valid;
  job_err_t err;
  drain_t [R-1:0][DRAIN_HALVES-1:0] drain;
  chk_t [R-1:0] chk;
  arr_err_t arr_err;

  abx_feed u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_pass_valid   (pass_valid),
      .o_pass_ready   (pass_ready),
      .i_pass         (pass_in),
      .i_acc_ready    (acc_ready),
      .o_spa_valid    (sp_valid[SP_A]),
      .i_spa_ready    (sp_ready[SP_A]),
      .o_spa_req      (sp_req[SP_A]),
      .i_spa_rsp_valid(sp_rsp_valid[SP_A]),
      .i_spa_rsp      (sp_rsp[SP_A]),
      .o_spb_valid    (sp_valid[SP_B]),
      .i_spb_ready    (sp_ready[SP_B]),
      .o_spb_req      (sp_req[SP_B]),
      .i_spb_rsp_valid(sp_rsp_valid[SP_B]),
      .i_spb_rsp      (sp_rsp[SP_B]),
      .o_spmx_valid   (sp_valid[SP_MX]),
      .i_spmx_ready   (sp_ready[SP_MX]),
      .o_spmx_req     (sp_req[SP_MX]),
      .i_spmx_rsp_valid(sp_rsp_valid[SP_MX]),
      .i_spmx_rsp     (sp_rsp[SP_MX]),
      .o_a            (a_out),
      .o_b            (b_out),
      .o_bsum         (bsum_out),
      .o_mx_valid     (mx_valid),
      .o_mx           (mx_out),
      .i_ctx_abort    (ctx_abort),
      .o_ctx_idle     (ctx_idle),
      .o_err_valid    (err_valid),
      .o_err          (err),
      .o_busy         (busy)
  );

  abx_array u_array (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_a    (a_out),
      .i_b    (b_out),
      .i_bsum (bsum_out),
      .o_drain(drain),
      .o_chk  (chk),
      .o_err  (arr_err)
  );

  // Behavioural scratchpad
  line_t mem[SPAD_LINES];
  bit poisoned[int];
  int ready_pct;
  bit bank_conflicts;
  bit sp_free[SP_COUNT];
  int sp_wait[SP_COUNT];
  int rsp_time[SP_COUNT][$];
  int rsp_addr[SP_COUNT][$];

  // Expected streams
  exp_pass_t passes[$];
  slot_t exp_slots[$];
  mx_t exp_mx[$];
  result_t exp_drain[R][DRAIN_HALVES][$];
  result_t exp_chk[R][$];
  int pass_cursor;
  int slot_cursor;
  int mx_cursor;
  int mx_pass;
  int mx_seen;
  pass_t send_queue[$];

  // Observed
  int cycle;
  int mismatches;
  int passed;
  int failed;
  int valid_slots;
  int first_valid;
  int last_valid;
  int last_drain_slot;
  int prev_valid_slot;
  int pass_start;
  int busy_cycles;
  int busy_expected;
  int tag_times[R][DRAIN_HALVES][OCC];
  int spacing_short;
  int short_end_gap[$];
  int poison_reports[NUM_CTX];
  bit check_drains;
  a_op_t [R-1:0] hist_a[$];
  b_op_t [C-1:0] hist_b[$];
  bsum_t hist_bsum[$];
  int hist_base;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Element decode, written apart from the RTL
  function automatic longint e4m3_units(input bit [7:0] x);
    real v;
    int  e;
    int  m;
    e = int'(x[6:3]);
    m = int'(x[2:0]);
    if (e == 0) v = (m / 8.0) * (2.0 ** -6);
    else v = (1.0 + m / 8.0) * (2.0 ** (e - 7));
    v = v * 512.0;
    return x[7] ? -longint'(v) : longint'(v);
  endfunction

  function automatic longint e2m1_units(input bit [3:0] x);
    real v;
    int  e;
    e = int'(x[2:1]);
    if (e == 0) v = x[0] * 0.5;
    else v = (1.0 + x[0] * 0.5) * (2.0 ** (e - 1));
    v = v * 2.0;
    return x[3] ? -longint'(v) : longint'(v);
  endfunction

  function automatic longint lane_value(input fmt_in_e fmt, input bit [7:0] x, input bit hi);
    case (fmt)
      FMT_INT8: return hi ? 0 : longint'($signed(x));
      FMT_INT4: return hi ? longint'($signed(x[7:4])) : longint'($signed(x[3:0]));
      FMT_E4M3: return hi ? 0 : e4m3_units(x);
      default:  return hi ? e2m1_units(x[7:4]) : e2m1_units(x[3:0]);
    endcase
  endfunction

  function automatic bit [7:0] mem_byte(input int line, input int byte_index);
    return mem[line][8*byte_index+:8];
  endfunction

  // Element of a stored matrix: row, element offset within the row. Rows
  // along K of a four-bit direct operand are stored in pairs, the even row
  // in the low half of each line and the odd row in the high half.
  function automatic bit [7:0] stored_element(input int base, input int pitch, input int row,
                                              input int elem, input bit four_bit,
                                              input bit direct);
    int byte_offset;
    bit [7:0] x;
    byte_offset = four_bit ? elem / 2 : elem;
    if (four_bit && direct)
      x = mem_byte(base + (row / 2) * pitch + byte_offset / (LB / 2),
                   (row % 2) * (LB / 2) + byte_offset % (LB / 2));
    else x = mem_byte(base + row * pitch + byte_offset / LB, byte_offset % LB);
    if (four_bit) return (elem % 2) ? {4'd0, x[7:4]} : {4'd0, x[3:0]};
    return x;
  endfunction

  function automatic bit [7:0] a_element(input pass_t p, input int r, input int k);
    bit four_bit;
    four_bit = (p.fmt == FMT_INT4 || p.fmt == FMT_MXFP4);
    if (r >= p.rows || k >= p.k_len) return 0;
    if (!p.trans_a) return stored_element(p.a_base, A_PITCH_NT, p.tile_m + r, k, four_bit, 0);
    return stored_element(p.a_base, A_PITCH_T, k, p.tile_m + r, four_bit, 1);
  endfunction

  function automatic bit [7:0] b_element(input pass_t p, input int c, input int k);
    bit four_bit;
    four_bit = (p.fmt == FMT_INT4 || p.fmt == FMT_MXFP4);
    if (c >= p.cols || k >= p.k_len) return 0;
    if (p.trans_b) return stored_element(p.b_base, B_PITCH_T, p.tile_n + c, k, four_bit, 0);
    return stored_element(p.b_base, B_PITCH_NT, k, p.tile_n + c, four_bit, 1);
  endfunction

  function automatic bit [7:0] a_scale(input pass_t p, input int r, input int blk);
    int m;
    m = p.tile_m + r;
    if (r >= p.rows) return 8'd127;
    if (!p.trans_a) return mem_byte(p.mx_a_base + m, blk);
    return mem_byte(p.mx_a_base + blk * MX_PITCH_A_T + m / LB, m % LB);
  endfunction

  function automatic bit [7:0] b_scale(input pass_t p, input int c, input int blk);
    int n;
    n = p.tile_n + c;
    if (c >= p.cols) return 8'd127;
    if (p.trans_b) return mem_byte(p.mx_b_base + n, blk);
    return mem_byte(p.mx_b_base + blk * MX_PITCH_B_T + n / LB, n % LB);
  endfunction

  // Build the expected slots, MX records and drains of a pass
  function automatic void expect_pass(input pass_t p, input bit droppable);
    exp_pass_t e;
    bit pair;
    bit fp;
    int elems;
    int slots;
    int block_slots;
    longint sums[R][C];
    longint checks[R];
    bit [R-1:0] nan_a;
    bit [C-1:0] nan_b;
    pair = (p.fmt == FMT_INT4 || p.fmt == FMT_MXFP4);
    fp = (p.fmt == FMT_E4M3 || p.fmt == FMT_MXFP4);
    elems = fp ? ((p.k_len + 31) / 32) * 32 : p.k_len;
    slots = pair ? (elems + 1) / 2 : elems;
    block_slots = fp ? (pair ? 16 : 32) : slots;
    e.pass = p;
    e.droppable = droppable;
    e.dropped = 0;
    e.slot_count = slots;
    e.first_slot = exp_slots.size();
    e.first_mx = exp_mx.size();
    e.mx_count = fp ? slots / block_slots : 0;
    passes.push_back(e);
    for (int r = 0; r < R; r++) begin
      checks[r] = 0;
      for (int c = 0; c < C; c++) sums[r][c] = 0;
    end
    nan_a = '0;
    nan_b = '0;
    for (int g = 0; g < slots; g++) begin
      slot_t  s;
      longint lo;
      longint hi;
      s.first = (g % block_slots == 0);
      s.last = ((g + 1) % block_slots == 0);
      s.pass_last = (g == slots - 1);
      s.fmt = p.fmt;
      s.seq = p.id[PASS_SEQ_W-1:0];
      for (int r = 0; r < R; r++) begin
        if (pair) s.a[r] = {a_element(p, r, 2 * g + 1) [3:0], a_element(p, r, 2 * g) [3:0]};
        else s.a[r] = a_element(p, r, g);
        if (p.fmt == FMT_E4M3 && s.a[r][6:0] == 7'h7f) begin
          s.a[r]   = 0;
          nan_a[r] = 1;
        end
      end
      for (int c = 0; c < C; c++) begin
        if (pair) s.b[c] = {b_element(p, c, 2 * g + 1) [3:0], b_element(p, c, 2 * g) [3:0]};
        else s.b[c] = b_element(p, c, g);
        if (p.fmt == FMT_E4M3 && s.b[c][6:0] == 7'h7f) begin
          s.b[c]   = 0;
          nan_b[c] = 1;
        end
      end
      exp_slots.push_back(s);

      // Sums the array must drain
      lo = 0;
      hi = 0;
      for (int c = 0; c < C; c++) begin
        lo += lane_value(p.fmt, s.b[c], 0);
        hi += lane_value(p.fmt, s.b[c], 1);
      end
      for (int r = 0; r < R; r++) begin
        checks[r] += lane_value(p.fmt, s.a[r], 0) * lo + lane_value(p.fmt, s.a[r], 1) * hi;
        for (int c = 0; c < C; c++) begin
          sums[r][c] += lane_value(p.fmt, s.a[r], 0) * lane_value(p.fmt, s.b[c], 0) +
              lane_value(p.fmt, s.a[r], 1) * lane_value(p.fmt, s.b[c], 1);
        end
      end
      if (s.last) begin
        if (!droppable) begin
          for (int r = 0; r < R; r++) begin
            for (int c = 0; c < C; c++) begin
              exp_drain[r][c/HALF_COLS].push_back(
                  '{seq: s.seq, pass_last: s.pass_last, value: sums[r][c]});
            end
            exp_chk[r].push_back('{seq: s.seq, pass_last: s.pass_last, value: checks[r]});
          end
        end
        for (int r = 0; r < R; r++) begin
          checks[r] = 0;
          for (int c = 0; c < C; c++) sums[r][c] = 0;
        end
        if (fp) begin
          mx_t m;
          int  blk;
          blk = g / block_slots;
          for (int r = 0; r < R; r++) begin
            m.scale_a[r] = (p.fmt == FMT_MXFP4) ? a_scale(p, r, blk) : 8'd127;
            m.nan_a[r]   = (p.fmt == FMT_MXFP4) ? m.scale_a[r] == 8'hff : nan_a[r];
          end
          for (int c = 0; c < C; c++) begin
            m.scale_b[c] = (p.fmt == FMT_MXFP4) ? b_scale(p, c, blk) : 8'd127;
            m.nan_b[c]   = (p.fmt == FMT_MXFP4) ? m.scale_b[c] == 8'hff : nan_b[c];
          end
          m.pass_last = s.pass_last;
          exp_mx.push_back(m);
          nan_a = '0;
          nan_b = '0;
        end
      end
    end
  endfunction

  // Random pass in one panel half
  function automatic pass_t random_pass(input int id, input fmt_in_e fmt, input int k_len,
                                        input int ctx);
    pass_t p;
    int half;
    p = '0;
    half = $urandom_range(1);
    p.id = PASS_ID_W'(id);
    p.ctx = ctx_t'(ctx);
    p.fmt = fmt;
    p.trans_a = 1'($urandom_range(1));
    p.trans_b = 1'($urandom_range(1));
    p.a_base = line_addr_t'(A_BASE + half * PANEL_A_LINES);
    p.b_base = line_addr_t'(B_BASE + half * PANEL_B_LINES);
    p.mx_a_base = line_addr_t'(MX_BASE + half * MX_HALF_LINES);
    p.mx_b_base = line_addr_t'(MX_BASE + half * MX_HALF_LINES + MX_A_LINES);
    p.tile_m = SUPER_M_W'($urandom_range(SUPER_M / R - 1) * R);
    p.tile_n = SUPER_N_W'($urandom_range(SUPER_N / C - 1) * C);
    p.k_len = KSTEP_W'(k_len);
    p.rows = (ROW_W + 1)'($urandom_range(2) == 0 ? $urandom_range(1, R) : R);
    p.cols = (COL_W + 1)'($urandom_range(2) == 0 ? $urandom_range(1, C) : C);
    p.tile = '0;
    return p;
  endfunction

  function automatic fmt_in_e random_format();
    return fmt_in_e'(FP_ENABLE ? $urandom_range(3) : $urandom_range(1));
  endfunction

  function automatic int random_k();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(1, 40);
      1: return K_STEP;
      default: return $urandom_range(1, K_STEP);
    endcase
  endfunction

  // Fill the scratchpad with random lines, NaN bytes included
  task automatic fill_memory();
    for (int l = 0; l < SPAD_LINES; l++) begin
      for (int w = 0; w < LINE_W / 32; w++) mem[l][32*w+:32] = $urandom;
    end
    poisoned.delete();
  endtask

  // Bank of a line, the XOR of its 4-bit chunks as the scratchpad hashes it
  function automatic int line_bank(input line_addr_t line);
    int bank;
    bank = 0;
    for (int shift = 0; shift < $bits(line_addr_t); shift += 4) bank ^= int'(line >> shift) & 15;
    return bank;
  endfunction

  // Scratchpad ports: random stalls, responses after SPAD_RD_LAT cycles
  always @(negedge clk) begin
    for (int p = 0; p < SP_COUNT; p++) sp_free[p] <= $urandom_range(99) < ready_pct;
  end

  // With bank conflicts on, a port loses its bank to another port on the same
  // bank that is urgent while it is not, or of higher priority at equal
  // urgency. A request is urgent after waiting 16 cycles.
  always_comb begin
    for (int p = 0; p < SP_COUNT; p++) begin
      sp_ready[p] = sp_free[p];
      if (bank_conflicts) begin
        for (int q = 0; q < SP_COUNT; q++) begin
          bit mine_urgent;
          bit other_urgent;
          mine_urgent  = sp_wait[p] >= 16;
          other_urgent = sp_wait[q] >= 16;
          if (q != p && sp_valid[q] && sp_free[q] &&
              line_bank(sp_req[q].addr) == line_bank(sp_req[p].addr) &&
              ((other_urgent && !mine_urgent) || (other_urgent == mine_urgent && q < p)))
            sp_ready[p] = 1'b0;
        end
      end
    end
  end

  // Take requests; the scratchpad is reset with the feeder and drops reads
  // in flight
  always @(posedge clk) begin
    for (int p = 0; p < SP_COUNT; p++) begin
      if (!rst_n) begin
        rsp_time[p].delete();
        rsp_addr[p].delete();
        sp_wait[p] <= 0;
      end else begin
        sp_wait[p] <= (sp_valid[p] && !sp_ready[p]) ? sp_wait[p] + 1 : 0;
        if (sp_valid[p] && sp_ready[p]) begin
          rsp_time[p].push_back(cycle + SPAD_RD_LAT);
          rsp_addr[p].push_back(int'(sp_req[p].addr));
        end
      end
    end
  end

  // Answer each port from the memory
  always @(negedge clk) begin
    for (int p = 0; p < SP_COUNT; p++) begin
      sp_rsp_valid[p] <= 1'b0;
      sp_rsp[p] <= 'x;
      if (rsp_time[p].size() != 0 && rsp_time[p][0] == cycle) begin
        void'(rsp_time[p].pop_front());
        sp_rsp_valid[p] <= 1'b1;
        sp_rsp[p].rdata <= mem[rsp_addr[p][0]];
        sp_rsp[p].poison <= poisoned.exists(rsp_addr[p][0]);
        sp_rsp[p].corrected <= 1'b0;
        void'(rsp_addr[p].pop_front());
      end
    end
  end

  // Pass driver with random acc backpressure
  always @(negedge clk) begin
    acc_ready <= $urandom_range(99) < 80;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else begin
      if (pass_valid && pass_ready && acc_ready) void'(send_queue.pop_front());
      pass_valid <= send_queue.size() != 0;
      if (send_queue.size() != 0) pass_in <= send_queue[0];
    end
  end

  // Check a de-skewed slot against the next expected one
  function automatic void check_slot(input int tau, input op_ctrl_t ctrl, input bit [R-1:0][7:0] a,
                                     input bit [C-1:0][7:0] b, input bsum_t bsum);
    slot_t  s;
    longint lo;
    longint hi;
    // Skip passes of an aborted context that never started
    while (pass_cursor < passes.size() && passes[pass_cursor].droppable &&
           slot_cursor == passes[pass_cursor].first_slot &&
           ctrl.pass_seq != passes[pass_cursor].pass.id[PASS_SEQ_W-1:0]) begin
      slot_cursor += passes[pass_cursor].slot_count;
      passes[pass_cursor].dropped = 1;
      pass_cursor++;
    end
    if (slot_cursor >= exp_slots.size()) begin
      $display("  slot at %0d: no slot expected", tau);
      mismatches++;
      return;
    end
    s = exp_slots[slot_cursor];
    // Busy cycles from a pass's first slot to its last, both included
    if (slot_cursor == passes[pass_cursor].first_slot) pass_start = tau;
    if (s.pass_last) busy_expected += tau - pass_start + 1;
    // Gap before the end of a short INT pass, kept for the tests of split K
    if (s.pass_last && !(s.fmt inside {FMT_E4M3, FMT_MXFP4}) && passes[pass_cursor].slot_count < 32)
      short_end_gap.push_back(tau - last_drain_slot);
    if (ctrl.first != s.first || ctrl.last != s.last || ctrl.pass_last != s.pass_last ||
        ctrl.fmt != s.fmt ||
        ctrl.pass_seq != s.seq) begin
      if (mismatches < 10)
        $display(
            "  slot %0d at %0d: ctrl f%0d l%0d pl%0d %s seq %0d, expected %0d %0d %0d %s %0d",
            slot_cursor,
            tau,
            ctrl.first,
            ctrl.last,
            ctrl.pass_last,
            ctrl.fmt.name(),
            ctrl.pass_seq,
            s.first,
            s.last,
            s.pass_last,
            s.fmt.name(),
            s.seq
        );
      mismatches++;
    end
    for (int r = 0; r < R; r++) begin
      if (a[r] != s.a[r]) begin
        if (mismatches < 10)
          $display(
              "  slot %0d at %0d: A row %0d = %02x, expected %02x (pass %0d %s ta%0d k%0d)",
              slot_cursor,
              tau,
              r,
              a[r],
              s.a[r],
              pass_cursor,
              s.fmt.name(),
              passes[pass_cursor].pass.trans_a,
              passes[pass_cursor].pass.k_len
          );
        mismatches++;
      end
    end
    for (int c = 0; c < C; c++) begin
      if (b[c] != s.b[c]) begin
        if (mismatches < 10)
          $display(
              "  slot %0d at %0d: B col %0d = %02x, expected %02x (pass %0d %s tb%0d k%0d)",
              slot_cursor,
              tau,
              c,
              b[c],
              s.b[c],
              pass_cursor,
              s.fmt.name(),
              passes[pass_cursor].pass.trans_b,
              passes[pass_cursor].pass.k_len
          );
        mismatches++;
      end
    end
    lo = 0;
    hi = 0;
    for (int c = 0; c < C; c++) begin
      lo += lane_value(s.fmt, s.b[c], 0);
      hi += lane_value(s.fmt, s.b[c], 1);
    end
    if (longint'($signed(
            BSUM_W'(bsum.sum_lo)
        )) != lo || longint'($signed(
            BSUM_W'(bsum.sum_hi)
        )) != hi) begin
      if (mismatches < 10)
        $display(
            "  slot %0d: row sums %0d %0d, expected %0d %0d",
            slot_cursor,
            $signed(
                bsum.sum_lo
            ),
            $signed(
                bsum.sum_hi
            ),
            lo,
            hi
        );
      mismatches++;
    end
    slot_cursor++;
    if (slot_cursor == passes[pass_cursor].first_slot + passes[pass_cursor].slot_count)
      pass_cursor++;
  endfunction

  // De-skew the outputs and check every slot and every parity bit
  always @(posedge clk) begin
    if (!rst_n) begin
      hist_a.delete();
      hist_b.delete();
      hist_bsum.delete();
      hist_base = cycle + 1;
    end else begin
      hist_a.push_back(a_out);
      hist_b.push_back(b_out);
      hist_bsum.push_back(bsum_out);
      for (int r = 0; r < R; r++) begin
        if (^{a_out[r].data, a_out[r].parity} || ^a_out[r].ctrl) begin
          if (mismatches < 10) $display("  cycle %0d: parity error on row %0d", cycle, r);
          mismatches++;
        end
      end
      for (int c = 0; c < C; c++) begin
        if (^{b_out[c].data, b_out[c].parity}) begin
          if (mismatches < 10) $display("  cycle %0d: parity error on column %0d", cycle, c);
          mismatches++;
        end
      end
      if (^bsum_out) begin
        mismatches++;
      end
      if (hist_a.size() > DESKEW) begin
        op_ctrl_t ctrl;
        bit [R-1:0][7:0] a;
        bit [C-1:0][7:0] b;
        int tau;
        tau  = hist_base;
        ctrl = hist_a[0][0].ctrl;
        for (int r = 0; r < R; r++) begin
          a[r] = hist_a[r][r].data;
          if (hist_a[r][r].ctrl != ctrl) begin
            if (mismatches < 10)
              $display("  slot at %0d: row %0d control differs from row 0", tau, r);
            mismatches++;
          end
        end
        for (int c = 0; c < C; c++) b[c] = hist_b[c][c].data;
        if (ctrl.valid) begin
          check_slot(tau, ctrl, a, b, hist_bsum[C]);
          valid_slots++;
          if (first_valid < 0) first_valid = tau;
          last_valid = tau;
          prev_valid_slot = tau;
          // End tags of a cell: 16 cycles apart for MXFP4 blocks, 32 for the rest
          if (ctrl.last) begin
            int need;
            need = (ctrl.fmt == FMT_MXFP4) ? 16 : 32;
            if (tau - last_drain_slot < need) begin
              $display("  slot at %0d: %s end tag %0d cycles after the previous one", tau,
                       ctrl.fmt.name(), tau - last_drain_slot);
              mismatches++;
            end
            last_drain_slot = tau;
          end
        end else if (ctrl.first || ctrl.last || ctrl.pass_last || a != '0 || b != '0) begin
          $display("  bubble at %0d carries data or flags", tau);
          mismatches++;
        end
        void'(hist_a.pop_front());
        void'(hist_b.pop_front());
        void'(hist_bsum.pop_front());
        hist_base++;
      end
    end
  end

  // Each half row drains through its own tree, one value a cycle. An end tag
  // that enters row r at cycle t reaches cell c at t + c, so the half of c
  // takes a value in that cycle, and no two may meet.
  always @(posedge clk) begin
    if (rst_n) begin
      if (busy) busy_cycles++;
      for (int r = 0; r < R; r++) begin
        if (a_out[r].ctrl.valid && a_out[r].ctrl.last) begin
          for (int c = 0; c < C; c++) begin
            int t;
            int h;
            t = cycle + c;
            h = c / HALF;
            if (tag_times[r][h][t%OCC] == t) begin
              if (mismatches < 10)
                $display("  cycle %0d: row %0d, cells of half %0d drain together at %0d", cycle, r,
                         h, t);
              mismatches++;
            end
            tag_times[r][h][t%OCC] = t;
          end
        end
      end
    end
  end

  // MX side channel in block order
  always @(posedge clk) begin
    if (rst_n && mx_valid) begin
      while (mx_pass < passes.size() && (passes[mx_pass].mx_count == 0 ||
             (passes[mx_pass].droppable && mx_cursor == passes[mx_pass].first_mx &&
              mx_out.pass_seq != passes[mx_pass].pass.id[PASS_SEQ_W-1:0]))) begin
        mx_pass++;
        if (mx_pass < passes.size()) mx_cursor = passes[mx_pass].first_mx;
      end
      if (mx_pass >= passes.size()) begin
        $display("  unexpected MX record");
        mismatches++;
      end else begin
        mx_t m;
        m = exp_mx[mx_cursor];
        if (mx_out.scale_a != m.scale_a || mx_out.nan_a != m.nan_a || mx_out.scale_b != m.scale_b ||
            mx_out.nan_b != m.nan_b || mx_out.pass_last != m.pass_last ||
            mx_out.pass_seq != passes[mx_pass].pass.id[PASS_SEQ_W-1:0]) begin
          if (mismatches < 10)
            $display(
                "  MX record %0d differs (a %h/%h nan %b/%b, b %h/%h nan %b/%b)",
                mx_cursor,
                mx_out.scale_a,
                m.scale_a,
                mx_out.nan_a,
                m.nan_a,
                mx_out.scale_b,
                m.scale_b,
                mx_out.nan_b,
                m.nan_b
            );
          mismatches++;
        end
        mx_seen++;
        mx_cursor++;
        if (mx_cursor == passes[mx_pass].first_mx + passes[mx_pass].mx_count) begin
          mx_pass++;
          if (mx_pass < passes.size()) mx_cursor = passes[mx_pass].first_mx;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      if (err.code != ST_POISON) mismatches++;
      poison_reports[err.ctx]++;
    end
  end

  // Drains of the array behind the feeder
  always @(posedge clk) begin
    if (rst_n && check_drains) begin
      for (int r = 0; r < R; r++) begin
        // Each half row drains its own columns in column order
        for (int h = 0; h < DRAIN_HALVES; h++) begin
          if (drain[r][h].valid) begin
            logic signed [CELL_ACC_W-1:0] got;
            got = drain[r][h].data;
            if (exp_drain[r][h].size() == 0) begin
              $display("  row %0d half %0d: unexpected drain", r, h);
              mismatches++;
            end else begin
              result_t e;
              e = exp_drain[r][h].pop_front();
              if (longint'(got) != e.value || drain[r][h].pass_seq != e.seq ||
                  drain[r][h].pass_last != e.pass_last) begin
                if (mismatches < 10)
                  $display("  row %0d half %0d: drain %0d, expected %0d", r, h, got, e.value);
                mismatches++;
              end
            end
          end
        end
        if (chk[r].valid) begin
          logic signed [CHK_W-1:0] got;
          got = chk[r].data;
          if (exp_chk[r].size() == 0) begin
            $display("  row %0d: unexpected check value", r);
            mismatches++;
          end else begin
            result_t e;
            e = exp_chk[r].pop_front();
            if (longint'(got) != e.value || chk[r].pass_seq != e.seq) begin
              if (mismatches < 10) $display("  row %0d: check %0d, expected %0d", r, got, e.value);
              mismatches++;
            end
          end
        end
      end
      if (arr_err.valid) begin
        $display("  array reports a parity error");
        mismatches++;
      end
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    ctx_abort = '0;
    bank_conflicts = 0;
    send_queue.delete();
    passes.delete();
    exp_slots.delete();
    exp_mx.delete();
    for (int r = 0; r < R; r++) begin
      for (int h = 0; h < DRAIN_HALVES; h++) exp_drain[r][h].delete();
      exp_chk[r].delete();
    end
    pass_cursor = 0;
    slot_cursor = 0;
    mx_cursor = 0;
    mx_pass = 0;
    mx_seen = 0;
    mismatches = 0;
    valid_slots = 0;
    first_valid = -1;
    last_valid = -1;
    last_drain_slot = -1000;
    prev_valid_slot = -1000;
    pass_start = 0;
    busy_cycles = 0;
    busy_expected = 0;
    short_end_gap.delete();
    foreach (tag_times[r, h, t]) tag_times[r][h][t] = -1;
    check_drains = 1;
    for (int c = 0; c < NUM_CTX; c++) poison_reports[c] = 0;
    for (int p = 0; p < SP_COUNT; p++) begin
      rsp_time[p].delete();
      rsp_addr[p].delete();
    end
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Wait until every pass that must run has left and the array has
  // drained; passes of an aborted context left at the end were dropped
  function automatic bit work_left();
    if (send_queue.size() != 0 || pass_valid || ctx_idle != '1) return 1;
    for (int i = pass_cursor; i < passes.size(); i++) begin
      if (!passes[i].droppable) return 1;
    end
    return 0;
  endfunction

  function automatic void show_state();
    $display("  feeder: head %0d emit %0d chunk %0d gen %0d/%0d write %0d/%0d kill %b drain %0d",
             u_dut.ptr.head, u_dut.ptr.emit, u_dut.ptr.chunk, u_dut.ptr.gen_a,
             u_dut.ptr.gen_b, u_dut.ptr.write_a, u_dut.ptr.write_b, u_dut.ptr.kill,
             u_dut.u_emitter.em.drain_active);
    $display(
        "  fill A busy %0d complete %0d owner %0d, B busy %0d complete %0d owner %0d, rsp %0d/%0d",
        u_dut.u_xbuf_a.fill.busy, u_dut.u_xbuf_a.fill.complete, u_dut.u_xbuf_a.fill.owner,
        u_dut.u_xbuf_b.fill.busy, u_dut.u_xbuf_b.fill.complete, u_dut.u_xbuf_b.fill.owner,
        u_dut.rsp_a_valid, u_dut.rsp_b_valid);
    for (int i = 0; i < 4; i++)
    $display("  entry %0d: seq %0d ctx %0d", i, u_dut.pass_entry[i].seq, u_dut.pass_entry[i].ctx);
  endfunction

  task automatic drain_out(input int limit);
    int waited;
    waited = 0;
    while (work_left() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (R + C + 40) @(posedge clk);
    if (waited >= limit) begin
      $display("  timed out with %0d of %0d slots seen", slot_cursor, exp_slots.size());
      show_state();
      mismatches++;
    end
    if (pass_cursor < passes.size() && slot_cursor != passes[pass_cursor].first_slot) begin
      $display("  pass %0d stopped after %0d slots", pass_cursor,
               slot_cursor - passes[pass_cursor].first_slot);
      mismatches++;
    end
    while (pass_cursor < passes.size()) begin
      passes[pass_cursor].dropped = 1;
      slot_cursor += passes[pass_cursor].slot_count;
      pass_cursor++;
    end
  endtask

  task automatic finish_test(input string name);
    int leftover;
    int mx_expected;
    leftover = 0;
    if (check_drains) begin
      for (int r = 0; r < R; r++) begin
        leftover += exp_chk[r].size();
        for (int h = 0; h < DRAIN_HALVES; h++) leftover += exp_drain[r][h].size();
      end
    end
    mx_expected = 0;
    foreach (passes[i]) if (!passes[i].dropped) mx_expected += passes[i].mx_count;
    if (mx_seen != mx_expected) begin
      $display("  %0d of %0d MX records seen", mx_seen, mx_expected);
      mismatches++;
    end
    if (leftover != 0) $display("  %0d drains missing", leftover);
    if (busy_cycles != busy_expected) begin
      $display("  %0d busy cycles, expected %0d", busy_cycles, busy_expected);
      mismatches++;
    end
    if (mismatches == 0 && leftover == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d mismatches)", name, mismatches);
      failed++;
    end
    $fflush();
  endtask

  function automatic void queue_pass(input pass_t p, input bit droppable);
    send_queue.push_back(p);
    expect_pass(p, droppable);
  endfunction

  // Random mix of formats, orientations, edges and stalls
  task automatic test_random(input string name, input int count, input int stall_pct,
                             input bit banks = 0);
    reset_dut();
    ready_pct = 100 - stall_pct;
    bank_conflicts = banks;
    for (int i = 0; i < count; i++) begin
      queue_pass(random_pass(i, random_format(), random_k(), 0), 0);
    end
    drain_out(400000);
    finish_test(name);
  endtask

  // Back-to-back passes of one shape, utilization measured
  task automatic test_rate(input string name, input fmt_in_e fmt, input bit trans_a,
                           input bit trans_b, input int k_len, input int count,
                           input real min_rate, input bit banks = 0,
                           input real min_busy_rate = 0.0);
    real rate;
    real busy_rate;
    real busy_floor;
    reset_dut();
    ready_pct = 100;
    bank_conflicts = banks;
    for (int i = 0; i < count; i++) begin
      pass_t p;
      p = random_pass(i, fmt, k_len, 0);
      p.trans_a = trans_a;
      p.trans_b = trans_b;
      queue_pass(p, 0);
    end
    drain_out(400000);
    // Every format sends one K index or K pair a cycle at its peak
    rate = real'(valid_slots) / real'(last_valid - first_valid + 1);
    busy_rate = real'(valid_slots) / real'(busy_cycles);
    $display("  %s: %0d slots in %0d cycles, %.3f of the peak, %.3f per busy cycle", name,
             valid_slots, last_valid - first_valid + 1, rate, busy_rate);
    busy_floor = (min_busy_rate > min_rate) ? min_busy_rate : min_rate;
    if (rate < min_rate || busy_rate < busy_floor) begin
      $display("  rate below %.2f, or below %.2f per busy cycle", min_rate, busy_floor);
      mismatches++;
    end
    finish_test(name);
  endtask

  // MXFP4 in 16-cycle blocks, short last blocks padded to 32 elements, and
  // NaN scales, in one orientation
  task automatic test_mx_blocks(input string name, input bit trans_a, input bit trans_b);
    int ks[$];
    ks = '{1, 15, 16, 17, 31, 32, 33, 48, 64, K_STEP - 1, K_STEP};
    reset_dut();
    ready_pct = 90;
    for (int l = MX_BASE; l < MX_BASE + 2 * MX_HALF_LINES; l++) begin
      for (int b = 0; b < LB; b++) begin
        if ($urandom_range(15) == 0) mem[l][8*b+:8] = 8'hff;
      end
    end
    for (int i = 0; i < ks.size() + 6; i++) begin
      pass_t p;
      p = random_pass(i, FMT_MXFP4, (i < ks.size()) ? ks[i] : random_k(), 0);
      p.trans_a = trans_a;
      p.trans_b = trans_b;
      queue_pass(p, 0);
    end
    drain_out(100000);
    fill_memory();
    finish_test(name);
  endtask

  // INT jobs whose K leaves a short last pass after full K steps, over
  // several tiles, so that a short pass follows a long one at once. The
  // short pass ends exactly 32 cycles after the long one.
  task automatic test_k_split(input string name, input fmt_in_e fmt, input int k_total,
                              input int tiles);
    int shorts;
    reset_dut();
    ready_pct = 100;
    shorts = 0;
    for (int t = 0; t < tiles; t++) begin
      pass_t p;
      p = random_pass(0, fmt, K_STEP, 0);
      for (int k0 = 0; k0 < k_total; k0 += K_STEP) begin
        p.id = PASS_ID_W'(passes.size());
        p.k_len = KSTEP_W'((k_total - k0 < K_STEP) ? k_total - k0 : K_STEP);
        if (int'(p.k_len) < 32) shorts++;
        queue_pass(p, 0);
      end
    end
    drain_out(400000);
    if (short_end_gap.size() != shorts) begin
      $display("  %0d short passes seen, expected %0d", short_end_gap.size(), shorts);
      mismatches++;
    end
    foreach (short_end_gap[i]) begin
      if (short_end_gap[i] != 32) begin
        $display("  short pass %0d ends %0d cycles after the previous end", i, short_end_gap[i]);
        mismatches++;
      end
    end
    finish_test(name);
  endtask

  // Short passes keep drains 32 cycles apart
  task automatic test_short(input string name);
    reset_dut();
    ready_pct = 100;
    for (int i = 0; i < 24; i++) begin
      queue_pass(
          random_pass(
          i, fmt_in_e'(FP_ENABLE ? i % 4 : i % 2), (i % 3 == 0) ? 32 : $urandom_range(1, 33), 0),
          0);
    end
    drain_out(100000);
    finish_test(name);
  endtask

  // Poisoned lines are reported for their context
  task automatic test_poison(input string name);
    pass_t p;
    int line;
    reset_dut();
    ready_pct = 90;
    check_drains = 0;
    p = random_pass(0, FMT_INT8, K_STEP, 5);
    p.rows = (ROW_W + 1)'(R);
    p.trans_a = 0;
    line = A_BASE + (p.tile_m + 1) * A_PITCH_NT;
    poisoned[line] = 1;
    p.a_base = line_addr_t'(A_BASE);
    queue_pass(p, 0);
    // The second pass reads the other panel half only
    p = random_pass(1, FMT_INT8, 64, 6);
    p.a_base = line_addr_t'(A_BASE + PANEL_A_LINES);
    queue_pass(p, 0);
    drain_out(100000);
    if (poison_reports[5] != 1 || poison_reports[6] != 0) begin
      $display("  poison reports: ctx 5 %0d, ctx 6 %0d", poison_reports[5], poison_reports[6]);
      mismatches++;
    end
    finish_test(name);
  endtask

  // Abort one context while two alternate; only its unstarted passes go
  task automatic test_abort(input string name);
    int waited;
    int dropped;
    reset_dut();
    ready_pct = 85;
    check_drains = 0;
    for (int i = 0; i < 12; i++) begin
      int ctx;
      ctx = (i % 2 == 0) ? 1 : 2;
      queue_pass(random_pass(i, random_format(), $urandom_range(32, K_STEP), ctx), ctx == 1);
    end
    repeat (300) @(posedge clk);
    if (ctx_idle[1] || ctx_idle[2]) begin
      $display("  contexts idle while they hold passes");
      mismatches++;
    end
    @(negedge clk);
    ctx_abort[1] = 1'b1;
    waited = 0;
    while (!ctx_idle[1] && waited < 4 * K_STEP + 2 * (R + C)) begin
      @(posedge clk);
      waited++;
    end
    if (!ctx_idle[1]) begin
      $display("  aborted context not idle after %0d cycles", waited);
      mismatches++;
    end
    drain_out(200000);
    @(negedge clk);
    ctx_abort[1] = 1'b0;
    dropped = 0;
    foreach (passes[i]) dropped += passes[i].dropped;
    $display("  %0d passes of the aborted context dropped", dropped);
    if (dropped == 0) begin
      $display("  nothing was dropped");
      mismatches++;
    end
    if (!ctx_idle[2]) begin
      $display("  context 2 not idle at the end");
      mismatches++;
    end
    finish_test(name);
  endtask

  // Reset with passes in flight, then a pass in the first cycle after it
  task automatic test_reset_in_traffic(input string name);
    reset_dut();
    ready_pct = 70;
    check_drains = 0;
    for (int i = 0; i < 10; i++) queue_pass(random_pass(i, random_format(), random_k(), 0), 0);
    repeat ($urandom_range(100, 400)) @(posedge clk);
    @(negedge clk);
    reset_dut();
    for (int i = 0; i < 10; i++) queue_pass(random_pass(i, random_format(), random_k(), 0), 0);
    drain_out(100000);
    finish_test(name);
  endtask

  // Aborts at varied times while the table and port FIFOs are full
  task automatic test_abort_busy(input string name, input int stall_pct);
    int dropped;
    int waited;
    int run3;
    reset_dut();
    ready_pct = 100 - stall_pct;
    check_drains = 0;
    run3 = 0;
    for (int round = 0; round < 12; round++) begin
      int first;
      first = passes.size();
      for (int i = 0; i < 8; i++) begin
        pass_t p;
        int ctx;
        // Random contexts, never four aborted passes in a row, since only
        // the low pass_seq bits tell passes apart on the operand tags
        ctx = $urandom_range(2, 3);
        if (ctx == 3) run3++;
        else run3 = 0;
        if (run3 == 4) begin
          ctx  = 2;
          run3 = 0;
        end
        p = random_pass(first + i, FMT_INT8, K_STEP, ctx);
        p.trans_a = 0;
        p.rows = (ROW_W + 1)'(R);
        queue_pass(p, ctx == 3);
      end
      repeat (20 + (round % 6) * 37) @(posedge clk);
      @(negedge clk);
      ctx_abort[3] = 1'b1;
      waited = 0;
      while (!ctx_idle[3] && waited < 4 * K_STEP + 2 * (R + C)) begin
        @(posedge clk);
        waited++;
      end
      if (!ctx_idle[3]) begin
        $display("  round %0d: aborted context not idle after %0d cycles", round, waited);
        mismatches++;
      end
      drain_out(100000);
      @(negedge clk);
      ctx_abort[3] = 1'b0;
    end
    dropped = 0;
    foreach (passes[i]) dropped += passes[i].dropped;
    $display("  %0d passes of the aborted context dropped", dropped);
    finish_test(name);
  endtask

  // E4M3 with many NaN elements
  task automatic test_nan(input string name);
    reset_dut();
    ready_pct = 90;
    for (int l = 0; l < SPAD_LINES; l++) begin
      for (int b = 0; b < LB; b++) begin
        if ($urandom_range(39) == 0) mem[l][8*b+:8] = $urandom_range(1) ? 8'h7f : 8'hff;
      end
    end
    for (int i = 0; i < 24; i++) begin
      queue_pass(random_pass(i, FMT_E4M3, random_k(), 0), 0);
    end
    drain_out(100000);
    fill_memory();
    finish_test(name);
  endtask

  // Register groups that an upset may hit
  typedef enum {
    U_POINTERS,
    U_EMITTER,
    U_TABLE,
    U_WALK,
    U_PORT_CONTROL,
    U_REQUEST,
    U_PIPE,
    U_FIFO_CONTROL,
    U_FIFO_TAG,
    U_HEAD_TAG,
    U_FILL_OWNER
  } upset_e;

  // Flip one random bit of a group, as a particle strike would between
  // two clock edges
  task automatic upset(input upset_e group);
    int index;
    int copy;
    int side;
    int b;
    int stage;
    index = (int'(u_dut.ptr.emit) + $urandom_range(1)) % abx_feed_pkg::PASS_SLOTS;
    copy = $urandom_range(2);
    side = $urandom_range(1);
    stage = $urandom_range(SPAD_RD_LAT - 1);
    case (group)
      U_POINTERS: begin
        b = $urandom_range($bits(u_dut.ptr) - 1);
        u_dut.u_ptr.copy_r[copy][b] ^= 1'b1;
      end
      U_EMITTER: begin
        b = $urandom_range($bits(u_dut.u_emitter.em) - 1);
        u_dut.u_emitter.u_emit.copy_r[copy][b] ^= 1'b1;
      end
      U_TABLE: begin
        b = $urandom_range($bits(u_dut.pass_entry[0]) - 1);
        case (index)
          0: u_dut.g_table[0].u_entry.copy_r[copy][b] ^= 1'b1;
          1: u_dut.g_table[1].u_entry.copy_r[copy][b] ^= 1'b1;
          2: u_dut.g_table[2].u_entry.copy_r[copy][b] ^= 1'b1;
          default: u_dut.g_table[3].u_entry.copy_r[copy][b] ^= 1'b1;
        endcase
      end
      U_WALK: begin
        b = $urandom_range($bits(u_dut.u_gen_a.walk) - 1);
        if (side == 0) u_dut.u_gen_a.u_walk.copy_r[copy][b] ^= 1'b1;
        else u_dut.u_gen_b.u_walk.copy_r[copy][b] ^= 1'b1;
      end
      U_PORT_CONTROL: begin
        b = $urandom_range($bits(u_dut.u_port_a.ctl) - 1);
        if (side == 0) u_dut.u_port_a.u_ctl.copy_r[copy][b] ^= 1'b1;
        else u_dut.u_port_b.u_ctl.copy_r[copy][b] ^= 1'b1;
      end
      U_REQUEST: begin
        case (copy)
          0: begin
            b = $urandom_range($bits(u_dut.u_port_a.req_op_r[0]) - 1);
            u_dut.u_port_a.req_op_r[0][b] ^= 1'b1;
          end
          1: begin
            b = $urandom_range($bits(u_dut.u_port_a.req_addr) - 1);
            u_dut.u_port_a.u_addr.copy_r[$urandom_range(2)][b] ^= 1'b1;
          end
          default: begin
            b = $urandom_range($bits(u_dut.u_port_b.req_check_r[0]) - 1);
            u_dut.u_port_b.req_check_r[0][b] ^= 1'b1;
          end
        endcase
      end
      U_PIPE: begin
        if (side == 0) begin
          b = $urandom_range($bits(u_dut.u_port_a.pipe_op_r[0]) - 1);
          u_dut.u_port_a.pipe_op_r[stage][b] ^= 1'b1;
        end else begin
          b = $urandom_range($bits(u_dut.u_port_b.pipe_check_r[0]) - 1);
          u_dut.u_port_b.pipe_check_r[stage][b] ^= 1'b1;
        end
      end
      U_FIFO_CONTROL: begin
        b = $urandom_range($bits(u_dut.u_port_a.u_rsp_fifo.ctl) - 1);
        if (side == 0) u_dut.u_port_a.u_rsp_fifo.u_ctl.copy_r[copy][b] ^= 1'b1;
        else u_dut.u_port_b.u_rsp_fifo.u_ctl.copy_r[copy][b] ^= 1'b1;
      end
      U_FIFO_TAG: begin
        // Tag and its check bits sit at the top of the stored response.
        // Hit the newest of at least two entries, since the head is held
        // stable while it waits.
        for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
          if (u_dut.u_port_a.u_rsp_fifo.ctl.count >= 2) break;
          @(negedge clk);
        end
        index = (int'(u_dut.u_port_a.u_rsp_fifo.ctl.write_ptr) + abx_feed_pkg::RSP_DEPTH - 1) %
            abx_feed_pkg::RSP_DEPTH;
        b = $bits(u_dut.u_port_a.u_rsp_fifo.mem[0]) - 1 -
            $urandom_range($bits(u_dut.u_port_a.o_rsp.op) + 7);
        u_dut.u_port_a.u_rsp_fifo.mem[index][b] ^= 1'b1;
      end
      U_HEAD_TAG: begin
        b = $urandom_range($bits(u_dut.u_port_a.head_op) - 1);
        if (side == 0) u_dut.u_port_a.u_head_op.copy_r[copy][b] ^= 1'b1;
        else u_dut.u_port_b.u_head_op.copy_r[copy][b] ^= 1'b1;
      end
      default: begin
        b = $urandom_range($bits(u_dut.u_xbuf_a.fill) - 1);
        if (side == 0) u_dut.u_xbuf_a.u_fill.copy_r[copy][b] ^= 1'b1;
        else u_dut.u_xbuf_b.u_fill.copy_r[copy][b] ^= 1'b1;
      end
    endcase
  endtask

  // One upset in a group during busy traffic is corrected: every slot,
  // drain and check value still matches, and nothing is reported
  task automatic test_upsets(input upset_e group, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      reset_dut();
      ready_pct = 80;
      for (int i = 0; i < 6; i++) begin
        queue_pass(random_pass(i, fmt_in_e'($urandom_range(1)), random_k(), 0), 0);
      end
      repeat ($urandom_range(20, 300)) @(posedge clk);
      @(negedge clk);
      upset(group);
      drain_out(100000);
    end
    finish_test($sformatf("upset_%s", group.name()));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 0;
    pass_valid = 0;
    ready_pct = 100;
    $display("tb_feed: %s build, %0d x %0d, %0d-byte lines", BUILD_NAME, R, C, LB);
    fill_memory();

    test_random("random_no_stalls", 40, 0);
    test_random("random_stalls", 40, 30);
    test_random("random_banks", 40, 0, 1);
    test_random("random_banks_stalls", 40, 20, 1);
    test_reset_in_traffic("reset_in_traffic");
    test_short("short_passes");
    test_rate("rate_int8_buffered", FMT_INT8, 0, 1, K_STEP, 8, 0.97);
    test_rate("rate_int8_direct", FMT_INT8, 1, 0, K_STEP, 8, 0.97);
    test_rate("rate_int8_a_direct", FMT_INT8, 1, 1, K_STEP, 8, 0.97);
    test_rate("rate_int8_b_direct", FMT_INT8, 0, 0, K_STEP, 8, 0.97);
    test_rate("rate_int4_buffered", FMT_INT4, 0, 1, K_STEP, 8, 0.97);
    test_rate("rate_int4_direct", FMT_INT4, 1, 0, K_STEP, 8, 0.97);
    test_rate("rate_int4_a_direct", FMT_INT4, 1, 1, K_STEP, 8, 0.97);
    test_rate("rate_int4_b_direct", FMT_INT4, 0, 0, K_STEP, 8, 0.97);
    // A pass with A not transposed reads one line per row, so 32-cycle
    // passes are bound by the port once the array has more than 32 rows
    test_rate("rate_int8_32", FMT_INT8, 0, 1, 32, 24, 0.9 * 32.0 / real'((R > 32) ? R : 32));
    // The same with the A, B and scale ports contending for banks, which
    // must cost no more than 1 % of the peak inside the passes
    test_rate("rate_int8_buffered_banks", FMT_INT8, 0, 1, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int8_direct_banks", FMT_INT8, 1, 0, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int8_a_direct_banks", FMT_INT8, 1, 1, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int8_b_direct_banks", FMT_INT8, 0, 0, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int4_buffered_banks", FMT_INT4, 0, 1, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int4_direct_banks", FMT_INT4, 1, 0, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int4_a_direct_banks", FMT_INT4, 1, 1, K_STEP, 8, 0.97, 1, 0.99);
    test_rate("rate_int4_b_direct_banks", FMT_INT4, 0, 0, K_STEP, 8, 0.97, 1, 0.99);
    test_k_split("int8_k513", FMT_INT8, 513, 3);
    test_k_split("int8_k520", FMT_INT8, 520, 3);
    test_k_split("int4_k513", FMT_INT4, 513, 3);
    test_k_split("int4_k520", FMT_INT4, 520, 3);
    if (FP_ENABLE) begin
      test_rate("rate_e4m3", FMT_E4M3, 0, 0, K_STEP, 8, 0.97);
      test_rate("rate_e4m3_buffered", FMT_E4M3, 0, 1, K_STEP, 8, 0.97);
      test_rate("rate_e4m3_direct", FMT_E4M3, 1, 0, K_STEP, 8, 0.97);
      test_rate("rate_e4m3_a_direct", FMT_E4M3, 1, 1, K_STEP, 8, 0.97);
      test_rate("rate_mxfp4", FMT_MXFP4, 1, 1, K_STEP, 8, 0.97);
      test_rate("rate_mxfp4_direct", FMT_MXFP4, 1, 0, K_STEP, 8, 0.97);
      test_rate("rate_mxfp4_buffered", FMT_MXFP4, 0, 1, K_STEP, 8, 0.97);
      test_rate("rate_mxfp4_b_direct", FMT_MXFP4, 0, 0, K_STEP, 8, 0.97);
      test_rate("rate_e4m3_banks", FMT_E4M3, 0, 0, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_e4m3_buffered_banks", FMT_E4M3, 0, 1, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_e4m3_direct_banks", FMT_E4M3, 1, 0, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_e4m3_a_direct_banks", FMT_E4M3, 1, 1, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_mxfp4_banks", FMT_MXFP4, 1, 1, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_mxfp4_direct_banks", FMT_MXFP4, 1, 0, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_mxfp4_buffered_banks", FMT_MXFP4, 0, 1, K_STEP, 8, 0.97, 1, 0.99);
      test_rate("rate_mxfp4_b_direct_banks", FMT_MXFP4, 0, 0, K_STEP, 8, 0.97, 1, 0.99);
      test_mx_blocks("mx_blocks_buffered", 0, 1);
      test_mx_blocks("mx_blocks_direct", 1, 0);
      test_mx_blocks("mx_blocks_a_direct", 1, 1);
      test_mx_blocks("mx_blocks_b_direct", 0, 0);
    end
    if (FP_ENABLE) test_nan("e4m3_nan");
    test_poison("poison");
    test_abort("abort");
    test_abort_busy("abort_busy", 0);
    test_abort_busy("abort_busy_stalls", 60);
    for (int g = 0; g <= int'(U_FILL_OWNER); g++) test_upsets(upset_e'(g), 20);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
