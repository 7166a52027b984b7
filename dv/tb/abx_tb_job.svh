// Command block, descriptors and jobs

class abx_cmd;
  int unsigned m = 1;
  int unsigned n = 1;
  int unsigned k = 1;
  int unsigned in_format = ABX_IN_INT8;
  int unsigned out_format = ABX_OUT_INT32;
  int unsigned activation = ABX_ACT_NONE;
  bit a_transposed;
  bit b_transposed;
  bit bias_enable;
  bit scale_enable;
  bit ordered;
  bit [4:0] reserved;
  int unsigned lda;
  int unsigned ldb;
  int unsigned ldd;
  int unsigned budget;
  longint unsigned a_addr;
  longint unsigned b_addr;
  longint unsigned bias_addr;
  longint unsigned scale_addr;
  bit [31:0] clamp_low;
  bit [31:0] clamp_high;

  function bit [15:0] format_word();
    bit [15:0] word = '0;
    word[1:0] = 2'(in_format);
    word[2] = a_transposed;
    word[3] = b_transposed;
    word[5:4] = 2'(out_format);
    word[7:6] = 2'(activation);
    word[8] = bias_enable;
    word[9] = scale_enable;
    word[10] = ordered;
    word[15:11] = reserved;
    return word;
  endfunction

  function void pack(ref bit [7:0] bytes[$]);
    bit [511:0] block = '0;
    block[15:0] = 16'(m);
    block[31:16] = 16'(n);
    block[47:32] = 16'(k);
    block[63:48] = format_word();
    block[95:64] = lda;
    block[127:96] = ldb;
    block[159:128] = ldd;
    block[191:160] = budget;
    block[255:192] = a_addr;
    block[319:256] = b_addr;
    block[383:320] = bias_addr;
    block[447:384] = scale_addr;
    block[479:448] = clamp_low;
    block[511:480] = clamp_high;
    bytes.delete();
    for (int i = 0; i < 64; i++) bytes.push_back(block[i*8+:8]);
  endfunction

  function int unsigned element_bits();
    return (in_format == ABX_IN_INT4 || in_format == ABX_IN_MXFP4) ? 4 : 8;
  endfunction

  function int unsigned out_bytes();
    return (out_format == ABX_OUT_INT32 || out_format == ABX_OUT_FP32) ? 4 : 1;
  endfunction

  // Stored rows of each operand in its own orientation
  function int unsigned a_rows();
    return a_transposed ? k : m;
  endfunction

  function int unsigned b_rows();
    return b_transposed ? n : k;
  endfunction

  function int unsigned a_row_extent();
    return a_transposed ? m : k;
  endfunction

  function int unsigned b_row_extent();
    return b_transposed ? k : n;
  endfunction

  // Bytes of an element matrix with rows of ld elements
  function longint unsigned matrix_bytes(int unsigned rows, int unsigned ld);
    return (longint'(rows) * ld * element_bits() + 7) / 8;
  endfunction

  function longint unsigned d_row_bytes();
    return longint'(n) * out_bytes();
  endfunction

  function longint unsigned d_stride();
    return longint'(ldd) * out_bytes();
  endfunction
endclass

class abx_desc;
  longint unsigned addr;
  int unsigned len;
  bit [15:0] flags;
  int next = -1;

  function new(longint unsigned addr = 0, int unsigned len = 0, bit [15:0] flags = 0);
    this.addr  = addr;
    this.len   = len;
    this.flags = flags;
  endfunction
endclass

// One range the model expects written, or leaves unspecified when data is empty
class abx_expect_write;
  longint unsigned addr;
  longint unsigned len;
  bit [7:0] data[$];

  function new(longint unsigned addr, longint unsigned len);
    this.addr = addr;
    this.len  = len;
  endfunction
endclass

class abx_job;
  static int unsigned next_uid;
  int unsigned uid;
  string name;

  // Placement in the queue
  int unsigned queue;
  int unsigned seq;
  bit [15:0] avail_index;
  int unsigned head;
  int unsigned desc_index[$];
  longint unsigned post_cycle;

  // Chain
  abx_cmd cmd;
  longint unsigned cmd_addr;
  bit indirect;
  longint unsigned table_addr;
  abx_desc chain[$];
  longint unsigned d_addr[$];
  longint unsigned d_len[$];
  int unsigned d_first_row[$];
  longint unsigned status_addr;
  int unsigned status_len = 16;
  bit [7:0] canary = 8'hA5;

  // Prediction
  bit predicted;
  string predict_note;
  int exp_code;
  bit exp_ring_fault;
  int unsigned exp_used_len;
  bit exp_status_valid;
  bit exp_status_write_failed;
  longint unsigned exp_status_addr;
  bit [7:0] exp_status[16];
  bit exp_status_known[16];
  longint unsigned exp_fault_burst;
  longint unsigned exp_fault_beat;
  abx_expect_write exp_writes[$];
  abx_expect_write exp_unspecified[$];

  // Outcome
  bit done;
  int unsigned used_id;
  int unsigned used_len;
  longint unsigned used_cycle;
  longint unsigned used_idx_cycle;
  bit [7:0] status[16];

  function new(string name = "job");
    uid = next_uid++;
    this.name = name;
    cmd = new();
  endfunction

  // Host address of D element row r
  function longint unsigned d_row_addr(int unsigned row);
    int unsigned part = 0;
    foreach (d_first_row[i]) if (row >= d_first_row[i]) part = i;
    return d_addr[part] + longint'(row - d_first_row[part]) * cmd.d_stride();
  endfunction

  function string describe();
    return $sformatf(
        "%s q%0d idx %0d head %0d %0dx%0dx%0d fmt %h",
        name,
        queue,
        avail_index,
        head,
        cmd.m,
        cmd.n,
        cmd.k,
        cmd.format_word()
    );
  endfunction
endclass
