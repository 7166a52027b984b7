// Split-ring queue driver

class abx_ring_drv;
  abx_queue_geom geom;
  abx_host_mem mem;
  abx_axil_drv axil;
  abx_axi_mem_stats clock;
  abx_ring_mon monitor;
  abx_scoreboard scoreboard;
  virtual abx_tb_irq_if irq_vif;

  // Driver indices, free running in 16 bits
  bit [15:0] avail_idx;
  bit [15:0] used_seen;
  int unsigned posted;
  int unsigned completed;

  bit desc_busy[];
  int unsigned desc_free;
  abx_job pending[$];
  abx_job finished[$];

  // Notification suppression as a driver would do it
  bit honor_no_notify = 1;
  bit verbose = 1;
  int unsigned doorbells;
  int unsigned doorbells_skipped;

  function new(int unsigned queue_index, abx_host_mem mem, abx_axil_drv axil,
               abx_axi_mem_stats clock, virtual abx_tb_irq_if irq_vif);
    geom = new();
    geom.queue = queue_index;
    this.mem = mem;
    this.axil = axil;
    this.clock = clock;
    this.irq_vif = irq_vif;
  endfunction

  function bit [15:0] qreg(int unsigned offset);
    return 16'(ABX_PAGE_SIZE * (geom.queue + 1) + offset);
  endfunction

  // Lay out the rings in host memory, unused slots holding an out-of-range head
  function void place(int unsigned size);
    geom.size = size;
    geom.desc_base = mem.alloc(16 * longint'(size), 16 << ($urandom % 3));
    geom.avail_base = mem.alloc(geom.avail_bytes(), 2 << ($urandom % 3));
    geom.used_base = mem.alloc(geom.used_bytes(), 4 << ($urandom % 2));
    mem.fill_value(geom.desc_base, 16 * size, 8'hEE);
    mem.write16(geom.avail_base, 16'h0000);
    mem.write16(geom.avail_base + 2, 16'h0000);
    for (int unsigned i = 0; i < size; i++) mem.write16(geom.avail_slot_addr(i), 16'hFFFF);
    mem.fill_value(geom.used_base, 4 + 8 * size, 8'h00);
    for (int unsigned i = 0; i < size; i++) mem.write32(geom.used_elem_addr(i), 32'hFFFF_FFFF);
    desc_busy = new[size];
    desc_free = size;
    avail_idx = 0;
    used_seen = 0;
    pending.delete();
  endfunction

  // Lay out the rings and tell the model and the monitor, without touching registers
  function void prepare(int unsigned size);
    place(size);
    if (scoreboard != null) scoreboard.queue_setup(geom);
    if (monitor != null) monitor.queue_setup(geom);
  endfunction

  // Program ring addresses and size, then enable
  task automatic setup(int unsigned size, bit enable = 1);
    prepare(size);
    axil.write32(qreg(ABX_Q_DESC_LO), geom.desc_base[31:0]);
    axil.write32(qreg(ABX_Q_DESC_HI), geom.desc_base[63:32]);
    axil.write32(qreg(ABX_Q_AVAIL_LO), geom.avail_base[31:0]);
    axil.write32(qreg(ABX_Q_AVAIL_HI), geom.avail_base[63:32]);
    axil.write32(qreg(ABX_Q_USED_LO), geom.used_base[31:0]);
    axil.write32(qreg(ABX_Q_USED_HI), geom.used_base[63:32]);
    axil.write32(qreg(ABX_Q_SIZE), size);
    if (enable) axil.write32(qreg(ABX_Q_CTRL), ABX_Q_CTRL_ENABLE);
  endtask

  function int unsigned take_desc();
    int unsigned start = $urandom % geom.size;
    for (int unsigned i = 0; i < geom.size; i++) begin
      int unsigned index = (start + i) % geom.size;
      if (!desc_busy[index]) begin
        desc_busy[index] = 1;
        desc_free--;
        return index;
      end
    end
    abx_tb_report::error($sformatf("queue %0d descriptor table full", geom.queue));
    return 0;
  endfunction

  function void write_desc(longint unsigned base, int unsigned index, abx_desc desc);
    longint unsigned addr = base + 16 * longint'(index);
    mem.write64(addr, desc.addr);
    mem.write32(addr + 8, desc.len);
    mem.write16(addr + 12, desc.flags);
    mem.write16(addr + 14, 16'(desc.next < 0 ? 0 : desc.next));
  endfunction

  // Write operands, command block and buffers for a well-formed chain
  function void build(abx_job job, int unsigned d_parts = 1, bit indirect = 0);
    abx_cmd cmd = job.cmd;
    bit [7:0] block[$];
    int unsigned rows_left = cmd.m;
    int unsigned first_row = 0;

    job.queue = geom.queue;
    job.indirect = indirect;
    if (cmd.lda == 0) cmd.lda = cmd.a_row_extent();
    if (cmd.ldb == 0) cmd.ldb = cmd.b_row_extent();
    if (cmd.ldd == 0) cmd.ldd = cmd.n;

    // Operands
    if (cmd.a_addr == 0) begin
      longint unsigned bytes = cmd.matrix_bytes(cmd.a_rows(), cmd.lda);
      cmd.a_addr = mem.alloc(bytes + 64, 1 << ($urandom % 7));
      mem.fill_random(cmd.a_addr, int'(bytes + 64));
    end
    if (cmd.b_addr == 0) begin
      longint unsigned bytes = cmd.matrix_bytes(cmd.b_rows(), cmd.ldb);
      cmd.b_addr = mem.alloc(bytes + 64, 1 << ($urandom % 7));
      mem.fill_random(cmd.b_addr, int'(bytes + 64));
    end
    if (cmd.bias_enable && cmd.bias_addr == 0) begin
      cmd.bias_addr = mem.alloc(4 * longint'(cmd.n), 4);
      for (int unsigned i = 0; i < cmd.n; i++) mem.write32(cmd.bias_addr + 4 * i, random_fp32());
    end
    if (cmd.scale_enable && cmd.scale_addr == 0) begin
      cmd.scale_addr = mem.alloc(4 * longint'(cmd.n), 4);
      for (int unsigned i = 0; i < cmd.n; i++) mem.write32(cmd.scale_addr + 4 * i, random_fp32());
    end

    // Command block
    job.cmd_addr = mem.alloc(64, 64);
    cmd.pack(block);
    mem.write_bytes(job.cmd_addr, block);
    job.chain.delete();
    begin
      abx_desc desc = new(job.cmd_addr, 64, 0);
      job.chain.push_back(desc);
    end

    // D buffers in whole rows, gaps holding the canary
    job.d_addr.delete();
    job.d_len.delete();
    job.d_first_row.delete();
    for (int unsigned part = 0; part < d_parts; part++) begin
      int unsigned rows = (part == d_parts - 1) ? rows_left : (rows_left + d_parts - part - 1) / (d_parts - part);
      longint unsigned bytes = longint'(rows) * cmd.d_stride();
      longint unsigned addr = mem.alloc(bytes, 1 << ($urandom % 7));
      abx_desc desc = new(addr, int'(bytes), ABX_DESC_F_WRITE);
      mem.fill_value(addr, int'(bytes), job.canary);
      job.d_addr.push_back(addr);
      job.d_len.push_back(bytes);
      job.d_first_row.push_back(first_row);
      job.chain.push_back(desc);
      first_row += rows;
      rows_left -= rows;
    end

    // Status buffer
    job.status_addr = mem.alloc(job.status_len, 1 << ($urandom % 5));
    mem.fill_value(job.status_addr, job.status_len, job.canary);
    begin
      abx_desc desc = new(job.status_addr, job.status_len, ABX_DESC_F_WRITE);
      job.chain.push_back(desc);
    end
  endfunction

  // Publish the chain and the avail entry
  function void post(abx_job job);
    job.desc_index.delete();
    job.queue = geom.queue;
    if (job.indirect) begin
      abx_desc head = new(0, 16 * job.chain.size(), ABX_DESC_F_INDIRECT);
      job.table_addr = mem.alloc(16 * job.chain.size(), 16);
      head.addr = job.table_addr;
      foreach (job.chain[i]) begin
        abx_desc entry = job.chain[i];
        if (i + 1 < job.chain.size()) begin
          entry.flags |= ABX_DESC_F_NEXT;
          if (entry.next < 0) entry.next = i + 1;
        end
        write_desc(job.table_addr, i, entry);
      end
      job.head = take_desc();
      job.desc_index.push_back(job.head);
      write_desc(geom.desc_base, job.head, head);
    end else begin
      foreach (job.chain[i]) job.desc_index.push_back(take_desc());
      foreach (job.chain[i]) begin
        abx_desc entry = job.chain[i];
        if (i + 1 < job.chain.size()) begin
          entry.flags |= ABX_DESC_F_NEXT;
          if (entry.next < 0) entry.next = job.desc_index[i+1];
        end
        write_desc(geom.desc_base, job.desc_index[i], entry);
      end
      job.head = job.desc_index[0];
    end

    if (scoreboard != null) scoreboard.predict(job, geom);
    job.avail_index = avail_idx;
    job.seq = posted;
    job.post_cycle = clock.cycle;
    mem.write16(geom.avail_slot_addr(avail_idx), 16'(job.head));
    avail_idx++;
    mem.write16(geom.avail_idx_addr(), avail_idx);
    posted++;
    pending.push_back(job);
    if (monitor != null) monitor.job_posted(job, geom);
    if (!verbose) return;
    if (job.predicted)
      abx_tb_report::info($sformatf(
                          "posted %s, model expects code %0h len %0d with %0d writes",
                          job.describe(),
                          job.exp_code,
                          job.exp_used_len,
                          job.exp_writes.size()
                          ));
    else abx_tb_report::info($sformatf("posted %s without a prediction", job.describe()));
  endfunction

  // Post once the table and the ring have room, collecting returns meanwhile
  task automatic post_when_free(abx_job job, longint unsigned timeout = 500_000);
    int unsigned needed = job.indirect ? 1 : job.chain.size();
    longint unsigned start = clock.cycle;
    while (desc_free < needed || pending.size() >= geom.size) begin
      repeat (16) @(posedge axil.vif.clk);
      void'(collect());
      if (clock.cycle - start > timeout) begin
        abx_tb_report::error(
            $sformatf(
            "queue %0d: no room to post %s after %0d cycles", geom.queue, job.describe(), timeout));
        return;
      end
    end
    post(job);
  endtask

  // Ring the doorbell unless the engine asked for no notification
  task automatic notify(bit force_doorbell = 0);
    bit [15:0] flags = mem.read16(geom.used_flags_addr());
    if (!force_doorbell && honor_no_notify && (flags & ABX_USED_F_NO_NOTIFY) != 0) begin
      doorbells_skipped++;
      return;
    end
    doorbells++;
    axil.write32(qreg(ABX_Q_DOORBELL), 32'h1);
  endtask

  // Collect used elements written since the last call
  function int unsigned collect();
    bit [15:0] used_idx = mem.read16(geom.used_idx_addr());
    int unsigned count = 0;
    if (monitor != null) monitor.update();
    while (used_seen != used_idx) begin
      longint unsigned elem = geom.used_elem_addr(used_seen);
      abx_job job;
      if (pending.size() == 0) begin
        abx_tb_report::error(
            $sformatf("queue %0d used.idx %0d passes avail.idx %0d", geom.queue, used_idx, avail_idx
            ));
        used_seen = used_idx;
        break;
      end
      job = pending.pop_front();
      job.used_id = mem.read32(elem);
      job.used_len = mem.read32(elem + 4);
      job.used_cycle = clock.cycle;
      for (int i = 0; i < 16; i++) job.status[i] = mem.read8(job.status_addr + i);
      job.done = 1;
      if (job.used_id != job.head)
        abx_tb_report::error($sformatf(
                             "queue %0d used element %0d names head %0d, expected %s",
                             geom.queue,
                             used_seen,
                             job.used_id,
                             job.describe()
                             ));
      foreach (job.desc_index[i]) begin
        desc_busy[job.desc_index[i]] = 0;
        desc_free++;
      end
      if (scoreboard != null) scoreboard.check(job, geom);
      if (monitor != null) monitor.job_returned(job);
      finished.push_back(job);
      completed++;
      count++;
      used_seen++;
    end
    return count;
  endfunction

  // Wait until every posted job has its used element
  task automatic drain(longint unsigned timeout = 2_000_000, int unsigned poll = 16);
    longint unsigned start = clock.cycle;
    void'(collect());
    while (pending.size() > 0) begin
      repeat (poll) @(posedge axil.vif.clk);
      void'(collect());
      if (clock.cycle - start > timeout) begin
        abx_tb_report::error(
            $sformatf(
            "queue %0d: %0d jobs not returned after %0d cycles", geom.queue, pending.size(), timeout
            ));
        return;
      end
    end
  endtask

  task automatic wait_irq(longint unsigned timeout = 100_000);
    longint unsigned start = clock.cycle;
    while (!irq_vif.irq[geom.queue]) begin
      @(posedge irq_vif.clk);
      if (clock.cycle - start > timeout) begin
        abx_tb_report::error($sformatf(
                             "queue %0d interrupt not raised in %0d cycles", geom.queue, timeout));
        return;
      end
    end
  endtask

  static function bit [31:0] random_fp32();
    bit [31:0] value;
    value[31] = 1'($urandom);
    value[30:23] = 8'(120 + $urandom % 14);
    value[22:0] = 23'($urandom);
    return value;
  endfunction
endclass
