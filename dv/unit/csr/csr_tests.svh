// Register block tests

// Reset values of every global register, every queue page and unmapped space
task automatic test_reset_values();
  begin_test("reset_values");
  block_reset();
  for (int offset = 0; offset < 'h1000; offset += 4) begin
    bit [31:0] want;
    case (16'(offset))
      G_ID: want = 32'h4142_5831;
      G_VERSION: want = 32'h0001_0000;
      G_BUILD0: want = spec_build0();
      G_BUILD1: want = spec_build1();
      G_STATUS: want = 32'h0000_0001;
      G_SCRUB_CTRL: want = 32'h0010_0001;
      default: want = 32'h0;
    endcase
    expect_read(16'(offset), want, $sformatf("page 0 offset %h", offset));
  end
  for (int page = 1; page < 16; page++) begin
    for (int offset = 0; offset < 'h80; offset += 4) begin
      expect_read(16'(page * 'h1000 + offset), 0, $sformatf("page %0d offset %h", page, offset));
    end
    for (int i = 0; i < 8; i++) begin
      int offset = 'h80 + 4 * $urandom_range(0, 'h3DF);
      expect_read(16'(page * 'h1000 + offset), 0, $sformatf("page %0d offset %h", page, offset));
    end
  end
  check(scrub_en == 1'b1 && scrub_interval == 24'h1000, "scrub outputs at reset");
  check(quiesce == 1'b0 && irq == '0 && q_doorbell == '0 && q_reset_req == '0,
        "control outputs at reset");
  for (int q = 0; q < NQ; q++) begin
    check(q_cfg[q] == '0, $sformatf("queue %0d configuration at reset", q));
  end
  end_test();
endtask

// Access types: RW, RO, WO, RC and W1S as the tables give them
task automatic test_access_types();
  int q = $urandom_range(0, NQ - 1);
  begin_test("access_types");
  block_reset();

  // Read-only globals ignore writes
  wr(G_ID, 32'h0);
  wr(G_VERSION, 32'h0);
  wr(G_BUILD0, 32'h0);
  wr(G_BUILD1, 32'h0);
  wr(G_STATUS, 32'hFFFF_FFFF);
  wr(G_ERR_INFO, 32'hFFFF_FFFF);
  wr(G_ERR_ADDR_LO, 32'hFFFF_FFFF);
  wr(G_ERR_ADDR_HI, 32'hFFFF_FFFF);
  wr(G_SCRUB_COUNT, 32'hFFFF_FFFF);
  wr(G_ECC_CORRECTED, 32'h1234);
  wr(G_ERR_OVERFLOW, 32'h1234);
  expect_read(G_ID, 32'h4142_5831, "ID after a write");
  expect_read(G_VERSION, 32'h0001_0000, "VERSION after a write");
  expect_read(G_BUILD0, spec_build0(), "BUILD0 after a write");
  expect_read(G_BUILD1, spec_build1(), "BUILD1 after a write");
  expect_read(G_STATUS, 32'h1, "STATUS after a write");
  expect_read(G_ERR_INFO, 32'h0, "ERR_INFO after a write");
  expect_read(G_ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO after a write");
  expect_read(G_ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI after a write");
  expect_read(G_SCRUB_COUNT, 32'h0, "SCRUB_COUNT after a write");
  expect_read(G_ECC_CORRECTED, 32'h0, "ECC_CORRECTED after a write");
  expect_read(G_ERR_OVERFLOW, 32'h0, "ERR_OVERFLOW after a write");

  // CTRL keeps only QUIESCE
  wr(G_CTRL, 32'hFFFF_FFFF);
  expect_read(G_CTRL, 32'h1, "CTRL reserved bits");
  check(quiesce == 1'b1, "quiesce output set");
  wr(G_CTRL, 32'h0);
  expect_read(G_CTRL, 32'h0, "CTRL cleared");
  check(quiesce == 1'b0, "quiesce output cleared");

  // SCRUB_CTRL keeps ENABLE and INTERVAL
  wr(G_SCRUB_CTRL, 32'hFFFF_FFFF);
  expect_read(G_SCRUB_CTRL, 32'hFFFF_FF01, "SCRUB_CTRL reserved bits");
  check(scrub_en == 1'b1, "scrub enable set");
  wr(G_SCRUB_CTRL, 32'h0000_0500);
  expect_read(G_SCRUB_CTRL, 32'h0000_0500, "SCRUB_CTRL small interval");
  check(scrub_en == 1'b0 && scrub_interval == 24'd16, "an interval below 16 acts as 16");
  wr(G_SCRUB_CTRL, 32'h0012_3401);
  check(scrub_en == 1'b1 && scrub_interval == 24'h1234, "scrub interval passed on");
  wr(G_SCRUB_CTRL, 32'h0010_0001);

  // Write-only globals read zero
  expect_read(G_ERR_POP, 32'h0, "ERR_POP reads zero");

  // Queue ring registers are read-write while the queue is disabled
  wr(qpage(q, Q_DESC_LO), 32'hA5A5_5A50);
  wr(qpage(q, Q_DESC_HI), 32'h0123_4567);
  wr(qpage(q, Q_AVAIL_LO), 32'hFFFF_FFFE);
  wr(qpage(q, Q_AVAIL_HI), 32'h89AB_CDEF);
  wr(qpage(q, Q_USED_LO), 32'h1357_9BDC);
  wr(qpage(q, Q_USED_HI), 32'hFEDC_BA98);
  wr(qpage(q, Q_SIZE), 32'hFFFF_ABCD);
  expect_read(qpage(q, Q_DESC_LO), 32'hA5A5_5A50, "DESC_LO");
  expect_read(qpage(q, Q_DESC_HI), 32'h0123_4567, "DESC_HI");
  expect_read(qpage(q, Q_AVAIL_LO), 32'hFFFF_FFFE, "AVAIL_LO");
  expect_read(qpage(q, Q_AVAIL_HI), 32'h89AB_CDEF, "AVAIL_HI");
  expect_read(qpage(q, Q_USED_LO), 32'h1357_9BDC, "USED_LO");
  expect_read(qpage(q, Q_USED_HI), 32'hFEDC_BA98, "USED_HI");
  expect_read(qpage(q, Q_SIZE), 32'h0000_ABCD, "SIZE keeps bits 15:0");
  check(
      q_cfg[q].desc_addr == 64'h0123_4567_A5A5_5A50 &&
        q_cfg[q].avail_addr == 64'h89AB_CDEF_FFFF_FFFE &&
        q_cfg[q].used_addr == 64'hFEDC_BA98_1357_9BDC && !q_cfg[q].enable,
      "queue configuration outputs");

  // Interrupt control
  wr(qpage(q, Q_IRQ_CTRL), 32'hFFFF_FFFF);
  expect_read(qpage(q, Q_IRQ_CTRL), 32'hFFFF_0001, "IRQ_CTRL reserved bits");
  wr(qpage(q, Q_IRQ_TIMER), 32'hFFFF_FFFF);
  expect_read(qpage(q, Q_IRQ_TIMER), 32'hFFFF_FFFF, "IRQ_TIMER");
  wr(qpage(q, Q_IRQ_CTRL), 32'h0);
  wr(qpage(q, Q_IRQ_TIMER), 32'h0);

  // Write-only and read-only queue registers
  expect_read(qpage(q, Q_DOORBELL), 32'h0, "DOORBELL reads zero");
  expect_read(qpage(q, Q_IRQ_ACK), 32'h0, "IRQ_ACK reads zero");
  wr(qpage(q, Q_STATUS), 32'hFFFF_FFFF);
  wr(qpage(q, Q_IRQ_STATUS), 32'hFFFF_FFFF);
  wr(qpage(q, Q_LAST_AVAIL), 32'hFFFF_FFFF);
  wr(qpage(q, Q_USED_IDX), 32'hFFFF_FFFF);
  expect_read(qpage(q, Q_STATUS), 32'h0, "STATUS after a write");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0, "IRQ_STATUS after a write");
  expect_read(qpage(q, Q_LAST_AVAIL), 32'h0, "LAST_AVAIL after a write");
  expect_read(qpage(q, Q_USED_IDX), 32'h0, "USED_IDX after a write");

  // Index registers show the ring and completion units' values
  q_last_avail[q] = 16'hBEEF;
  q_used_idx[q]   = 16'h1234;
  expect_read(qpage(q, Q_LAST_AVAIL), 32'h0000_BEEF, "LAST_AVAIL follows the ring");
  expect_read(qpage(q, Q_USED_IDX), 32'h0000_1234, "USED_IDX follows completion");
  q_last_avail[q] = '0;
  q_used_idx[q] = '0;

  // STATUS.IDLE follows the lifecycle unit
  idle = 1'b0;
  expect_read(G_STATUS, 32'h0, "STATUS.IDLE low");
  idle = 1'b1;
  expect_read(G_STATUS, 32'h1, "STATUS.IDLE high");

  // Other queues are untouched
  for (int other = 0; other < NQ; other++) begin
    if (other != q) expect_read(qpage(other, Q_DESC_LO), 32'h0, "other queue page");
  end
  end_test();
endtask

// Partial strobes change nothing and answer SLVERR; unmapped writes answer OKAY
task automatic test_partial_strobe();
  bit [1:0] resp;
  int q = $urandom_range(0, NQ - 1);
  begin_test("partial_strobe");
  block_reset();
  wr(qpage(q, Q_DESC_LO), 32'h1111_1110);
  for (int strb = 0; strb < 15; strb++) begin
    axil_write(qpage(q, Q_DESC_LO), 32'hFFFF_FFF0, resp, 4'(strb));
    check(resp == SLVERR, $sformatf("strobe %b answered %0d", 4'(strb), resp));
  end
  expect_read(qpage(q, Q_DESC_LO), 32'h1111_1110, "DESC_LO after partial writes");

  // A partial enable, doorbell or pop does nothing
  setup_queue(q);
  wr(qpage(q, Q_CTRL), 32'h0);
  step(4);
  begin
    int prior = doorbells[q];
    axil_write(qpage(q, Q_CTRL), 32'h1, resp, 4'b0001);
    check(resp == SLVERR, "partial CTRL write answered SLVERR");
    step(3);
    check(!q_cfg[q].enable && doorbells[q] == prior, "partial CTRL write enables nothing");
    expect_read(qpage(q, Q_STATUS), 32'h0, "STATUS after a partial enable");
  end
  axil_write(G_CTRL, 32'h1, resp, 4'b1110);
  check(resp == SLVERR && !quiesce, "partial global CTRL write");

  // Unmapped offsets and pages past the last queue
  axil_write(16'h0018, 32'hFFFF_FFFF, resp);
  check(resp == OKAY, "unmapped page 0 write answered OKAY");
  expect_read(16'h0018, 0, "unmapped page 0 offset");
  axil_write(qpage(q, 16'h01C), 32'hFFFF_FFFF, resp);
  check(resp == OKAY, "unmapped queue offset write answered OKAY");
  expect_read(qpage(q, 16'h01C), 0, "unmapped queue offset");
  for (int page = NQ + 1; page < 16; page++) begin
    axil_write(16'(page * 'h1000), 32'hFFFF_FFFF, resp);
    check(resp == OKAY, $sformatf("page %0d write answered OKAY", page));
    expect_read(16'(page * 'h1000), 0, $sformatf("page %0d reads zero", page));
  end
  axil_write(16'h0018, 32'hFFFF_FFFF, resp, 4'b0011);
  check(resp == SLVERR, "partial write to an unmapped offset answered SLVERR");
  end_test();
endtask

// Pulse one counter input n times
task automatic pulse_counter(int which, int n);
  for (int i = 0; i < n; i++) begin
    case (which)
      0: cnt_ecc_corr = 1'b1;
      1: cnt_ecc_uncorr = 1'b1;
      2: cnt_cksum = 1'b1;
      3: cnt_retry = 1'b1;
      4: begin
        stray_r_valid = 1'b1;
        stray_r_id = AXI_ID_W'($urandom);
      end
      6: cnt_scrub_corr = 1'b1;
      7: cnt_scrub_uncorr = 1'b1;
      default: scrub_pass = 1'b1;
    endcase
    step();
    {cnt_ecc_corr, cnt_ecc_uncorr, cnt_cksum, cnt_retry, stray_r_valid, scrub_pass} = '0;
    {cnt_scrub_corr, cnt_scrub_uncorr} = '0;
    step($urandom_range(0, 2));
  end
endtask

// Read-clear counters and the scrub sweep count
task automatic test_counters();
  bit [15:0] offsets[8] = '{
      G_ECC_CORRECTED,
      G_ECC_UNCORRECTABLE,
      G_CSUM_MISMATCH,
      G_TILE_RETRY,
      G_STRAY_RESPONSE,
      G_SCRUB_COUNT,
      G_SCRUB_CORRECTED,
      G_SCRUB_UNCORRECTABLE
  };
  begin_test("counters");
  block_reset();
  for (int which = 0; which < 8; which++) begin
    int n = $urandom_range(1, 40);
    if (which == 5) continue;
    pulse_counter(which, n);
    expect_read(offsets[which], 32'(n), $sformatf("counter %h after %0d events", offsets[which], n
                ));
    expect_read(offsets[which], 0, $sformatf("counter %h after its read", offsets[which]));
    for (int other = 0; other < 8; other++) begin
      if (other != which && other != 5) expect_read(offsets[other], 0, "other counters untouched");
    end
  end
  begin
    int n = $urandom_range(1, 30);
    pulse_counter(5, n);
    expect_read(G_SCRUB_COUNT, 32'(n), "SCRUB_COUNT counts sweeps");
    expect_read(G_SCRUB_COUNT, 32'(n), "SCRUB_COUNT is not cleared by a read");
  end

  // Saturate at 0xFFFF_FFFF, starting a few events short
  dut.g_counter[3].u_counter.count_r = 32'hFFFF_FFFD;
  pulse_counter(2, 5);
  expect_read(G_CSUM_MISMATCH, 32'hFFFF_FFFF, "CSUM_MISMATCH saturates");
  expect_read(G_CSUM_MISMATCH, 32'h0, "CSUM_MISMATCH read after saturation");
  end_test();
endtask

// Requests that meet in one cycle
task automatic test_same_cycle();
  int q = $urandom_range(0, NQ - 1);
  begin_test("same_cycle");
  block_reset();

  // An RC read and increments around it: the read returns what came before its clear,
  // and an increment in the clearing cycle is kept. The clearing cycle is found inside.
  pulse_counter(3, 3);
  step();
  begin
    int before_clear = 0;
    int after_clear = 0;
    bit cleared = 0;
    bit met = 0;
    arvalid = 1'b1;
    araddr  = G_TILE_RETRY;
    for (int i = 0; i < 4; i++) begin
      cnt_retry = 1'b1;
      #1;
      if (dut.counter_clear[4]) begin
        cleared = 1;
        met = 1;
      end
      if (cleared) after_clear++;
      else before_clear++;
      step();
      if (ar_hs) arvalid = 1'b0;
    end
    cnt_retry = 1'b0;
    arvalid = 1'b0;
    rready = 1'b1;
    while (!r_hs) step();
    rready = 1'b0;
    check(met, "an increment met the clearing read");
    check(r_data_seen == 32'(3 + before_clear), $sformatf(
          "RC read returned %0d, expected %0d", r_data_seen, 3 + before_clear));
    expect_read(G_TILE_RETRY, 32'(after_clear), "increments from the clearing cycle are kept");
  end

  // A read and a write of one register in one cycle: the read sees the old value
  wr(qpage(q, Q_USED_LO), 32'hAAAA_0000);
  step();
  awvalid = 1'b1;
  awaddr  = qpage(q, Q_USED_LO);
  wvalid  = 1'b1;
  wdata   = 32'h5555_0004;
  wstrb   = 4'hF;
  arvalid = 1'b1;
  araddr  = qpage(q, Q_USED_LO);
  bready  = 1'b1;
  rready  = 1'b1;
  step();
  check(aw_hs && w_hs && ar_hs, "write and read accepted in one cycle");
  {awvalid, wvalid, arvalid} = '0;
  begin
    bit got_b = 0;
    bit got_r = 0;
    for (int i = 0; i < 20 && !(got_b && got_r); i++) begin
      step();
      got_b |= b_hs;
      got_r |= r_hs;
    end
    check(got_b && got_r, "both responses arrive");
  end
  {bready, rready} = '0;
  check(r_data_seen == 32'hAAAA_0000, $sformatf("meeting read returned %h", r_data_seen));
  expect_read(qpage(q, Q_USED_LO), 32'h5555_0004, "meeting write took effect");

  // IRQ_ACK and a completion in one cycle are both applied
  q_done_count[q] = 3'd4;
  q_done_valid[q] = 1'b1;
  step();
  q_done_valid[q] = 1'b0;
  q_done_count[q] = 3'd1;
  step();
  awvalid = 1'b1;
  awaddr = qpage(q, Q_IRQ_ACK);
  wvalid = 1'b1;
  wdata = 32'd2;
  bready = 1'b1;
  q_done_count[q] = 3'd3;
  q_done_valid[q] = 1'b1;
  step();
  check(aw_hs && w_hs, "acknowledgement in the completion's cycle");
  {awvalid, wvalid, q_done_valid[q]} = '0;
  while (!b_hs) step();
  bready = 1'b0;
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd5, "PENDING after a meeting completion and ack");
  wr(qpage(q, Q_IRQ_ACK), 32'hFFFF);
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd0, "PENDING drops to zero");
  end_test();
endtask

// Pop and check every log entry of one kind, returning how many there were
task automatic pop_log(input bit [7:0] code, input int q, input bit [15:0] head, output int count);
  bit [31:0] info;
  count = 0;
  forever begin
    axil_read(G_ERR_INFO, info);
    if (!info[15]) break;
    check(info[7:0] == code && info[10:8] == 3'(q) && info[31:16] == head, $sformatf(
          "log entry %h, expected code %h queue %0d head %h", info, code, q, head));
    wr(G_ERR_POP, 32'h0);
    count++;
  end
endtask

// Enabling checks the size and the ring alignment
typedef struct {
  bit [63:0] desc;
  bit [63:0] avail;
  bit [63:0] used;
  bit [15:0] size;
  bit ok;
} enable_case_t;

task automatic test_enable_check();
  int q = $urandom_range(0, NQ - 1);
  int count;
  enable_case_t cases[$];
  begin_test("enable_check");
  block_reset();
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0004, 16'd0, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0004, 16'd3, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0004, 16'hC000, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0004, 16'hFFFF, 0});
  cases.push_back('{64'h1_0000_0018, 64'h2_0000_0002, 64'h3_0000_0004, 16'd8, 0});
  cases.push_back('{64'h1_0000_0011, 64'h2_0000_0002, 64'h3_0000_0004, 16'd8, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0003, 64'h3_0000_0004, 16'd8, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0006, 16'd8, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0005, 16'd8, 0});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0004, 16'd1, 1});
  cases.push_back('{64'h1_0000_0010, 64'h2_0000_0002, 64'h3_0000_0004, 16'h8000, 1});
  cases.push_back('{64'h0, 64'h0, 64'h0, 16'd4, 1});
  cases.push_back('{64'hFFFF_FFFF_FFFF_FFF0, 64'h2_0000_0000, 64'h3_0000_0008, 16'd256, 1});
  foreach (cases[i]) begin
    int prior = doorbells[q];
    int log2 = 0;
    for (int b = 0; b < 16; b++) if (cases[i].size[b]) log2 = b;
    wr(qpage(q, Q_DESC_LO), cases[i].desc[31:0]);
    wr(qpage(q, Q_DESC_HI), cases[i].desc[63:32]);
    wr(qpage(q, Q_AVAIL_LO), cases[i].avail[31:0]);
    wr(qpage(q, Q_AVAIL_HI), cases[i].avail[63:32]);
    wr(qpage(q, Q_USED_LO), cases[i].used[31:0]);
    wr(qpage(q, Q_USED_HI), cases[i].used[63:32]);
    wr(qpage(q, Q_SIZE), {16'd0, cases[i].size});
    wr(qpage(q, Q_CTRL), 32'h1);
    step(3);
    if (cases[i].ok) begin
      expect_read(qpage(q, Q_STATUS), ST_ENABLED | (32'h23 << 8), $sformatf("case %0d enabled", i));
      expect_read(qpage(q, Q_CTRL), 32'h1, $sformatf("case %0d CTRL.ENABLE", i));
      check(doorbells[q] == prior + 1, $sformatf("case %0d enable rings the doorbell", i));
      check(
          q_cfg[q].enable && q_cfg[q].size_log2 == 4'(log2) &&
            q_cfg[q].desc_addr == cases[i].desc && q_cfg[q].avail_addr == cases[i].avail &&
            q_cfg[q].used_addr == cases[i].used,
          $sformatf("case %0d configuration", i));
      pop_log(8'h23, q, 16'h0, count);
      check(count == 0, $sformatf("case %0d logged nothing", i));

      // A second enable has no effect
      wr(qpage(q, Q_CTRL), 32'h1);
      step(3);
      check(doorbells[q] == prior + 1, "enable while enabled rings nothing");
      wr(qpage(q, Q_CTRL), 32'h0);
      step(3);
      expect_read(qpage(q, Q_STATUS), 32'h23 << 8, "disabled again");
    end else begin
      expect_read(qpage(q, Q_STATUS), ST_ENABLE_FAILED | (32'h23 << 8), $sformatf(
                  "case %0d ENABLE_FAILED and LAST_ERROR", i));
      check(!q_cfg[q].enable && doorbells[q] == prior, $sformatf("case %0d stays disabled", i));
      pop_log(8'h23, q, 16'h0, count);
      check(count == 1, $sformatf("case %0d logged %0d ENABLE_FAILED entries", i, count));
    end
  end

  // A successful enable clears ENABLE_FAILED
  wr(qpage(q, Q_SIZE), 32'd5);
  wr(qpage(q, Q_CTRL), 32'h1);
  expect_read(qpage(q, Q_STATUS), ST_ENABLE_FAILED | (32'h23 << 8), "failed again");
  wr(qpage(q, Q_SIZE), 32'd16);
  wr(qpage(q, Q_CTRL), 32'h1);
  expect_read(qpage(q, Q_STATUS), ST_ENABLED | (32'h23 << 8), "success clears ENABLE_FAILED");
  pop_log(8'h23, q, 16'h0, count);
  end_test();
endtask

// Ring registers are locked while enabled, active, resetting or in needs-reset
task automatic test_locking();
  int q = $urandom_range(0, NQ - 1);
  bit [15:0] ring_regs[7] = '{
      Q_DESC_LO,
      Q_DESC_HI,
      Q_AVAIL_LO,
      Q_AVAIL_HI,
      Q_USED_LO,
      Q_USED_HI,
      Q_SIZE
  };
  int count;
  begin_test("locking");
  block_reset();
  setup_queue(q);
  step(3);

  // Enabled: every ring register write is ignored and logged with its offset
  foreach (ring_regs[i]) begin
    bit [31:0] prior;
    axil_read(qpage(q, ring_regs[i]), prior);
    wr(qpage(q, ring_regs[i]), ~prior);
    expect_read(qpage(q, ring_regs[i]), prior, $sformatf("locked offset %h", ring_regs[i]));
    expect_read(qpage(q, Q_STATUS), ST_ENABLED | (32'h24 << 8), "LAST_ERROR is REG_LOCKED");
    pop_log(8'h24, q, ring_regs[i], count);
    check(count == 1, $sformatf("offset %h logged %0d times", ring_regs[i], count));
  end

  // Other registers stay writable
  wr(qpage(q, Q_IRQ_TIMER), 32'd99);
  expect_read(qpage(q, Q_IRQ_TIMER), 32'd99, "IRQ_TIMER writable while enabled");
  wr(qpage(q, Q_IRQ_TIMER), 32'd0);

  // Disabled while still active: draining, still locked
  m_active[q] = 1;
  wr(qpage(q, Q_CTRL), 32'h0);
  step(2);
  expect_read(qpage(q, Q_STATUS), ST_ACTIVE | (32'h24 << 8), "draining shows ACTIVE only");
  wr(qpage(q, Q_USED_HI), 32'h7777);
  expect_read(qpage(q, Q_USED_HI), 32'h0, "locked while draining");
  pop_log(8'h24, q, Q_USED_HI, count);
  check(count == 1, "draining write logged");

  // Inactive and disabled: writable, nothing logged
  m_active[q] = 0;
  step(3);
  expect_read(qpage(q, Q_STATUS), 32'h24 << 8, "disabled and inactive");
  wr(qpage(q, Q_USED_HI), 32'h7777);
  expect_read(qpage(q, Q_USED_HI), 32'h7777, "writable once disabled and inactive");
  pop_log(8'h24, q, Q_USED_HI, count);
  check(count == 0, "unlocked write logged nothing");

  // Resetting
  wr(qpage(q, Q_CTRL), 32'h2);
  wr(qpage(q, Q_SIZE), 32'd2);
  expect_read(qpage(q, Q_SIZE), 32'd64, "locked while resetting");
  pop_log(8'h24, q, Q_SIZE, count);
  check(count == 1, "write while resetting logged");
  repeat (RESET_CYCLES + 5) step();
  wr(qpage(q, Q_SIZE), 32'd2);
  expect_read(qpage(q, Q_SIZE), 32'd2, "writable after the reset");

  // Needs-reset
  setup_queue(q);
  m_enter_nr[q] = 1;
  step(4);
  wr(qpage(q, Q_DESC_HI), 32'h5);
  expect_read(qpage(q, Q_DESC_HI), 32'h1, "locked in needs-reset");
  pop_log(8'h24, q, Q_DESC_HI, count);
  check(count == 1, "write in needs-reset logged");
  wr(qpage(q, Q_CTRL), 32'h2);
  repeat (RESET_CYCLES + 5) step();
  end_test();
endtask

// Doorbells reach only enabled queues that are not resetting
task automatic test_doorbells();
  int q = $urandom_range(0, NQ - 1);
  int prior[NQ];
  begin_test("doorbells");
  block_reset();

  // Disabled: dropped
  prior[q] = doorbells[q];
  wr(qpage(q, Q_DOORBELL), 32'h0);
  step(3);
  check(doorbells[q] == prior[q], "doorbell to a disabled queue dropped");

  // Enabled: one pulse per write, on its own queue only
  setup_queue(q);
  step(3);
  foreach (prior[i]) prior[i] = doorbells[i];
  for (int i = 0; i < 5; i++) wr(qpage(q, Q_DOORBELL), 32'(i));
  step(3);
  foreach (prior[i]) begin
    check(doorbells[i] == prior[i] + ((i == q) ? 5 : 0), $sformatf("doorbells of queue %0d", i));
  end

  // During quiesce: passed on so that the ring latches it
  wr(G_CTRL, 32'h1);
  prior[q] = doorbells[q];
  wr(qpage(q, Q_DOORBELL), 32'h0);
  step(3);
  check(doorbells[q] == prior[q] + 1, "doorbell during quiesce latched");

  // Clearing quiesce rings every enabled queue and no other
  foreach (prior[i]) prior[i] = doorbells[i];
  wr(G_CTRL, 32'h0);
  step(3);
  foreach (prior[i]) begin
    check(doorbells[i] == prior[i] + ((i == q) ? 1 : 0), $sformatf(
          "quiesce release doorbells of queue %0d", i));
  end

  // Draining: dropped
  m_active[q] = 1;
  wr(qpage(q, Q_CTRL), 32'h0);
  prior[q] = doorbells[q];
  wr(qpage(q, Q_DOORBELL), 32'h0);
  step(3);
  check(doorbells[q] == prior[q], "doorbell to a draining queue dropped");

  // Re-enable while draining: the enable rings
  wr(qpage(q, Q_CTRL), 32'h1);
  step(3);
  check(doorbells[q] == prior[q] + 1, "enable while draining rings");
  m_active[q] = 0;

  // Resetting: dropped, and so is an enable
  wr(qpage(q, Q_CTRL), 32'h2);
  prior[q] = doorbells[q];
  wr(qpage(q, Q_DOORBELL), 32'h0);
  wr(qpage(q, Q_CTRL), 32'h1);
  step(3);
  check(doorbells[q] == prior[q] && !q_cfg[q].enable, "doorbell and enable while resetting");
  repeat (RESET_CYCLES + 5) step();

  // Needs-reset: dropped
  setup_queue(q);
  m_enter_nr[q] = 1;
  step(4);
  prior[q] = doorbells[q];
  wr(qpage(q, Q_DOORBELL), 32'h0);
  step(3);
  check(doorbells[q] == prior[q], "doorbell in needs-reset dropped");
  wr(qpage(q, Q_CTRL), 32'h2);
  repeat (RESET_CYCLES + 5) step();
  end_test();
endtask

// Queue reset through CTRL.RESET
task automatic test_queue_reset();
  int q = $urandom_range(0, NQ - 1);
  int count;
  begin_test("queue_reset");
  block_reset();
  setup_queue(q);
  step(3);

  // A failed enable prior the reset leaves ENABLE_FAILED and LAST_ERROR for it to clear
  wr(qpage(q, Q_CTRL), 32'h0);
  wr(qpage(q, Q_SIZE), 32'd3);
  wr(qpage(q, Q_CTRL), 32'h1);
  pop_log(8'h23, q, 16'h0, count);
  wr(qpage(q, Q_SIZE), 32'd8);
  wr(qpage(q, Q_CTRL), 32'h1);
  expect_read(qpage(q, Q_STATUS), ST_ENABLED | (32'h23 << 8), "enabled with an old error");

  // RESETTING shows at once, ENABLED clears, one request goes out
  reset_reqs[q] = 0;
  wr(qpage(q, Q_CTRL), 32'h2);
  expect_read(qpage(q, Q_STATUS), ST_RESETTING | (32'h23 << 8), "RESETTING at once");
  expect_read(qpage(q, Q_CTRL), 32'h2, "CTRL.RESET reads 1 during the reset");
  check(reset_reqs[q] == 1 && !q_cfg[q].enable, "one reset request, enable cleared");

  // A second reset and an enable are ignored
  wr(qpage(q, Q_CTRL), 32'h2);
  wr(qpage(q, Q_CTRL), 32'h1);
  step(2);
  check(reset_reqs[q] == 1 && !q_cfg[q].enable, "reset and enable while resetting ignored");

  // The end leaves RESET_DONE only
  repeat (RESET_CYCLES + 5) step();
  expect_read(qpage(q, Q_STATUS), ST_RESET_DONE, "RESET_DONE only after the reset");
  expect_read(qpage(q, Q_CTRL), 32'h0, "CTRL after the reset");

  // The next enable clears RESET_DONE at once
  wr(qpage(q, Q_CTRL), 32'h1);
  expect_read(qpage(q, Q_STATUS), ST_ENABLED, "enable clears RESET_DONE");

  // RESET and ENABLE together: the reset runs and the queue ends disabled
  wr(qpage(q, Q_CTRL), 32'h3);
  expect_read(qpage(q, Q_STATUS), ST_RESETTING, "RESET with ENABLE resets");
  repeat (RESET_CYCLES + 5) step();
  expect_read(qpage(q, Q_STATUS), ST_RESET_DONE, "RESET with ENABLE ends disabled");
  check(reset_reqs[q] == 2, "second reset requested once");

  // A reset of a disabled queue, then a reset clears RESET_DONE at once
  wr(qpage(q, Q_CTRL), 32'h2);
  expect_read(qpage(q, Q_STATUS), ST_RESETTING, "reset clears RESET_DONE at once");
  repeat (RESET_CYCLES + 5) step();

  // The interrupt registers survive a queue reset
  wr(qpage(q, Q_IRQ_CTRL), 32'h0003_0001);
  wr(qpage(q, Q_IRQ_TIMER), 32'd1000);
  q_done_count[q] = 3'd2;
  q_done_valid[q] = 1'b1;
  step();
  q_done_valid[q] = 1'b0;
  wr(qpage(q, Q_CTRL), 32'h2);
  repeat (RESET_CYCLES + 5) step();
  expect_read(qpage(q, Q_IRQ_CTRL), 32'h0003_0001, "IRQ_CTRL kept over a reset");
  expect_read(qpage(q, Q_IRQ_TIMER), 32'd1000, "IRQ_TIMER kept over a reset");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd2, "IRQ_STATUS kept over a reset");
  end_test();
endtask

// Needs-reset as reported by the lifecycle unit
task automatic test_needs_reset();
  int q = $urandom_range(0, NQ - 1);
  int count;
  begin_test("needs_reset");
  block_reset();
  setup_queue(q);
  step(3);
  m_enter_nr[q] = 1;
  step(4);
  expect_read(qpage(q, Q_STATUS), ST_NEEDS_RESET, "NEEDS_RESET and ENABLED clear");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0001_0000, "ERROR set on entry");
  wr(qpage(q, Q_CTRL), 32'h1);
  step(3);
  expect_read(qpage(q, Q_STATUS), ST_NEEDS_RESET, "enable ignored in needs-reset");
  pop_log(8'h23, q, 16'h0, count);
  check(count == 0 && !q_cfg[q].enable, "enable in needs-reset neither logged nor taken");
  wr(qpage(q, Q_CTRL), 32'h2);
  expect_read(qpage(q, Q_STATUS), ST_RESETTING, "reset clears NEEDS_RESET at once");
  repeat (RESET_CYCLES + 5) step();
  expect_read(qpage(q, Q_STATUS), ST_RESET_DONE, "reset from needs-reset done");
  wr(qpage(q, Q_IRQ_ACK), 32'h0001_0000);
  end_test();
endtask

// Completions for one queue
task automatic complete(int q, int n);
  while (n > 0) begin
    int k = (n > 4) ? $urandom_range(1, 4) : n;
    q_done_count[q] = 3'(k);
    q_done_valid[q] = 1'b1;
    step();
    q_done_valid[q] = 1'b0;
    n -= k;
    step($urandom_range(0, 3));
  end
endtask

// Count coalescing and acknowledgement
task automatic test_coalesce_count();
  int q = $urandom_range(0, NQ - 1);
  int waited;
  begin_test("coalesce_count");
  block_reset();
  wr(qpage(q, Q_IRQ_CTRL), 32'h0004_0001);
  complete(q, 3);
  step(12);
  check(irq[q] == 1'b0, "no interrupt below the threshold");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd3, "PENDING 3");
  complete(q, 1);
  waited = 0;
  while (!irq[q] && waited < 20) begin
    step();
    waited++;
  end
  check(irq[q] && waited <= 8, $sformatf("interrupt %0d cycles after the threshold", waited));
  check(irq == (NQ'(1) << q), "only this queue interrupts");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0004_0004, "PENDING 4 and IRQ");

  // Acknowledge below the threshold
  wr(qpage(q, Q_IRQ_ACK), 32'd1);
  step(8);
  check(!irq[q], "acknowledgement lowers the interrupt");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd3, "PENDING less COUNT");

  // The condition again, then IRQ_CTRL.ENABLE cleared
  complete(q, 2);
  step(8);
  check(irq[q], "interrupt again at 5");
  wr(qpage(q, Q_IRQ_CTRL), 32'h0004_0000);
  step(8);
  check(!irq[q], "disabled interrupt is low");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd5, "PENDING kept, IRQ low");

  // Acknowledging more than pending stops at zero
  wr(qpage(q, Q_IRQ_ACK), 32'd100);
  expect_read(qpage(q, Q_IRQ_STATUS), 32'd0, "PENDING down to zero");

  // Threshold zero never interrupts on count
  wr(qpage(q, Q_IRQ_CTRL), 32'h0000_0001);
  complete(q, 20);
  step(10);
  check(!irq[q], "threshold zero");
  wr(qpage(q, Q_IRQ_ACK), 32'hFFFF);

  // PENDING saturates at 65535
  q_done_count[q] = 3'd7;
  q_done_valid[q] = 1'b1;
  step(9400);
  q_done_valid[q] = 1'b0;
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0000_FFFF, "PENDING saturates");
  wr(qpage(q, Q_IRQ_ACK), 32'hFFFF);
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0, "PENDING cleared");
  wr(qpage(q, Q_IRQ_CTRL), 32'h0);
  end_test();
endtask

// Timer coalescing
task automatic test_coalesce_timer();
  int q = $urandom_range(0, NQ - 1);
  longint unsigned start;
  longint unsigned rise;
  begin_test("coalesce_timer");
  block_reset();
  wr(qpage(q, Q_IRQ_TIMER), 32'd40);
  wr(qpage(q, Q_IRQ_CTRL), 32'h0000_0001);
  step(60);
  check(!irq[q], "timer idle with nothing pending");

  // One completion starts the timer
  q_done_count[q] = 3'd1;
  q_done_valid[q] = 1'b1;
  step();
  q_done_valid[q] = 1'b0;
  start = cycle;
  while (!irq[q] && cycle - start < 100) step();
  rise = cycle - start;
  check(irq[q] && rise >= 40 && rise <= 48, $sformatf("timer interrupt after %0d cycles", rise));
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0006_0001, "TIMER_EXPIRED and IRQ");

  // An acknowledgement of none restarts the timer
  wr(qpage(q, Q_IRQ_ACK), 32'd0);
  start = cycle;
  step(2);
  check(!irq[q], "ack clears TIMER_EXPIRED");
  while (!irq[q] && cycle - start < 100) step();
  rise = cycle - start;
  check(irq[q] && rise >= 38 && rise <= 48, $sformatf("restarted timer after %0d cycles", rise));

  // Acknowledging the completion stops the timer
  wr(qpage(q, Q_IRQ_ACK), 32'd1);
  step(100);
  check(!irq[q], "timer stops at PENDING zero");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0, "nothing pending");

  // A zero timeout turns the timer off
  wr(qpage(q, Q_IRQ_TIMER), 32'd0);
  complete(q, 1);
  step(200);
  check(!irq[q], "timer off");
  wr(qpage(q, Q_IRQ_ACK), 32'd1);
  wr(qpage(q, Q_IRQ_CTRL), 32'h0);
  end_test();
endtask

// The error flag
task automatic test_irq_error();
  int q = $urandom_range(0, NQ - 1);
  begin_test("irq_error");
  block_reset();
  wr(qpage(q, Q_IRQ_CTRL), 32'h0000_0001);
  setup_queue(q);
  m_enter_nr[q] = 1;
  step(12);
  check(irq[q], "needs-reset raises the interrupt");
  wr(qpage(q, Q_IRQ_ACK), 32'd0);
  step(8);
  check(irq[q], "ack without ERROR keeps it");
  wr(qpage(q, Q_CTRL), 32'h2);
  repeat (RESET_CYCLES + 5) step();
  check(irq[q], "a queue reset keeps ERROR");
  wr(qpage(q, Q_IRQ_ACK), 32'h0001_0000);
  step(8);
  check(!irq[q], "ack with ERROR clears it");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0, "IRQ_STATUS clear");
  wr(qpage(q, Q_IRQ_CTRL), 32'h0);
  end_test();
endtask

// Push one entry from the lifecycle unit's side
task automatic push_log(err_log_t entry);
  log_entry = entry;
  log_valid = 1'b1;
  do step(); while (!log_hs);
  log_valid = 1'b0;
endtask

task automatic expect_entry(err_log_t entry, string what);
  expect_read(G_ERR_INFO, {entry.head, 1'b1, 4'd0, 3'(entry.qid), entry.code}, {what, " ERR_INFO"});
  expect_read(G_ERR_ADDR_LO, entry.addr[31:0], {what, " ERR_ADDR_LO"});
  expect_read(G_ERR_ADDR_HI, entry.addr[63:32], {what, " ERR_ADDR_HI"});
endtask

// Error log FIFO, pop and overflow
task automatic test_error_log();
  err_log_t entries[$];
  err_log_t entry;
  int q = $urandom_range(0, NQ - 1);
  begin_test("error_log");
  block_reset();

  // Sixteen entries fit, three more are counted
  for (int i = 0; i < 19; i++) begin
    entry.qid  = qid_t'($urandom_range(0, NQ - 1));
    entry.head = 16'($urandom);
    entry.code = 8'($urandom_range(1, 8'h26));
    entry.addr = {$urandom, $urandom};
    if (entry.code == LOG_STRAY_RESPONSE) entry.qid = '0;
    entries.push_back(entry);
    push_log(entry);
    step($urandom_range(0, 2));
  end
  expect_read(G_ERR_OVERFLOW, 32'd3, "three entries dropped");
  expect_read(G_ERR_OVERFLOW, 32'd0, "ERR_OVERFLOW read clears");
  for (int i = 0; i < 16; i++) begin
    expect_entry(entries[i], $sformatf("entry %0d", i));
    wr(G_ERR_POP, 32'h0);
  end
  expect_read(G_ERR_INFO, 32'h0, "log empty");
  wr(G_ERR_POP, 32'h0);
  expect_read(G_ERR_INFO, 32'h0, "pop of an empty log ignored");
  expect_read(G_ERR_OVERFLOW, 32'd0, "pop of an empty log counts nothing");

  // Events on a full log around a pop: the one meeting the pop is dropped and counted, the
  // next one takes the freed place. The pop's cycle is found inside.
  entries.delete();
  for (int i = 0; i < 16; i++) begin
    entry = '{qid: qid_t'(q), head: 16'(i), code: 8'h05, addr: 64'(i)};
    entries.push_back(entry);
    push_log(entry);
  end
  step();
  begin
    int pop_at = -1;
    awvalid = 1'b1;
    awaddr  = G_ERR_POP;
    wvalid  = 1'b1;
    wdata   = 32'h0;
    wstrb   = 4'hF;
    bready  = 1'b1;
    for (int i = 0; i < 5; i++) begin
      log_entry = '{qid: qid_t'(q), head: 16'hE0 + 16'(i), code: 8'h06, addr: 64'h77};
      log_valid = 1'b1;
      #1;
      if (dut.log_pop) pop_at = i;
      step();
      check(log_hs, "event accepted by the log port");
      if (aw_hs) {awvalid, wvalid} = '0;
    end
    log_valid = 1'b0;
    while (bvalid) step();
    bready = 1'b0;
    check(pop_at >= 0 && pop_at < 4, $sformatf("pop seen at step %0d", pop_at));
    expect_read(G_ERR_OVERFLOW, 32'd4, "events on a full log counted, one taken after the pop");
    for (int i = 1; i < 16; i++) begin
      expect_entry(entries[i], $sformatf("entry %0d after the meeting pop", i));
      wr(G_ERR_POP, 32'h0);
    end
    expect_entry('{qid: qid_t'(q), head: 16'hE0 + 16'(pop_at + 1), code: 8'h06, addr: 64'h77},
                 "the event after the pop");
    wr(G_ERR_POP, 32'h0);
  end
  expect_read(G_ERR_INFO, 32'h0, "log empty after the meeting pop");

  // LAST_ERROR follows the queue's latest entry, also one dropped, never a stray
  push_log('{qid: qid_t'(q), head: 16'd1, code: 8'h17, addr: 64'h0});
  expect_read(qpage(q, Q_STATUS), 32'h17 << 8, "LAST_ERROR from a job entry");
  pulse_stray(1'b1, 4'h3);
  expect_read(qpage(q, Q_STATUS), 32'h17 << 8, "a stray does not change LAST_ERROR");
  wr(qpage(q, Q_DESC_LO), 32'h40);
  wr(qpage(q, Q_SIZE), 32'd3);
  wr(qpage(q, Q_CTRL), 32'h1);
  expect_read(qpage(q, Q_STATUS), ST_ENABLE_FAILED | (32'h23 << 8), "LAST_ERROR from own event");
  push_log('{qid: qid_t'(q), head: 16'd2, code: 8'h22, addr: 64'h8});
  expect_read(qpage(q, Q_STATUS), ST_ENABLE_FAILED | (32'h22 << 8), "LAST_ERROR from a fault");
  expect_entry('{qid: qid_t'(q), head: 16'd1, code: 8'h17, addr: 64'h0}, "job entry");
  wr(G_ERR_POP, 32'h0);
  expect_entry('{qid: qid_t'(0), head: 16'h0013, code: 8'h25, addr: 64'h0}, "stray entry");
  wr(G_ERR_POP, 32'h0);
  expect_entry('{qid: qid_t'(q), head: 16'h0, code: 8'h23, addr: 64'h0}, "own entry");
  wr(G_ERR_POP, 32'h0);
  expect_entry('{qid: qid_t'(q), head: 16'd2, code: 8'h22, addr: 64'h8}, "fault entry");
  wr(G_ERR_POP, 32'h0);

  // An own event and an upstream entry in one cycle both reach the log
  for (int i = 0; i < 14; i++) push_log('{qid: '0, head: 16'(i), code: 8'h01, addr: 64'h0});
  fork
    wr(qpage(q, Q_CTRL), 32'h1);
    begin
      step($urandom_range(0, 6));
      push_log('{qid: qid_t'(q), head: 16'hBEEF, code: 8'h02, addr: 64'h0});
    end
  join
  expect_read(G_ERR_OVERFLOW, 32'd0, "nothing dropped with room for two");
  for (int i = 0; i < 14; i++) wr(G_ERR_POP, 32'h0);
  begin
    bit [31:0] first;
    bit [31:0] second;
    axil_read(G_ERR_INFO, first);
    wr(G_ERR_POP, 32'h0);
    axil_read(G_ERR_INFO, second);
    wr(G_ERR_POP, 32'h0);
    check(
        (first[7:0] == 8'h23 && second[7:0] == 8'h02) ||
          (first[7:0] == 8'h02 && second[7:0] == 8'h23),
        $sformatf("own and upstream entries %h %h", first, second));
  end
  expect_read(G_ERR_INFO, 32'h0, "log empty at the end");
  end_test();
endtask

// Accesses in the first cycle after reset, and nothing accepted during it
task automatic test_first_cycle();
  int bad = 0;
  begin_test("first_cycle");
  setup_queue(0);
  wr(G_CTRL, 32'h1);
  step();
  rst_n   = 1'b0;
  arvalid = 1'b1;
  araddr  = G_CTRL;
  awvalid = 1'b1;
  awaddr  = qpage(0, Q_DESC_LO);
  wvalid  = 1'b1;
  wdata   = 32'h0000_0F00;
  wstrb   = 4'hF;
  bready  = 1'b1;
  rready  = 1'b1;
  for (int i = 0; i < 6; i++) begin
    step();
    if (aw_hs || w_hs || ar_hs || b_hs || r_hs || awready || wready || arready || bvalid ||
        rvalid || irq != '0 || log_ready)
      bad++;
  end
  check(bad == 0, "no handshake or ready while in reset");

  // Release reset with the requests already waiting
  rst_n = 1'b1;
  step();
  check(ar_hs && aw_hs && w_hs, "read and write taken in the first cycle after reset");
  {arvalid, awvalid, wvalid} = '0;
  begin
    bit got_b = 0;
    bit got_r = 0;
    for (int i = 0; i < 20 && !(got_b && got_r); i++) begin
      step();
      got_b |= b_hs;
      got_r |= r_hs;
    end
    check(got_b && got_r, "both responses arrive");
  end
  {bready, rready} = '0;
  check(r_data_seen == 32'h0, "first-cycle read sees reset CTRL");
  check(b_resp_seen == OKAY, "first-cycle write answered OKAY");
  expect_read(qpage(0, Q_DESC_LO), 32'h0000_0F00, "first-cycle write took effect");
  expect_read(qpage(0, Q_STATUS), 32'h0, "queue disabled after reset");
  check(!quiesce && !q_cfg[0].enable, "block reset cleared quiesce and enable");
  end_test();
endtask

// Reset in the middle of a transfer
task automatic test_reset_mid_transfer();
  int count;
  begin_test("reset_mid_transfer");
  block_reset();

  // Write address taken, data never sent: the reset drops it
  step();
  awvalid = 1'b1;
  awaddr  = G_CTRL;
  step();
  check(aw_hs, "write address taken");
  awvalid = 1'b0;
  step(2);
  rst_n = 1'b0;
  step(4);
  rst_n  = 1'b1;
  wvalid = 1'b1;
  wdata  = 32'h1;
  wstrb  = 4'hF;
  bready = 1'b1;
  step();
  check(w_hs, "data taken after reset");
  wvalid = 1'b0;
  for (int i = 0; i < 6; i++) begin
    step();
    check(!b_hs && !bvalid, "data after reset waits for a new address");
  end
  awvalid = 1'b1;
  awaddr  = G_SCRUB_CTRL;
  step();
  awvalid = 1'b0;
  while (!b_hs) step();
  bready = 1'b0;
  expect_read(G_CTRL, 32'h0, "the dropped write left CTRL alone");
  expect_read(G_SCRUB_CTRL, 32'h1, "the new address took the waiting data");
  wr(G_SCRUB_CTRL, 32'h0010_0001);

  // Read data waiting when reset comes is never presented
  step();
  arvalid = 1'b1;
  araddr  = G_ID;
  step();
  arvalid = 1'b0;
  step(2);
  check(rvalid, "read data waiting");
  rst_n = 1'b0;
  step(4);
  check(!rvalid, "read data gone in reset");
  rst_n = 1'b1;
  step(6);
  check(!rvalid, "no stale read data after reset");

  // Write response waiting when reset comes is never presented
  awvalid = 1'b1;
  awaddr  = qpage(0, Q_DESC_LO);
  wvalid  = 1'b1;
  wdata   = 32'h0000_1230;
  step();
  {awvalid, wvalid} = '0;
  step(2);
  check(bvalid, "write response waiting");
  rst_n = 1'b0;
  step(4);
  rst_n = 1'b1;
  step(6);
  check(!bvalid, "no stale write response after reset");
  expect_read(qpage(0, Q_DESC_LO), 32'h0, "register back at its reset value");

  // Reset with queues busy and a log full of entries
  setup_queue(1 % NQ);
  wr(qpage(1 % NQ, Q_IRQ_CTRL), 32'h0001_0001);
  complete(1 % NQ, 2);
  for (int i = 0; i < 18; i++) push_log('{qid: '0, head: 16'(i), code: 8'h01, addr: 64'h0});
  pulse_counter(0, 3);
  step(10);
  check(irq[1%NQ], "interrupt prior reset");
  rst_n = 1'b0;
  step();
  check(irq == '0, "interrupt low in reset");
  step(4);
  rst_n = 1'b1;
  step();
  expect_read(G_ERR_INFO, 32'h0, "log emptied by reset");
  expect_read(G_ERR_OVERFLOW, 32'h0, "overflow count reset");
  expect_read(G_ECC_CORRECTED, 32'h0, "counter reset");
  expect_read(qpage(1 % NQ, Q_IRQ_STATUS), 32'h0, "IRQ_STATUS reset");
  expect_read(qpage(1 % NQ, Q_STATUS), 32'h0, "queue STATUS reset");
  pop_log(8'h01, 0, 16'h0, count);
  check(count == 0, "no entry survives reset");
  end_test();
endtask

// Random accesses to read-write registers against a shadow copy
task automatic test_random_traffic();
  bit [31:0] shadow[bit [15:0]];
  bit [31:0] masks[bit [15:0]];
  bit [15:0] addrs[$];
  int q = $urandom_range(0, NQ - 1);
  begin_test("random_traffic");
  block_reset();
  masks[qpage(q, Q_DESC_LO)] = 32'hFFFF_FFFF;
  masks[qpage(q, Q_DESC_HI)] = 32'hFFFF_FFFF;
  masks[qpage(q, Q_AVAIL_LO)] = 32'hFFFF_FFFF;
  masks[qpage(q, Q_AVAIL_HI)] = 32'hFFFF_FFFF;
  masks[qpage(q, Q_USED_LO)] = 32'hFFFF_FFFF;
  masks[qpage(q, Q_USED_HI)] = 32'hFFFF_FFFF;
  masks[qpage(q, Q_SIZE)] = 32'h0000_FFFF;
  masks[qpage(q, Q_IRQ_CTRL)] = 32'hFFFF_0001;
  masks[qpage(q, Q_IRQ_TIMER)] = 32'hFFFF_FFFF;
  masks[G_SCRUB_CTRL] = 32'hFFFF_FF01;
  foreach (masks[a]) begin
    addrs.push_back(a);
    shadow[a] = (a == G_SCRUB_CTRL) ? 32'h0010_0001 : 32'h0;
  end
  for (int i = 0; i < 400; i++) begin
    bit [15:0] a = addrs[$urandom_range(0, addrs.size()-1)];
    if ($urandom_range(0, 1)) begin
      bit [31:0] value = $urandom;
      bit [ 3:0] strb = ($urandom_range(0, 7) == 0) ? 4'($urandom_range(0, 14)) : 4'hF;
      bit [ 1:0] resp;
      axil_write(a, value, resp, strb);
      check(resp == ((strb == 4'hF) ? OKAY : SLVERR), $sformatf("write %h response", a));
      if (strb == 4'hF) shadow[a] = value & masks[a];
    end else begin
      expect_read(a, shadow[a], $sformatf("random read %h", a));
    end
  end
  wr(qpage(q, Q_IRQ_CTRL), 32'h0);
  wr(G_SCRUB_CTRL, 32'h0010_0001);
  end_test();
endtask

// Pulse one stray response on the read (0) or write (1) channel
task automatic pulse_stray(bit write, bit [AXI_ID_W-1:0] id);
  if (write) begin
    stray_b_valid = 1'b1;
    stray_b_id = id;
  end else begin
    stray_r_valid = 1'b1;
    stray_r_id = id;
  end
  step();
  {stray_r_valid, stray_b_valid} = '0;
endtask

function automatic err_log_t stray_entry(bit write, bit [AXI_ID_W-1:0] id);
  return '{qid: '0, head: {11'd0, write, 4'(id)}, code: LOG_STRAY_RESPONSE, addr: 64'h0};
endfunction

// Stray responses: one entry with channel and ID, and one count, each
task automatic test_stray();
  err_log_t want[$];
  int q = $urandom_range(0, NQ - 1);
  begin_test("stray");
  block_reset();

  // One on each channel
  pulse_stray(1'b0, 4'h5);
  pulse_stray(1'b1, 4'hA);
  expect_entry(stray_entry(1'b0, 4'h5), "read stray");
  wr(G_ERR_POP, 32'h0);
  expect_entry(stray_entry(1'b1, 4'hA), "write stray");
  wr(G_ERR_POP, 32'h0);
  expect_read(G_STRAY_RESPONSE, 32'd2, "two strays counted");
  expect_read(qpage(q, Q_STATUS), 32'h0, "a stray belongs to no queue");

  // Both channels, an upstream entry and an own event in one cycle
  wr(qpage(q, Q_SIZE), 32'd3);
  fork
    wr(qpage(q, Q_CTRL), 32'h1);
    begin
      while (!dut.queue_event[q]) step();
      log_entry = '{qid: qid_t'(q), head: 16'h0042, code: 8'h17, addr: 64'h99};
      log_valid = 1'b1;
      stray_r_valid = 1'b1;
      stray_r_id = 4'hF;
      stray_b_valid = 1'b1;
      stray_b_id = 4'h0;
      step();
      check(log_hs, "upstream entry taken beside the strays");
      {log_valid, stray_r_valid, stray_b_valid} = '0;
    end
  join
  want = '{
      '{qid: qid_t'(q), head: 16'h0, code: LOG_ENABLE_FAILED, addr: 64'h0},
      '{qid: qid_t'(q), head: 16'h0042, code: 8'h17, addr: 64'h99},
      stray_entry(1'b1, 4'h0),
      stray_entry(1'b0, 4'hF)
  };
  expect_read(G_ERR_OVERFLOW, 32'd0, "four events in one cycle all placed");
  foreach (want[i]) begin
    expect_entry(want[i], $sformatf("entry %0d of the shared cycle", i));
    wr(G_ERR_POP, 32'h0);
  end
  expect_read(G_ERR_INFO, 32'h0, "log empty");
  expect_read(G_STRAY_RESPONSE, 32'd2, "strays of one cycle counted on both channels");

  // A burst of stray beats on a log with two places left
  for (int i = 0; i < 14; i++) push_log('{qid: '0, head: 16'(i), code: 8'h01, addr: 64'h0});
  stray_r_valid = 1'b1;
  for (int i = 0; i < 20; i++) begin
    stray_r_id = 4'(i);
    step();
  end
  stray_r_valid = 1'b0;
  expect_read(G_STRAY_RESPONSE, 32'd20, "every stray beat counted");
  expect_read(G_ERR_OVERFLOW, 32'd18, "strays beyond the log counted as dropped");
  for (int i = 0; i < 14; i++) wr(G_ERR_POP, 32'h0);
  expect_entry(stray_entry(1'b0, 4'h0), "first stray of the burst");
  wr(G_ERR_POP, 32'h0);
  expect_entry(stray_entry(1'b0, 4'h1), "second stray of the burst");
  wr(G_ERR_POP, 32'h0);
  expect_read(G_ERR_INFO, 32'h0, "log empty after the burst");
  end_test();
endtask

// STATUS.SPAD_READY follows the scratchpad clear
task automatic test_spad_ready();
  begin_test("spad_ready");
  block_reset();
  expect_read(G_STATUS, 32'h1, "SPAD_READY low while the scratchpad clears");
  setup_queue(0);
  expect_read(qpage(0, Q_STATUS), ST_ENABLED, "a queue can be enabled during the clear");
  spad_ready = 1'b1;
  expect_read(G_STATUS, 32'h3, "SPAD_READY high after the clear");
  idle = 1'b0;
  expect_read(G_STATUS, 32'h2, "SPAD_READY beside a busy block");
  idle = 1'b1;
  block_reset();
  expect_read(G_STATUS, 32'h1, "SPAD_READY low again after a block reset");
  end_test();
endtask

// The scrub interval takes every value of its 24-bit field
task automatic test_scrub_interval();
  bit [23:0] values[5] = '{24'hFF_FFFF, 24'h01_0000, 24'h00_0010, 24'h00_000F, 24'h80_0001};
  begin_test("scrub_interval");
  block_reset();
  foreach (values[i]) begin
    bit [23:0] acts = (values[i] < 24'd16) ? 24'd16 : values[i];
    wr(G_SCRUB_CTRL, {values[i], 8'h01});
    expect_read(G_SCRUB_CTRL, {values[i], 8'h01}, $sformatf("SCRUB_CTRL %h", values[i]));
    check(scrub_en && scrub_interval == acts, $sformatf(
          "interval %h reaches the scrubber as %h, expected %h", values[i], scrub_interval, acts));
  end
  wr(G_SCRUB_CTRL, 32'hFFFF_FFFE);
  expect_read(G_SCRUB_CTRL, 32'hFFFF_FF00, "SCRUB_CTRL keeps only its fields");
  check(!scrub_en, "scrubbing off");
  end_test();
endtask

// An acknowledgement racing a completion keeps the completion
task automatic test_ack_race();
  int q = $urandom_range(0, NQ - 1);
  begin_test("ack_race");
  block_reset();
  wr(qpage(q, Q_IRQ_CTRL), 32'h0001_0001);
  wr(qpage(q, Q_IRQ_TIMER), 32'd5000);
  complete(q, 2);
  step(4);
  check(irq[q], "interrupt at the threshold");

  // Acknowledge far more than pending while one completion lands as the write takes effect
  awvalid = 1'b1;
  awaddr  = qpage(q, Q_IRQ_ACK);
  wvalid  = 1'b1;
  wdata   = 32'h0000_FFFF;
  wstrb   = 4'hF;
  bready  = 1'b1;
  do step(); while (!(aw_hs && w_hs));
  {awvalid, wvalid} = '0;
  q_done_count[q] = 3'd1;
  q_done_valid[q] = 1'b1;
  step();
  q_done_valid[q] = 1'b0;
  while (!b_hs) step();
  bready = 1'b0;
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0004_0001,
              "the racing completion stays pending, IRQ set");
  check(irq[q], "the interrupt stays up for the racing completion");

  // A later acknowledgement of one lowers it
  wr(qpage(q, Q_IRQ_ACK), 32'd1);
  step(4);
  check(!irq[q], "interrupt falls on the acknowledgement");
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0, "nothing pending");

  // An acknowledgement with nothing racing clears the count exactly
  complete(q, 3);
  wr(qpage(q, Q_IRQ_ACK), 32'h0000_FFFF);
  expect_read(qpage(q, Q_IRQ_STATUS), 32'h0, "acknowledging more than pending stops at zero");
  step(4);
  check(!irq[q], "no interrupt after a full acknowledgement");
  end_test();
endtask

// Doorbells and enables while a queue reset runs, and in the cycle the reset is written
task automatic test_doorbell_reset();
  int q = $urandom_range(0, NQ - 1);
  int rings_before;
  begin_test("doorbell_reset");
  block_reset();
  setup_queue(q);
  rings_before = doorbells[q];

  // A doorbell in the cycle after RESET is written is dropped
  fork
    wr(qpage(q, Q_CTRL), 32'h2);
    begin
      while (!q_reset_req[q]) step();
      wr(qpage(q, Q_DOORBELL), 32'h1);
    end
  join
  check(doorbells[q] == rings_before, "doorbells during a reset are dropped");
  wr(qpage(q, Q_CTRL), 32'h1);
  check(m_state[q] == M_RESETTING, "enable written while the reset runs");
  check(!q_cfg[q].enable, "enable during a reset ignored");
  while (!m_reset_done[q]) step();
  step(2);
  expect_read(qpage(q, Q_STATUS), ST_RESET_DONE, "RESET_DONE only");
  check(doorbells[q] == rings_before, "no doorbell leaks out of the reset");

  // A code the lifecycle unit clears late never shows beside RESET_DONE
  m_last_error[q] = 8'h01;
  expect_read(qpage(q, Q_STATUS), ST_RESET_DONE, "LAST_ERROR hidden while RESET_DONE shows");
  m_last_error[q] = 8'h00;

  // After the reset a doorbell needs a new enable
  wr(qpage(q, Q_DOORBELL), 32'h1);
  check(doorbells[q] == rings_before, "doorbell to the reset queue dropped");
  wr(qpage(q, Q_CTRL), 32'h1);
  step(2);
  check(doorbells[q] == rings_before + 1, "the enable after the reset rings once");
  end_test();
endtask

// Read ARRAY_BUSY as the specification gives it, LO first
task automatic read_busy(output longint unsigned value);
  bit [31:0] lo;
  bit [31:0] hi;
  axil_read(G_ARRAY_BUSY_LO, lo);
  axil_read(G_ARRAY_BUSY_HI, hi);
  value = {hi, lo};
endtask

// Start the count at a chosen value through the registers that hold it. The jump would
// trip the design's step assertion, so assertions are off around it.
task automatic preset_busy(longint unsigned value);
  array_busy = 1'b0;
  step(3);
  $assertoff;
  dut.busy_low_r = value[15:0];
  dut.busy_high_r = value[63:16];
  busy_seen = value;
  step(2);
  $asserton;
endtask

// ARRAY_BUSY counts busy cycles, is never cleared, and reads as one count
task automatic test_array_busy();
  longint unsigned value;
  longint unsigned first;
  longint unsigned floor;
  longint unsigned starts[2] = '{64'h0000_0002_FFFF_FF80, 64'h7FFF_FFFF_FFFF_FF80};
  bit [31:0] hi;
  begin_test("array_busy");
  block_reset();
  read_busy(value);
  check(value == 0, $sformatf("ARRAY_BUSY %h after reset", value));

  // Random busy and idle stretches, read once the input is low
  for (int i = 0; i < 30; i++) begin
    array_busy = 1'($urandom_range(0, 1));
    step($urandom_range(1, 40));
  end
  array_busy = 1'b0;
  step(2);
  read_busy(value);
  check(value == busy_seen && value != 0, $sformatf(
        "ARRAY_BUSY %0d after random traffic, expected %0d", value, busy_seen));
  read_busy(value);
  check(value == busy_seen, "ARRAY_BUSY is not cleared by a read");
  wr(G_ARRAY_BUSY_LO, 32'hFFFF_FFFF);
  wr(G_ARRAY_BUSY_HI, 32'hFFFF_FFFF);
  read_busy(value);
  check(value == busy_seen, "ARRAY_BUSY ignores writes");

  // Busy for many cycles in a row, reads while it counts
  array_busy = 1'b1;
  step(500);
  read_busy(value);
  check(value <= busy_seen && value + 20 >= busy_seen, $sformatf(
        "ARRAY_BUSY %0d while busy, %0d cycles seen", value, busy_seen));
  array_busy = 1'b0;
  step(2);
  read_busy(value);
  check(value == busy_seen, "ARRAY_BUSY after a long stretch");

  // HI keeps the copy of the last LO read while the count carries into it
  preset_busy(64'h0000_0000_FFFF_FFC0);
  axil_read(G_ARRAY_BUSY_LO, hi);
  check(hi == 32'hFFFF_FFC0, $sformatf("LO %h below the carry", hi));
  array_busy = 1'b1;
  step(100);
  array_busy = 1'b0;
  step(2);
  axil_read(G_ARRAY_BUSY_HI, hi);
  check(hi == 32'h0, $sformatf("HI %h, expected the copy taken before the carry", hi));
  read_busy(value);
  check(value == busy_seen && value[63:32] == 32'h1, $sformatf(
        "ARRAY_BUSY %h after the carry, expected %h", value, busy_seen));

  // Pairs read while the count crosses bit 32 and bit 63 are each one count
  foreach (starts[start]) begin
    preset_busy(starts[start]);
    first = starts[start];
    array_busy = 1'b1;
    for (int i = 0; i < 20; i++) begin
      floor = busy_seen;
      read_busy(value);
      check(value + 2 >= floor && value <= busy_seen && value >= first, $sformatf(
            "pair %h read between %h and %h", value, floor, busy_seen));
      first = value;
    end
    array_busy = 1'b0;
    check(first > starts[start] + 64'h80, $sformatf("pairs crossed the carry from %h to %h",
                                                       starts[start], first));
  end

  // A block reset clears the count and the copy
  block_reset();
  axil_read(G_ARRAY_BUSY_HI, hi);
  check(hi == 32'h0, "HI copy after a block reset");
  read_busy(value);
  check(value == 0, $sformatf("ARRAY_BUSY %h after a block reset", value));
  end_test();
endtask

// One read-back sample, by its cycle less the cycle in which the reset ended
typedef struct {
  longint offset;
  bit [31:0] value;
} sample_t;

// Read one register back to back until some cycles after the end of the reset
task automatic poll_reset_end(int q, bit [15:0] addr, int after, output sample_t samples[$]);
  longint unsigned issued[$];
  int waited = 0;
  samples.delete();
  arvalid = 1'b1;
  araddr  = addr;
  rready  = 1'b1;
  while (waited < 2000 && (m_done_at[q] == 0 || cycle < m_done_at[q] + longint'(after))) begin
    step();
    waited++;
    if (ar_hs) issued.push_back(cycle);
    if (r_hs) samples.push_back('{offset: 0, value: r_data_seen});
  end
  arvalid = 1'b0;
  while (samples.size() < issued.size() && waited < 2000) begin
    step();
    waited++;
    if (r_hs) samples.push_back('{offset: 0, value: r_data_seen});
  end
  rready = 1'b0;
  check(waited < 2000 && m_done_at[q] != 0, $sformatf("reads of %h around the reset end", addr));
  foreach (samples[i]) begin
    samples[i].offset = longint'(issued[i]) - longint'(m_done_at[q]);
  end
endtask

// Cause an error of one kind, reset the queue a given number of cycles later and
// read one register in every third cycle from a given phase
localparam int ERR_ENABLE = 0;
localparam int ERR_LOCKED = 1;
localparam int ERR_FAULT = 2;

task automatic reset_after_error(int q, int kind, int delay, int phase, bit [15:0] addr,
                                 output sample_t samples[$]);
  bit [1:0] resp;
  block_reset();
  case (kind)
    ERR_ENABLE: begin
      wr(qpage(q, Q_SIZE), 32'd3);
      wr(qpage(q, Q_CTRL), 32'h1);
    end
    ERR_LOCKED: begin
      setup_queue(q);
      wr(qpage(q, Q_DESC_LO), 32'h40);
    end
    default: begin
      setup_queue(q);
      push_log('{qid: qid_t'(q), head: 16'd0, code: LOG_RING_READ_ERROR, addr: 64'h2000_0000});
      m_enter_nr[q] = 1;
    end
  endcase

  // Indices that the ring and completion units hold until the reset clears them
  q_last_avail[q] = 16'h0105;
  q_used_idx[q] = 16'h0103;
  step(delay);
  axil_write(qpage(q, Q_CTRL), 32'h2, resp, 4'hF, 0, 0, 0);
  check(resp == OKAY, "reset write answered OKAY");
  step(phase);
  poll_reset_end(q, addr, 12, samples);
endtask

// STATUS in every cycle around the end of a queue reset that follows a failed enable, a
// locked ring write or a ring fault. No read shows RESET_DONE beside an older flag, code or
// index, and none shows the queue neither resetting nor reset.
task automatic test_reset_end();
  int q = $urandom_range(0, NQ - 1);
  bit [31:0] during_reset[3] = '{
      ST_RESETTING | ST_ENABLE_FAILED | (32'h23 << 8),
      ST_RESETTING | (32'h24 << 8),
      ST_RESETTING | (32'h21 << 8)
  };
  string kind_name[3] = '{"failed enable", "REG_LOCKED write", "ring fault"};
  bit [31:0] status[longint];
  bit [31:0] last_avail[longint];
  bit [31:0] used_idx[longint];
  longint first;
  string what;
  int errors;
  int bad;
  bit firsts[bit [31:0]];
  begin_test("reset_end_status");
  for (int kind = 0; kind < 3; kind++) begin
    bad = 0;
    firsts.delete();
    for (int delay = 2; delay <= 62; delay++) begin
      status.delete();
      last_avail.delete();
      used_idx.delete();
      first = 1000;
      what = $sformatf("%s, reset %0d cycles later", kind_name[kind], delay);
      errors = test_errors;

      // Read each register from three phases, so that every cycle is read
      for (int phase = 0; phase < 3; phase++) begin
        sample_t samples[$];
        reset_after_error(q, kind, delay, phase, qpage(q, Q_STATUS), samples);
        foreach (samples[i]) status[samples[i].offset] = samples[i].value;
        reset_after_error(q, kind, delay, phase, qpage(q, Q_LAST_AVAIL), samples);
        foreach (samples[i]) last_avail[samples[i].offset] = samples[i].value;
        reset_after_error(q, kind, delay, phase, qpage(q, Q_USED_IDX), samples);
        foreach (samples[i]) used_idx[samples[i].offset] = samples[i].value;
      end

      // RESET_DONE shows alone from its first read on, and RESETTING until then
      foreach (status[offset]) begin
        if (status[offset][4] && offset < first) first = offset;
      end
      check(first < 1000, {what, ": RESET_DONE shows"});
      if (first < 1000) firsts[status[first]] = 1;
      foreach (status[offset]) begin
        if (offset >= first) begin
          check(status[offset] == ST_RESET_DONE, $sformatf(
                "%s: STATUS %h at %0d, RESET_DONE first at %0d", what, status[offset], offset,
                first));
        end else begin
          check(status[offset] == during_reset[kind], $sformatf(
                "%s: STATUS %h at %0d before RESET_DONE at %0d, expected %h", what,
                status[offset], offset, first, during_reset[kind]));
        end
      end

      // Every cycle around the first RESET_DONE is read, and the indices read 0 in each
      // cycle in which STATUS shows RESET_DONE
      for (longint offset = first - 3; offset <= first + 3; offset++) begin
        check(status.exists(offset) && last_avail.exists(offset) && used_idx.exists(offset), $sformatf(
              "%s: cycle %0d around the reset end read", what, offset));
        if (offset >= first && last_avail.exists(offset) && used_idx.exists(offset)) begin
          check(last_avail[offset] == 0 && used_idx[offset] == 0, $sformatf(
                "%s: LAST_AVAIL %h and USED_IDX %h at %0d, RESET_DONE first at %0d", what,
                last_avail[offset], used_idx[offset], offset, first));
        end
      end
      if (test_errors != errors) bad++;
    end
    $display("  %s: %0d of 61 reset delays failed", kind_name[kind], bad);
    foreach (firsts[value]) $display("  %s: a first read with RESET_DONE returned %h",
                                     kind_name[kind], value);
  end
  end_test();
endtask
