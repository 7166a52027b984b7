// Scratchpad error correction, poison and scrubbing

localparam int unsigned SPAD_LINE_BYTES = abx_cfg_pkg::AXI_DATA_W / 8;
localparam int unsigned SPAD_CODEWORDS = abx_cfg_pkg::AXI_DATA_W / 64;
localparam int unsigned SPAD_BANK_LINES =
    abx_cfg_pkg::SPAD_BYTES / SPAD_LINE_BYTES / abx_cfg_pkg::NUM_BANKS;

// A corruption request, carried out by every codeword RAM it names at the next falling edge
bit spad_hit_pending;
bit spad_peek_on;
bit spad_hit_all;
int spad_hit_bank;
int spad_hit_word;
int spad_hit_addr;
int spad_hit_bits[$];
logic [71:0] spad_peek[abx_cfg_pkg::NUM_BANKS][SPAD_CODEWORDS];

for (genvar b = 0; b < abx_cfg_pkg::NUM_BANKS; b++) begin : g_spad_hook
  for (genvar c = 0; c < SPAD_CODEWORDS; c++) begin : g_word
    always @(negedge clk) begin
      if (spad_hit_pending && (spad_hit_all || (spad_hit_bank == b && spad_hit_word == c))) begin
        for (int a = 0; a < int'(SPAD_BANK_LINES); a++) begin
          if (!spad_hit_all && a != spad_hit_addr) continue;
          foreach (spad_hit_bits[i]) u_dut.u_spad.g_bank[b].u_bank.g_cw[c].u_ram.flip_bit(a, spad_hit_bits[i]);
        end
      end
      if (spad_peek_on)
        spad_peek[b][c] <= u_dut.u_spad.g_bank[b].u_bank.g_cw[c].u_ram.peek(spad_hit_addr);
    end
  end
end

// Flip bits of one codeword, or of codeword 0 of every line when all is set
task automatic spad_corrupt(bit all, int bank, int word, int addr, int bits[$]);
  @(posedge clk);
  spad_hit_all = all;
  spad_hit_bank = bank;
  spad_hit_word = word;
  spad_hit_addr = addr;
  spad_hit_bits = bits;
  spad_hit_pending = 1;
  @(posedge clk);
  spad_hit_pending = 0;
endtask

task automatic spad_read_word(int bank, int word, int addr, output logic [71:0] value);
  @(posedge clk);
  spad_hit_pending = 0;
  spad_hit_addr = addr;
  spad_peek_on = 1;
  @(posedge clk);
  @(posedge clk);
  spad_peek_on = 0;
  value = spad_peek[bank][word];
endtask

task automatic read_ecc(output bit [31:0] corrected, output bit [31:0] uncorrectable);
  axil.read32(16'(ABX_ECC_CORRECTED), corrected);
  axil.read32(16'(ABX_ECC_UNCORRECTABLE), uncorrectable);
endtask

// The scrubber finds and repairs a single-bit error in an idle line within one sweep
task automatic test_top_scrub_idle_line();
  int bank = 1 + $urandom % (abx_cfg_pkg::NUM_BANKS - 1);
  int word = $urandom % SPAD_CODEWORDS;
  int addr = $urandom % SPAD_BANK_LINES;
  int bits[$] = '{$urandom % 72};
  longint unsigned sweep = longint'(abx_cfg_pkg::SPAD_BYTES / SPAD_LINE_BYTES) * 16;
  longint unsigned limit = sweep + sweep / 4;
  longint unsigned poll = sweep / 128;
  longint unsigned start;
  logic [71:0] original;
  logic [71:0] repaired;
  bit [31:0] corrected;
  bit [31:0] uncorrectable;
  bit [31:0] sweeps_before;
  bit [31:0] sweeps_after;
  build_env();
  dut_memory();
  wait_spad_clear();
  axil.write32(16'(ABX_SCRUB_CTRL), 32'(16 << ABX_SCRUB_CTRL_INTERVAL_SHIFT) | 32'(ABX_SCRUB_CTRL_ENABLE));
  read_ecc(corrected, uncorrectable);
  spad_read_word(bank, word, addr, original);
  axil.read32(16'(ABX_SCRUB_COUNT), sweeps_before);
  spad_corrupt(0, bank, word, addr, bits);
  $display("[%0t] flipped bit %0d of bank %0d codeword %0d line %0d, sweep %0d cycles", $time,
           bits[0], bank, word, addr, sweep);

  // Poll until the repair, its count and a sweep end are all seen, for at most a sweep
  // and a quarter. The counters clear on read, so the polls add them up.
  start = cycle;
  corrected = 0;
  uncorrectable = 0;
  do begin
    bit [31:0] corrected_now;
    bit [31:0] uncorrectable_now;
    longint unsigned left;
    left = limit - (cycle - start);
    wait_cycles(int'(left < poll ? left : poll));
    read_ecc(corrected_now, uncorrectable_now);
    corrected += corrected_now;
    uncorrectable += uncorrectable_now;
    spad_read_word(bank, word, addr, repaired);
    axil.read32(16'(ABX_SCRUB_COUNT), sweeps_after);
  end while (cycle - start < limit &&
             !(corrected != 0 && repaired === original && sweeps_after != sweeps_before));
  $display("[%0t] polled for %0d cycles: %0d corrected, SCRUB_COUNT %0d to %0d", $time,
           cycle - start, corrected, sweeps_before, sweeps_after);
  abx_tb_report::check(corrected == 1, $sformatf("ECC_CORRECTED %0d, expected 1", corrected));
  abx_tb_report::check(uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d", uncorrectable));
  abx_tb_report::check(repaired === original, $sformatf("codeword %h not repaired to %h", repaired, original));
  abx_tb_report::check(sweeps_after != sweeps_before, "SCRUB_COUNT did not advance");
endtask

// Codeword 0 of every line hit in mid-job: one bit is corrected and exact, two poison
// the job and only that job
task automatic spad_job_hit(int flips, output abx_job job);
  bit seen;
  int unsigned from;
  int bits[$];
  int first = $urandom % 72;
  bits.push_back(first);
  if (flips == 2) bits.push_back((first + 1 + $urandom % 71) % 72);
  job = gemm_job($sformatf("ecc_%0d", flips), 3 * abx_cfg_pkg::ARRAY_ROWS + 1,
                 2 * abx_cfg_pkg::ARRAY_COLS + 3, 3 * 32 + 5, ABX_IN_INT8, ABX_OUT_INT32);
  job.cmd.b_transposed = 1;
  place_operands(job, 2, 2);
  from = u_mem.log.reads.size();
  rings[0].build(job);
  rings[0].post(job);
  rings[0].notify();
  wait_operand_read(0, from, 200_000, seen);
  wait_cycles(400 + $urandom % 200);
  spad_corrupt(1, 0, 0, 0, bits);
  $display("[%0t] flipped %0d bits of codeword 0 in every scratchpad line", $time, flips);
endtask

task automatic test_top_spad_single_bit();
  abx_job job;
  abx_job returned[$];
  bit [31:0] corrected;
  bit [31:0] uncorrectable;
  build_env();
  dut_memory();
  rings[0].setup(16);
  wait_spad_clear();
  axil.write32(16'(ABX_SCRUB_CTRL), 0);
  spad_job_hit(1, job);
  drain_returns(rings[0], 0, returned, 1_000_000);
  read_ecc(corrected, uncorrectable);
  abx_tb_report::check(corrected > 0, "ECC_CORRECTED did not grow");
  abx_tb_report::check(uncorrectable == 0, $sformatf("ECC_UNCORRECTABLE %0d", uncorrectable));
  $display("[%0t] %0d codewords corrected", $time, corrected);
endtask

task automatic test_top_spad_double_bit();
  abx_job job;
  abx_job other;
  abx_job returned[$];
  bit seen;
  bit [31:0] corrected;
  bit [31:0] uncorrectable;
  log_entry_t entries[$];
  build_env();
  dut_memory();
  rings[0].setup(16);
  rings[1].setup(16);
  wait_spad_clear();
  axil.write32(16'(ABX_SCRUB_CTRL), 0);
  spad_job_hit(2, job);
  wait_single(job, 1_000_000, seen);
  if (!seen) begin
    abx_tb_report::error($sformatf("%s never returned", job.name));
    return;
  end
  rings[0].used_seen++;
  rings[0].pending.delete();
  abx_tb_report::check(job.status[0] == ABX_ST_POISON, $sformatf(
                       "%s: status %h, expected POISON", job.name, job.status[0]));
  read_ecc(corrected, uncorrectable);
  abx_tb_report::check(uncorrectable > 0, "ECC_UNCORRECTABLE did not grow");
  // Poll the log, because the entry follows the used.idx B response
  for (int poll = 0; poll < 40 && find_log(entries, ABX_ST_POISON, 0) < 0; poll++) begin
    if (poll > 0) wait_cycles(25);
    read_error_log(entries);
  end
  abx_tb_report::check(find_log(entries, ABX_ST_POISON, 0) >= 0, $sformatf(
                       "no POISON entry of queue 0 in the error log:%s", log_text(entries)));

  // Fresh loads replace the poisoned lines, so other queues and this one go on
  other = gemm_job("after_poison_q1", 2 * abx_cfg_pkg::ARRAY_ROWS, abx_cfg_pkg::ARRAY_COLS + 1, 40);
  post_and_ring(1, other);
  other = gemm_job("after_poison_q0", abx_cfg_pkg::ARRAY_ROWS + 5, abx_cfg_pkg::ARRAY_COLS, 24);
  post_and_ring(0, other);
  drain_returns(rings[1], 0, returned, 1_000_000);
  drain_returns(rings[0], 0, returned, 1_000_000);
endtask

// A pass mismatch, then two-bit errors in every line the retry re-reads: the job fails
// with POISON and uses none of the data. The job is one pass, so no later pass meets the
// poisoned lines first, and the accumulator bit is upset while its cell is adding.
task automatic test_top_spad_retry_poison();
  int unsigned attempts = 12;
  int unsigned retried = 0;
  int cells[$];
  build_env();
  dut_memory();
  if (!fault_setup()) return;
  fault_find("u_cell.acc_r", cells);
  if (cells.size() == 0) begin
    abx_tb_report::error("no MAC cell accumulator found for upsets");
    return;
  end
  for (int unsigned a = 0; a < attempts && retried == 0; a++) begin
    int flop = cells[$urandom % cells.size()];
    int bit_index = $urandom % 32;
    int valid_flops[$];
    int bits[$];
    string cell_name;
    abx_job job;
    bit seen;
    bit adding;
    int unsigned from;
    longint unsigned start;
    bit [31:0] retries;
    bit [31:0] csum;
    cell_name = flop_name(flop);
    cell_name = cell_name.substr(0, cell_name.len() - 7);
    fault_find({cell_name, ".valid_r"}, valid_flops);
    if (valid_flops.size() != 1) begin
      abx_tb_report::error($sformatf("no valid_r beside %s", flop_name(flop)));
      return;
    end
    fresh_block();
    axil.write32(16'(ABX_SCRUB_CTRL), 0);
    job = gemm_job($sformatf("retry_poison_%0d", a), abx_cfg_pkg::ARRAY_ROWS,
                   abx_cfg_pkg::ARRAY_COLS, 32 + $urandom % 32);
    place_operands(job, 2, 2);
    from = u_mem.log.reads.size();
    rings[0].build(job);
    rings[0].post(job);
    rings[0].notify();
    wait_operand_read(0, from, 200_000, seen);

    // Wait until the cell adds, then upset its sum and poison every line
    start = cycle;
    adding = 0;
    while (!adding && cycle - start < 100_000) begin
      @(negedge clk);
`ifdef ABX_TB_FAULT
      adding = abx_fault_peek(valid_flops[0], 0) != 0;
`endif
    end
    if (!adding) begin
      abx_tb_report::error($sformatf("%s never added", cell_name));
      return;
    end
    wait_cycles($urandom % 8);
    upset(flop, bit_index);
    bits = '{3, 40};
    wait_cycles(20);
    spad_corrupt(1, 0, 0, 0, bits);
    wait_single(job, 1_000_000, seen);
    if (!seen) begin
      abx_tb_report::error($sformatf("%s never returned", job.name));
      return;
    end
    axil.read32(16'(ABX_TILE_RETRY), retries);
    axil.read32(16'(ABX_CSUM_MISMATCH), csum);
    $display("[%0t] attempt %0d: upset %s bit %0d, status %h, %0d retries, %0d mismatches", $time,
             a, flop_name(flop), bit_index, job.status[0], retries, csum);

    // Without a retry the job is exact, or the first pass met the poison itself
    if (retries == 0) begin
      abx_tb_report::check(job.status[2] == 0, $sformatf(
                           "%s: status retry count %0d, TILE_RETRY 0", job.name, job.status[2]));
      if (job.status[0] == ABX_ST_OK) begin
        abx_job returned[$];
        abx_tb_report::check(csum == 0, $sformatf(
                             "%s: CSUM_MISMATCH %0d without a retry", job.name, csum));
        void'(collect_returns(rings[0], 0, returned));
        check_reliability(job, 0, 0, -1);
      end else begin
        abx_tb_report::check(job.status[0] == ABX_ST_POISON, $sformatf(
                             "%s: status %h over poisoned lines, expected OK or POISON", job.name,
                             job.status[0]));
        check_reliability(job, 0, 0, ABX_ST_POISON);
      end
      if (abx_tb_report::errors != 0) return;
      continue;
    end

    // One retry, charged to the mismatching pass, and the job fails on the poison
    retried++;
    abx_tb_report::check(job.status[0] == ABX_ST_POISON, $sformatf(
                         "%s: status %h after a retry over poisoned lines, expected POISON",
                         job.name, job.status[0]));
    abx_tb_report::check(retries == 1 && job.status[2] == 1, $sformatf(
                         "%s: TILE_RETRY %0d, status retry count %0d, expected 1 and 1", job.name,
                         retries, job.status[2]));
    abx_tb_report::check(csum >= 1 && csum <= 2, $sformatf(
                         "%s: CSUM_MISMATCH %0d, expected the pass and at most its retry",
                         job.name, csum));
    check_reliability(job, 0, 0, ABX_ST_POISON);
  end
  abx_tb_report::check(retried > 0, $sformatf(
                       "no accumulator upset caused a retry in %0d jobs", attempts));
endtask
