// Ring and queue lifecycle tests

// Descriptor field offsets
localparam int unsigned DESC_LEN_OFFSET = 8;
localparam int unsigned DESC_FLAGS_OFFSET = 12;
localparam int unsigned DESC_NEXT_OFFSET = 14;

// Write a direct chain into shuffled slots, linked with NEXT, without publishing it
function automatic void write_direct(abx_ring_drv ring, abx_job job, bit junk_flags = 0);
  int unsigned slots[$];
  take_slots(ring, job.chain.size(), slots);
  slots.shuffle();
  job.indirect   = 0;
  job.desc_index = slots;
  foreach (job.chain[i]) begin
    abx_desc entry = job.chain[i];
    abx_desc copy = new(entry.addr, entry.len, entry.flags);
    if (junk_flags) copy.flags |= 16'($urandom) & 16'hFFF8;
    if (i + 1 < job.chain.size()) begin
      copy.flags |= ABX_DESC_F_NEXT;
      copy.next = slots[i+1];
    end else begin
      copy.next = $urandom % 16'hFFFF;
    end
    ring.write_desc(ring.geom.desc_base, slots[i], copy);
  end
  job.head = slots[0];
endfunction

// Write an indirect table with spare entries and shuffled positions, command at entry 0
function automatic void write_indirect(abx_ring_drv ring, abx_job job, int unsigned spare = 0,
                                       bit junk_flags = 0, bit head_write = 0);
  int unsigned count = job.chain.size();
  int unsigned table_size = count + spare;
  int unsigned order[$];
  int unsigned position[$];
  abx_desc head;
  for (int unsigned i = 1; i < table_size; i++) order.push_back(i);
  if (spare != 0) order.shuffle();
  position.push_back(0);
  for (int unsigned i = 1; i < count; i++) position.push_back(order[i-1]);
  job.indirect   = 1;
  job.table_addr = ring.mem.alloc(16 * table_size, 16);
  ring.mem.fill_value(job.table_addr, 16 * table_size, 8'hEE);
  foreach (job.chain[i]) begin
    abx_desc entry = job.chain[i];
    abx_desc copy = new(entry.addr, entry.len, entry.flags);
    if (junk_flags) copy.flags |= 16'($urandom) & 16'hFFF8;
    if (i + 1 < count) begin
      copy.flags |= ABX_DESC_F_NEXT;
      copy.next = position[i+1];
    end else begin
      copy.next = $urandom % 16'hFFFF;
    end
    ring.write_desc(job.table_addr, position[i], copy);
  end
  head = new(job.table_addr, 16 * table_size,
             ABX_DESC_F_INDIRECT | (head_write ? ABX_DESC_F_WRITE : 16'h0));
  job.head = ring.take_desc();
  job.desc_index.delete();
  job.desc_index.push_back(job.head);
  ring.write_desc(ring.geom.desc_base, job.head, head);
endfunction

// Descriptor address of chain position p as written
function automatic longint unsigned chain_desc_addr(abx_ring_drv ring, abx_job job,
                                                    int unsigned position);
  if (job.indirect) begin
    longint unsigned entry = job.table_addr;
    // Follow the written NEXT fields from entry 0
    for (int unsigned p = 0; p < position; p++)
    entry = job.table_addr + 16 * longint'(ring.mem.read16(entry + DESC_NEXT_OFFSET));
    return entry;
  end
  return ring.geom.desc_base + 16 * longint'(job.desc_index[position]);
endfunction

// Doorbells on every queue at once, and more work posted while they run
task automatic test_top_ring_multi_queue();
  int unsigned posted = 0;
  int unsigned per_queue[NUM_QUEUES];
  bit [31:0] value;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    per_queue[q] = 0;
    rings[q].setup(8 << (q % 2));
    qwrite(q, ABX_Q_IRQ_CTRL, ABX_Q_IRQ_CTRL_ENABLE | (32'(6) << ABX_Q_IRQ_CTRL_THRESHOLD_SHIFT));
  end

  // Fill every queue, then ring all doorbells back to back
  for (int wave = 0; wave < 2; wave++) begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int j = 0; j < 3; j++) begin
        abx_job job = gemm_job(
            $sformatf(
                "multi_q%0d_w%0d_%0d", q, wave, j
            ),
            1 + $urandom % 20,
            1 + $urandom % 24,
            1 + $urandom % 48
        );
        if (j == 1) random_post(job.cmd);
        place_operands(job);
        rings[q].build(job, 1 + j % 2, j == 2);
        rings[q].post_when_free(job);
        per_queue[q]++;
        posted++;
      end
    end
    $display("[%0t] wave %0d posted on %0d queues, ringing doorbells", $time, wave, NUM_QUEUES);
    for (int q = 0; q < NUM_QUEUES; q++) rings[q].notify(1);
    wait_cycles(300);
  end
  finish_rings(1_000_000);
  abx_tb_report::check(scoreboard.checked == posted, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, posted));

  // Every queue ran while the others did
  for (int q = 0; q < NUM_QUEUES; q++) begin
    longint unsigned first_q = rings[q].finished[0].used_cycle;
    for (int other = 0; other < NUM_QUEUES; other++) begin
      longint unsigned last_other = rings[other].finished[rings[other].finished.size()-1].used_cycle;
      if (other != q && first_q > last_other)
        $display(
            "[%0t] note: queue %0d returned its first job after queue %0d finished", $time, q, other
        );
    end
  end

  // Completion counts raised the interrupts, and an acknowledgement lowers them
  for (int q = 0; q < NUM_QUEUES; q++) begin
    qread(q, ABX_Q_IRQ_STATUS, value);
    abx_tb_report::check(
        value[15:0] == 16'(per_queue[q]) && value[18] && irq[q], $sformatf(
        "queue %0d IRQ_STATUS %h with %0d completions, o_irq %b", q, value, per_queue[q], irq[q]));
    qwrite(q, ABX_Q_IRQ_ACK, 32'(per_queue[q]));
    wait_cycles(9);
    qread(q, ABX_Q_IRQ_STATUS, value);
    abx_tb_report::check(
        value[15:0] == 0 && !irq[q], $sformatf(
        "queue %0d IRQ_STATUS %h and o_irq %b after the acknowledgement", q, value, irq[q]));
  end
endtask

// Indirect tables whose entries chain with NEXT out of order, and shuffled direct chains
task automatic test_top_ring_indirect_next();
  int unsigned posted = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(10);
  rings[0].setup(16);
  rings[1].setup(32);
  for (int i = 0; i < 10; i++) begin
    int unsigned q = i % 2;
    abx_job job = gemm_job(
        $sformatf("indirect_next_%0d", i), 2 + $urandom % 24, 1 + $urandom % 30, 1 + $urandom % 70
    );
    int unsigned parts = 1 + $urandom % 8;
    if (parts > job.cmd.m) parts = job.cmd.m;
    if (i % 3 == 0) random_post(job.cmd);
    place_operands(job);
    rings[q].build(job, parts);
    while (rings[q].desc_free < job.chain.size() || rings[q].pending.size() >= rings[q].geom.size)
    begin
      wait_cycles(32);
      void'(rings[q].collect());
    end
    if (i % 4 == 3) write_direct(rings[q], job, 1);
    else write_indirect(rings[q], job, $urandom % 5, i % 2, i % 3 == 1);
    publish(rings[q], job);
    abx_tb_report::check(!job.predicted || job.exp_code == ABX_ST_OK, $sformatf(
                         "%s: model code %0h", job.describe(), job.exp_code));
    rings[q].notify();
    posted++;
    wait_cycles($urandom % 500);
  end
  finish_rings(1_000_000);
  abx_tb_report::check(scoreboard.checked == posted, $sformatf(
                       "%0d of %0d jobs checked", scoreboard.checked, posted));
endtask

// One malformed-chain case, followed by a good job on the same queue
typedef enum int {
  BAD_HEAD_RANGE,
  BAD_NEXT_RANGE,
  BAD_NEXT_RANGE_TABLE,
  BAD_INDIRECT_NEXT,
  BAD_INDIRECT_EMPTY,
  BAD_INDIRECT_LEN,
  BAD_INDIRECT_IN_TABLE,
  BAD_INDIRECT_IN_CHAIN,
  BAD_WRITE_FIRST,
  BAD_READ_LATER,
  BAD_TOO_LONG,
  BAD_TABLE_LOOP,
  BAD_COMMAND_ONLY,
  BAD_COMMAND_LEN,
  BAD_STATUS_SHORT,
  BAD_COMMAND_ALIGN,
  BAD_NO_D,
  BAD_D_NO_ROW,
  BAD_D_FEW_ROWS,
  BAD_COMMAND_READ,
  BAD_TABLE_READ,
  BAD_CMD_ZERO,
  BAD_CMD_RESERVED,
  BAD_CMD_FORMAT,
  BAD_CMD_ACTIVATION,
  BAD_CMD_INT32_POST,
  BAD_CMD_LDA,
  BAD_CMD_LDB,
  BAD_CMD_LDD,
  BAD_CMD_ODD,
  BAD_CMD_FIRST_CHECK,
  BAD_CASES
} bad_case_e;

// Build and publish one malformed job, returning the code and detail the case must give
function automatic abx_job malformed_job(abx_ring_drv ring, bad_case_e which, output int code,
                                         output int detail);
  abx_job job = gemm_job($sformatf("bad_%s", which.name()), 6, 5, 9);
  abx_cmd cmd = job.cmd;
  int unsigned size = ring.geom.size;
  bit indirect = which inside {BAD_NEXT_RANGE_TABLE, BAD_INDIRECT_NEXT, BAD_INDIRECT_EMPTY,
      BAD_INDIRECT_LEN, BAD_INDIRECT_IN_TABLE, BAD_TABLE_LOOP, BAD_TABLE_READ};
  detail = 0;

  // Command fields before the block is packed
  case (which)
    BAD_CMD_ZERO: cmd.k = 0;
    BAD_CMD_RESERVED: cmd.reserved = 5'b00100;
    BAD_CMD_FORMAT: cmd.in_format = ABX_IN_E4M3;
    BAD_CMD_ACTIVATION: cmd.activation = ABX_ACT_INVALID;
    BAD_CMD_INT32_POST: cmd.bias_enable = 1;
    BAD_CMD_LDA: cmd.lda = cmd.k - 1;
    BAD_CMD_LDB: cmd.ldb = cmd.n - 1;
    BAD_CMD_LDD: cmd.ldd = cmd.n - 1;
    BAD_CMD_ODD: begin
      cmd.in_format = ABX_IN_INT4;
      cmd.lda = 9;
      cmd.ldb = 6;
    end
    BAD_CMD_FIRST_CHECK: begin
      cmd.activation = ABX_ACT_INVALID;
      cmd.lda = 2;
      cmd.ldd = 1;
    end
    default: ;
  endcase
  if (which == BAD_CMD_ZERO) begin
    cmd.lda = 9;
    cmd.a_addr = u_mem.store.alloc(256, 64);
    cmd.b_addr = u_mem.store.alloc(256, 64);
  end
  if (which == BAD_CMD_RESERVED || which == BAD_CMD_FORMAT) place_operands(job);
  rings[ring.geom.queue].build(job, which == BAD_TOO_LONG ? 9 : (which == BAD_D_FEW_ROWS ? 2 : 1),
                               0);

  // Chain shape
  case (which)
    BAD_COMMAND_ONLY: begin
      job.chain = '{job.chain[0]};
      job.d_addr.delete();
      job.d_len.delete();
      job.status_len = 0;
    end
    BAD_NO_D: job.chain = '{job.chain[0], job.chain[job.chain.size()-1]};
    BAD_D_NO_ROW: job.chain[1].len = int'(cmd.d_row_bytes() - 1);
    BAD_D_FEW_ROWS: job.chain[2].len = int'(cmd.d_row_bytes());
    BAD_COMMAND_LEN: job.chain[0].len = 63;
    BAD_STATUS_SHORT: begin
      job.status_len = 15;
      job.chain[job.chain.size()-1].len = 15;
    end
    BAD_COMMAND_ALIGN: begin
      bit [7:0] block[$];
      longint unsigned addr = u_mem.store.alloc(128, 64) + 32;
      cmd.pack(block);
      u_mem.store.write_bytes(addr, block);
      job.chain[0].addr = addr;
      job.cmd_addr = addr;
    end
    BAD_COMMAND_READ: u_mem.cfg.add_error(job.cmd_addr + 8, job.cmd_addr + 8, ABX_AXI_SLVERR, 1, 0);
    default: ;
  endcase
  if (indirect) write_indirect(ring, job, which == BAD_NEXT_RANGE_TABLE ? 0 : 1);
  else write_direct(ring, job);

  // Descriptor memory after the chain is written
  case (which)
    BAD_HEAD_RANGE: begin
      foreach (job.desc_index[i]) begin
        ring.desc_busy[job.desc_index[i]] = 0;
        ring.desc_free++;
      end
      job.desc_index.delete();
      job.head = size + $urandom % 40;
    end
    BAD_NEXT_RANGE:
    ring.mem.write16(chain_desc_addr(ring, job, 1) + DESC_NEXT_OFFSET, 16'(size + $urandom % 9));
    BAD_NEXT_RANGE_TABLE: ring.mem.write16(job.table_addr + 16 + DESC_NEXT_OFFSET, 16'(3));
    BAD_INDIRECT_NEXT: begin
      longint unsigned head = ring.geom.desc_base + 16 * longint'(job.head);
      ring.mem.write16(head + DESC_FLAGS_OFFSET, 16'(ABX_DESC_F_INDIRECT | ABX_DESC_F_NEXT));
      ring.mem.write16(head + DESC_NEXT_OFFSET, 16'((job.head + 1) % size));
    end
    BAD_INDIRECT_EMPTY:
    ring.mem.write32(ring.geom.desc_base + 16 * longint'(job.head) + DESC_LEN_OFFSET, 0);
    BAD_INDIRECT_LEN:
    ring.mem.write32(ring.geom.desc_base + 16 * longint'(job.head) + DESC_LEN_OFFSET, 16 * 4 + 8);
    BAD_INDIRECT_IN_TABLE: begin
      longint unsigned entry = chain_desc_addr(ring, job, 1);
      ring.mem.write16(entry + DESC_FLAGS_OFFSET, ring.mem.read16(entry + DESC_FLAGS_OFFSET
                       ) | 16'(ABX_DESC_F_INDIRECT));
    end
    BAD_INDIRECT_IN_CHAIN: begin
      longint unsigned entry = chain_desc_addr(ring, job, 1);
      ring.mem.write16(entry + DESC_FLAGS_OFFSET, ring.mem.read16(entry + DESC_FLAGS_OFFSET
                       ) | 16'(ABX_DESC_F_INDIRECT));
    end
    BAD_WRITE_FIRST:
    ring.mem.write16(chain_desc_addr(ring, job, 0) + DESC_FLAGS_OFFSET,
                     16'(ABX_DESC_F_NEXT | ABX_DESC_F_WRITE));
    BAD_READ_LATER:
    ring.mem.write16(chain_desc_addr(ring, job, 1) + DESC_FLAGS_OFFSET, 16'(ABX_DESC_F_NEXT));
    BAD_TABLE_LOOP: begin
      // Table of four entries where the status entry links back to the D entry
      longint unsigned status = chain_desc_addr(ring, job, 2);
      longint unsigned d_entry = chain_desc_addr(ring, job, 1);
      ring.mem.write16(status + DESC_FLAGS_OFFSET, 16'(ABX_DESC_F_WRITE | ABX_DESC_F_NEXT));
      ring.mem.write16(status + DESC_NEXT_OFFSET, 16'((d_entry - job.table_addr) / 16));
    end
    BAD_TABLE_READ: u_mem.cfg.add_error(job.table_addr, job.table_addr, ABX_AXI_DECERR, 1, 0);
    default: ;
  endcase

  case (which)
    BAD_HEAD_RANGE, BAD_NEXT_RANGE, BAD_NEXT_RANGE_TABLE: code = ABX_ST_CHAIN_INDEX;
    BAD_INDIRECT_NEXT, BAD_INDIRECT_EMPTY, BAD_INDIRECT_LEN, BAD_INDIRECT_IN_TABLE,
        BAD_INDIRECT_IN_CHAIN:
    code = ABX_ST_CHAIN_INDIRECT;
    BAD_WRITE_FIRST, BAD_READ_LATER: code = ABX_ST_CHAIN_DIRECTION;
    BAD_TOO_LONG, BAD_TABLE_LOOP: code = ABX_ST_CHAIN_LENGTH;
    BAD_COMMAND_ONLY, BAD_COMMAND_LEN, BAD_STATUS_SHORT: code = ABX_ST_CHAIN_SHORT;
    BAD_COMMAND_ALIGN: code = ABX_ST_CMD_ALIGN;
    BAD_NO_D, BAD_D_NO_ROW, BAD_D_FEW_ROWS: code = ABX_ST_CHAIN_DBUF;
    BAD_COMMAND_READ: begin
      code   = ABX_ST_READ_ERROR;
      detail = ABX_RD_COMMAND;
    end
    BAD_TABLE_READ: begin
      code   = ABX_ST_READ_ERROR;
      detail = ABX_RD_INDIRECT;
    end
    default: begin
      code = ABX_ST_CMD_INVALID;
      case (which)
        BAD_CMD_ZERO: detail = ABX_INV_ZERO_DIM;
        BAD_CMD_RESERVED: detail = ABX_INV_RESERVED;
        BAD_CMD_FORMAT: detail = ABX_INV_FORMAT;
        BAD_CMD_ACTIVATION, BAD_CMD_FIRST_CHECK: detail = ABX_INV_ACTIVATION;
        BAD_CMD_INT32_POST: detail = ABX_INV_INT32_OUT;
        BAD_CMD_LDA: detail = ABX_INV_LDA;
        BAD_CMD_LDB: detail = ABX_INV_LDB;
        BAD_CMD_LDD: detail = ABX_INV_LDD;
        default: detail = ABX_INV_ODD_LD;
      endcase
    end
  endcase
  publish(ring, job);
  return job;
endfunction

// Every malformed-chain case fails only its own job, with its code, detail and log entry
task automatic test_top_ring_malformed();
  int unsigned failures = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(16);
  rings[1].setup(8);
  for (int c = 0; c < BAD_CASES; c++) begin
    bad_case_e which = bad_case_e'(c);
    int unsigned q = c % 2;
    int code;
    int detail;
    abx_job bad;
    abx_job good;
    log_entry_t entries[$];
    bit [63:0] address;
    if (which == BAD_CMD_FORMAT && abx_cfg_pkg::FP_ENABLE) continue;
    $display("[%0t] case %s on queue %0d", $time, which.name(), q);
    bad = malformed_job(rings[q], which, code, detail);
    rings[q].notify(1);
    expect_model_code(bad, code, detail);
    good = gemm_job($sformatf("after_%s", which.name()), 1 + $urandom % 9, 1 + $urandom % 9,
                    1 + $urandom % 40);
    rings[q].build(good);
    rings[q].post_when_free(good);
    rings[q].notify();
    rings[q].drain(100_000);
    u_mem.cfg.errors.delete();
    if (!bad.done || !good.done) begin
      abx_tb_report::error($sformatf("%s: queue %0d stopped, ending the test", which.name(), q));
      return;
    end
    abx_tb_report::check(bad.status[0] == 8'(code) || !bad.exp_status_valid, $sformatf(
                         "%s returned code %h", bad.describe(), bad.status[0]));

    // The failure is logged with the head index and the status address
    read_error_log(entries);
    for (int i = 0; i < 8; i++) address[i*8+:8] = bad.exp_status[8+i];
    if (entries.size() != 1 || entries[0].code != 8'(code) || entries[0].queue != q ||
        entries[0].head != 16'(bad.head))
      abx_tb_report::error($sformatf(
                           "%s: error log holds%s, expected code %h queue %0d head %0d",
                           which.name(),
                           log_text(
                               entries
                           ),
                           code,
                           q,
                           bad.head
                           ));
    else if (bad.exp_status_known[8] && entries[0].addr != address)
      abx_tb_report::error(
          $sformatf("%s: logged address %h, expected %h", which.name(), entries[0].addr, address));
    failures++;
  end
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == 2 * failures, $sformatf(
                       "%0d jobs checked for %0d cases", scoreboard.checked, failures));
endtask

// Chains longer than the queue: NEXT loops in small and large queues and in a table
task automatic test_top_ring_chain_loop();
  int unsigned cases = 0;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  rings[0].setup(4);
  rings[1].setup(16);
  rings[2].setup(1);
  for (int c = 0; c < 4; c++) begin
    int unsigned q = c < 2 ? 0 : 1;
    abx_job bad = gemm_job($sformatf("loop_%0d", c), 4, 3, 5);
    abx_job good;
    rings[q].build(bad, c == 0 ? 2 : 1, c == 3);
    if (c == 3) write_indirect(rings[q], bad, 0);
    else write_direct(rings[q], bad);

    // Close a loop back to an earlier descriptor
    begin
      int unsigned last = bad.chain.size() - 1;
      longint unsigned tail = chain_desc_addr(rings[q], bad, last);
      int unsigned target;
      if (c == 3) target = 1;
      else if (c == 1) target = bad.desc_index[last];
      else target = bad.desc_index[1];
      rings[q].mem.write16(tail + DESC_FLAGS_OFFSET, 16'(ABX_DESC_F_WRITE | ABX_DESC_F_NEXT));
      rings[q].mem.write16(tail + DESC_NEXT_OFFSET, 16'(target));
    end
    publish(rings[q], bad);
    rings[q].notify(1);
    expect_model_code(bad, ABX_ST_CHAIN_LENGTH);
    good = gemm_job($sformatf("after_loop_%0d", c), 3, 4, 17);
    rings[q].build(good);
    rings[q].post_when_free(good);
    rings[q].notify();
    rings[q].drain(200_000);
    cases++;
  end

  // A queue of size 1 can hold no chain of two
  begin
    abx_job bad = gemm_job("loop_size1", 2, 2, 2);
    rings[2].build(bad);
    bad.desc_index.delete();
    bad.desc_index.push_back(rings[2].take_desc());
    bad.head = bad.desc_index[0];
    begin
      abx_desc copy = new(bad.chain[0].addr, 64, ABX_DESC_F_NEXT);
      copy.next = 0;
      rings[2].write_desc(rings[2].geom.desc_base, 0, copy);
    end
    publish(rings[2], bad);
    expect_model_code(bad, ABX_ST_CHAIN_LENGTH);
    rings[2].notify();
    rings[2].drain(200_000);
    cases++;
  end
  finish_rings(200_000);
  abx_tb_report::check(scoreboard.checked == 2 * cases - 1, $sformatf(
                       "%0d jobs checked", scoreboard.checked));
endtask

// Post a second job around the moment the engine clears NO_NOTIFY, honouring the flag
task automatic test_top_ring_no_notify_race();
  int unsigned rounds = 40;
  int unsigned rung = 0;
  abx_ring_drv ring;
  void'($value$plusargs("ROUNDS=%d", rounds));
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = 2;
  u_mem.cfg.read_latency_max = 30;
  u_mem.cfg.write_latency_min = 1;
  u_mem.cfg.write_latency_max = 40;
  ring = rings[0];
  ring.setup(16);
  ring.verbose = 0;
  wait_cycles(200);
  for (int unsigned round = 0; round < rounds; round++) begin
    abx_job first = gemm_job(
        $sformatf(
            "race_first_%0d", round
        ),
        2 * abx_cfg_pkg::ARRAY_ROWS,
        2 * abx_cfg_pkg::ARRAY_COLS,
        40 + $urandom % 60
    );
    abx_job second = gemm_job(
        $sformatf("race_second_%0d", round), 1 + $urandom % 4, 1 + $urandom % 4, 1 + $urandom % 8
    );
    int unsigned trigger = $urandom % 4;
    int unsigned delay = $urandom % 40;
    int unsigned cursor = u_mem.log.watches.size();
    longint unsigned start;
    bit fired = 0;
    int unsigned seen = 0;

    // The first job is announced with a doorbell
    ring.build(first);
    ring.post(first);
    ring.notify(1);
    start = cycle;

    // Wait for the k-th avail.idx read that finds no change, or for the NO_NOTIFY clear
    while (!fired && cycle - start < 4000) begin
      for (; cursor < u_mem.log.watches.size(); cursor++) begin
        abx_axi_watch watch = u_mem.log.watches[cursor];
        if (trigger < 3 && !watch.is_write && watch.addr == ring.geom.avail_idx_addr() &&
            watch.value == ring.avail_idx) begin
          if (seen == trigger) fired = 1;
          seen++;
        end
        if (trigger == 3 && watch.is_write && watch.addr == ring.geom.used_flags_addr() &&
            (watch.value & ABX_USED_F_NO_NOTIFY) == 0)
          fired = 1;
      end
      if (!fired) @(posedge clk);
    end

    // The second job rings only when NO_NOTIFY is clear, and nothing rescues it later
    wait_cycles(delay);
    ring.build(second);
    ring.post(second);
    if ((ring.mem.read16(ring.geom.used_flags_addr()) & ABX_USED_F_NO_NOTIFY) == 0) rung++;
    ring.notify();
    ring.drain(60_000, 4);
    if (ring.pending.size() != 0) begin
      abx_tb_report::error($sformatf(
                           "round %0d (trigger %0d fired %0d, delay %0d): second job not returned",
                           round,
                           trigger,
                           fired,
                           delay
                           ));
      return;
    end
    if (round % 8 == 7)
      $display(
          "[%0t] %0d rounds, doorbells skipped under NO_NOTIFY %0d",
          $time,
          round + 1,
          ring.doorbells_skipped
      );
    wait_cycles(100);
  end
  finish_rings(100_000);
  $display("[%0t] second jobs posted with NO_NOTIFY set %0d, clear %0d", $time,
           ring.doorbells_skipped, rung);
  abx_tb_report::check(ring.doorbells_skipped > 0, "no post found NO_NOTIFY set");
  abx_tb_report::check(monitor.checked_rereads > 0, "no NO_NOTIFY clear was checked");
endtask

// Disable while jobs run: accepted jobs finish on the original ring, ring registers stay locked
task automatic test_top_disable_mid_job();
  abx_ring_drv ring;
  bit seen;
  bit [31:0] value;
  bit [31:0] accepted;
  bit [31:0] returned;
  log_entry_t entries[$];
  longint unsigned desc_base;
  int unsigned locked[4] = '{ABX_Q_DESC_LO, ABX_Q_AVAIL_HI, ABX_Q_USED_LO, ABX_Q_SIZE};
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  ring = rings[0];
  ring.setup(32);
  desc_base = ring.geom.desc_base;
  for (int i = 0; i < 7; i++) begin
    abx_job job = gemm_job(
        $sformatf("disable_%0d", i), 9 + $urandom % 20, 9 + $urandom % 30, 60 + $urandom % 40
    );
    place_operands(job);
    ring.build(job, 1 + i % 2, i % 3 == 2);
    ring.post(job);
  end
  ring.notify(1);
  wait_operand_read(0, 0, 100_000, seen);
  abx_tb_report::check(seen, "no operand read before the disable");
  qwrite(0, ABX_Q_CTRL, 0);
  qread(0, ABX_Q_STATUS, value);
  $display("[%0t] disabled with STATUS %h", $time, value);
  abx_tb_report::check(!value[0], $sformatf("ENABLED still set after the disable (%h)", value));

  // Ring registers are locked while the queue drains
  if (value[1]) begin
    foreach (locked[i]) begin
      bit [31:0] old_value;
      qread(0, locked[i], old_value);
      qwrite(0, locked[i], old_value ^ 32'h0000_0040);
      qread(0, locked[i], value);
      abx_tb_report::check(value == old_value, $sformatf(
                           "register %h written while active: %h -> %h", locked[i], old_value, value
                           ));
    end
    read_error_log(entries);
    foreach (locked[i]) begin
      bit found = 0;
      foreach (entries[e])
      found |= entries[e].code == ABX_LOG_REG_LOCKED && entries[e].queue == 0 &&
          entries[e].head == 16'(locked[i]);
      abx_tb_report::check(
          found, $sformatf(
          "no REG_LOCKED entry for offset %h, log holds%s", locked[i], log_text(entries)));
    end
    ring.notify(1);
  end else begin
    abx_tb_report::error("the queue was not active right after the disable");
  end

  // Accepted jobs drain and return, nothing more is accepted
  wait_qstatus(0, 32'h3F, 32'h0, "disabled and inactive", value);
  qread(0, ABX_Q_LAST_AVAIL, accepted);
  qread(0, ABX_Q_USED_IDX, returned);
  $display("[%0t] drained: %0d accepted, used.idx %0d", $time, accepted, returned);
  abx_tb_report::check(accepted == returned && accepted >= 1 && accepted <= 4, $sformatf(
                       "after draining LAST_AVAIL %0d USED_IDX %0d", accepted, returned));
  void'(ring.collect());
  abx_tb_report::check(ring.completed == accepted, $sformatf(
                       "%0d used elements for %0d accepted jobs", ring.completed, accepted));
  wait_cycles(2000);
  void'(ring.collect());
  qread(0, ABX_Q_LAST_AVAIL, value);
  abx_tb_report::check(value == accepted && ring.completed == accepted, $sformatf(
                       "disabled queue went on: LAST_AVAIL %0d, %0d returned", value, ring.completed
                       ));

  // Registers are writable again once inactive
  qwrite(0, ABX_Q_SIZE, 8);
  qread(0, ABX_Q_SIZE, value);
  abx_tb_report::check(value == 8, $sformatf("SIZE reads %0d after a write while disabled", value));
  qwrite(0, ABX_Q_SIZE, ring.geom.size);
  qread(0, ABX_Q_DESC_LO, value);
  abx_tb_report::check(value == desc_base[31:0], "DESC_LO changed by the locked write");

  // Enabling again resumes the same rings without a doorbell
  qwrite(0, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  finish_rings(1_000_000);
  abx_tb_report::check(scoreboard.checked == 7, $sformatf(
                       "%0d of 7 jobs checked", scoreboard.checked));
endtask

// Work posted while the queue is disabled runs once it is enabled again
task automatic test_top_enable_acts_as_doorbell();
  abx_ring_drv ring;
  abx_job job;
  bit [31:0] value;
  bit seen;
  longint unsigned since;
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  ring = rings[1];
  ring.setup(16);

  // First job runs normally and the queue idles
  job = gemm_job("enable_first", 5, 6, 7);
  post_and_ring(1, job);
  ring.drain(100_000);
  wait_cycles(500);
  abx_tb_report::check((ring.mem.read16(ring.geom.used_flags_addr()) & ABX_USED_F_NO_NOTIFY) == 0,
                       "NO_NOTIFY still set on an idle queue");

  // Disabled: the doorbell is dropped
  qwrite(1, ABX_Q_CTRL, 0);
  wait_qstatus(1, 32'h3, 32'h0, "disabled", value);
  since = cycle;
  job   = gemm_job("enable_posted_disabled", 7, 3, 20);
  ring.build(job);
  ring.post(job);
  ring.notify(1);
  wait_cycles(3000);
  void'(ring.collect());
  abx_tb_report::check(ring.completed == 1 && ring_traffic_since(1, since) == 0, $sformatf(
                       "disabled queue moved: %0d returned, %0d ring transactions",
                       ring.completed,
                       ring_traffic_since(
                           1, since
                       )
                       ));
  qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  ring.drain(100_000);

  // Disabled while entries wait for acceptance, so NO_NOTIFY stays set
  for (int i = 0; i < 6; i++) begin
    job = gemm_job(
        $sformatf(
            "enable_busy_%0d", i
        ),
        2 * abx_cfg_pkg::ARRAY_ROWS + i,
        2 * abx_cfg_pkg::ARRAY_COLS,
        90
    );
    ring.build(job, 1, 1);
    ring.post(job);
  end
  ring.notify(1);
  wait_operand_read(1, 0, 50_000, seen);
  qwrite(1, ABX_Q_CTRL, 0);
  wait_qstatus(1, 32'h3, 32'h0, "drained", value);
  void'(ring.collect());
  $display("[%0t] drained with %0d of 8 jobs returned", $time, ring.completed);
  job = gemm_job("enable_no_doorbell", 4, 9, 33);
  ring.build(job);
  ring.post(job);
  if ((ring.mem.read16(ring.geom.used_flags_addr()) & ABX_USED_F_NO_NOTIFY) == 0)
    abx_tb_report::error("NO_NOTIFY clear on a queue disabled with entries waiting");
  ring.notify();
  qwrite(1, ABX_Q_CTRL, ABX_Q_CTRL_ENABLE);
  ring.drain(300_000);
  finish_rings(100_000);
  abx_tb_report::check(scoreboard.checked == 9, $sformatf(
                       "%0d of 9 jobs checked", scoreboard.checked));
endtask

// Enough jobs to carry avail.idx and used.idx past 65,535, real jobs straddling the wrap
task automatic test_top_ring_idx_wrap();
  localparam int unsigned SIZE = 32;
  int unsigned target = 65_536 + 40;
  int unsigned real_from = 65_536 - 48;
  longint unsigned last_progress;
  int unsigned reported = 0;
  abx_ring_drv ring;
  build_env();
  dut_memory();
  u_mem.cfg.read_latency_min = 1;
  u_mem.cfg.read_latency_max = 2;
  u_mem.cfg.write_latency_min = 1;
  u_mem.cfg.write_latency_max = 2;
  watchdog_limit = 30_000_000;
  ring = rings[0];
  ring.setup(SIZE);
  ring.verbose  = 0;
  last_progress = cycle;
  while (ring.completed < target) begin
    // Fast failing jobs: a head index beyond the queue
    while (ring.posted < target && ring.pending.size() < SIZE && ring.desc_free >= 3) begin
      abx_job job;
      if (ring.posted >= real_from && ring.posted < real_from + 80) begin
        job = gemm_job("wrap_real", 1 + $urandom % 9, 1 + $urandom % 9, 1 + $urandom % 9);
        ring.build(job, 1, ring.posted % 2);
        ring.post(job);
      end else begin
        job = new("wrap_index");
        job.head = SIZE + $urandom % 1000;
        job.status_addr = 64'h10;
        job.status_len = 0;
        publish(ring, job);
      end
    end
    ring.notify();
    wait_cycles(32);
    if (ring.collect() != 0) last_progress = cycle;
    if (ring.completed / 8192 != reported) begin
      reported = ring.completed / 8192;
      $display("[%0t] %0d jobs returned, used.idx %0d", $time, ring.completed, ring.used_seen);
    end
    if (cycle - last_progress > 100_000) begin
      abx_tb_report::error($sformatf("no job returned for 100,000 cycles after %0d", ring.completed
                           ));
      return;
    end
  end
  abx_tb_report::check(ring.used_seen == 16'(target), $sformatf(
                       "used.idx ends at %0d", ring.used_seen));
  abx_tb_report::check(ring.mem.read16(ring.geom.used_idx_addr()) == 16'(target),
                       "used.idx in memory");
  begin
    bit [31:0] value;
    qread(0, ABX_Q_USED_IDX, value);
    abx_tb_report::check(value == target % 65536, $sformatf("USED_IDX reads %0d", value));
    qread(0, ABX_Q_LAST_AVAIL, value);
    abx_tb_report::check(value == target % 65536, $sformatf("LAST_AVAIL reads %0d", value));
  end
endtask

// The error log holds one entry per failed job in completion order and counts what it drops
task automatic test_top_error_log();
  abx_ring_drv ring;
  log_entry_t entries[$];
  bit [31:0] value;
  int unsigned heads[$];
  build_env();
  dut_memory();
  u_mem.cfg.stress(5);
  ring = rings[0];
  ring.setup(16);
  ring.verbose = 0;
  for (int batch = 0; batch < 2; batch++) begin
    int unsigned count = batch == 0 ? 12 : 20;
    heads.delete();
    entries.delete();

    // Failing jobs one at a time, the log left unread
    for (int unsigned i = 0; i < count; i++) begin
      abx_job job = new($sformatf("log_%0d_%0d", batch, i));
      job.head = 16 + $urandom % 4000;
      job.status_addr = u_mem.store.alloc(16, 16);
      job.status_len = 0;
      publish(ring, job);
      heads.push_back(job.head);
      ring.notify(1);
      ring.drain(50_000, 8);
      if (ring.pending.size() != 0) return;
    end
    wait_cycles(50);
    qread(0, ABX_Q_STATUS, value);
    abx_tb_report::check(value[15:8] == ABX_ST_CHAIN_INDEX, $sformatf(
                         "LAST_ERROR %h after CHAIN_INDEX jobs", value[15:8]));
    axil.read32(16'(ABX_ERR_OVERFLOW), value);
    $display("[%0t] %0d failed jobs, ERR_OVERFLOW %0d", $time, count, value);
    abx_tb_report::check(value == (count > 16 ? count - 16 : 0), $sformatf(
                         "ERR_OVERFLOW %0d after %0d failed jobs", value, count));
    axil.read32(16'(ABX_ERR_OVERFLOW), value);
    abx_tb_report::check(value == 0, $sformatf("ERR_OVERFLOW %0d after a read", value));
    read_error_log(entries);
    abx_tb_report::check(entries.size() == (count > 16 ? 16 : count), $sformatf(
                         "%0d log entries after %0d failed jobs", entries.size(), count));
    foreach (entries[i]) begin
      if (i >= heads.size()) break;
      abx_tb_report::check(
          entries[i].code == ABX_ST_CHAIN_INDEX && entries[i].queue == 0 &&
                           entries[i].head == 16'(heads[i]) && entries[i].addr == 0,
          $sformatf(
          "log entry %0d: code %h queue %0d head %0d addr %h, expected head %0d",
          i,
          entries[i].code,
          entries[i].queue,
          entries[i].head,
          entries[i].addr,
          heads[i]
          ));
    end
  end
  finish_rings(100_000);
endtask

// Completions batched across the end of a used ring of four slots
task automatic test_top_used_batch_wrap();
  build_env();
  dut_memory();
  rings[0].setup(4);

  // Put used.idx at 2, then slow the write responses so that completions gather
  for (int i = 0; i < 2; i++) post_and_ring(0, gemm_job($sformatf("warm_%0d", i), 4, 5, 6));
  rings[0].drain(200_000);
  u_mem.cfg.write_latency_min = 400;
  u_mem.cfg.write_latency_max = 700;
  for (int round = 0; round < 3; round++) begin
    // Indirect chains, so that four jobs fit the four-entry descriptor table
    for (int i = 0; i < 4; i++) begin
      abx_job job = gemm_job($sformatf("batch_%0d_%0d", round, i), 3 + i, 4 + round, 5 + 2 * i);
      rings[0].build(job, 1, 1);
      rings[0].post(job);
    end
    rings[0].notify(1);
    rings[0].drain(400_000);
  end
  $display("[%0t] %0d jobs returned on a ring of four slots", $time, rings[0].completed);
  finish_rings(300_000);
endtask
