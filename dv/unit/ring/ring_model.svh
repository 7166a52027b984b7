// Host memory and the reference chain walk

// Outcome classes of one avail entry
localparam int OUT_OK = 0;
localparam int OUT_FAIL = 1;
localparam int OUT_QERR = 2;

typedef struct {
  int         outcome;
  int         qid;
  int         head;
  int         code;
  int         detail;
  longint     addr;
  bit         status_valid;
  longint     status_addr;
  int         dcount;
  longint     daddr[MAX_DBUFS];
  longint     dfirst[MAX_DBUFS];
  bit [511:0] cmd;
  int         ndesc;
  int         descs[16];
} expect_t;

// Sparse byte memory and the blocks that answer with an error
byte unsigned mem[longint];
bit err_block[longint];

function automatic byte unsigned mem_rd8(longint addr);
  return mem.exists(addr) ? mem[addr] : 8'h00;
endfunction

function automatic void mem_wr(longint addr, int bytes, bit [511:0] value);
  for (int b = 0; b < bytes; b++) begin
    mem[addr+b] = value[8*b+:8];
  end
endfunction

function automatic bit [511:0] mem_rd(longint addr, int bytes);
  bit [511:0] value = '0;
  for (int b = 0; b < bytes; b++) begin
    value[8*b+:8] = mem_rd8(addr + b);
  end
  return value;
endfunction

function automatic bit block_err(longint addr);
  return err_block.exists(addr >>> 6);
endfunction

// Descriptor fields
function automatic void desc_write(longint addr, longint buf_addr, int len, int flags, int next);
  bit [127:0] d;
  d[63:0] = buf_addr;
  d[95:64] = len;
  d[111:96] = flags;
  d[127:112] = next;
  mem_wr(addr, 16, 512'(d));
endfunction

// Command block check, written from the validity table
function automatic int cmd_detail(bit [511:0] cmd);
  int m = cmd[15:0];
  int n = cmd[31:16];
  int k = cmd[47:32];
  bit [15:0] fmt = cmd[63:48];
  longint lda = cmd[95:64];
  longint ldb = cmd[127:96];
  longint ldd = cmd[159:128];
  int in_fmt = fmt[1:0];
  bit trans_a = fmt[2];
  bit trans_b = fmt[3];
  int out_fmt = fmt[5:4];
  int act = fmt[7:6];
  bit fp = in_fmt == 2 || in_fmt == 3;
  bit four = in_fmt == 1 || in_fmt == 3;
  if (m == 0 || n == 0 || k == 0) return 1;
  if (fmt[15:11] != 0) return 2;
  if (fp && !FP_ENABLE) return 3;
  if (act == 3) return 4;
  if (out_fmt == 0 && (fp || fmt[8] || fmt[9] || act != 0)) return 5;
  if (trans_a ? lda < m : lda < k) return 6;
  if (trans_b ? ldb < k : ldb < n) return 7;
  if (ldd < n) return 8;
  if (four && (lda[0] || ldb[0])) return 9;
  return 0;
endfunction

function automatic void set_fail(ref expect_t e, input int code, input int detail,
                                 input longint addr);
  e.outcome = OUT_FAIL;
  e.code = code;
  e.detail = detail;
  e.addr = addr;
endfunction

// Reference chain walk, step by step
function automatic expect_t model_walk(int qid, int head, longint desc_base, int qsize);
  expect_t e;
  bit [127:0] d;
  longint base;
  longint taddr;
  int limit;
  longint bound;
  longint idx;
  bit indirect;
  int p;
  longint daddr_list[MAX_CHAIN];
  longint dlen_list[MAX_CHAIN];
  longint cmd_addr;
  longint cmd_len;
  longint last_len;
  longint last_addr;
  bit [511:0] cmd;
  int detail;
  longint width;
  longint pitch;
  longint first;
  int m;
  int oe;

  e.outcome = OUT_OK;
  e.qid = qid;
  e.head = head;
  e.code = 0;
  e.detail = 0;
  e.addr = 0;
  e.status_valid = 0;
  e.status_addr = 0;
  e.dcount = 0;
  e.cmd = '0;
  e.ndesc = 0;

  // Step 1 and 2: head index and head descriptor
  if (head >= qsize) begin
    set_fail(e, 'h10, 0, 0);
    return e;
  end
  if (block_err(desc_base + 16 * head)) begin
    e.outcome = OUT_QERR;
    e.addr = (desc_base + 16 * head) & ~longint'(63);
    return e;
  end
  d = mem_rd(desc_base + 16 * head, 16);
  indirect = d[98];
  if (indirect) begin
    if (d[96] || d[95:64] == 0 || d[67:64] != 0) begin
      set_fail(e, 'h12, 0, 0);
      return e;
    end
    taddr = d[63:0];
    bound = d[95:68];
    limit = bound < MAX_CHAIN ? int'(bound) : MAX_CHAIN;
    base  = taddr;
    idx   = 0;
  end else begin
    base  = desc_base;
    bound = qsize;
    limit = qsize < MAX_CHAIN ? qsize : MAX_CHAIN;
    idx   = head;
  end

  // Step 3: every chain position
  p = 1;
  forever begin
    longint eaddr = base + 16 * idx;
    if (indirect || p > 1) begin
      if (block_err(eaddr)) begin
        if (!indirect) begin
          e.outcome = OUT_QERR;
          e.addr = eaddr & ~longint'(63);
        end else begin
          set_fail(e, 'h05, 8, eaddr & ~longint'(63));
        end
        return e;
      end
      if (block_err(eaddr + 15)) begin
        set_fail(e, 'h05, 8, (eaddr + 15) & ~longint'(63));
        return e;
      end
      d = mem_rd(eaddr, 16);
    end
    if (d[98]) begin
      set_fail(e, 'h12, 0, 0);
      return e;
    end
    if ((p == 1) == d[97]) begin
      set_fail(e, 'h13, 0, 0);
      return e;
    end
    daddr_list[p-1] = d[63:0];
    dlen_list[p-1]  = d[95:64];
    if (!d[96]) begin
      break;
    end
    if (p == limit) begin
      set_fail(e, 'h11, 0, 0);
      return e;
    end
    if (longint'(d[127:112]) >= bound) begin
      set_fail(e, 'h10, 0, 0);
      return e;
    end
    idx = d[127:112];
    p++;
  end

  // Step 4: lengths and alignment
  if (p == 1) begin
    set_fail(e, 'h14, 0, 0);
    return e;
  end
  cmd_addr = daddr_list[0];
  cmd_len = dlen_list[0];
  last_addr = daddr_list[p-1];
  last_len = dlen_list[p-1];
  e.status_valid = last_len >= 16;
  e.status_addr = last_addr;
  e.dcount = p - 2;
  for (int j = 0; j < p - 2; j++) begin
    e.daddr[j] = daddr_list[j+1];
  end
  if (cmd_len != 64 || last_len < 16) begin
    set_fail(e, 'h14, 0, 0);
    return e;
  end
  if (cmd_addr[5:0] != 0) begin
    set_fail(e, 'h16, 0, cmd_addr);
    return e;
  end

  // Step 5: the command block
  if (block_err(cmd_addr)) begin
    set_fail(e, 'h05, 1, cmd_addr);
    return e;
  end
  cmd = mem_rd(cmd_addr, 64);
  e.cmd = cmd;
  detail = cmd_detail(cmd);
  if (detail != 0) begin
    set_fail(e, 'h17, detail, 0);
    return e;
  end

  // Step 6: whole rows of D
  m = cmd[15:0];
  oe = (cmd[53:52] == 1 || cmd[53:52] == 2) ? 1 : 4;
  width = longint'(cmd[31:16]) * oe;
  pitch = longint'(cmd[159:128]) * oe;
  first = 0;
  if (p == 2) begin
    set_fail(e, 'h15, 0, 0);
    return e;
  end
  for (int j = 0; j < p - 2; j++) begin
    if (dlen_list[j+1] < width) begin
      set_fail(e, 'h15, 0, 0);
      return e;
    end
    e.dfirst[j] = first;
    first += 1 + (dlen_list[j+1] - width) / pitch;
  end
  if (first < m) begin
    set_fail(e, 'h15, 0, 0);
    return e;
  end
  return e;
endfunction
