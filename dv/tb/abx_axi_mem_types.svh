// AXI memory model configuration, statistics and logs

class abx_axi_err_range;
  longint unsigned low;
  longint unsigned high;
  bit [1:0] resp;
  bit on_read;
  bit on_write;

  function new(longint unsigned low, longint unsigned high, bit [1:0] resp, bit on_read,
               bit on_write);
    this.low = low;
    this.high = high;
    this.resp = resp;
    this.on_read = on_read;
    this.on_write = on_write;
  endfunction

  function bit hits(longint unsigned first, longint unsigned last);
    return first <= high && last >= low;
  endfunction
endclass

class abx_axi_mem_cfg;
  // Read latency from AR handshake to first eligible beat
  int unsigned read_latency_min = 2;
  int unsigned read_latency_max = 40;

  // Write latency from last W beat to B eligible
  int unsigned write_latency_min = 1;
  int unsigned write_latency_max = 20;

  // Ready backpressure, percent of cycles low
  int unsigned aw_backpressure = 0;
  int unsigned w_backpressure = 0;
  int unsigned ar_backpressure = 0;

  // Response valid stalls, percent of cycles withheld
  int unsigned r_stall = 0;
  int unsigned b_stall = 0;

  // Chance in percent to switch ID between beats of an unfinished burst
  int unsigned interleave = 0;

  // With reorder clear, responses leave in request order across IDs
  bit reorder = 1;

  abx_axi_err_range errors[$];

  // Extra read latency by ID, for slow or dead reads of one queue; needs reorder set
  int unsigned id_read_delay[int unsigned];

  // Extra write response latency by ID; needs reorder set
  int unsigned id_write_delay[int unsigned];

  // Manager rule checks
  int unsigned num_queues = 8;
  int unsigned max_reads = 64;
  int unsigned max_writes = 32;
  bit check_attributes = 1;
  bit check_alignment = 1;
  bit check_id_map = 1;
  int unsigned early_w_limit = 64;

  function void set_fixed_latency(int unsigned read_latency);
    read_latency_min = read_latency;
    read_latency_max = read_latency;
  endfunction

  function void set_backpressure(int unsigned percent);
    aw_backpressure = percent;
    w_backpressure  = percent;
    ar_backpressure = percent;
  endfunction

  function void add_error(longint unsigned low, longint unsigned high, bit [1:0] resp,
                          bit on_read = 1, bit on_write = 1);
    abx_axi_err_range range = new(low, high, resp, on_read, on_write);
    errors.push_back(range);
  endfunction

  function bit [1:0] error_resp(longint unsigned first, longint unsigned last, bit is_write);
    foreach (errors[i]) begin
      if (errors[i].hits(first, last) && (is_write ? errors[i].on_write : errors[i].on_read))
        return errors[i].resp;
    end
    return ABX_AXI_OKAY;
  endfunction

  // Set a typical stress profile for top-level tests
  function void stress(int unsigned percent = 10);
    read_latency_min  = 1;
    read_latency_max  = 120;
    write_latency_min = 1;
    write_latency_max = 60;
    set_backpressure(percent);
    r_stall = percent;
    b_stall = percent;
    interleave = 30;
  endfunction
endclass

class abx_axi_wlog;
  int unsigned seq;
  int unsigned id;
  int unsigned user;
  longint unsigned addr;
  int unsigned len;
  int unsigned beat_bytes;
  longint unsigned aw_cycle;
  longint unsigned w_first_cycle;
  longint unsigned w_last_cycle;
  longint unsigned b_cycle;
  bit aw_done;
  bit w_started;
  bit w_done;
  bit b_done;
  bit dropped;
  bit [1:0] resp;
  bit [ABX_MAX_STRB_W-1:0] strb[$];
  bit [ABX_MAX_DATA_W-1:0] data[$];
  longint unsigned due;
  longint unsigned first_byte = '1;
  longint unsigned last_byte = 0;

  function longint unsigned beat_addr(int unsigned beat);
    return (addr & ~longint'(beat_bytes - 1)) + longint'(beat) * beat_bytes;
  endfunction

  // Earliest cycle at which the manager showed this write on the bus
  function longint unsigned issue_cycle();
    if (w_started && (!aw_done || w_first_cycle < aw_cycle)) return w_first_cycle;
    return aw_cycle;
  endfunction

  function bit touches(longint unsigned low, longint unsigned high);
    if (!w_started || last_byte < low || first_byte > high) return 0;
    foreach (strb[b]) begin
      longint unsigned base = beat_addr(b);
      for (int unsigned i = 0; i < beat_bytes; i++) begin
        if (strb[b][i] && base + i >= low && base + i <= high) return 1;
      end
    end
    return 0;
  endfunction

  function bit covers(longint unsigned low, longint unsigned high);
    for (longint unsigned a = low; a <= high; a++) begin
      if (!touches(a, a)) return 0;
    end
    return 1;
  endfunction
endclass

class abx_axi_rlog;
  int unsigned seq;
  int unsigned id;
  int unsigned user;
  longint unsigned addr;
  int unsigned len;
  int unsigned beat_bytes;
  longint unsigned ar_cycle;
  longint unsigned first_r_cycle;
  longint unsigned last_r_cycle;
  bit started;
  bit done;
  bit dropped;
  bit [1:0] resp;
  int unsigned beat;
  longint unsigned due;
  bit [1:0] beat_resp[$];

  function longint unsigned first_byte();
    return addr;
  endfunction

  function longint unsigned last_byte();
    return (addr & ~longint'(beat_bytes - 1)) + longint'(len + 1) * beat_bytes - 1;
  endfunction
endclass

// Value seen at a watched 16-bit location
class abx_axi_watch;
  longint unsigned addr;
  bit [15:0] value;
  bit is_write;
  longint unsigned cycle;
  abx_axi_rlog read;
  abx_axi_wlog write;
endclass

class abx_axi_mem_stats;
  longint unsigned cycle;

  // Traffic
  longint unsigned ar_count;
  longint unsigned aw_count;
  longint unsigned r_beats;
  longint unsigned w_beats;
  longint unsigned r_bursts;
  longint unsigned b_count;
  longint unsigned r_resp_count[4];
  longint unsigned b_resp_count[4];

  // Stress actually applied
  longint unsigned aw_stall_cycles;
  longint unsigned w_stall_cycles;
  longint unsigned ar_stall_cycles;
  longint unsigned r_withheld_cycles;
  longint unsigned b_withheld_cycles;
  longint unsigned read_reorders;
  longint unsigned write_reorders;
  longint unsigned interleaves;
  longint unsigned reset_dropped;
  int unsigned max_reads_seen;
  int unsigned max_writes_seen;

  // Manager rule violations
  int unsigned protocol_errors;
  int unsigned protocol_by_kind[string];
  string protocol_messages[$];

  function void protocol(string kind, string message);
    protocol_errors++;
    if (protocol_by_kind.exists(kind)) protocol_by_kind[kind]++;
    else protocol_by_kind[kind] = 1;
    if (protocol_messages.size() < 20) protocol_messages.push_back({kind, ": ", message});
  endfunction

  function int unsigned protocol_count(string kind);
    return protocol_by_kind.exists(kind) ? protocol_by_kind[kind] : 0;
  endfunction

  function string summary();
    return $sformatf(
        {
          "ar %0d aw %0d r-beats %0d w-beats %0d b %0d | r-err slv %0d dec %0d ",
          "b-err slv %0d dec %0d | stalls aw %0d w %0d ar %0d r %0d b %0d | ",
          "reorders r %0d w %0d interleaves %0d | peak rd %0d wr %0d | ",
          "protocol %0d"
        },
        ar_count,
        aw_count,
        r_beats,
        w_beats,
        b_count,
        r_resp_count[2],
        r_resp_count[3],
        b_resp_count[2],
        b_resp_count[3],
        aw_stall_cycles,
        w_stall_cycles,
        ar_stall_cycles,
        r_withheld_cycles,
        b_withheld_cycles,
        read_reorders,
        write_reorders,
        interleaves,
        max_reads_seen,
        max_writes_seen,
        protocol_errors
    );
  endfunction
endclass

class abx_axi_mem_log;
  abx_axi_wlog writes[$];
  abx_axi_rlog reads[$];
  abx_axi_watch watches[$];
  bit watch_addr[longint unsigned];

  function void watch(longint unsigned addr);
    watch_addr[addr] = 1;
  endfunction

  function void clear();
    writes.delete();
    reads.delete();
    watches.delete();
  endfunction
endclass
