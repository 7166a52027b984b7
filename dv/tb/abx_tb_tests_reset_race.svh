// Queue reset races with a ring fault and with STATUS read-back

// One STATUS read of the fast reader, by the cycle of its AR handshake
typedef struct {
  longint unsigned ar_at;
  bit [31:0] data;
} race_read_t;

// Fast reader state, shared with the process that drives the writes
bit race_reader_stop;
race_read_t race_reads[$];

// Wait until the memory port has been quiet for a number of cycles
task automatic race_wait_quiet(int unsigned quiet_cycles, longint unsigned timeout = 50_000);
  longint unsigned start = cycle;
  longint unsigned quiet_since = cycle;
  longint unsigned requests = u_mem.stats.ar_count + u_mem.stats.aw_count;
  while (cycle - quiet_since < quiet_cycles) begin
    @(posedge clk);
    if (u_mem.outstanding_reads() != 0 || u_mem.outstanding_writes() != 0 ||
        u_mem.stats.ar_count + u_mem.stats.aw_count != requests) begin
      requests = u_mem.stats.ar_count + u_mem.stats.aw_count;
      quiet_since = cycle;
    end
    if (cycle - start > timeout) begin
      abx_tb_report::error($sformatf("memory port not quiet after %0d cycles, %s", timeout,
                                     mem_state()));
      return;
    end
  end
endtask

// Read a register back to back until told to stop, each read's data with its AR cycle
task automatic race_status_reader(bit [15:0] addr);
  virtual abx_axil_if vif = axil.vif;
  longint unsigned ar_cycles[$];
  bit ar_on = 1;
  race_reads.delete();
  vif.araddr  <= addr;
  vif.arprot  <= 3'b000;
  vif.arvalid <= 1'b1;
  vif.rready  <= 1'b1;
  while (ar_on || ar_cycles.size() != 0) begin
    @(posedge clk);
    if (vif.arvalid && vif.arready) begin
      ar_cycles.push_back(cycle);
      if (race_reader_stop) begin
        vif.arvalid <= 1'b0;
        ar_on = 0;
      end
    end
    if (vif.rvalid && vif.rready) begin
      race_read_t read;
      read.ar_at = ar_cycles.pop_front();
      read.data  = vif.rdata;
      race_reads.push_back(read);
    end
  end
  vif.rready <= 1'b0;
endtask

// Two register writes, the second one's W presented to take effect gap cycles after the
// first write took effect, and the cycles in which both took effect
task automatic race_write_pair(bit [15:0] addr_first, bit [31:0] data_first,
                               bit [15:0] addr_second, bit [31:0] data_second, int gap,
                               output longint unsigned first_at,
                               output longint unsigned second_at);
  virtual abx_axil_if vif = axil.vif;
  longint unsigned aw_at[2];
  longint unsigned w_at[2];
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned b_count = 0;
  bit second_w_on = 0;
  longint unsigned start = cycle;
  first_at  = 0;
  second_at = 0;
  vif.awaddr  <= addr_first;
  vif.awprot  <= 3'b000;
  vif.awvalid <= 1'b1;
  vif.wdata   <= data_first;
  vif.wstrb   <= 4'hF;
  vif.wvalid  <= 1'b1;
  vif.bready  <= 1'b1;
  while (b_count < 2 && cycle - start < 2000) begin
    @(posedge clk);
    if (vif.awvalid && vif.awready) begin
      aw_at[aw_count] = cycle;
      aw_count++;
      if (aw_count == 1) vif.awaddr <= addr_second;
      else vif.awvalid <= 1'b0;
    end
    if (vif.wvalid && vif.wready) begin
      w_at[w_count] = cycle;
      w_count++;
      vif.wvalid <= 1'b0;
    end
    if (vif.bvalid && vif.bready) begin
      b_count++;
      abx_tb_report::check(vif.bresp == ABX_AXI_OKAY, $sformatf(
                           "register write %0d of a pair answered %0d", b_count, vif.bresp));
    end

    // Raise the second W for the cycle the gap asks for
    if (aw_count >= 1 && w_count == 1 && !second_w_on) begin
      first_at = aw_at[0] > w_at[0] ? aw_at[0] : w_at[0];
      if (longint'(cycle) + 1 >= longint'(first_at) + gap) begin
        vif.wdata  <= data_second;
        vif.wvalid <= 1'b1;
        second_w_on = 1;
      end
    end
  end
  vif.bready <= 1'b0;
  if (b_count < 2) begin
    abx_tb_report::error("register write pair not answered");
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    return;
  end
  second_at = aw_at[1] > w_at[1] ? aw_at[1] : w_at[1];
endtask

// Set queue 0 up on fresh rings with avail.idx in the given beat of a 64-byte block
task automatic race_setup_queue(int unsigned beat);
  abx_ring_drv ring = rings[0];
  longint unsigned block;
  if (monitor != null) monitor.update();
  ring.place(16);
  block = u_mem.store.alloc(192, 64);
  ring.geom.avail_base = block + longint'(beat) * BEAT_BYTES;
  u_mem.store.write16(ring.geom.avail_base, 16'h0000);
  u_mem.store.write16(ring.geom.avail_idx_addr(), 16'h0000);
  for (int unsigned i = 0; i < 16; i++) u_mem.store.write16(ring.geom.avail_slot_addr(i), 16'hFFFF);
  ring.posted = 0;
  ring.completed = 0;
  ring.finished.delete();
  scoreboard.queue_setup(ring.geom);
  monitor.queue_setup(ring.geom);
  qwrite(0, ABX_Q_DESC_LO, ring.geom.desc_base[31:0]);
  qwrite(0, ABX_Q_DESC_HI, ring.geom.desc_base[63:32]);
  qwrite(0, ABX_Q_AVAIL_LO, ring.geom.avail_base[31:0]);
  qwrite(0, ABX_Q_AVAIL_HI, ring.geom.avail_base[63:32]);
  qwrite(0, ABX_Q_USED_LO, ring.geom.used_base[31:0]);
  qwrite(0, ABX_Q_USED_HI, ring.geom.used_base[63:32]);
  qwrite(0, ABX_Q_SIZE, 16);
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
endtask

// Clear a reset queue's rings in memory as a driver does, and enable it again on them
task automatic race_reenable_queue();
  abx_ring_drv ring = rings[0];
  monitor.update();
  u_mem.store.write16(ring.geom.avail_idx_addr(), 0);
  u_mem.store.write16(ring.geom.used_flags_addr(), 0);
  u_mem.store.write16(ring.geom.used_idx_addr(), 0);
  ring.avail_idx = 0;
  ring.used_seen = 0;
  ring.posted = 0;
  ring.completed = 0;
  ring.pending.delete();
  ring.finished.delete();
  foreach (ring.desc_busy[i]) ring.desc_busy[i] = 0;
  ring.desc_free = ring.geom.size;
  scoreboard.queue_setup(ring.geom);
  monitor.queue_setup(ring.geom);
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
endtask

// Queue 0 idle, its avail.idx read answered SLVERR, and CTRL.RESET aimed to take effect aim
// cycles after the read's last R handshake. The used.flags write of the doorbell is answered
// b_aim cycles after that R handshake. Returns both offsets measured at the ports, the second
// one -100 when no used.flags write was seen.
// With whole set, every beat of the read fails, otherwise only the one of avail.idx.
task automatic race_ring_fault_round(int unsigned round, bit whole, int aim, int b_aim,
                                     output int offset, output int b_offset);
  virtual abx_axil_if vif = axil.vif;
  abx_ring_drv ring = rings[0];
  longint unsigned idx_addr = ring.geom.avail_idx_addr();
  longint unsigned block = idx_addr & ~longint'(63);
  abx_axi_rlog fault_read = null;
  abx_axi_wlog flag_write = null;
  log_entry_t entries[$];
  int unsigned from;
  int unsigned checked_before;
  longint unsigned start;
  longint unsigned release_at;
  longint unsigned b_release_at;
  int unsigned write_from;
  longint unsigned w_cycle;
  longint unsigned aw_at = 0;
  longint unsigned w_at = 0;
  longint unsigned r_error_at = 0;
  longint unsigned r_at = 0;
  longint unsigned b_at = 0;
  longint unsigned b_cycles[$];
  int unsigned flag_rank = 0;
  longint unsigned reset_at;
  bit aw_done = 0;
  bit w_done = 0;
  bit b_done = 0;
  bit r_done = 0;
  bit w_on = 0;
  bit b_released = 0;
  bit [31:0] value;
  int found;
  offset = -1000;
  b_offset = -1000;

  // Fault the avail.idx read and hold its response and the used.flags write's back
  race_wait_quiet(100);
  if (whole) u_mem.cfg.add_error(block, block + 63, ABX_AXI_SLVERR, 1, 0);
  else u_mem.cfg.add_error(idx_addr, idx_addr + 1, ABX_AXI_SLVERR, 1, 0);
  u_mem.cfg.id_read_delay[0] = 1_000_000;
  u_mem.cfg.write_latency_min = 1_000_000;
  u_mem.cfg.write_latency_max = 1_000_000;
  from = u_mem.log.reads.size();
  write_from = u_mem.log.writes.size();
  qwrite(0, ABX_Q_DOORBELL, 1);
  start = cycle;
  while (fault_read == null && cycle - start < 5000) begin
    @(posedge clk);
    if (dut_bvalid && dut_bready && mem_bid == 0) b_cycles.push_back(cycle);
    for (int unsigned i = from; i < u_mem.log.reads.size(); i++)
    if (u_mem.log.reads[i].id == 0 && u_mem.log.reads[i].first_byte() <= idx_addr &&
        u_mem.log.reads[i].last_byte() >= idx_addr + 1)
      fault_read = u_mem.log.reads[i];
  end
  if (fault_read == null) begin
    abx_tb_report::error($sformatf("round %0d: no avail.idx read after the doorbell", round));
    return;
  end
  start = cycle;
  while (flag_write == null && cycle - start < 40) begin
    @(posedge clk);
    for (int unsigned i = write_from; i < u_mem.log.writes.size(); i++)
    if (u_mem.log.writes[i].id == 0 && u_mem.log.writes[i].w_done &&
        u_mem.log.writes[i].touches(ring.geom.used_flags_addr(), ring.geom.used_flags_addr()))
      flag_write = u_mem.log.writes[i];
  end
  u_mem.cfg.write_latency_min = 1;
  u_mem.cfg.write_latency_max = 20;

  // Rank the used.flags write among the queue's writes, whose B responses keep their order
  if (flag_write != null)
    for (int unsigned i = write_from; i < u_mem.log.writes.size(); i++)
    if (u_mem.log.writes[i].id == 0 && u_mem.log.writes[i].seq < flag_write.seq) flag_rank++;

  // Present the reset's AW at once, release the read, and raise W for the aimed cycle. Stay
  // until the used.flags write has its B too, because answering it after the loop would move
  // a late aim to the end of the loop.
  axil.lock();
  vif.awaddr  <= qaddr(0, ABX_Q_CTRL);
  vif.awprot  <= 3'b000;
  vif.awvalid <= 1'b1;
  vif.wdata   <= 32'(ABX_Q_CTRL_RESET);
  vif.wstrb   <= 4'hF;
  vif.bready  <= 1'b1;
  release_at = cycle + 10;
  w_cycle = longint'(release_at + 2 + fault_read.len) + aim;
  b_release_at = longint'(release_at + fault_read.len) + b_aim;
  start = cycle;
  while (!(aw_done && w_done && b_done && r_done && (flag_write == null || flag_write.b_done)) &&
         cycle - start < 3000) begin
    @(posedge clk);
    if (vif.awvalid && vif.awready) begin
      aw_done = 1;
      aw_at = cycle;
      vif.awvalid <= 1'b0;
    end
    if (vif.wvalid && vif.wready) begin
      w_done = 1;
      w_at = cycle;
      vif.wvalid <= 1'b0;
    end
    if (vif.bvalid && vif.bready) begin
      b_done = 1;
      vif.bready <= 1'b0;
    end
    if (dut_bvalid && dut_bready && mem_bid == 0) b_cycles.push_back(cycle);
    if (dut_rvalid && dut_rready && mem_rid == 0) begin
      if (mem_rresp != ABX_AXI_OKAY) r_error_at = cycle;
      r_done = mem_rlast;
      r_at = cycle;
    end
    if (cycle == release_at) begin
      fault_read.due = u_mem.stats.cycle;
      u_mem.cfg.id_read_delay.delete();
    end
    if (flag_write != null && !b_released && cycle >= b_release_at) begin
      flag_write.due = u_mem.stats.cycle;
      b_released = 1;
    end
    if (!w_on && longint'(cycle) + 1 >= longint'(w_cycle)) begin
      vif.wvalid <= 1'b1;
      w_on = 1;
    end
  end
  axil.busy = 0;
  // Let the used.flags write answer if it has not yet
  if (flag_write != null && !flag_write.b_done) begin
    flag_write.due = u_mem.stats.cycle;
    start = cycle;
    while (!flag_write.b_done && cycle - start < 100) begin
      @(posedge clk);
      if (dut_bvalid && dut_bready && mem_bid == 0) b_cycles.push_back(cycle);
    end
  end
  if (!(aw_done && w_done && b_done && r_done) || r_error_at == 0) begin
    abx_tb_report::error($sformatf(
                         "round %0d: AW %0d W %0d B %0d R %0d SLVERR at %0d after %0d cycles",
                         round, aw_done, w_done, b_done, r_done, r_error_at, cycle - start));
    return;
  end
  reset_at = aw_at > w_at ? aw_at : w_at;
  offset = int'(longint'(reset_at) - longint'(r_at));
  if (flag_write != null && flag_write.b_done && b_cycles.size() > flag_rank)
    b_at = b_cycles[flag_rank];
  if (flag_write != null && b_at == 0) begin
    abx_tb_report::error($sformatf("round %0d: used.flags write %h not answered at the ports",
                                   round, flag_write.addr));
    return;
  end
  b_offset = flag_write == null ? -100 : int'(longint'(b_at) - longint'(r_at));
  $display("[%0t] round %0d: avail.idx read %h of %0d beats, SLVERR at cycle %0d, last R at %0d, CTRL.RESET took effect at %0d, offset %0d (aimed %0d), used.flags B at offset %0d (aimed %0d)",
           $time, round, fault_read.addr, fault_read.len + 1, r_error_at, r_at, reset_at, offset,
           aim, b_offset, b_aim);

  // The reset ends with exactly the reset-done STATUS
  wait_qstatus(0, 32'(ABX_Q_STATUS_RESET_DONE), 32'(ABX_Q_STATUS_RESET_DONE), "reset done",
               value, 50_000);
  abx_tb_report::check(value == 32'(ABX_Q_STATUS_RESET_DONE), $sformatf(
                       "round %0d, offset %0d: first STATUS with RESET_DONE is %h", round,
                       offset, value));
  qread(0, ABX_Q_STATUS, value);
  abx_tb_report::check(value == 32'(ABX_Q_STATUS_RESET_DONE), $sformatf(
                       "round %0d, offset %0d: STATUS %h after RESET_DONE", round, offset, value));

  // A response 8 or more cycles before the reset puts the queue into needs-reset
  qread(0, ABX_Q_IRQ_STATUS, value);
  if (offset >= 8)
    abx_tb_report::check((value & 32'(ABX_Q_IRQ_STATUS_ERROR)) != 0, $sformatf(
                         "round %0d, offset %0d: IRQ_STATUS %h, no needs-reset", round, offset,
                         value));
  qwrite(0, ABX_Q_IRQ_ACK, ABX_Q_IRQ_ACK_ERROR | (value & 32'(ABX_Q_IRQ_STATUS_PENDING_MASK)));

  // At most one RING_READ_ERROR entry, and one when the reset came 8 or more cycles later
  read_error_log(entries);
  found = 0;
  foreach (entries[i]) begin
    if (entries[i].code == ABX_LOG_RING_READ_ERROR && entries[i].queue == 0) begin
      found++;
      abx_tb_report::check(entries[i].addr == fault_read.addr, $sformatf(
                           "round %0d: RING_READ_ERROR address %h, the burst address is %h",
                           round, entries[i].addr, fault_read.addr));
    end else
      abx_tb_report::error($sformatf("round %0d, offset %0d: unexpected log entry%s", round,
                                     offset, log_text(entries)));
  end
  abx_tb_report::check(found <= 1 && (offset < 8 || found == 1), $sformatf(
                       "round %0d, offset %0d: %0d RING_READ_ERROR entries, log holds%s", round,
                       offset, found, log_text(entries)));
  $display("[%0t] round %0d: %0d ring read error entries logged, IRQ_STATUS %h", $time, round,
           found, value);

  // The queue runs a job on the same rings, cleared and enabled again
  u_mem.cfg.errors.delete();
  race_reenable_queue();
  checked_before = scoreboard.checked;
  post_and_ring(0, gemm_job($sformatf("ring_fault_race_%0d", round), 1 + $urandom % 8,
                            1 + $urandom % 8, 1 + $urandom % 16));
  ring.drain(200_000);
  abx_tb_report::check(scoreboard.checked == checked_before + 1, $sformatf(
                       "round %0d: the job after the reset was not checked", round));
endtask

// A queue reset that meets a ring fault in flight, swept over the offset from the error
// response to the reset and over the answer of the used.flags write, with avail.idx in each
// beat of its block and with the whole block failing
task automatic test_top_queue_reset_ring_fault_race();
  int unsigned beats = 64 / BEAT_BYTES;
  int unsigned last_offset = 14;
  int unsigned round = 0;
  int b_offsets[$] = '{-6, 0, 2, 5};
  int aim_fix = 0;
  int b_fix[int];
  bit [31:0] value;
  build_env();
  dut_memory();
  void'($value$plusargs("LAST_OFFSET=%d", last_offset));
  if (beats == 0) beats = 1;
  for (int unsigned shape = 0; shape < beats + (beats > 1 ? 1 : 0); shape++) begin
    bit whole = shape == beats;
    int unsigned beat = whole ? 0 : shape;
    bit hit[int];
    bit b_hit[int];
    bit both_hit[int];
    string hits = "";
    string b_hits = "";
    string errors_on = "that beat";
    string block_note = "";
    if (whole) begin
      errors_on  = "every beat";
      block_note = ", whole block failing";
    end

    // Fresh rings on a disabled queue
    if (shape != 0) begin
      qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
      wait_qstatus(0, 32'(ABX_Q_STATUS_RESET_DONE), 32'(ABX_Q_STATUS_RESET_DONE), "reset done",
                   value, 50_000);
    end
    race_setup_queue(beat);
    $display("[%0t] avail.idx at %h, beat %0d of its block, SLVERR on %s", $time,
             rings[0].geom.avail_idx_addr(), beat, errors_on);

    // Sweep the offsets, aiming again when the port answers a cycle early or late. Each
    // reset offset must meet the used.flags B at its aimed offset in one round.
    foreach (b_offsets[bi]) begin
      int b_aim = b_offsets[bi];
      hit.delete();
      b_hit.delete();
      both_hit.delete();
      hits = "";
      b_hits = "";
      if (!b_fix.exists(b_aim)) b_fix[b_aim] = 0;
      for (int n = 0; n <= int'(last_offset); n++) begin
        for (int attempt = 0; attempt < 4 && !both_hit.exists(n); attempt++) begin
          int offset;
          int b_offset;
          race_ring_fault_round(round, whole, n + aim_fix, b_aim + b_fix[b_aim], offset,
                                b_offset);
          round++;
          if (offset == -1000 || abx_tb_report::errors != 0) return;
          hit[offset] = 1;
          aim_fix += n - offset;
          if (b_offset != -100) begin
            b_hit[b_offset] = 1;
            b_fix[b_aim] += b_aim - b_offset;
            if (b_offset == b_aim) both_hit[offset] = 1;
          end
        end
        abx_tb_report::check(hit.exists(n), $sformatf("offset %0d never reached at the ports", n));
        abx_tb_report::check(both_hit.exists(n), $sformatf(
                             "offset %0d with the used.flags B at offset %0d never reached at the ports, avail.idx in beat %0d%s",
                             n, b_aim, beat, block_note));
      end
      foreach (hit[offset]) hits = {hits, $sformatf(" %0d", offset)};
      foreach (b_hit[offset]) b_hits = {b_hits, $sformatf(" %0d", offset)};
      $display("[%0t] avail.idx in beat %0d%s, used.flags B aimed %0d: reset offsets reached:%s",
               $time, beat, block_note, b_aim, hits);
      $display("[%0t] avail.idx in beat %0d%s, used.flags B aimed %0d: B offsets reached:%s",
               $time, beat, block_note, b_aim, b_hits);
    end
  end
  finish_rings(200_000);
endtask

// One round: write_first, then CTRL.RESET gap cycles later, with STATUS read back to back.
// Every read that shows RESET_DONE after the reset took effect must read exactly RESET_DONE.
task automatic race_status_round(string what, int unsigned round, bit [15:0] addr_first,
                                 bit [31:0] data_first, int aim, output int offset);
  longint unsigned first_at;
  longint unsigned reset_at;
  longint unsigned start;
  longint unsigned first_done = 0;
  int unsigned done_reads = 0;
  int unsigned period_reads = 0;
  bit [31:0] first_value = 0;
  offset = -1000;
  axil.lock();
  race_reader_stop = 0;
  fork
    race_status_reader(qaddr(0, ABX_Q_STATUS));
    begin
      race_write_pair(addr_first, data_first, qaddr(0, ABX_Q_CTRL), 32'(ABX_Q_CTRL_RESET), aim,
                      first_at, reset_at);

      // Read on until RESET_DONE has shown in eight reads after the reset
      start = cycle;
      while (reset_at != 0 && done_reads < 8 && cycle - start < 20_000) begin
        @(posedge clk);
        done_reads = 0;
        foreach (race_reads[i])
        if (race_reads[i].ar_at > reset_at && race_reads[i].data[4]) done_reads++;
      end
      race_reader_stop = 1;
    end
  join
  axil.busy = 0;
  if (reset_at == 0) return;
  offset = int'(reset_at - first_at);
  abx_tb_report::check(done_reads >= 8, $sformatf(
                       "%s round %0d: RESET_DONE not shown within 20,000 cycles of the reset",
                       what, round));

  // Check every read after the reset took effect
  foreach (race_reads[i]) begin
    race_read_t read = race_reads[i];
    if (read.ar_at <= reset_at) continue;
    period_reads++;
    if (!read.data[4]) continue;
    if (first_done == 0) begin
      first_done  = read.ar_at;
      first_value = read.data;
    end
    abx_tb_report::check(read.data == 32'(ABX_Q_STATUS_RESET_DONE), $sformatf(
                         "%s round %0d, reset %0d cycles after the first write: STATUS read at cycle %0d (%0d after the reset) is %h",
                         what, round, offset, read.ar_at, read.ar_at - reset_at, read.data));
  end
  $display("[%0t] %s round %0d: reset %0d cycles after the first write (aimed %0d), RESET_DONE first read %0d cycles after it as %h, %0d reads in %0d cycles",
           $time, what, round, offset, aim, first_done - reset_at, first_value, period_reads,
           race_reads.size() == 0 ? 0 : race_reads[race_reads.size()-1].ar_at - reset_at);
endtask

// Check that the log holds exactly one entry of a code for queue 0, and empty it
task automatic race_expect_one_log(string what, int unsigned round, bit [7:0] code,
                                   bit [15:0] head, bit check_head);
  log_entry_t entries[$];
  read_error_log(entries);
  if (entries.size() != 1 || entries[0].code != code || entries[0].queue != 0 ||
      entries[0].addr != 0 || (check_head && entries[0].head != head))
    abx_tb_report::error($sformatf("%s round %0d: log holds%s, expected one code %h entry", what,
                                   round, log_text(entries), code));
endtask

// RESET_DONE read back after a failed enable and after a refused ring register write
task automatic test_top_reset_done_status_clear();
  int unsigned first_gap = 2;
  int unsigned last_gap = 62;
  int unsigned step = 1;
  int unsigned round = 0;
  bit [31:0] value;
  build_env();
  dut_memory();
  void'($value$plusargs("GAP_STEP=%d", step));
  if (step == 0) step = 1;

  for (int variant = 0; variant < 2; variant++) begin
    string what = "ENABLE_FAILED";
    bit [15:0] addr_first = qaddr(0, ABX_Q_CTRL);
    bit [31:0] data_first = 32'(ABX_Q_CTRL_ENABLE);
    bit [7:0] code = 8'(ABX_LOG_ENABLE_FAILED);
    int aim_fix = 0;
    bit hit[int];
    string hits = "";
    if (variant == 1) begin
      what = "REG_LOCKED";
      addr_first = qaddr(0, ABX_Q_SIZE);
      data_first = 32'd8;
      code = 8'(ABX_LOG_REG_LOCKED);
    end

    // Show the state the reset starts from: a failed enable, or a locked write on a running queue
    if (variant == 0) begin
      rings[0].setup(16, 0);
      qwrite(0, ABX_Q_SIZE, 3);
    end else resetup(0, 16);
    race_wait_quiet(100);
    axil.write32(addr_first, data_first);
    wait_cycles(64);
    qread(0, ABX_Q_STATUS, value);
    if (variant == 0)
      abx_tb_report::check((value & ~32'(ABX_Q_STATUS_RESET_DONE)) == 32'h0000_2320, $sformatf(
                           "STATUS %h after an enable with SIZE 3", value));
    else
      abx_tb_report::check(value == 32'h0000_2401, $sformatf(
                           "STATUS %h after a SIZE write to a running queue", value));
    race_expect_one_log(what, round, code, 16'(ABX_Q_SIZE), variant == 1);
    qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_RESET);
    wait_qstatus(0, 32'(ABX_Q_STATUS_RESET_DONE), 32'(ABX_Q_STATUS_RESET_DONE), "reset done",
                 value, 20_000);
    abx_tb_report::check(value == 32'(ABX_Q_STATUS_RESET_DONE), $sformatf(
                         "%s: first STATUS with RESET_DONE is %h", what, value));

    // Sweep the gap between the first write and the reset
    for (int gap = int'(first_gap); gap <= int'(last_gap); gap += int'(step)) begin
      for (int attempt = 0; attempt < 4 && !hit.exists(gap); attempt++) begin
        int offset;
        if (variant == 0) qwrite(0, ABX_Q_SIZE, 3);
        else resetup(0, 16);
        race_wait_quiet(100);
        race_status_round(what, round, addr_first, data_first, gap + aim_fix, offset);
        if (offset == -1000) return;
        race_expect_one_log(what, round, code, 16'(ABX_Q_SIZE), variant == 1);
        round++;
        hit[offset] = 1;
        aim_fix += gap - offset;
      end
      abx_tb_report::check(hit.exists(gap), $sformatf(
                           "%s: reset %0d cycles after the first write never reached at the port",
                           what, gap));
    end
    foreach (hit[offset]) hits = {hits, $sformatf(" %0d", offset)};
    $display("[%0t] %s: gaps reached:%s", $time, what, hits);
  end

  // The queue is enabled properly and runs a job
  resetup(0, 16);
  post_and_ring(0, gemm_job("status_clear_after", 7, 9, 11));
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == 1, "the job after the resets was not checked");
endtask
