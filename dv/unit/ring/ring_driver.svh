// Driver: ring setup, chain building and notification

// Job kinds the driver can build
localparam int K_DIRECT = 0;
localparam int K_INDIRECT = 1;
localparam int K_MULTI_D = 2;
localparam int K_HEAD_RANGE = 3;
localparam int K_IND_NEXT = 4;
localparam int K_IND_LEN0 = 5;
localparam int K_IND_LEN_ODD = 6;
localparam int K_IND_NESTED = 7;
localparam int K_IND_MID = 8;
localparam int K_DIR_WRITE_P1 = 9;
localparam int K_DIR_READ_P2 = 10;
localparam int K_LEN11 = 11;
localparam int K_LOOP = 12;
localparam int K_NEXT_RANGE = 13;
localparam int K_IND_NEXT_RANGE = 14;
localparam int K_SHORT_ONE = 15;
localparam int K_SHORT_CMD = 16;
localparam int K_SHORT_STATUS = 17;
localparam int K_ALIGN = 18;
localparam int K_CMD_ERR = 19;
localparam int K_IND_ERR = 20;
localparam int K_INVALID = 21;
localparam int K_DBUF_NONE = 22;
localparam int K_DBUF_SHORT = 23;
localparam int K_DBUF_FEW = 24;
localparam int K_DESC_ERR = 25;
localparam int K_IND_BIG = 26;
localparam int K_IND_LOOP = 27;
localparam int K_STATUS_LAST = 28;
localparam int K_KINDS = 29;

localparam int F_NEXT = 1;
localparam int F_WRITE = 2;
localparam int F_INDIRECT = 4;

// Set a queue up on fresh rings and enable it
task automatic queue_init(int q, int size_log2, int avail_offset);
  desc_base[q] = 64'h1_0000_0000 + longint'(q) * 64'h100_0000;
  avail_base[q] = desc_base[q] + 64'h8_0000 + longint'(avail_offset & ~1);
  used_base[q] = desc_base[q] + 64'hC_0000;
  data_base[q] = desc_base[q] + 64'h10_0000;
  qsize[q] = 1 << size_log2;
  mem_wr(avail_base[q], 4, '0);
  mem_wr(used_base[q], 4, '0);
  for (int i = 0; i < qsize[q]; i++) begin
    mem_wr(avail_base[q] + 4 + 2 * i, 2, 512'(16'hDEAD));
    desc_write(desc_base[q] + 16 * i, 64'hBAD0_0000, 0, 0, 0);
  end
  free_desc[q].delete();
  desc_owner[q].delete();
  for (int i = 0; i < qsize[q]; i++) free_desc[q].push_back(i);
  free_desc[q].shuffle();
  avail_shadow[q] = 0;
  accepted[q] = 0;
  returned[q] = 0;
  submitted[q] = 0;
  pending[q] = 0;
  posted[q].delete();
  records[q].delete();
  disp_order[q].delete();
  q_faulted[q] = 0;
  exp_qerr_code[q] = 0;
  qerr_seen[q] = 0;
  @(posedge clk);
  q_cfg[q].desc_addr <= desc_base[q];
  q_cfg[q].avail_addr <= avail_base[q];
  q_cfg[q].used_addr <= used_base[q];
  q_cfg[q].size_log2 <= 4'(size_log2);
  q_cfg[q].enable <= 1'b1;
  q_accept_en[q] <= 1'b1;
  db_req[q] = 1;
endtask

// A 4 KiB data slot per job for its command block and table
function automatic longint data_alloc(int q);
  data_slot[q] = (data_slot[q] + 1) % 512;
  return data_base[q] + longint'(data_slot[q]) * 4096;
endfunction

// A valid command block with small sizes
function automatic bit [511:0] random_cmd(int big_m);
  bit [511:0] c = '0;
  int m = big_m ? 65535 : 1 + $urandom_range(pct(20) ? 3000 : 40);
  int n = 1 + $urandom_range(pct(20) ? 500 : 40);
  int k = 1 + $urandom_range(pct(20) ? 65534 : 100);
  int in_fmt = FP_ENABLE ? $urandom_range(3) : $urandom_range(1);
  bit fp = in_fmt >= 2;
  bit four = in_fmt == 1 || in_fmt == 3;
  bit trans_a = $urandom_range(1);
  bit trans_b = $urandom_range(1);
  int out_fmt;
  int act;
  bit bias;
  bit scale;
  longint lda;
  longint ldb;
  longint ldd;
  if (!fp && pct(30)) begin
    out_fmt = 0;
    act = 0;
    bias = 0;
    scale = 0;
  end else begin
    out_fmt = 1 + $urandom_range(2);
    act = $urandom_range(2);
    bias = $urandom_range(1);
    scale = $urandom_range(1);
  end
  lda = (trans_a ? m : k) + $urandom_range(pct(50) ? 0 : 64);
  ldb = (trans_b ? k : n) + $urandom_range(pct(50) ? 0 : 64);
  ldd = n + $urandom_range(pct(50) ? 0 : 100);
  if (four) begin
    lda += lda % 2;
    ldb += ldb % 2;
  end
  c[15:0] = m;
  c[31:16] = n;
  c[47:32] = k;
  c[49:48] = in_fmt;
  c[50] = trans_a;
  c[51] = trans_b;
  c[53:52] = out_fmt;
  c[55:54] = act;
  c[56] = bias;
  c[57] = scale;
  c[58] = $urandom_range(1);
  c[95:64] = lda;
  c[127:96] = ldb;
  c[159:128] = ldd;
  c[191:160] = $urandom();
  for (int i = 192; i < 512; i += 32) c[i+:32] = $urandom();
  return c;
endfunction

// Break one field so that the given check is the lowest to fail
function automatic bit [511:0] invalid_cmd(int detail);
  bit [511:0] c = random_cmd(0);
  case (detail)
    1: c[16*$urandom_range(2)+:16] = 0;
    2: c[59+$urandom_range(4)] = 1'b1;
    3: begin
      c[49:48] = 2 + $urandom_range(1);
      c[53:52] = 3;
    end
    4: c[55:54] = 3;
    5: begin
      c[49:48] = 0;
      c[53:52] = 0;
      c[56] = 1'b1;
    end
    6: c[95:64] = (c[50] ? c[15:0] : c[47:32]) - 1;
    7: c[127:96] = (c[51] ? c[47:32] : c[31:16]) - 1;
    8: c[159:128] = c[31:16] - 1;
    default: begin
      c[49:48]  = 1;
      c[53:52]  = 1 + $urandom_range(2);
      c[95:64]  = c[95:64] | 1;
      c[127:96] = c[127:96] & ~32'd1;
      c[95:64]  = c[95:64] < (c[50] ? c[15:0] : c[47:32]) ? c[95:64] + 2 : c[95:64];
      if (c[127:96] < (c[51] ? c[47:32] : c[31:16])) c[127:96] = c[127:96] + 2;
    end
  endcase
  return c;
endfunction

// Chain under construction
longint ch_addr[16];
longint ch_len[16];
int ch_flags[16];
int ch_next[16];
int ch_n;

function automatic void ch_push(longint addr, longint len, int flags);
  ch_addr[ch_n]  = addr;
  ch_len[ch_n]   = len;
  ch_flags[ch_n] = flags;
  ch_next[ch_n]  = -1;
  ch_n++;
endfunction

// Command, D descriptors holding the given rows, and a status buffer
function automatic void ch_valid(bit [511:0] cmd, longint cmd_addr, int nd, int big);
  int m = cmd[15:0];
  int oe = (cmd[53:52] == 1 || cmd[53:52] == 2) ? 1 : 4;
  longint width = longint'(cmd[31:16]) * oe;
  longint pitch = longint'(cmd[159:128]) * oe;
  int left = m;
  ch_n = 0;
  ch_push(cmd_addr, 64, 0);
  for (int j = 0; j < nd; j++) begin
    int rows = (j == nd - 1) ? left : 1 + $urandom_range(left > nd ? left / nd : 0);
    longint len;
    if (rows < 1) rows = 1;
    left -= rows;
    if (left < 0) left = 0;
    len = width + longint'(rows - 1) * pitch;
    if (pct(50)) len += $urandom_range(int'(pitch - 1));
    if (big && j == nd - 1) len = 64'hFFFF_FFF0;
    ch_push(64'h7000_0000_0000 + longint'($urandom()) * 256, len, F_WRITE);
  end
  ch_push(64'h7100_0000_0000 + longint'($urandom()) * 64 + $urandom_range(7), 16 + $urandom_range(
          pct(50) ? 0 : 100), F_WRITE);
endfunction

// Take a free descriptor, which must belong to no other job
function automatic int take_desc(int q, int id);
  int d;
  if (free_desc[q].size() == 0) begin
    error($sformatf("q%0d has no free descriptor", q));
    return 0;
  end
  d = free_desc[q].pop_front();
  if (desc_owner[q].exists(d)) error($sformatf("q%0d descriptor %0d taken twice", q, d));
  desc_owner[q][d] = id;
  jobs[id].descs[jobs[id].ndesc] = d;
  jobs[id].ndesc = jobs[id].ndesc + 1;
  return d;
endfunction

// Write the chain into the descriptor table, or into an indirect table
function automatic int ch_write(int q, int id, bit indirect, longint table_addr, int extra,
                                bit head_write);
  int head;
  int idx[16];
  int pos[16];
  int total = ch_n + extra;
  for (int i = 0; i < ch_n; i++) begin
    if (ch_flags[i] & F_NEXT) continue;
    if (i < ch_n - 1) ch_flags[i] |= F_NEXT;
  end
  if (!indirect) begin
    for (int i = 0; i < ch_n; i++) begin
      idx[i] = take_desc(q, id);
    end
    for (int i = 0; i < ch_n; i++) begin
      int next = ch_next[i] >= 0 ? ch_next[i] : (i < ch_n - 1 ? idx[i+1] : 0);
      if (ch_next[i] < -1) next = idx[-ch_next[i]-2];
      desc_write(desc_base[q] + 16 * idx[i], ch_addr[i], int'(ch_len[i]), ch_flags[i], next);
    end
    head = idx[0];
  end else begin
    // Entry 0 first, the rest of the table in shuffled order
    int slots[$];
    for (int i = 1; i < total; i++) slots.push_back(i);
    slots.shuffle();
    pos[0] = 0;
    for (int i = 1; i < ch_n; i++) pos[i] = slots[i-1];
    for (int i = 0; i < total; i++) begin
      desc_write(table_addr + 16 * i, 64'hBAD1_0000, 0, F_WRITE, 0);
    end
    for (int i = 0; i < ch_n; i++) begin
      int next = ch_next[i] >= 0 ? ch_next[i] : (i < ch_n - 1 ? pos[i+1] : 0);
      if (ch_next[i] < -1) next = pos[-ch_next[i]-2];
      desc_write(table_addr + 16 * pos[i], ch_addr[i], int'(ch_len[i]), ch_flags[i], next);
    end
    head = take_desc(q, id);
    desc_write(desc_base[q] + 16 * head, table_addr, 16 * total,
               F_INDIRECT | (head_write ? F_WRITE : 0), 0);
  end
  return head;
endfunction

// Descriptors a job of this kind needs from the queue's table
function automatic int kind_descs(int kind);
  case (kind)
    K_HEAD_RANGE: return 0;
    K_INDIRECT, K_IND_NEXT, K_IND_LEN0, K_IND_LEN_ODD, K_IND_NESTED, K_IND_NEXT_RANGE,
      K_IND_ERR, K_IND_BIG, K_IND_LOOP:
    return 1;
    K_LEN11: return 11;
    default: return 10;
  endcase
endfunction

function automatic bit job_fits(int q, int kind);
  int need = kind_descs(kind) < qsize[q] ? kind_descs(kind) : qsize[q];
  return submitted[q] + pending[q] - returned[q] < qsize[q] && free_desc[q].size() >= need;
endfunction

// Build one job of a kind and compute what the walk must give
task automatic build_job(int q, int kind, output int id);
  while (!job_fits(q, kind)) @(posedge clk);
  id = make_job(q, kind);
endtask

function automatic int make_job(int q, int kind);
  int id;
  bit [511:0] cmd;
  longint slot;
  longint cmd_addr;
  longint table_addr;
  int head;
  int nd;
  bit indirect = 0;
  int extra = 0;
  bit head_write = 0;

  pending[q]++;

  id = next_job++;
  jobs[id].ndesc = 0;
  slot = data_alloc(q);
  cmd_addr = slot;
  table_addr = slot + 256 + $urandom_range(63);
  cmd = random_cmd(0);
  nd = 1 + $urandom_range(pct(50) ? 0 : 2);
  if (nd + 2 > qsize[q]) nd = qsize[q] > 2 ? qsize[q] - 2 : 1;
  mem_wr(cmd_addr, 64, cmd);
  ch_valid(cmd, cmd_addr, nd, 0);

  case (kind)
    K_DIRECT: ;
    K_INDIRECT: begin
      indirect = 1;
      extra = $urandom_range(3);
      head_write = $urandom_range(1);
    end
    K_MULTI_D: begin
      int big = pct(30);
      nd = 2 + $urandom_range(MAX_DBUFS - 2);
      if (big) cmd[15:0] = 16'hFFFF;
      mem_wr(cmd_addr, 64, cmd);
      ch_valid(cmd, cmd_addr, nd, big);
      indirect = qsize[q] < nd + 2 || pct(50);
      extra = $urandom_range(2);
    end
    K_HEAD_RANGE: ;
    K_IND_NEXT, K_IND_LEN0, K_IND_LEN_ODD: indirect = 1;
    K_IND_NESTED: begin
      indirect = 1;
      ch_flags[$urandom_range(ch_n-1)] |= F_INDIRECT;
    end
    K_IND_MID: ch_flags[1+$urandom_range(ch_n-2)] |= F_INDIRECT;
    K_DIR_WRITE_P1: begin
      ch_flags[0] |= F_WRITE;
      indirect = pct(30);
    end
    K_DIR_READ_P2: begin
      ch_flags[1+$urandom_range(ch_n-2)] &= ~F_WRITE;
      indirect = pct(30);
    end
    K_LEN11: begin
      ch_n = 0;
      ch_push(cmd_addr, 64, 0);
      for (int j = 0; j < 10; j++) ch_push(64'h7200_0000_0000 + 64 * j, 4096, F_WRITE);
      indirect = qsize[q] < 11 || pct(50);
    end
    K_LOOP, K_IND_LOOP: begin
      // The last descriptor points back to the second one
      int len = (kind == K_LOOP && qsize[q] < 4) ? qsize[q] : 4;
      indirect = kind == K_IND_LOOP;
      ch_n = 0;
      ch_push(cmd_addr, 64, 0);
      for (int j = 1; j < len; j++) ch_push(64'h7300_0000_0000 + 64 * j, 4096, F_WRITE);
      if (len == 1) begin
        ch_flags[0] |= F_NEXT;
        ch_next[0] = -2;
      end else begin
        ch_flags[len-1] |= F_NEXT;
        ch_next[len-1] = -3;
      end
    end
    K_NEXT_RANGE: begin
      int at = $urandom_range(ch_n - 2);
      ch_flags[at] |= F_NEXT;
      ch_next[at] = pct(30) ? qsize[q] : qsize[q] + $urandom_range(65535 - qsize[q]);
    end
    K_IND_NEXT_RANGE: begin
      int at = $urandom_range(ch_n - 2);
      indirect = 1;
      extra = $urandom_range(2);
      ch_flags[at] |= F_NEXT;
      ch_next[at] = ch_n + extra + (pct(30) ? 0 : $urandom_range(20));
    end
    K_SHORT_ONE: begin
      ch_n = 1;
      indirect = pct(30);
    end
    K_SHORT_CMD: begin
      ch_len[0] = pct(50) ? 32 : 128;
      indirect  = pct(30);
    end
    K_SHORT_STATUS: begin
      ch_len[ch_n-1] = $urandom_range(15);
      indirect = pct(30);
    end
    K_ALIGN: begin
      cmd_addr = slot + 64 * $urandom_range(2) + 1 + $urandom_range(62);
      mem_wr(cmd_addr, 64, cmd);
      ch_addr[0] = cmd_addr;
      indirect   = pct(30);
    end
    K_CMD_ERR: begin
      err_block[cmd_addr>>>6] = 1;
      indirect = pct(30);
    end
    K_IND_ERR: begin
      indirect = 1;
      extra = $urandom_range(2);
    end
    K_INVALID: begin
      int detail = 1 + $urandom_range(8);
      if (detail == 3 && FP_ENABLE) detail = 4;
      cmd = invalid_cmd(detail);
      mem_wr(cmd_addr, 64, cmd);
      ch_valid(random_cmd(0), cmd_addr, nd, 0);
      indirect = pct(30);
    end
    K_DBUF_NONE: begin
      ch_addr[1] = ch_addr[ch_n-1];
      ch_len[1] = ch_len[ch_n-1];
      ch_n = 2;
      indirect = pct(30);
    end
    K_DBUF_SHORT: begin
      int oe = (cmd[53:52] == 1 || cmd[53:52] == 2) ? 1 : 4;
      ch_len[1+$urandom_range(ch_n-3)] = longint'(cmd[31:16]) * oe - 1;
      indirect = pct(30);
    end
    K_DBUF_FEW: begin
      int oe = (cmd[53:52] == 1 || cmd[53:52] == 2) ? 1 : 4;
      if (cmd[15:0] < 2) begin
        cmd[15:0] = 2;
        mem_wr(cmd_addr, 64, cmd);
      end
      ch_n = 0;
      ch_push(cmd_addr, 64, 0);
      ch_push(64'h7400_0000_0000,
              longint'(cmd[31:16]) * oe + longint'(cmd[15:0] - 2) * longint'(cmd[159:128]) * oe,
              F_WRITE);
      ch_push(64'h7500_0000_0000, 16, F_WRITE);
      indirect = pct(30);
    end
    K_DESC_ERR: ;
    K_IND_BIG: begin
      indirect = 1;
      extra = 0;
    end
    K_STATUS_LAST: begin
      // Ten descriptors, the last one the status buffer
      ch_n = 0;
      cmd[15:0] = 8;
      mem_wr(cmd_addr, 64, cmd);
      ch_valid(cmd, cmd_addr, MAX_DBUFS, 0);
      indirect = qsize[q] < MAX_CHAIN || pct(50);
    end
    default: ;
  endcase

  // Fall back to a table when the queue is too small for a direct chain
  if (!indirect && ch_n > free_desc[q].size()) indirect = 1;

  if (kind == K_HEAD_RANGE) begin
    head = pct(30) ? qsize[q] : qsize[q] + $urandom_range(65535 - qsize[q]);
  end else begin
    head = ch_write(q, id, indirect, table_addr, extra, head_write);
  end

  // Head descriptor faults that the table write cannot express
  case (kind)
    K_IND_NEXT: desc_write(desc_base[q] + 16 * head, table_addr, 16 * ch_n, F_INDIRECT | F_NEXT, 0);
    K_IND_LEN0: desc_write(desc_base[q] + 16 * head, table_addr, 0, F_INDIRECT, 0);
    K_IND_LEN_ODD:
    desc_write(desc_base[q] + 16 * head, table_addr, 16 * ch_n + 1 + $urandom_range(14), F_INDIRECT,
               0);
    K_IND_BIG: desc_write(desc_base[q] + 16 * head, table_addr, 32'hFFFF_FFF0, F_INDIRECT, 0);
    K_IND_ERR: begin
      longint entry = table_addr + 16 * $urandom_range(ch_n - 1);
      err_block[(pct(50)?entry : entry+15)>>>6] = 1;
    end
    K_DESC_ERR: begin
      if (ch_n > 1 && jobs[id].ndesc > 1) begin
        err_block[(desc_base[q]+16*jobs[id].descs[1+$urandom_range(ch_n-2)])>>>6] = 1;
      end else begin
        err_block[(desc_base[q]+16*head)>>>6] = 1;
      end
    end
    default: ;
  endcase

  begin
    expect_t e = model_walk(q, head, desc_base[q], qsize[q]);
    e.ndesc  = jobs[id].ndesc;
    e.descs  = jobs[id].descs;
    jobs[id] = e;
    if (e.outcome == OUT_QERR) begin
      exp_qerr_code[q] = LOG_RING_READ_ERROR;
      exp_qerr_addr[q] = e.addr;
    end
    kind_count[kind]++;
    if (e.outcome == OUT_FAIL) code_count[e.code]++;
    if (e.outcome == OUT_FAIL && e.code == 'h17) detail_count[e.detail]++;
  end
  return id;
endfunction

// Make a batch of jobs available, entries before the index
function automatic void publish(int q, int ids[$]);
  foreach (ids[i]) begin
    mem_wr(avail_base[q] + 4 + 2 * ((avail_shadow[q] + i) % qsize[q]), 2, 512'(jobs[ids[i]].head));
    posted[q].push_back(ids[i]);
  end
  avail_shadow[q] = (avail_shadow[q] + ids.size()) & 16'hFFFF;
  submitted[q] += ids.size();
  pending[q] -= ids.size();
  mem_wr(avail_base[q] + 2, 2, 512'(avail_shadow[q]));
  notify(q);
endfunction

// Ring always, only when the engine has not suppressed notifications, or never
function automatic void notify(int q);
  byte unsigned flags = mem_rd8(used_base[q]);
  if (notify_mode[q] == 2) begin
    return;
  end else if (notify_mode[q] == 0 || flags[0] == 1'b0) begin
    db_req[q] = 1;
  end else begin
    skipped_rings++;
  end
endfunction

// Wait until every published entry is accepted and returned
task automatic wait_quiet(longint timeout);
  longint start = cycle;
  bit quiet = 0;
  while (!quiet) begin
    @(posedge clk);
    quiet = reads.size() == 0;
    for (int q = 0; q < NQ; q++) begin
      if (posted[q].size() != 0 || records[q].size() != 0 || (q_cfg[q].enable && !q_idle[q]) ||
            nn_pend[q].size() != 0 || db_req[q] || q_doorbell[q]) begin
        quiet = 0;
      end
    end
    for (int c = 0; c < NC; c++) begin
      if (ctx_phase[c] != PH_FREE || ctx_busy[c]) quiet = 0;
    end
    if (cycle - start > timeout) begin
      for (int q = 0; q < NQ; q++) begin
        if (posted[q].size() != 0 || records[q].size() != 0 || !q_idle[q]) begin
          error($sformatf(
                "q%0d stuck: %0d not accepted, %0d not returned, idle %0d",
                q,
                posted[q].size(),
                records[q].size(),
                q_idle[q]
                ));
        end
      end
      error("timed out waiting for the queues to drain");
      return;
    end
  end
  // An idle queue has cleared NO_NOTIFY and consumed everything
  for (int q = 0; q < NQ; q++) begin
    if (q_cfg[q].enable && q_accept_en[q] && !q_faulted[q]) begin
      if (mem_rd8(used_base[q]) != 0) error($sformatf("q%0d idles with NO_NOTIFY set", q));
      if (int'(q_last_avail[q]) != avail_shadow[q]) begin
        error($sformatf("q%0d LAST_AVAIL %0d, avail.idx %0d", q, q_last_avail[q], avail_shadow[q]));
      end
    end
  end
endtask

// Queue reset as abx_ras runs it: stop, abort, drain, clear
task automatic queue_reset(int q);
  bit done = 0;
  @(posedge clk);
  q_stop[q] <= 1'b1;
  q_accept_en[q] <= 1'b0;
  while (!done) begin
    @(posedge clk);
    for (int c = 0; c < NC; c++) begin
      if (ctx_phase[c] != PH_FREE && ctx_phase[c] != PH_ABORT && jobs.exists(
              ctx_job[c]
          ) && jobs[ctx_job[c]].qid == q && !ctx_release[c]) begin
        abort_ctx(c);
      end
    end
    done = !queue_reads(q) && q_idle[q] && records[q].size() == 0;
    for (int c = 0; c < NC; c++) begin
      if (ctx_busy[c] && job[c].qid == qid_t'(q)) done = 0;
    end
  end
  clear_req[q] = 1;
  q_cfg[q].enable <= 1'b0;
  @(posedge clk);
  @(posedge clk);
  q_stop[q] <= 1'b0;
  posted[q].delete();
  disp_order[q].delete();
  @(posedge clk);
endtask

function automatic void abort_ctx(int c);
  int q = jobs[ctx_job[c]].qid;
  ctx_abort[c] <= 1'b1;
  ctx_phase[c] = PH_ABORT;
  abort_cycle[c] = cycle;
  ctx_due[c] = cycle + 1 + $urandom_range(20);
  foreach (disp_order[q][i]) begin
    if (disp_order[q][i] == c) begin
      disp_order[q].delete(i);
      break;
    end
  end
endfunction
