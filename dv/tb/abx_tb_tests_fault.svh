// Register upsets in the array, accumulator and feeder

`ifdef ABX_TB_FAULT
import "DPI-C" context function longint abx_fault_scan(input string roots);
import "DPI-C" context function int abx_fault_count();
import "DPI-C" context function string abx_fault_name(input int index);
import "DPI-C" context function int abx_fault_width(input int index);
import "DPI-C" context function int abx_fault_locate(input longint global_bit, output int bit_index);
import "DPI-C" context function int abx_fault_peek(input int index, input int bit_index);
import "DPI-C" context function int abx_fault_flip(input int index, input int bit_index);
import "DPI-C" context function int abx_fault_set(input int index, input int bit_index,
                                                  input int level);
`endif

typedef enum int {
  UPSET_NO_EFFECT,
  UPSET_CORRECTED,
  UPSET_DETECTED,
  UPSET_FAILED_OTHER,
  UPSET_MISSED_WRONG,
  UPSET_MISSED_HANG
} upset_class_e;

typedef struct {
  int unsigned index;
  int flop;
  int bit_index;
  longint unsigned offset;
  longint unsigned cycle;
  bit late;
  int since_reset;
  int unsigned in_format;
  bit [1:0] layout;
  upset_class_e kind;
  bit [7:0] code;
  bit [7:0] detail;
  bit [31:0] csum;
  bit [31:0] retries;
  int unsigned wrong_bytes;
} upset_t;

longint fault_bits;

function automatic string fault_roots();
  string roots;
  if ($value$plusargs("FAULT_ROOTS=%s", roots)) return roots;
  return "abx_tb_top.u_dut.u_array abx_tb_top.u_dut.u_acc abx_tb_top.u_dut.u_feed";
endfunction

// Find the registers once, and fail when the build has none
function automatic bit fault_setup();
`ifdef ABX_TB_FAULT
  if (fault_bits > 0) return 1;
  fault_bits = abx_fault_scan(fault_roots());
  $display("[%0t] fault: %0d registers with %0d bits under %s", $time, abx_fault_count(),
           fault_bits, fault_roots());
  if (fault_bits <= 0) begin
    abx_tb_report::error("no registers found for upsets");
    return 0;
  end
  return 1;
`else
  abx_tb_report::error("upsets need the testbench built with the fault option (make campaign)");
  return 0;
`endif
endfunction

// Indices of registers whose names contain a fragment
function automatic void fault_find(string fragment, ref int found[$]);
`ifdef ABX_TB_FAULT
  found.delete();
  for (int i = 0; i < abx_fault_count(); i++)
  if (abx_tb_report::contains(abx_fault_name(i), fragment)) found.push_back(i);
`endif
endfunction

function automatic string flop_name(int flop);
`ifdef ABX_TB_FAULT
  return abx_fault_name(flop);
`else
  return "";
`endif
endfunction

function automatic int flop_count();
`ifdef ABX_TB_FAULT
  return abx_fault_count();
`else
  return 0;
`endif
endfunction

function automatic int flop_width(int flop);
`ifdef ABX_TB_FAULT
  return abx_fault_width(flop);
`else
  return 1;
`endif
endfunction

// Let the logic behind a register written through VPI settle before the next edge. The
// simulator updates that logic only at its next evaluation, and assertions sample at the
// edge the values of the time step before it, so without this step they see the new
// register beside stale logic (a flipped tag with its parity check still quiet).
task automatic settle_upset();
  #1ps;
endtask

// Invert one register bit in mid-cycle, at the next falling edge or, when the
// caller already stands on one, at once
task automatic upset(int flop, int bit_index, bit now = 0);
`ifdef ABX_TB_FAULT
  if (!now) @(negedge clk);
  if (abx_fault_flip(flop, bit_index) != 0)
    abx_tb_report::error($sformatf("upset of %s bit %0d refused", abx_fault_name(flop), bit_index));
  settle_upset();
`endif
endtask

// Wait, at most a limit of cycles, until a register takes a new value, so that an
// upset lands in one that carries data rather than one left idle
task automatic wait_flop_change(int flop, longint unsigned limit, output bit changed);
`ifdef ABX_TB_FAULT
  bit previous[$];
  longint unsigned start = cycle;
  changed = 0;
  @(negedge clk);
  for (int b = 0; b < abx_fault_width(flop); b++) previous.push_back(abx_fault_peek(flop, b) != 0);
  while (cycle - start < limit) begin
    @(negedge clk);
    foreach (previous[b])
    if ((abx_fault_peek(flop, b) != 0) != previous[b]) begin
      changed = 1;
      return;
    end
  end
`else
  changed = 0;
`endif
endtask

// Wait for the scratchpad clear after reset. STATUS.SPAD_READY is checked by the
// register tests, so here its absence only costs a fixed wait.
task automatic wait_spad_clear();
  bit [31:0] value;
  longint unsigned start = cycle;
  longint unsigned limit = 4 * longint'(abx_cfg_pkg::SPAD_BYTES / (abx_cfg_pkg::AXI_DATA_W / 8)) + 500;
  do begin
    axil.read32(16'(ABX_STATUS), value);
    if ((value & 32'(ABX_STATUS_SPAD_READY)) != 0) return;
  end while (cycle - start < limit);
  $display("[%0t] SPAD_READY still 0 after %0d cycles, going on", $time, limit);
endtask

// Fresh block, memory and queue 0 before each upset
task automatic fresh_block();
  reset_all();
  wait_cycles(2);
  rebuild_env();
  rings[0].setup(16);
endtask

// Small job of one or a few passes, drawn from the upset number
function automatic abx_job upset_job(int unsigned index, int unsigned in_format);
  int unsigned k_steps = 1;
  abx_job job;
  // Span K_STEPS K steps when asked, for registers that work only between K steps
  void'($value$plusargs("K_STEPS=%d", k_steps));
  job = gemm_job(
      $sformatf(
          "upset_%0d", index
      ),
      abx_cfg_pkg::ARRAY_ROWS + $urandom % abx_cfg_pkg::ARRAY_ROWS,
      abx_cfg_pkg::ARRAY_COLS / 2 + $urandom % abx_cfg_pkg::ARRAY_COLS,
      (k_steps > 1 ? (k_steps - 1) * abx_cfg_pkg::K_STEP : 0) + 16 + $urandom % 80,
      in_format,
      ABX_OUT_INT32
  );
  job.cmd.a_transposed = $urandom % 2;
  job.cmd.b_transposed = $urandom % 2;
  if ($urandom % 2) random_post(job.cmd);
  place_operands(job, $urandom % 4 * 2, $urandom % 4 * 2);
  return job;
endfunction

// Campaign job: one pass over every cell of the array, the smallest job that
// keeps the whole array, the feeder and the accumulator busy. INT4 packs two K
// to a cycle, so it gets twice the K for a pass of the same length. Only the
// data, pitches, layout and post-processing change from one upset to the next,
// so the upset window of each format and layout is measured once.
localparam int unsigned CAMPAIGN_K = 32;

function automatic abx_job campaign_job(int unsigned index, int unsigned in_format,
                                        int unsigned layout);
  abx_job job = gemm_job(
      $sformatf(
          "upset_%0d", index
      ),
      abx_cfg_pkg::ARRAY_ROWS,
      abx_cfg_pkg::ARRAY_COLS,
      in_format == ABX_IN_INT4 ? 2 * CAMPAIGN_K : CAMPAIGN_K,
      in_format,
      ABX_OUT_INT32
  );
  job.cmd.a_transposed = layout[0];
  job.cmd.b_transposed = layout[1];
  if ($urandom % 2) random_post(job.cmd);
  place_operands(job, $urandom % 4 * 2, $urandom % 4 * 2);
  return job;
endfunction

// Bytes of D and status that differ from the model, without raising errors
function automatic int unsigned wrong_bytes(abx_job job);
  int unsigned count = 0;
  foreach (job.exp_writes[w]) begin
    abx_expect_write write = job.exp_writes[w];
    if (scoreboard.is_status_write(job, write)) continue;
    for (longint unsigned i = 0; i < write.len; i++)
    if (u_mem.store.read8(write.addr + i) != write.data[i]) count++;
  end
  return count;
endfunction

// Wait for the only job of queue 0; 0 when it never returns
task automatic wait_single(abx_job job, longint unsigned timeout, output bit returned);
  longint unsigned start = cycle;
  returned = 0;
  while (cycle - start < timeout) begin
    if (u_mem.store.read16(rings[0].geom.used_idx_addr()) == 16'(rings[0].used_seen + 1)) begin
      returned = 1;
      break;
    end
    wait_cycles(16);
  end
  if (!returned) return;
  job.used_cycle = cycle;
  for (int i = 0; i < 16; i++) job.status[i] = u_mem.store.read8(job.status_addr + i);
endtask

// Run one job with one upset and classify what it did, on a block reset just
// before or on the block as the job before left it
task automatic run_upset(int unsigned index, bit [63:0] draw, longint unsigned window,
                         longint unsigned timeout, int unsigned job_seed, bit reset_first,
                         output upset_t record);
  abx_job job;
  abx_job returned_jobs[$];
  bit seen;
  bit returned;
  longint unsigned start;
  int unsigned from;
  bit [31:0] csum_before;
  bit [31:0] retries_before;
  abx_tb_report::clear();
  record.index = index;
  record.in_format = draw[0] ? ABX_IN_INT4 : ABX_IN_INT8;
  record.layout = draw[2:1];
`ifdef ABX_TB_FAULT
  record.flop = abx_fault_locate(longint'(draw[63:16] % 48'(fault_bits)), record.bit_index);
`endif
  record.offset = longint'(draw[15:3]) * window / 8192;
  if (reset_first) fresh_block();
  axil.read32(16'(ABX_CSUM_MISMATCH), csum_before);
  axil.read32(16'(ABX_TILE_RETRY), retries_before);
  void'($urandom(job_seed));
  job = campaign_job(index, record.in_format, record.layout);
  from = u_mem.log.reads.size();
  rings[0].build(job);
  rings[0].post(job);
  rings[0].notify();

  // Count the offset from the job's first operand read
  wait_operand_read(0, from, 200_000, seen);
  if (!seen) abx_tb_report::error($sformatf("%s read no operand before its upset", job.name));
  start = cycle;
  returned = 0;
  while (cycle - start < record.offset && !returned) begin
    wait_cycles(1);
    returned = u_mem.store.read16(rings[0].geom.used_idx_addr()) != 16'(rings[0].used_seen);
  end
  record.late = returned;
  record.cycle = cycle;
  upset(record.flop, record.bit_index);
  wait_single(job, timeout, returned);

  // Check a job that reports OK against the model, and free the descriptors of
  // one that failed without raising errors. The scoreboard accepts a retry
  // here, because the upset is an injected fault.
  scoreboard.expect_no_retry = 0;
  if (returned && job.status[0] == ABX_ST_OK) void'(collect_returns(rings[0], 0, returned_jobs));
  else if (returned) begin
    void'(rings[0].pending.pop_front());
    foreach (job.desc_index[i]) begin
      rings[0].desc_busy[job.desc_index[i]] = 0;
      rings[0].desc_free++;
    end
    rings[0].used_seen++;
  end
  scoreboard.expect_no_retry = 1;
  axil.read32(16'(ABX_CSUM_MISMATCH), record.csum);
  axil.read32(16'(ABX_TILE_RETRY), record.retries);
  record.csum -= csum_before;
  record.retries -= retries_before;
  record.code = job.status[0];
  record.detail = job.status[1];
  record.wrong_bytes = 0;
  if (!returned) record.kind = UPSET_MISSED_HANG;
  else if (job.status[0] == ABX_ST_CHECKSUM || job.status[0] == ABX_ST_POISON)
    record.kind = UPSET_DETECTED;
  else if (job.status[0] != ABX_ST_OK) record.kind = UPSET_FAILED_OTHER;
  else begin
    record.wrong_bytes = wrong_bytes(job);
    if (record.wrong_bytes != 0 || abx_tb_report::errors != 0) record.kind = UPSET_MISSED_WRONG;
    else if (record.csum != 0 || record.retries != 0) record.kind = UPSET_CORRECTED;
    else record.kind = UPSET_NO_EFFECT;
  end
endtask

function automatic string upset_text(upset_t record);
  string late = "";
  if (record.late) late = " after the job returned";
  return $sformatf(
      "upset %0d %s bit %0d at cycle %0d, operand cycle %0d%s, %s %s: %s code %h detail %h csum %0d retries %0d wrong bytes %0d, first upset since reset %0d",
      record.index,
      flop_name(record.flop),
      record.bit_index,
      record.cycle,
      record.offset,
      late,
      format_name(record.in_format),
      layout_name(record.layout),
      record.kind.name(),
      record.code,
      record.detail,
      record.csum,
      record.retries,
      record.wrong_bytes,
      record.since_reset
  );
endfunction

function automatic string layout_name(bit [1:0] layout);
  return {layout[0] ? "At" : "An", layout[1] ? " Bt" : " Bn"};
endfunction

// Upset window and duration of a clean campaign job of one format and layout.
// The window runs from the first operand read to the last D write, after which
// the array, feeder and accumulator hold none of the job's data.
task automatic campaign_window(int unsigned campaign_seed, int unsigned format, int unsigned layout,
                               output longint unsigned window, output longint unsigned duration);
  int unsigned in_format = format == 0 ? ABX_IN_INT8 : ABX_IN_INT4;
  longint unsigned first_write;
  abx_job job;
  fresh_block();
  void'($urandom(campaign_seed + 8 * format + layout));
  job = campaign_job(1_000_000 + 4 * format + layout, in_format, layout);
  measure_window(job, first_write, window, duration);
  $display("[%0t] campaign window %s %s: %0d cycles to the first D write, %0d to the last, %0d to the return",
           $time, format_name(in_format), layout_name(2'(layout)), first_write, window, duration);
endtask

// Upsets FIRST to FIRST + COUNT - 1 of the campaign seeded by FAULT_SEED. A job
// that has not returned within FAULT_HANG times a clean job of its format and
// layout is a hang. Each window is measured when an upset first needs it.
// The block is reset only after a job that did not return OK and exact, because
// the scratchpad clear after a reset costs more cycles than the job itself.
// Every upset names the first upset since the last reset, its own number right
// after a reset, since a wrong value left by an earlier upset could have caused
// an effect.
task automatic test_fault_campaign();
  int unsigned first = 0;
  int unsigned count = 50;
  int unsigned campaign_seed = 2026;
  int unsigned hang_factor = 8;
  longint unsigned window[2][4];
  longint unsigned duration[2][4];
  int unsigned tally[upset_class_e];
  int unsigned effect;
  int unsigned caught;
  int unsigned late = 0;
  bit reset_first = 1;
  bit clean = 1;
  int unsigned first_since_reset = 0;
  upset_t records[$];
  void'($value$plusargs("FAULT_FIRST=%d", first));
  void'($value$plusargs("FAULT_COUNT=%d", count));
  void'($value$plusargs("FAULT_SEED=%d", campaign_seed));
  void'($value$plusargs("FAULT_HANG=%d", hang_factor));
  build_env();
  dut_memory();
  if (!fault_setup()) return;

  // Let RTL assertions fail without failing the range, because random upsets break the
  // invariants they check and the campaign classifies each upset by its job instead
  allow_simulator_errors = 1'b1;

  // List the sample when asked
  if ($test$plusargs("FAULT_LIST"))
    for (int f = 0; f < flop_count(); f++)
    $display("fault: register %s width %0d", flop_name(f), flop_width(f));
  for (int k = 0; k < 6; k++) tally[upset_class_e'(k)] = 0;
  window = '{default: 0};

  // Answer host memory quickly, so that a job's cycles go to the units under test
  u_mem.cfg.read_latency_max  = 8;
  u_mem.cfg.write_latency_max = 8;

  for (int unsigned i = first; i < first + count; i++) begin
    upset_t record;
    bit [63:0] draw;
    int unsigned job_seed;
    longint unsigned timeout;
    // Draw each upset from its own number, so ranges split across runs are disjoint
    void'($urandom(campaign_seed * 1_000_003 + i));
    draw = {$urandom, $urandom};
    job_seed = $urandom;
    if (window[draw[0]][draw[2:1]] == 0) begin
      campaign_window(campaign_seed, draw[0], draw[2:1], window[draw[0]][draw[2:1]],
                      duration[draw[0]][draw[2:1]]);
      if (abx_tb_report::errors != 0) return;
      clean = 1;
    end
    if (reset_first) clean = 1;
    timeout = hang_factor * duration[draw[0]][draw[2:1]] + 10_000;
    run_upset(i, draw, window[draw[0]][draw[2:1]], timeout, job_seed, reset_first, record);

    // Note the first upset since the block was last reset, this one after a reset
    if (clean) first_since_reset = i;
    record.since_reset = first_since_reset;
    clean = 0;
    reset_first = record.kind != UPSET_NO_EFFECT && record.kind != UPSET_CORRECTED;
    abx_tb_report::clear();
    tally[record.kind]++;
    if (record.late) late++;
    records.push_back(record);
    $display("[%0t] %s", $time, upset_text(record));

    // Flush each result, so that a range stopped by its time limit keeps its finished upsets
    $fflush();
  end

  // Summary and every miss
  effect = count - tally[UPSET_NO_EFFECT];
  caught = tally[UPSET_CORRECTED] + tally[UPSET_DETECTED] + tally[UPSET_FAILED_OTHER];
  foreach (records[i])
  if (records[i].kind == UPSET_MISSED_WRONG || records[i].kind == UPSET_MISSED_HANG)
    $display("MISS %s", upset_text(records[i]));
  $display(
      "CAMPAIGN upsets %0d no_effect %0d corrected %0d detected %0d failed_other %0d missed_wrong %0d missed_hang %0d late %0d",
      count, tally[UPSET_NO_EFFECT], tally[UPSET_CORRECTED], tally[UPSET_DETECTED],
      tally[UPSET_FAILED_OTHER], tally[UPSET_MISSED_WRONG], tally[UPSET_MISSED_HANG], late);
  $display(
      "CAMPAIGN detected or corrected: %0.2f %% of %0d upsets with an effect, %0.2f %% of all; not missed: %0.2f %% of all",
      effect == 0 ? 100.0 : 100.0 * caught / effect, effect, 100.0 * caught / count,
      100.0 * (count - tally[UPSET_MISSED_WRONG] - tally[UPSET_MISSED_HANG]) / count);
  $fflush();
  if (tally[UPSET_MISSED_WRONG] + tally[UPSET_MISSED_HANG] > 0)
    abx_tb_report::error($sformatf("%0d of %0d upsets missed",
                                   tally[UPSET_MISSED_WRONG] + tally[UPSET_MISSED_HANG], count));
endtask

// Hold one register bit at a level from mid-cycle on, every cycle, until told to
// stop, and count the cycles in which the logic had written the other level
bit stuck_active;
int unsigned stuck_fights;

task automatic stuck_at(int flop, int bit_index, bit level);
  bit first = 1;
  stuck_active = 1;
  stuck_fights = 0;
  while (stuck_active) begin
    @(negedge clk);
`ifdef ABX_TB_FAULT
    if (!first && stuck_active && (abx_fault_peek(flop, bit_index) != 0) != level) stuck_fights++;
    void'(abx_fault_set(flop, bit_index, level));
    settle_upset();
`endif
    first = 0;
  end
endtask

// Registers whose names contain the TARGET fragment, one of them drawn
function automatic int pick_target(output string fragment);
  int found[$];
  fragment = "acc_r";
  void'($value$plusargs("TARGET=%s", fragment));
  fault_find(fragment, found);
  if (found.size() == 0) begin
    abx_tb_report::error($sformatf("no register matches %s", fragment));
    return -1;
  end
  return found[$urandom%found.size()];
endfunction

// Registers open to upsets whose names contain TARGET (every one when TARGET is
// empty), with their widths; fails when none matches
task automatic test_fault_registers();
  string fragment = "";
  int found[$];
  void'($value$plusargs("TARGET=%s", fragment));
  build_env();
  if (!fault_setup()) return;
  fault_find(fragment, found);
  foreach (found[i]) $display("REGISTER %s %0d", flop_name(found[i]), flop_width(found[i]));
  $display("[%0t] %0d registers match '%s'", $time, found.size(), fragment);
  abx_tb_report::check(found.size() > 0, $sformatf("no register matches %s", fragment));
endtask

// Counters and log after a job, checked against what the specification gives
task automatic check_reliability(abx_job job, bit [31:0] want_csum, bit [31:0] want_retry,
                                 int want_log_code);
  bit [31:0] csum;
  bit [31:0] retries;
  log_entry_t entries[$];
  axil.read32(16'(ABX_CSUM_MISMATCH), csum);
  axil.read32(16'(ABX_TILE_RETRY), retries);
  read_error_log(entries);

  // Poll for a failed job's entry, because it follows the used.idx B response
  for (int poll = 0; poll < 40 && want_log_code >= 0 && entries.size() == 0; poll++) begin
    wait_cycles(25);
    read_error_log(entries);
  end
  abx_tb_report::check(csum == want_csum, $sformatf(
                       "%s: CSUM_MISMATCH %0d, expected %0d", job.name, csum, want_csum));
  abx_tb_report::check(retries == want_retry, $sformatf(
                       "%s: TILE_RETRY %0d, expected %0d", job.name, retries, want_retry));
  if (want_log_code < 0)
    abx_tb_report::check(entries.size() == 0, $sformatf(
                         "%s: error log holds%s", job.name, log_text(entries)));
  else
    abx_tb_report::check(
        entries.size() == 1 && entries[0].code == 8'(want_log_code) && entries[0].queue == job.queue &&
        entries[0].head == 16'(job.head), $sformatf(
        "%s: error log holds%s, expected one code %h entry for head %0d",
        job.name,
        log_text(entries),
        want_log_code,
        job.head
        ));
endtask

// Outcomes a test accepts for one upset. RETRY asks for at least one pass charged
// and retried. ANY also accepts an upset corrected in place, which no port shows,
// for registers that may carry their own protection.
function automatic bit upset_outcome_any();
  string outcome = "retry";
  void'($value$plusargs("OUTCOME=%s", outcome));
  if (outcome != "retry" && outcome != "any")
    abx_tb_report::error($sformatf("OUTCOME=%s, expected retry or any", outcome));
  return outcome == "any";
endfunction

// Status retry count, counters and log of a job that returned OK after one upset:
// either nothing counted it, or its pass was charged once and recomputed
task automatic check_upset_ok(abx_job job, output bit retried);
  bit [31:0] csum;
  axil.read32(16'(ABX_CSUM_MISMATCH), csum);
  retried = csum != 0 || job.status[2] != 0;
  if (retried) begin
    abx_tb_report::check(job.status[2] == 1, $sformatf(
                         "%s: status retry count %0d, expected 1", job.name, job.status[2]));
    abx_tb_report::check(csum == 1, $sformatf("%s: CSUM_MISMATCH %0d, expected 1", job.name, csum));
    check_reliability(job, 0, 1, -1);
  end else begin
    check_reliability(job, 0, 0, -1);
  end
endtask

// One more job on the block as the upset left it, without a reset: it must come
// back OK and exact. An upset that landed between passes can only be charged to
// the next pass that reads the register, so one counted retry is accepted.
task automatic check_block_goes_on(int unsigned index);
  abx_job job = upset_job(index, $urandom % 2 ? ABX_IN_INT4 : ABX_IN_INT8);
  abx_job returned[$];
  bit retried;
  int unsigned errors_before = abx_tb_report::errors;
  scoreboard.expect_no_retry = 0;
  post_and_ring(0, job);
  drain_returns(rings[0], 0, returned, 400_000);
  if (returned.size() == 0) return;
  check_upset_ok(job, retried);
  if (retried) $display("[%0t] %s after the upset job was retried once", $time, job.name);
  if (abx_tb_report::errors != errors_before)
    $display("[%0t] %s after the upset job failed its checks", $time, job.name);
endtask

// Cycles from the first operand read to the first and the last D write and to
// the return of a job run alone on a fresh block without an upset, checked
// against the model
task automatic measure_window(abx_job job, output longint unsigned first_write,
                              output longint unsigned last_write, output longint unsigned duration);
  abx_job returned[$];
  bit seen;
  longint unsigned start;
  rings[0].build(job);
  rings[0].post(job);
  rings[0].notify();
  wait_operand_read(0, 0, 200_000, seen);
  start = cycle;
  drain_returns(rings[0], 0, returned, 400_000);
  duration = cycle - start;

  // Take the earliest and the latest D write of the job
  first_write = 0;
  last_write = 0;
  for (int unsigned i = 0; i < u_mem.log.writes.size(); i++) begin
    abx_axi_wlog write = u_mem.log.writes[i];
    if (write.id != NUM_QUEUES || write.aw_cycle < start) continue;
    if (first_write == 0 || write.aw_cycle - start < first_write)
      first_write = write.aw_cycle - start;
    if (write.aw_cycle - start > last_write) last_write = write.aw_cycle - start;
  end
  abx_tb_report::check(seen && first_write != 0, $sformatf("%s read no operand or wrote no D",
                                                           job.name));
  if (first_write < 64) first_write = 64;
  if (last_write < first_write) last_write = first_write;
endtask

// Window of a middle-sized job. The retry test draws its upset time from it, so
// that the upset lands while a job computes however fast the block runs.
task automatic upset_window(output longint unsigned window);
  abx_job job;
  longint unsigned last_write;
  longint unsigned duration;
  fresh_block();
  job = gemm_job("window", abx_cfg_pkg::ARRAY_ROWS + abx_cfg_pkg::ARRAY_ROWS / 2,
                 abx_cfg_pkg::ARRAY_COLS, 56);
  place_operands(job);
  measure_window(job, window, last_write, duration);
  $display("[%0t] upset window: %0d cycles from the first operand read to the first D write",
           $time, window);
endtask

// One upset mid-job into a TARGET register: retried once, exact, counted, and the
// next job on the same block is exact. Jobs are repeated with fresh
// upsets until one upset had an effect. With OUTCOME=any every attempt runs, an
// upset corrected in place also passes, and at least one upset must have landed
// in a register that was changing.
task automatic test_top_upset_retry();
  int unsigned attempts = 16;
  int unsigned effective = 0;
  int unsigned live = 0;
  int unsigned tried = 0;
  bit any_outcome = upset_outcome_any();
  longint unsigned window;
  string fragment;
  void'($value$plusargs("ATTEMPTS=%d", attempts));
  build_env();
  dut_memory();
  if (!fault_setup()) return;
  upset_window(window);
  for (int unsigned a = 0; a < attempts && (any_outcome || effective == 0); a++) begin
    int flop = pick_target(fragment);
    int bit_index;
    abx_job job;
    abx_job returned[$];
    bit seen;
    bit changed;
    bit retried;
    string note;
    int unsigned from;
    if (flop < 0) return;
    bit_index = $urandom % flop_width(flop);
    tried++;
    fresh_block();
    job = upset_job(a, $urandom % 2 ? ABX_IN_INT4 : ABX_IN_INT8);
    from = u_mem.log.reads.size();
    rings[0].build(job);
    rings[0].post(job);
    rings[0].notify();
    wait_operand_read(0, from, 200_000, seen);
    wait_cycles(32 + $urandom % window);
    // Upset in the half cycle after the new value, because a FIFO entry can be read
    // on the very next edge
    wait_flop_change(flop, window, changed);
    upset(flop, bit_index, 1);
    note = changed ? "" : ", register unchanged before the upset";
    $display("[%0t] attempt %0d: upset %s bit %0d%s", $time, a, flop_name(flop), bit_index, note);

    // The job must come back OK and exact whether or not the upset mattered, unless a
    // tile-buffer entry was upset after its pass passed its checks: the writeback then
    // meets the parity error and fails the job with CHECKSUM detail 2 and no retry
    scoreboard.expect_no_retry = 0;
    wait_single(job, 400_000, seen);
    if (!seen) begin
      abx_tb_report::error($sformatf("%s never returned after the upset", job.name));
      return;
    end
    if (job.status[0] == ABX_ST_OK) begin
      drain_returns(rings[0], 0, returned, 1_000);
      if (returned.size() == 0) return;
      check_upset_ok(job, retried);
      if (retried) effective++;
    end else begin
      bit [31:0] retries;
      log_entry_t entries[$];
      $display("[%0t] %s failed with code %h detail %h after %0d retries", $time, job.name,
               job.status[0], job.status[1], job.status[2]);
      abx_tb_report::check(abx_tb_report::contains(flop_name(flop), ".buf_r") &&
                           job.status[0] == ABX_ST_CHECKSUM &&
                           job.status[1] == ABX_CSUM_WRITEBACK_PARITY && job.status[2] == 0,
                           $sformatf(
                           "%s: status %h detail %h retries %0d after an upset of %s, expected OK",
                           job.name,
                           job.status[0],
                           job.status[1],
                           job.status[2],
                           flop_name(
                               flop
                           )
                           ));
      axil.read32(16'(ABX_TILE_RETRY), retries);
      abx_tb_report::check(retries == 0, $sformatf(
                           "%s: TILE_RETRY %0d for a parity error at writeback", job.name, retries
                           ));
      for (int poll = 0; poll < 40 && entries.size() == 0; poll++) begin
        read_error_log(entries);
        if (entries.size() == 0) wait_cycles(25);
      end
      abx_tb_report::check(
          entries.size() == 1 && entries[0].code == 8'(ABX_ST_CHECKSUM) && entries[0].queue == 0 &&
          entries[0].head == 16'(job.head),
          $sformatf(
          "%s: error log holds%s, expected one CHECKSUM entry for head %0d",
          job.name,
          log_text(
              entries
          ),
          job.head
          ));
      rings[0].used_seen++;
      rings[0].pending.delete();
      effective++;
    end
    if (changed) live++;
    check_block_goes_on(1000 + a);
    if (abx_tb_report::errors != 0) return;
  end
  $display("[%0t] %0d upsets into %s, %0d into a changing register, %0d retried", $time,
           tried, fragment, live, effective);
  if (any_outcome)
    abx_tb_report::check(live > 0, $sformatf(
                         "no upset into %s landed in a changing register in %0d jobs", fragment,
                         attempts));
  else
    abx_tb_report::check(effective > 0, $sformatf(
                         "no upset into %s had an effect in %0d jobs", fragment, attempts));
endtask

// The same register bit held wrong through the pass and its retry: only that job
// fails with CHECKSUM detail 1, and its queue and another queue go on. The job is one
// pass, because every pass through the held bit mismatches and is retried once. A
// job that comes back OK must be exact. With OUTCOME=any every attempt runs, a
// held bit corrected in place also passes, and at least one held bit must have
// fought the logic that writes its register.
task automatic test_top_upset_twice();
  int unsigned attempts = 8;
  int unsigned failed = 0;
  int unsigned live = 0;
  int unsigned tried = 0;
  bit any_outcome = upset_outcome_any();
  string fragment;
  void'($value$plusargs("ATTEMPTS=%d", attempts));
  build_env();
  dut_memory();
  if (!fault_setup()) return;
  for (int unsigned a = 0; a < attempts && (any_outcome || failed == 0); a++) begin
    int flop = pick_target(fragment);
    int bit_index;
    abx_job job;
    abx_job after;
    abx_job other;
    abx_job returned[$];
    bit seen;
    bit retried;
    int unsigned from;
    bit level;
    if (flop < 0) return;
    bit_index = $urandom % flop_width(flop);
    tried++;
    fresh_block();
    rings[1].setup(16);
    job = gemm_job($sformatf("upset_%0d", a), 1 + $urandom % abx_cfg_pkg::ARRAY_ROWS,
                   1 + $urandom % abx_cfg_pkg::ARRAY_COLS,
                   16 + $urandom % (abx_cfg_pkg::K_STEP - 15));
    job.cmd.a_transposed = $urandom % 2;
    job.cmd.b_transposed = $urandom % 2;
    place_operands(job, $urandom % 4 * 2, $urandom % 4 * 2);
    from = u_mem.log.reads.size();
    rings[0].build(job);
    rings[0].post(job);
    rings[0].notify();
    wait_operand_read(0, from, 200_000, seen);
    wait_cycles(100);
`ifdef ABX_TB_FAULT
    level = !abx_fault_peek(flop, bit_index);
`endif
    $display("[%0t] attempt %0d: %s bit %0d held at %0d", $time, a, flop_name(flop), bit_index,
             level);
    fork
      stuck_at(flop, bit_index, level);
    join_none
    wait_single(job, 400_000, seen);
    stuck_active = 0;
    wait_cycles(2);
    if (stuck_fights > 0) live++;
    $display("[%0t] the logic wrote the other level %0d times while the bit was held", $time,
             stuck_fights);

    // Clear the bit once released, as an idle accumulator holds zero; other registers
    // may keep the wrong value, so a later pass may then be retried
`ifdef ABX_TB_FAULT
    if (abx_tb_report::contains(flop_name(flop), ".acc_r")) void'(abx_fault_set(flop, bit_index, 0));
    else scoreboard.expect_no_retry = 0;
`endif
    if (!seen) begin
      abx_tb_report::error($sformatf("%s never returned with %s held", job.name, flop_name(flop)));
      return;
    end
    if (job.status[0] == ABX_ST_OK) begin
      // Check the result and counters of a job that the held bit left OK
      bit keep = scoreboard.expect_no_retry;
      scoreboard.expect_no_retry = 0;
      void'(collect_returns(rings[0], 0, returned));
      scoreboard.expect_no_retry = keep;
      check_upset_ok(job, retried);
      if (retried) $display("[%0t] %s came back OK after a retry", $time, job.name);
      else $display("[%0t] %s came back OK", $time, job.name);
    end else begin
      failed++;
      $display("[%0t] %s failed with code %h detail %h after %0d retries", $time, job.name,
               job.status[0], job.status[1], job.status[2]);
      abx_tb_report::check(
          job.status[0] == ABX_ST_CHECKSUM && job.status[1] == ABX_CSUM_RETRY_MISMATCH,
          $sformatf(
          "%s: status %h detail %h, expected CHECKSUM detail 1",
          job.name,
          job.status[0],
          job.status[1]
          ));
      abx_tb_report::check(job.status[2] == 1, $sformatf(
                           "%s: status retry count %0d, expected 1", job.name, job.status[2]));
      rings[0].used_seen++;
      rings[0].pending.delete();
      check_reliability(job, 2, 1, ABX_ST_CHECKSUM);
    end

    // The same queue and another queue go on with exact results
    after = upset_job(100 + a, ABX_IN_INT8);
    other = upset_job(200 + a, ABX_IN_INT4);
    rings[0].build(after);
    rings[0].post(after);
    rings[0].notify();
    rings[1].build(other);
    rings[1].post(other);
    rings[1].notify();
    drain_returns(rings[0], 0, returned, 400_000);
    drain_returns(rings[1], 0, returned, 400_000);
    if (abx_tb_report::errors != 0) return;
  end
  $display("[%0t] %0d bits of %s held, %0d fought their logic, %0d failed a job", $time, tried,
           fragment, live, failed);
  if (any_outcome)
    abx_tb_report::check(live > 0, $sformatf(
                         "no held bit of %s fought its logic in %0d attempts", fragment,
                         attempts));
  else
    abx_tb_report::check(failed > 0, $sformatf(
                         "no held bit of %s failed a job in %0d attempts", fragment, attempts));
endtask

// The same tests aimed at the accumulator's lane stash FIFOs and preload counters,
// under names of their own so that the known-failure list can tell them apart
task automatic test_top_stash_upset_retry();
  test_top_upset_retry();
endtask

task automatic test_top_stash_upset_twice();
  test_top_upset_twice();
endtask

task automatic test_top_preload_upset_retry();
  test_top_upset_retry();
endtask

// The same retry test aimed at the accumulator's fold tracking, which keeps a second
// fold of one tile-buffer entry from reading the sum before the first has written it
task automatic test_top_hazard_upset_retry();
  test_top_upset_retry();
endtask

// An upset of the accumulator's head row register while its writeback request or stream
// beat waits at its port. The waiting request keeps its values, so no handshake
// assertion fires, the job comes back OK and exact without a retry, and the next job
// on the same block is exact. Jobs are repeated until upsets have landed under a
// waiting request, and the test fails when none waited.
task automatic test_top_row_upset_waiting();
  int unsigned attempts = 16;
  int unsigned wanted = 2;
  int unsigned landed = 0;
  int found[$];
  int flop;
  void'($value$plusargs("ATTEMPTS=%d", attempts));
  build_env();
  dut_memory();
  if (!fault_setup()) return;
  fault_find("u_acc.u_out.row_r", found);
  if (found.size() != 1) begin
    abx_tb_report::error($sformatf("%0d registers match u_acc.u_out.row_r, expected one",
                                   found.size()));
    return;
  end
  flop = found[0];
  for (int unsigned a = 0; a < attempts && landed < wanted; a++) begin
    abx_job job;
    abx_job returned[$];
    bit seen;
    bit caught;
    bit retried;
    int unsigned from;
    int entry;
    int bit_index;
    longint unsigned start;
    fresh_block();
    job = upset_job(a, $urandom % 2 ? ABX_IN_INT4 : ABX_IN_INT8);
    from = u_mem.log.reads.size();
    rings[0].build(job);
    rings[0].post(job);
    rings[0].notify();
    wait_operand_read(0, from, 200_000, seen);

    // Wait for a request that the scratchpad or post has refused and that still waits
    caught = 0;
    start = cycle;
    while (!caught && cycle - start < 200_000 &&
           u_mem.store.read16(rings[0].geom.used_idx_addr()) == 16'(rings[0].used_seen)) begin
      @(negedge clk);
      if (u_dut.u_acc.u_out.walk.wb_presented) begin
        entry = int'(u_dut.u_acc.u_out.walk.wb_line) * int'(abx_acc_pkg::LINE_VALS) +
            int'($urandom % abx_acc_pkg::LINE_VALS);
        caught = 1;
      end else if (u_dut.u_acc.u_out.walk.out_presented &&
                   u_dut.u_acc.u_out.i_state == abx_acc_pkg::SL_STREAM) begin
        entry = int'(u_dut.u_acc.u_out.walk.st_beat) * abx_cfg_pkg::POST_LANES +
            int'($urandom % int'(u_dut.u_acc.o_out.count));
        caught = 1;
      end
    end
    if (caught) begin
      bit_index = entry * int'(abx_acc_pkg::ENTRY_W) + int'($urandom % abx_acc_pkg::ENTRY_W);
      upset(flop, bit_index, 1);
      landed++;
      $display("[%0t] attempt %0d: upset %s bit %0d (entry %0d) under a waiting %s", $time, a,
               flop_name(flop), bit_index, entry,
               u_dut.u_acc.u_out.walk.wb_presented ? "writeback" : "stream beat");
    end else begin
      $display("[%0t] attempt %0d: no request waited", $time, a);
    end

    // The job must come back OK and exact, with no retry when the upset landed
    scoreboard.expect_no_retry = 0;
    wait_single(job, 400_000, seen);
    if (!seen) begin
      abx_tb_report::error($sformatf("%s never returned", job.name));
      return;
    end
    abx_tb_report::check(job.status[0] == ABX_ST_OK, $sformatf(
                         "%s: status %h detail %h retries %0d, expected OK", job.name,
                         job.status[0], job.status[1], job.status[2]));
    if (job.status[0] != ABX_ST_OK) return;
    drain_returns(rings[0], 0, returned, 1_000);
    if (returned.size() == 0) return;
    check_upset_ok(job, retried);
    abx_tb_report::check(!retried, $sformatf("%s was retried after an upset under a waiting request",
                                             job.name));
    check_block_goes_on(1000 + a);
    if (abx_tb_report::errors != 0) return;
  end
  $display("[%0t] %0d upsets of the head row under a waiting request", $time, landed);
  abx_tb_report::check(landed >= wanted, $sformatf(
                       "only %0d of %0d upsets found a waiting request in %0d jobs", landed,
                       wanted, attempts));
endtask
