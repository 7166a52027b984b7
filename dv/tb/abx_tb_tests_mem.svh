// Memory model self tests, driven by the local manager

localparam longint unsigned MEM_TEST_BASE = 64'h0000_0040_0000_0000;

// Wait until the manager has nothing queued or outstanding
task automatic mem_wait_idle(longint unsigned timeout = 200_000);
  longint unsigned start = cycle;
  while (!u_mgr.idle()) begin
    @(posedge clk);
    if (cycle - start > timeout) begin
      abx_tb_report::error($sformatf("memory traffic not finished after %0d cycles", timeout));
      return;
    end
  end
  wait_cycles(4);
endtask

// Pick a burst that stays inside its 4 KiB page
function automatic void mem_pick_burst(longint unsigned region, int unsigned max_len,
                                       output longint unsigned addr, output int unsigned len);
  int unsigned beat_bytes = DATA_W / 8;
  int unsigned page_beats = 4096 / beat_bytes;
  int unsigned first = $urandom % page_beats;
  int unsigned room = page_beats - first;
  len  = $urandom % ((room < max_len ? room : max_len));
  addr = region + ($urandom % 64) * 4096 + first * beat_bytes;
endfunction

// Seed backdoor data into both the model and the manager's shadow
function automatic void mem_seed(longint unsigned base, int unsigned bytes);
  for (int unsigned i = 0; i < bytes; i++) begin
    bit [7:0] value = 8'($urandom);
    u_mem.store.write8(base + i, value);
    u_mgr.shadow.write8(base + i, value);
  end
endfunction

// Every byte the manager wrote must be in the model's store
function automatic void mem_compare_shadow();
  int unsigned mismatches = 0;
  foreach (u_mgr.shadow.pages[page]) begin
    for (int unsigned i = 0; i < 4096; i++) begin
      longint unsigned addr = (page << 12) + i;
      if (u_mem.store.read8(addr) != u_mgr.shadow.read8(addr) && mismatches++ < 4)
        abx_tb_report::error($sformatf(
                             "backdoor byte %h is %h, manager wrote %h",
                             addr,
                             u_mem.store.read8(
                                 addr
                             ),
                             u_mgr.shadow.read8(
                                 addr
                             )
                             ));
    end
  end
endfunction

// The model's own counts must agree with what the manager saw
function automatic void mem_cross_check();
  abx_tb_report::check(
      u_mem.stats.r_beats == u_mgr.seen_r_beats, $sformatf(
      "model sent %0d R beats, manager took %0d", u_mem.stats.r_beats, u_mgr.seen_r_beats));
  abx_tb_report::check(u_mem.stats.b_count == u_mgr.seen_b, $sformatf(
                       "model sent %0d B, manager took %0d", u_mem.stats.b_count, u_mgr.seen_b));
  abx_tb_report::check(u_mem.stats.read_reorders == u_mgr.seen_read_reorders, $sformatf(
                       "model counted %0d read reorders, manager saw %0d",
                       u_mem.stats.read_reorders,
                       u_mgr.seen_read_reorders
                       ));
  abx_tb_report::check(u_mem.stats.write_reorders == u_mgr.seen_write_reorders, $sformatf(
                       "model counted %0d write reorders, manager saw %0d",
                       u_mem.stats.write_reorders,
                       u_mgr.seen_write_reorders
                       ));
  abx_tb_report::check(u_mem.stats.interleaves == u_mgr.seen_interleaves, $sformatf(
                       "model counted %0d interleaves, manager saw %0d",
                       u_mem.stats.interleaves,
                       u_mgr.seen_interleaves
                       ));
  abx_tb_report::check(
      u_mem.stats.aw_stall_cycles == u_mgr.seen_aw_stalls &&
                       u_mem.stats.w_stall_cycles == u_mgr.seen_w_stalls &&
                       u_mem.stats.ar_stall_cycles == u_mgr.seen_ar_stalls,
      "model and manager disagree on ready stall cycles");
endfunction

function automatic void mem_report(string what);
  $display(
      "[%0t] %s: manager saw r-beats %0d b %0d reorders r %0d w %0d interleaves %0d stalls aw %0d w %0d ar %0d latency %0d..%0d",
      $time, what, u_mgr.seen_r_beats, u_mgr.seen_b, u_mgr.seen_read_reorders,
      u_mgr.seen_write_reorders, u_mgr.seen_interleaves, u_mgr.seen_aw_stalls, u_mgr.seen_w_stalls,
      u_mgr.seen_ar_stalls, u_mgr.seen_first_latency_min, u_mgr.seen_first_latency_max);
endfunction

// Queue random writes, wait, then read every one back
task automatic mem_write_read(int unsigned count, int unsigned max_len);
  longint unsigned addrs[$];
  int unsigned lens[$];
  int unsigned ids[$];
  for (int unsigned i = 0; i < count; i++) begin
    longint unsigned addr;
    int unsigned len;
    int unsigned id = $urandom % 16;
    mem_pick_burst(MEM_TEST_BASE, max_len, addr, len);
    u_mgr.write(id, addr, len, id % NUM_QUEUES);
    addrs.push_back(addr);
    lens.push_back(len);
    ids.push_back(id);
  end
  mem_wait_idle();
  foreach (addrs[i]) u_mgr.read(ids[i], addrs[i], lens[i], ids[i] % NUM_QUEUES);
  mem_wait_idle();
endtask

task automatic test_mem_rw_basic();
  u_mem.cfg.check_id_map = 0;
  mem_write_read(60, 16);
  mem_compare_shadow();
  mem_cross_check();
  mem_report("rw_basic");
  abx_tb_report::check(u_mgr.seen_b == 60, $sformatf("%0d of 60 writes answered", u_mgr.seen_b));
  abx_tb_report::check(u_mem.stats.r_bursts == 60, $sformatf(
                       "%0d of 60 reads answered", u_mem.stats.r_bursts));
  abx_tb_report::check(u_mem.log.writes.size() == 60 && u_mem.log.reads.size() == 60,
                       "memory log does not hold every burst");
endtask

task automatic test_mem_reorder();
  u_mem.cfg.check_id_map = 0;
  u_mem.cfg.read_latency_min = 1;
  u_mem.cfg.read_latency_max = 200;
  u_mem.cfg.write_latency_min = 1;
  u_mem.cfg.write_latency_max = 100;
  mem_seed(MEM_TEST_BASE, 64 * 4096);
  mem_write_read(100, 8);
  for (int unsigned i = 0; i < 300; i++) begin
    longint unsigned addr;
    int unsigned len;
    int unsigned id = $urandom % 16;
    mem_pick_burst(MEM_TEST_BASE, 8, addr, len);
    u_mgr.read(id, addr, len, id % NUM_QUEUES);
  end
  mem_wait_idle();
  mem_cross_check();
  mem_report("reorder");
  abx_tb_report::check(u_mgr.seen_read_reorders >= 40, $sformatf(
                       "only %0d of 400 reads overtook an older one", u_mgr.seen_read_reorders));
  abx_tb_report::check(u_mgr.seen_write_reorders >= 10, $sformatf(
                       "only %0d of 100 writes overtook an older one", u_mgr.seen_write_reorders));
endtask

task automatic test_mem_interleave();
  u_mem.cfg.check_id_map = 0;
  u_mem.cfg.interleave = 50;
  u_mem.cfg.read_latency_min = 4;
  u_mem.cfg.read_latency_max = 30;
  mem_seed(MEM_TEST_BASE, 64 * 4096);
  for (int unsigned i = 0; i < 200; i++) begin
    longint unsigned addr;
    int unsigned len;
    int unsigned id = $urandom % 16;
    mem_pick_burst(MEM_TEST_BASE, 16, addr, len);
    u_mgr.read(id, addr, len, id % NUM_QUEUES);
  end
  mem_wait_idle();
  mem_cross_check();
  mem_report("interleave");
  abx_tb_report::check(u_mgr.seen_interleaves >= 50, $sformatf(
                       "only %0d beat-level interleaves", u_mgr.seen_interleaves));
endtask

task automatic test_mem_backpressure();
  longint unsigned handshakes;
  u_mem.cfg.check_id_map = 0;
  u_mem.cfg.set_backpressure(10);
  u_mem.cfg.r_stall = 10;
  u_mem.cfg.b_stall = 10;
  u_mgr.rready_percent = 90;
  u_mgr.bready_percent = 90;
  mem_seed(MEM_TEST_BASE, 64 * 4096);
  mem_write_read(150, 16);
  mem_compare_shadow();
  mem_cross_check();
  mem_report("backpressure");

  // Ready low on about one cycle in ten of each address channel
  handshakes = u_mem.stats.ar_count;
  abx_tb_report::check(
      u_mgr.seen_ar_stalls * 100 >= handshakes * 4 && u_mgr.seen_ar_stalls * 100 <= handshakes * 25,
      $sformatf("AR stalled %0d times for %0d requests", u_mgr.seen_ar_stalls, handshakes));
  handshakes = u_mem.stats.aw_count;
  abx_tb_report::check(
      u_mgr.seen_aw_stalls * 100 >= handshakes * 4 && u_mgr.seen_aw_stalls * 100 <= handshakes * 25,
      $sformatf("AW stalled %0d times for %0d requests", u_mgr.seen_aw_stalls, handshakes));
  handshakes = u_mem.stats.w_beats;
  abx_tb_report::check(u_mgr.seen_w_stalls * 100 >= handshakes * 4, $sformatf(
                       "W stalled %0d times for %0d beats", u_mgr.seen_w_stalls, handshakes));
  abx_tb_report::check(
      u_mem.stats.r_withheld_cycles * 100 >= u_mem.stats.r_beats * 4, $sformatf(
      "R withheld %0d times for %0d beats", u_mem.stats.r_withheld_cycles, u_mem.stats.r_beats));
  abx_tb_report::check(
      u_mem.stats.b_withheld_cycles * 100 >= u_mem.stats.b_count * 4, $sformatf(
      "B withheld %0d times for %0d responses", u_mem.stats.b_withheld_cycles, u_mem.stats.b_count
      ));
endtask

task automatic test_mem_fixed_latency();
  u_mem.cfg.check_id_map = 0;
  u_mem.cfg.set_fixed_latency(250);
  mem_seed(MEM_TEST_BASE, 64 * 4096);
  for (int unsigned i = 0; i < 64; i++) begin
    longint unsigned addr;
    int unsigned len;
    int unsigned id = $urandom % 16;
    mem_pick_burst(MEM_TEST_BASE, 4, addr, len);
    u_mgr.read(id, addr, len, id % NUM_QUEUES);
  end
  mem_wait_idle();
  mem_cross_check();
  mem_report("fixed_latency");

  // One cycle for the registered R channel on top of the latency
  abx_tb_report::check(
      u_mgr.seen_first_latency_min == 251, $sformatf(
      "shortest AR to first R is %0d cycles, expected 251", u_mgr.seen_first_latency_min));
  abx_tb_report::check(u_mem.stats.max_reads_seen >= 32, $sformatf(
                       "only %0d reads were outstanding at once", u_mem.stats.max_reads_seen));
endtask

task automatic test_mem_errors();
  longint unsigned slv_read = MEM_TEST_BASE + 64'h10_0000;
  longint unsigned dec_write = MEM_TEST_BASE + 64'h20_0000;
  longint unsigned dec_both = MEM_TEST_BASE + 64'h30_0000;
  int unsigned beat_bytes = DATA_W / 8;
  longint unsigned want_slv_beats = 0;
  longint unsigned want_dec_beats = 0;
  longint unsigned want_dec_b = 0;
  longint unsigned want_ok_b = 0;
  bit [7:0] original[$];
  bit [7:0] changed[$];

  u_mem.cfg.check_id_map = 0;
  u_mem.cfg.add_error(slv_read, slv_read + 4095, ABX_AXI_SLVERR, 1, 0);
  u_mem.cfg.add_error(dec_write, dec_write + 4095, ABX_AXI_DECERR, 0, 1);
  u_mem.cfg.add_error(dec_both, dec_both + 4095, ABX_AXI_DECERR, 1, 1);
  mem_seed(slv_read, 4096);
  mem_seed(dec_write, 4096);
  mem_seed(dec_both, 4096);
  mem_seed(MEM_TEST_BASE, 4096);
  u_mem.store.read_bytes(dec_both, 4096, original);

  for (int unsigned i = 0; i < 40; i++) begin
    int unsigned kind = $urandom % 4;
    int unsigned len = $urandom % 4;
    longint unsigned offset = ($urandom % 8) * beat_bytes;
    int unsigned id = $urandom % 16;
    case (kind)
      0: begin
        u_mgr.read(id, slv_read + offset, len, 0, ABX_AXI_SLVERR);
        want_slv_beats += len + 1;
        u_mgr.write(id, slv_read + offset, len, 0, ABX_AXI_OKAY);
        want_ok_b++;
      end
      1: begin
        u_mgr.read(id, dec_write + offset, len, 0, ABX_AXI_OKAY);
        u_mgr.write(id, dec_write + 2048 + offset, len, 0, ABX_AXI_DECERR);
        want_dec_b++;
      end
      2: begin
        u_mgr.read(id, dec_both + offset, len, 0, ABX_AXI_DECERR);
        want_dec_beats += len + 1;
        u_mgr.write(id, dec_both + offset, len, 0, ABX_AXI_DECERR);
        want_dec_b++;
      end
      default: begin
        u_mgr.read(id, MEM_TEST_BASE + offset, len, 0, ABX_AXI_OKAY);
      end
    endcase
  end
  mem_wait_idle();
  mem_cross_check();
  mem_report("errors");

  abx_tb_report::check(
      u_mgr.seen_r_resp[ABX_AXI_SLVERR] == want_slv_beats, $sformatf(
      "%0d SLVERR read beats, expected %0d", u_mgr.seen_r_resp[ABX_AXI_SLVERR], want_slv_beats));
  abx_tb_report::check(
      u_mgr.seen_r_resp[ABX_AXI_DECERR] == want_dec_beats, $sformatf(
      "%0d DECERR read beats, expected %0d", u_mgr.seen_r_resp[ABX_AXI_DECERR], want_dec_beats));
  abx_tb_report::check(
      u_mgr.seen_b_resp[ABX_AXI_DECERR] == want_dec_b, $sformatf(
      "%0d DECERR writes, expected %0d", u_mgr.seen_b_resp[ABX_AXI_DECERR], want_dec_b));
  abx_tb_report::check(want_slv_beats > 0 && want_dec_beats > 0 && want_dec_b > 0,
                       "random draw injected no error of some kind");

  // A failed write leaves memory untouched
  u_mem.store.read_bytes(dec_both, 4096, changed);
  abx_tb_report::check(original == changed, "DECERR write changed memory");
  mem_compare_shadow();
endtask

task automatic test_mem_protocol();
  int unsigned beat_bytes = DATA_W / 8;
  longint unsigned base = MEM_TEST_BASE;
  expect_protocol_errors = 1;
  u_mem.cfg.check_id_map = 1;
  u_mem.cfg.num_queues   = NUM_QUEUES;
  mem_seed(base, 16 * 4096);

  // One of each rule break, among legal traffic
  u_mgr.read(0, base + 4096 - beat_bytes, 1, 0);
  u_mgr.read(1, base, 0, 1);
  u_mgr.override_last(0, 3'd2, ABX_AXI_INCR);
  u_mgr.write(2, base + 8192, 1, 2);
  u_mgr.override_last(1, 3'($clog2(beat_bytes)), 2'b00);
  u_mgr.write(3, base + 12288, 3, 3);
  u_mgr.corrupt_last_write(1, '1);
  u_mgr.write(0, base + 16384 + 4, 1, 0);
  u_mgr.corrupt_last_write(1, '1);
  u_mgr.write(NUM_QUEUES, base + 20480, 0, NUM_QUEUES == 8 ? 7 : 3);
  u_mgr.read(0, base + 24576, 0, 0);
  u_mgr.read(2, base + 24576, 0, 2);
  mem_wait_idle();

  // Too many reads at once behind a long latency
  u_mem.cfg.set_fixed_latency(300);
  u_mgr.max_reads = 100;
  for (int unsigned i = 0; i < 65; i++) u_mgr.read(i % NUM_QUEUES, base + 32768, 0, i % NUM_QUEUES);
  mem_wait_idle(20_000);
  mem_report("protocol");
  foreach (u_mem.stats.protocol_messages[i])
    $display("  flagged %s", u_mem.stats.protocol_messages[i]);

  abx_tb_report::check(u_mem.stats.protocol_count("4k") == 1, "4 KiB crossing not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("size") == 1, "narrow size not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("burst") == 1, "FIXED burst not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("wlast") == 1, "early WLAST not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("align") == 1,
                       "unaligned start address not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("strobe") == 1,
                       "strobe below the start address not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("id") == 1, "foreign ID not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_count("outstanding") == 1,
                       "65th outstanding read not flagged once");
  abx_tb_report::check(u_mem.stats.protocol_errors == 8, $sformatf(
                       "%0d protocol errors flagged, 8 injected", u_mem.stats.protocol_errors));
endtask

task automatic test_mem_reset();
  longint unsigned dropped_before;
  longint unsigned answered_before;
  u_mem.cfg.check_id_map = 0;
  u_mem.cfg.read_latency_min = 20;
  u_mem.cfg.read_latency_max = 200;
  mem_seed(MEM_TEST_BASE, 64 * 4096);
  for (int unsigned i = 0; i < 100; i++) begin
    longint unsigned addr;
    int unsigned len;
    int unsigned id = $urandom % 16;
    mem_pick_burst(MEM_TEST_BASE, 8, addr, len);
    u_mgr.read(id, addr, len, id % NUM_QUEUES);
    mem_pick_burst(MEM_TEST_BASE + 64'h100_0000, 8, addr, len);
    u_mgr.write(id, addr, len, id % NUM_QUEUES);
  end
  wait_cycles(150);

  // Reset the memory in mid-traffic, releasing it between clock edges
  @(negedge clk);
  mem_rst_n <= 1'b0;
  wait_cycles(3);
  @(negedge clk);
  mem_rst_n <= 1'b1;
  abx_tb_report::check(u_mem.stats.reset_dropped > 0, "reset dropped no transaction");
  abx_tb_report::check(u_mem.outstanding_reads() == 0 && u_mem.outstanding_writes() == 0,
                       "transactions survive the reset");
  dropped_before = u_mem.stats.reset_dropped;
  $display("[%0t] reset dropped %0d transactions", $time, dropped_before);

  // Traffic in the first cycle after reset works
  answered_before = u_mgr.seen_b;
  u_mgr.shadow.clear();
  u_mem.cfg.read_latency_min = 1;
  u_mem.cfg.read_latency_max = 40;
  for (int unsigned i = 0; i < 30; i++) begin
    longint unsigned addr;
    int unsigned len;
    int unsigned id = $urandom % 16;
    mem_pick_burst(MEM_TEST_BASE + 64'h200_0000, 8, addr, len);
    u_mgr.write(id, addr, len, id % NUM_QUEUES);
  end
  mem_wait_idle();
  abx_tb_report::check(u_mgr.seen_b - answered_before == 30, $sformatf(
                       "%0d of 30 writes after reset answered", u_mgr.seen_b - answered_before));
  mem_compare_shadow();
  abx_tb_report::check(u_mem.stats.reset_dropped == dropped_before, "more drops after reset");
endtask
