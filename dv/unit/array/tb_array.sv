// Array unit testbench

module tb_array;

  import abx_cfg_pkg::*;
  import abx_pkg::*;

  localparam int R = ARRAY_ROWS;
  localparam int C = ARRAY_COLS;
  localparam int H = DRAIN_HALVES;
  localparam int HC = HALF_COLS;
  localparam int SEQS = 1 << PASS_SEQ_W;

  // One slot of the stream before the skew
  typedef struct {
    bit                  valid;
    bit                  first;
    bit                  last;
    bit                  pass_last;
    fmt_in_e             fmt;
    bit [PASS_SEQ_W-1:0] seq;
    bit [R-1:0][7:0]     a;
    bit [C-1:0][7:0]     b;
  } slot_t;

  typedef struct {
    bit [PASS_SEQ_W-1:0] seq;
    bit                  pass_last;
    longint              value;
  } result_t;

  // Injected upset
  typedef enum {
    F_A_DATA,
    F_A_CTRL,
    F_B_DATA,
    F_BSUM,
    F_CELL_A,
    F_CELL_B,
    F_CHK_A
  } fault_e;

  // Tag registers of a MAC or check cell
  typedef enum {
    T_VALID,
    T_LAST,
    T_PASS_LAST,
    T_SEQ,
    T_PARITY
  } tag_e;

  // A drain or check value as it left the row under test
  typedef struct {
    int                  cycle;
    bit [PASS_SEQ_W-1:0] seq;
    bit                  pass_last;
    longint              value;
  } event_t;

  logic clk;
  logic rst_n;
  a_op_t [R-1:0] a_in;
  b_op_t [C-1:0] b_in;
  bsum_t bsum_in;
  drain_t [R-1:0][H-1:0] drain;
  chk_t [R-1:0] chk;
  arr_err_t err;

  abx_array u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_a    (a_in),
      .i_b    (b_in),
      .i_bsum (bsum_in),
      .o_drain(drain),
      .o_chk  (chk),
      .o_err  (err)
  );

  slot_t stream[$];
  result_t exp_drain[R][H][$];
  result_t exp_chk[R][$];
  int last_index;
  int tight_gap;
  int passed;
  int failed;
  int mismatches;
  int errors_seen[SEQS];
  int error_time[$];
  int error_seq[$];
  int cycle;
  bit check_values;
  bit fp_ok;
  int watch_row;
  event_t row_drains[H][$];
  event_t row_checks[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Element values in the units of the drained sums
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

  function automatic longint product(input fmt_in_e fmt, input bit [7:0] a, input bit [7:0] b);
    return lane_value(fmt, a, 0) * lane_value(fmt, b, 0) +
        lane_value(fmt, a, 1) * lane_value(fmt, b, 1);
  endfunction

  function automatic void slot_bsum(input slot_t s, output longint lo, output longint hi);
    lo = 0;
    hi = 0;
    for (int c = 0; c < C; c++) begin
      lo += lane_value(s.fmt, s.b[c], 0);
      hi += lane_value(s.fmt, s.b[c], 1);
    end
  endfunction

  function automatic bsum_t make_bsum(input slot_t s);
    bsum_t  v;
    longint lo;
    longint hi;
    slot_bsum(s, lo, hi);
    v.sum_lo = BSUM_W'(lo);
    v.sum_hi = BSUM_W'(hi);
    v.parity = ^{v.sum_hi, v.sum_lo};
    return v;
  endfunction

  function automatic bit [7:0] random_element(input fmt_in_e fmt);
    bit [7:0] x;
    x = 8'($urandom);
    if (fmt == FMT_E4M3 && x[6:0] == 7'h7f) x[0] = 1'b0;
    return x;
  endfunction

  function automatic slot_t bubble(input fmt_in_e fmt, input bit [PASS_SEQ_W-1:0] seq);
    slot_t s;
    s.valid = 0;
    s.first = 0;
    s.last = 0;
    s.pass_last = 0;
    s.fmt = fmt;
    s.seq = seq;
    s.a = '0;
    s.b = '0;
    return s;
  endfunction

  // Append one pass to the stream and its expected drains
  function automatic void add_pass(input fmt_in_e fmt, input int k_len,
                                   input bit [PASS_SEQ_W-1:0] seq, input int bubble_pct);
    bit pair;
    bit fp;
    int elems;
    int slots;
    int block_slots;
    int end_gap;
    longint sums[R][C];
    longint checks[R];
    pair = (fmt == FMT_INT4 || fmt == FMT_MXFP4);
    fp = (fmt == FMT_E4M3 || fmt == FMT_MXFP4);
    elems = fp ? ((k_len + 31) / 32) * 32 : k_len;
    slots = pair ? (elems + 1) / 2 : elems;
    block_slots = fp ? (pair ? 16 : 32) : slots;
    end_gap = (tight_gap != 0) ? tight_gap : (fmt == FMT_MXFP4) ? 16 : 32;
    for (int r = 0; r < R; r++) begin
      checks[r] = 0;
      for (int c = 0; c < C; c++) sums[r][c] = 0;
    end
    for (int g = 0; g < slots; g++) begin
      slot_t s;
      longint lo;
      longint hi;
      bit block_last;
      block_last = ((g + 1) % block_slots == 0) || (g == slots - 1);
      // Add random late-line bubbles
      while ($urandom_range(99) < bubble_pct) stream.push_back(bubble(fmt, seq));
      // Space the ends of a cell as the feeder does, or as tight as a half tree allows
      if (block_last) begin
        while (stream.size() - last_index < end_gap) stream.push_back(bubble(fmt, seq));
      end
      s.valid = 1;
      s.first = (g % block_slots == 0);
      s.last = block_last;
      s.pass_last = (g == slots - 1);
      s.fmt = fmt;
      s.seq = seq;
      for (int r = 0; r < R; r++) s.a[r] = random_element(fmt);
      for (int c = 0; c < C; c++) s.b[c] = random_element(fmt);
      // Padding elements past K are zero
      if (fp && g * (pair ? 2 : 1) >= k_len) begin
        s.a = '0;
        s.b = '0;
      end
      slot_bsum(s, lo, hi);
      for (int r = 0; r < R; r++) begin
        checks[r] += lane_value(fmt, s.a[r], 0) * lo + lane_value(fmt, s.a[r], 1) * hi;
        for (int c = 0; c < C; c++) sums[r][c] += product(fmt, s.a[r], s.b[c]);
      end
      if (block_last) begin
        last_index = stream.size();
        for (int r = 0; r < R; r++) begin
          for (int c = 0; c < C; c++) begin
            exp_drain[r][c/HC].push_back('{seq: seq, pass_last: s.pass_last, value: sums[r][c]});
            sums[r][c] = 0;
          end
          exp_chk[r].push_back('{seq: seq, pass_last: s.pass_last, value: checks[r]});
          checks[r] = 0;
        end
      end
      stream.push_back(s);
    end
  endfunction

  function automatic fmt_in_e random_format();
    int pick;
    pick = fp_ok ? $urandom_range(3) : $urandom_range(1);
    return fmt_in_e'(pick);
  endfunction

  // Drive the skewed stream, compare every drain
  task automatic run_stream(input fault_e fault_kind, input int fault_count);
    int total;
    int fault_at[$];
    int fault_seq[$];
    int fault_time[$];
    int next_fault;
    total = stream.size() + R + C + 64;
    next_fault = 0;
    for (int f = 0; f < fault_count; f++) begin
      fault_at.push_back(R + C + 40 + f * (stream.size() / (fault_count + 1)));
    end
    for (int t = 0; t < total; t++) begin
      @(negedge clk);
      for (int r = 0; r < R; r++) begin
        slot_t s;
        s = (t - r >= 0 && t - r < stream.size()) ? stream[t-r] : bubble(FMT_INT8, 0);
        a_in[r].data = s.a[r];
        a_in[r].parity = ^s.a[r];
        a_in[r].ctrl.valid = s.valid;
        a_in[r].ctrl.first = s.first;
        a_in[r].ctrl.last = s.last;
        a_in[r].ctrl.pass_last = s.pass_last;
        a_in[r].ctrl.fmt = s.fmt;
        a_in[r].ctrl.pass_seq = s.seq;
        a_in[r].ctrl.parity = ^{s.valid, s.first, s.last, s.pass_last, s.fmt, s.seq};
      end
      for (int c = 0; c < C; c++) begin
        slot_t s;
        s = (t - c >= 0 && t - c < stream.size()) ? stream[t-c] : bubble(FMT_INT8, 0);
        b_in[c].data = s.b[c];
        b_in[c].parity = ^s.b[c];
      end
      if (t - C >= 0 && t - C < stream.size()) bsum_in = make_bsum(stream[t-C]);
      else bsum_in = make_bsum(bubble(FMT_INT8, 0));

      // Upset one bit at the chosen cycle
      if (next_fault < fault_at.size() && t == fault_at[next_fault]) begin
        int row;
        int col;
        row = $urandom_range(R - 1);
        col = $urandom_range(C - 1);
        case (fault_kind)
          F_A_DATA: begin
            a_op_t v;
            v = a_in[row];
            fault_seq.push_back(int'(v.ctrl.pass_seq));
            v.data = v.data ^ (8'd1 << $urandom_range(7));
            a_in[row] = v;
          end
          F_A_CTRL: begin
            a_op_t v;
            int bit_index;
            v = a_in[row];
            fault_seq.push_back(int'(v.ctrl.pass_seq));
            // A stray last on a real slot would merge two drains, so
            // flip last only on a bubble
            do
            bit_index = $urandom_range($bits(op_ctrl_t) - 1);
            while (bit_index == 6 && v.ctrl.valid);
            v.ctrl = v.ctrl ^ ($bits(op_ctrl_t)'(1) << bit_index);
            a_in[row] = v;
          end
          F_B_DATA: begin
            b_op_t v;
            v = b_in[col];
            v.data = v.data ^ (8'd1 << $urandom_range(7));
            b_in[col] = v;
            fault_seq.push_back(int'(stream[t-col].seq));
          end
          F_BSUM: begin
            bsum_t v;
            v = bsum_in;
            v.sum_lo = v.sum_lo ^ (BSUM_W'(1) << $urandom_range(BSUM_W - 1));
            bsum_in = v;
            fault_seq.push_back((t - C >= 0 && t - C < stream.size()) ? int'(stream[t-C].seq) : 0);
          end
          F_CELL_A: begin
            a_op_t v;
            v = u_dut.g_row[1].g_col[1].u_cell.a_r;
            fault_seq.push_back(int'(v.ctrl.pass_seq));
            v.data = v.data ^ (8'd1 << $urandom_range(7));
            force u_dut.g_row[1].g_col[1].u_cell.a_r = v;
          end
          F_CELL_B: begin
            b_op_t v;
            v = u_dut.g_row[0].g_col[C-1].u_cell.b_r;
            fault_seq.push_back(int'(u_dut.g_row[0].g_col[C-1].u_cell.a_r.ctrl.pass_seq));
            v.data = v.data ^ (8'd1 << $urandom_range(7));
            force u_dut.g_row[0].g_col[C-1].u_cell.b_r = v;
          end
          default: begin
            a_op_t v;
            v = u_dut.g_row[R-1].u_chk.a_r;
            fault_seq.push_back(int'(v.ctrl.pass_seq));
            v.ctrl.pass_seq[0] ^= 1'b1;
            force u_dut.g_row[R-1].u_chk.a_r = v;
          end
        endcase
        fault_time.push_back(cycle);
        next_fault++;
      end else begin
        release u_dut.g_row[1].g_col[1].u_cell.a_r;
        release u_dut.g_row[0].g_col[C-1].u_cell.b_r;
        release u_dut.g_row[R-1].u_chk.a_r;
      end
    end
    // Each upset must be reported with its pass_seq before it could
    // have reached the far corner of the array
    for (int f = 0; f < fault_count; f++) begin
      bit found;
      found = 0;
      foreach (error_time[i]) begin
        if (error_time[i] >= fault_time[f] && error_time[i] <= fault_time[f] + R + C + 16 &&
            error_seq[i] == fault_seq[f])
          found = 1;
      end
      if (!found) begin
        $display("  upset %0d (%s) at cycle %0d: no error for pass_seq %0d", f, fault_kind.name(),
                 fault_time[f], fault_seq[f]);
        foreach (error_time[i]) $display("    error at %0d seq %0d", error_time[i], error_seq[i]);
        mismatches++;
      end
    end

    // Blame only the upset's own pass for a data upset. A control upset may also blame the
    // passes whose pass_seq is one bit away, because the bad bit may be the sequence itself.
    if (fault_kind inside {F_A_DATA, F_B_DATA, F_CELL_A, F_CELL_B}) begin
      foreach (error_seq[i]) begin
        bit own;
        own = 0;
        foreach (fault_seq[f]) if (error_seq[i] == fault_seq[f]) own = 1;
        if (!own) begin
          $display("  error at cycle %0d blames pass_seq %0d, which no %s upset touched",
                   error_time[i], error_seq[i], fault_kind.name());
          mismatches++;
        end
      end
    end
  endtask

  // Compare drains and checks as they leave the array
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int r = 0; r < R; r++) begin
        for (int h = 0; h < H; h++) begin
          if (r == watch_row) begin
            if (drain[r][h].valid)
              row_drains[h].push_back('{cycle, drain[r][h].pass_seq, drain[r][h].pass_last,
                                        longint'($signed(drain[r][h].data))});
          end else if (drain[r][h].valid && check_values) begin
            if (exp_drain[r][h].size() == 0) begin
              $display("  row %0d half %0d: unexpected drain %0d", r, h, $signed(drain[r][h].data));
              mismatches++;
            end else begin
              result_t e;
              logic signed [CELL_ACC_W-1:0] got;
              got = drain[r][h].data;
              e   = exp_drain[r][h].pop_front();
              if (longint'(got) != e.value || drain[r][h].pass_seq != e.seq ||
                  drain[r][h].pass_last != e.pass_last) begin
                if (mismatches < 10)
                  $display(
                      "  row %0d half %0d: drain %0d seq %0d last %0d, expected %0d seq %0d last %0d",
                      r,
                      h,
                      got,
                      drain[r][h].pass_seq,
                      drain[r][h].pass_last,
                      e.value,
                      e.seq,
                      e.pass_last
                  );
                mismatches++;
              end
            end
          end
        end
        if (r == watch_row && chk[r].valid)
          row_checks.push_back('{cycle, chk[r].pass_seq, chk[r].pass_last,
                                 longint'($signed(chk[r].data))});
        if (chk[r].valid && check_values && r != watch_row) begin
          if (exp_chk[r].size() == 0) begin
            $display("  row %0d: unexpected check value", r);
            mismatches++;
          end else begin
            result_t e;
            logic signed [CHK_W-1:0] got;
            got = chk[r].data;
            e   = exp_chk[r].pop_front();
            if (longint'(got) != e.value || chk[r].pass_seq != e.seq ||
                chk[r].pass_last != e.pass_last) begin
              if (mismatches < 10)
                $display(
                    "  row %0d: check %0d seq %0d, expected %0d seq %0d",
                    r,
                    got,
                    chk[r].pass_seq,
                    e.value,
                    e.seq
                );
              mismatches++;
            end
          end
        end
      end
      if (err.valid) begin
        errors_seen[err.pass_seq]++;
        error_time.push_back(cycle);
        error_seq.push_back(int'(err.pass_seq));
      end
    end
  end

  // Measure the drain cadence of every cell and of the check column, and count the
  // cycles in which cells c and c + HALF_COLS drain together
  int cell_last[R][C];
  int cell_gap_min;
  int chk_last[R];
  int chk_gap_min;
  int cross_half_pairs;

  for (genvar r = 0; r < R; r++) begin : g_watch_row
    for (genvar c = 0; c < C; c++) begin : g_watch_col
      always @(posedge clk) begin
        if (rst_n && u_dut.g_row[r].cell_drain[c][abx_array_pkg::DRAIN_W-1]) begin
          if (cycle - cell_last[r][c] < cell_gap_min) cell_gap_min = cycle - cell_last[r][c];
          cell_last[r][c] = cycle;
          if (c < HC && u_dut.g_row[r].cell_drain[c+HC][abx_array_pkg::DRAIN_W-1])
            cross_half_pairs++;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && chk[r].valid) begin
        if (cycle - chk_last[r] < chk_gap_min) chk_gap_min = cycle - chk_last[r];
        chk_last[r] = cycle;
      end
    end
  end

  task automatic clear_cadence();
    for (int r = 0; r < R; r++) begin
      chk_last[r] = -100000;
      for (int c = 0; c < C; c++) cell_last[r][c] = -100000;
    end
    cell_gap_min = 100000;
    chk_gap_min = 100000;
    cross_half_pairs = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    a_in = '0;
    b_in = '0;
    bsum_in = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    stream.delete();
    for (int r = 0; r < R; r++) begin
      for (int h = 0; h < H; h++) exp_drain[r][h].delete();
      exp_chk[r].delete();
    end
    last_index = -32;
    tight_gap = 0;
    clear_cadence();
    watch_row = -1;
    for (int h = 0; h < H; h++) row_drains[h].delete();
    row_checks.delete();
    error_time.delete();
    error_seq.delete();
    mismatches = 0;
    for (int s = 0; s < SEQS; s++) errors_seen[s] = 0;
  endtask

  // Cells under tag upsets: column 0, both sides of the half boundary and the last column
  localparam int UPSET_CELLS = 4;

  function automatic int upset_row(input int where, input bit check_cell);
    if (check_cell) return (where == 0) ? 0 : R - 1;
    case (where)
      0: return 0;
      1, 2: return R / 2;
      default: return R - 1;
    endcase
  endfunction

  function automatic int upset_col(input int where, input bit check_cell);
    if (check_cell) return C;
    case (where)
      0: return 0;
      1: return HC - 1;
      2: return HC;
      default: return C - 1;
    endcase
  endfunction

`define TB_FLIP_CELL(ROW, COL) \
    case (tag) \
      T_VALID: u_dut.g_row[ROW].g_col[COL].u_cell.valid_r ^= 1'b1; \
      T_LAST: u_dut.g_row[ROW].g_col[COL].u_cell.last_r ^= 1'b1; \
      T_PASS_LAST: u_dut.g_row[ROW].g_col[COL].u_cell.pass_last_r ^= 1'b1; \
      T_SEQ: u_dut.g_row[ROW].g_col[COL].u_cell.seq_r[bit_index%PASS_SEQ_W] ^= 1'b1; \
      default: u_dut.g_row[ROW].g_col[COL].u_cell.tag_parity_r ^= 1'b1; \
    endcase

`define TB_FLIP_CHK(ROW) \
    case (tag) \
      T_VALID: u_dut.g_row[ROW].u_chk.valid_r[bit_index%2] ^= 1'b1; \
      T_LAST: u_dut.g_row[ROW].u_chk.last_r[bit_index%2] ^= 1'b1; \
      T_PASS_LAST: u_dut.g_row[ROW].u_chk.pass_last_r[bit_index%2] ^= 1'b1; \
      T_SEQ: u_dut.g_row[ROW].u_chk.seq_r[bit_index%2][bit_index/2%PASS_SEQ_W] ^= 1'b1; \
      default: u_dut.g_row[ROW].u_chk.tag_parity_r[bit_index%2] ^= 1'b1; \
    endcase

  // Invert one tag register bit of a MAC cell or of a check cell, between two clock edges
  task automatic flip_tag(input int where, input bit check_cell, input tag_e tag, input int bit_index);
    if (check_cell) begin
      if (where == 0) begin
        `TB_FLIP_CHK(0)
      end else begin
        `TB_FLIP_CHK(R - 1)
      end
    end else begin
      case (where)
        0: begin
          `TB_FLIP_CELL(0, 0)
        end
        1: begin
          `TB_FLIP_CELL(R / 2, HC - 1)
        end
        2: begin
          `TB_FLIP_CELL(R / 2, HC)
        end
        default: begin
          `TB_FLIP_CELL(R - 1, C - 1)
        end
      endcase
    end
  endtask

  // A run of HALF_COLS drains of one half on consecutive cycles with one tag
  function automatic bit half_run(input int h, input int i);
    if (i + HC > row_drains[h].size()) return 0;
    for (int c = 1; c < HC; c++) begin
      if (row_drains[h][i+c].cycle != row_drains[h][i].cycle + c ||
          row_drains[h][i+c].seq != row_drains[h][i].seq ||
          row_drains[h][i+c].pass_last != row_drains[h][i].pass_last)
        return 0;
    end
    return 1;
  endfunction

  // Blocks the accumulator lane would take as good: a run in each half, the second half
  // following the first by HALF_COLS cycles with the same tag, and a check value of that
  // tag equal to their sum close by. Each of them must be a block the row really
  // computed, or the upset went unnoticed.
  function automatic int silent_blocks(input longint expected[$], input bit [PASS_SEQ_W-1:0] seqs[$],
                                       input bit lasts[$]);
    int bad;
    bad = 0;
    for (int i = 0; i < row_drains[0].size(); i++) begin
      if (!half_run(0, i)) continue;
      for (int j = 0; j < row_drains[1].size(); j++) begin
        longint total;
        longint values[C];
        bit matched;
        bit known;
        if (row_drains[1][j].cycle != row_drains[0][i].cycle + HC || !half_run(1, j) ||
            row_drains[1][j].seq != row_drains[0][i].seq ||
            row_drains[1][j].pass_last != row_drains[0][i].pass_last)
          continue;
        total = 0;
        for (int c = 0; c < C; c++) begin
          values[c] = (c < HC) ? row_drains[0][i+c].value : row_drains[1][j+c-HC].value;
          total += values[c];
        end
        matched = 0;
        foreach (row_checks[k]) begin
          if (row_checks[k].cycle >= row_drains[1][j+HC-1].cycle - 4 &&
              row_checks[k].cycle <= row_drains[1][j+HC-1].cycle + 20 &&
              row_checks[k].seq == row_drains[0][i].seq &&
              row_checks[k].pass_last == row_drains[0][i].pass_last &&
              CHK_W'(row_checks[k].value) == CHK_W'(total))
            matched = 1;
        end
        if (!matched) continue;
        known = 0;
        for (int b = 0; b + C <= expected.size(); b += C) begin
          bit same;
          same = seqs[b/C] == row_drains[0][i].seq && lasts[b/C] == row_drains[0][i].pass_last;
          for (int c = 0; c < C; c++) begin
            if (CELL_ACC_W'(expected[b+c]) != CELL_ACC_W'(values[c])) same = 0;
          end
          if (same) known = 1;
        end
        if (!known) begin
          $display("  row %0d: block of seq %0d at cycle %0d passes its check with wrong values",
                   watch_row, row_drains[0][i].seq, row_drains[0][i].cycle);
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // One tag upset in a stream of passes. The row under test may lose at most one drain
  // or check value, never gains one, and passes no block with wrong values.
  task automatic run_tag_upset(input bit check_cell, input int where, input tag_e tag);
    int row;
    int col;
    int upset_at;
    longint expected[$];
    bit [PASS_SEQ_W-1:0] seqs[$];
    bit lasts[$];
    int drains_expected;
    int drains_seen;
    int checks_expected;
    row = upset_row(where, check_cell);
    col = upset_col(where, check_cell);
    watch_row = row;
    // Rebuild the row's blocks in column order from the two halves
    for (int b = 0; b < exp_chk[row].size(); b++) begin
      for (int c = 0; c < C; c++) expected.push_back(exp_drain[row][c/HC][b*HC+c%HC].value);
    end
    foreach (exp_chk[row][i]) begin
      seqs.push_back(exp_chk[row][i].seq);
      lasts.push_back(exp_chk[row][i].pass_last);
    end
    drains_expected = 0;
    for (int h = 0; h < H; h++) drains_expected += exp_drain[row][h].size();
    checks_expected = exp_chk[row].size();
    for (int h = 0; h < H; h++) exp_drain[row][h].delete();
    exp_chk[row].delete();

    // Aim at a slot end as it reaches the cell, or anywhere in the stream
    upset_at = $urandom_range(R + C, stream.size());
    if ($urandom_range(1)) begin
      int ends[$];
      foreach (stream[i]) if (stream[i].last) ends.push_back(i);
      upset_at = ends[$urandom_range(ends.size() - 1)] + row + col + $urandom_range(0, 5);
    end
    fork
      run_stream(F_A_DATA, 0);
      begin
        repeat (upset_at) @(negedge clk);
        flip_tag(where, check_cell, tag, $urandom_range(2 * PASS_SEQ_W - 1));
      end
    join

    drains_seen = 0;
    for (int h = 0; h < H; h++) drains_seen += row_drains[h].size();
    if (drains_seen > drains_expected || drains_seen + 1 < drains_expected) begin
      $display("  row %0d: %0d drains, expected %0d or one fewer", row, drains_seen,
               drains_expected);
      mismatches++;
    end
    if (row_checks.size() > checks_expected || row_checks.size() + 1 < checks_expected) begin
      $display("  row %0d: %0d check values, expected %0d or one fewer", row, row_checks.size(),
               checks_expected);
      mismatches++;
    end
    mismatches += silent_blocks(expected, seqs, lasts);
  endtask

  task automatic finish_test(input string name, input bit expect_errors);
    int leftover;
    int error_total;
    leftover = 0;
    error_total = 0;
    for (int r = 0; r < R; r++) begin
      if (check_values) begin
        leftover += exp_chk[r].size();
        for (int h = 0; h < H; h++) leftover += exp_drain[r][h].size();
      end
    end
    for (int s = 0; s < SEQS; s++) error_total += errors_seen[s];
    if (leftover != 0) $display("  %0d expected values never drained", leftover);
    if (!expect_errors && error_total != 0) $display("  %0d parity errors reported", error_total);
    if (mismatches == 0 && leftover == 0 && (expect_errors || error_total == 0)) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s (%0d mismatches)", name, mismatches);
      failed++;
    end
  endtask

  initial begin
    int seq;
    passed = 0;
    failed = 0;
    cycle  = 0;
    fp_ok  = FP_ENABLE;
    $display("tb_array: %s build, %0d x %0d", BUILD_NAME, R, C);

    // Mixed formats back to back
    check_values = 1;
    reset_dut();
    seq = 0;
    for (int p = 0; p < 40; p++) begin
      fmt_in_e fmt;
      fmt = random_format();
      add_pass(fmt, $urandom_range(1, 3) == 1 ? $urandom_range(1, 40) : $urandom_range(1, K_STEP),
               PASS_SEQ_W'(seq), $urandom_range(1) ? 0 : 10);
      seq++;
    end
    run_stream(F_A_DATA, 0);
    finish_test("mixed_formats", 0);

    // Passes of exactly 32 slots and short passes padded to 32 cycles
    reset_dut();
    seq = 0;
    for (int p = 0; p < 24; p++) begin
      add_pass(p % 3 == 2 ? FMT_INT4 : FMT_INT8, (p % 3 == 1) ? $urandom_range(1, 31) : 32,
               PASS_SEQ_W'(seq), 0);
      seq++;
    end
    run_stream(F_A_DATA, 0);
    finish_test("int_32_cycle_passes", 0);

    // Every format on its own, K at block edges
    for (int f = 0; f < (fp_ok ? 4 : 2); f++) begin
      int k_values[9] = '{1, 2, 3, 31, 32, 33, 40, 64, 65};
      reset_dut();
      seq = 0;
      for (int i = 0; i < 9; i++) begin
        add_pass(fmt_in_e'(f), k_values[i], PASS_SEQ_W'(seq), 5);
        seq++;
      end
      add_pass(fmt_in_e'(f), K_STEP, PASS_SEQ_W'(seq), 0);
      run_stream(F_A_DATA, 0);
      finish_test($sformatf("format_%s", fmt_in_e'(f)), 0);
    end

    // MXFP4 at one K pair a cycle: every cell and the check column end a block every
    // 16 cycles, and on the server build cells c and c + 16 drain in the same cycle
    if (fp_ok) begin
      int k_values[10] = '{K_STEP, K_STEP, 16, 17, 31, 32, 33, 48, 64, K_STEP};
      reset_dut();
      seq = 0;
      for (int i = 0; i < 10; i++) begin
        add_pass(FMT_MXFP4, k_values[i], PASS_SEQ_W'(seq), 0);
        seq++;
      end
      run_stream(F_A_DATA, 0);
      if (cell_gap_min != 16 || chk_gap_min != 16) begin
        $display("  closest drains of a cell %0d cycles apart, of the check column %0d, expected 16",
                 cell_gap_min, chk_gap_min);
        mismatches++;
      end
      if (HC == 16 && cross_half_pairs == 0) begin
        $display("  cells c and c + %0d never drained in the same cycle", HC);
        mismatches++;
      end
      $display("  %0d cycles with drains of cells c and c + %0d together", cross_half_pairs, HC);
      finish_test("mxfp4_full_rate", 0);
    end

    // Ends of a cell every HALF_COLS cycles, the closest that a half tree takes, so that
    // cells c and c + HALF_COLS drain in the same cycle in every build
    reset_dut();
    tight_gap = HC;
    seq = 0;
    for (int p = 0; p < 24; p++) begin
      fmt_in_e fmt;
      fmt = (p % 8 == 7) ? random_format() : (p % 2 == 0) ? FMT_INT8 : FMT_INT4;
      add_pass(fmt, (p % 3 == 1) ? $urandom_range(1, HC) : (fmt == FMT_INT4) ? 2 * HC : HC,
               PASS_SEQ_W'(seq), 0);
      seq++;
    end
    run_stream(F_A_DATA, 0);
    if (cell_gap_min != HC || cross_half_pairs == 0) begin
      $display("  closest drains of a cell %0d cycles apart (expected %0d), %0d cycles with cells",
               cell_gap_min, HC, cross_half_pairs);
      $display("  c and c + %0d draining together (expected some)", HC);
      mismatches++;
    end
    $display("  %0d cycles with drains of cells c and c + %0d together", cross_half_pairs, HC);
    finish_test("half_row_cadence", 0);

    // Reset with sums in flight, then passes from the first cycle after it
    reset_dut();
    for (int p = 0; p < 6; p++)
    add_pass(random_format(), $urandom_range(1, K_STEP), PASS_SEQ_W'(p), 0);
    check_values = 0;
    fork
      run_stream(F_A_DATA, 0);
    join_none
    repeat ($urandom_range(R + C, 200)) @(negedge clk);
    disable fork;
    check_values = 1;
    reset_dut();
    seq = 0;
    for (int p = 0; p < 12; p++) begin
      add_pass(random_format(), $urandom_range(1, K_STEP), PASS_SEQ_W'(seq), 5);
      seq++;
    end
    run_stream(F_A_DATA, 0);
    finish_test("reset_in_traffic", 0);

    // Parity upsets, each reported with its pass_seq
    check_values = 0;
    for (int k = 0; k <= int'(F_CHK_A); k++) begin
      reset_dut();
      seq = 0;
      for (int p = 0; p < 16; p++) begin
        add_pass(random_format(), $urandom_range(16, 96), PASS_SEQ_W'(seq), 5);
        seq++;
      end
      run_stream(fault_e'(k), (k >= int'(F_CELL_A)) ? 1 : 4);
      finish_test($sformatf("parity_%s", fault_e'(k)), 1);
    end

    // Tag upsets in MAC and check cells, away from the parity reports
    check_values = 1;
    for (int k = 0; k < 2; k++) begin
      for (int u = 0; u < (k ? 2 : UPSET_CELLS) * 10; u++) begin
        tag_e tag;
        int where;
        tag = tag_e'(u % 5);
        where = (u / 5) % (k ? 2 : UPSET_CELLS);
        reset_dut();
        seq = 0;
        for (int p = 0; p < 8; p++) begin
          fmt_in_e fmt;
          fmt = (p % 2 == 0) ? FMT_INT8 : (p % 4 == 1 && fp_ok) ? FMT_MXFP4 : random_format();
          add_pass(fmt, $urandom_range(1, 3) == 1 ? 32 : $urandom_range(1, 96), PASS_SEQ_W'(seq),
                   $urandom_range(1) ? 0 : 5);
          seq++;
        end
        run_tag_upset(k == 1, where, tag);
        finish_test($sformatf("tag_upset_%s_r%0d_c%0d_%s", k ? "check" : "cell", upset_row(
                    where, k == 1), upset_col(where, k == 1), tag.name()), 0);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
