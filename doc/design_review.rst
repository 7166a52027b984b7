Design review
=============

Abony-MXU walks split-ring job queues, runs GEMM passes on an output-stationary
array with a checksum column, and returns results through one AXI4 manager
port. Each row below is a fault that a concrete case showed in the plan, with
the fix that the design now carries and the test or run that covers it. A
test named here runs in ``make test`` on the small and edge lists and on the
server list, which CI runs on the wide build and ``make long`` on the server
build, unless the row says otherwise, and ``doc/known_issues.rst`` names the ones that
still fail.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - 1
     - The block is reset while a D burst is half sent and an avail.idx read is
       outstanding. The stale R beat then answers a new avail.idx read, and the
       fabric still waits for the old burst's W beats.
     - high
     - i_rst_n is asserted with the interconnect's reset of both ports, or
       after quiesce has made the block idle. A response for no outstanding
       request is dropped and logged.
     - top_reset_mid_traffic, top_reset_after_quiesce, top_reset_block_alone
       and top_access_first_cycle_after_reset (small, edge and server lists)
   * - 2
     - Drains of one array row collide. MXFP4 ends a block every 16 cycles, a
       short last E4M3 block ends a few cycles after the previous one, and the
       check column drains together with column 0, so merged sums either fail
       every retry or pass the check wrongly.
     - high
     - Each half row drains through its own OR tree, and every drain of a
       cell comes at least 32 cycles after its last in INT and E4M3 and at
       least 16 cycles in MXFP4, which fills a half tree of 16 columns exactly.
       Short INT passes get bubbles, a short last FP block is padded with
       zeros, and the check column has its own drain path.
     - top_int8_pass_32_cycles; top_fp_drain_spacing (E4M3 and MXFP4,
       K = 1, 33, 40, 64)
   * - 3
     - Two queues whose used rings fail hold four jobs each. Their contexts and
       the sequencer's load slot stay held until a reset, so the other queues
       stall, and the faulted jobs keep taking array time.
     - high
     - Entering needs-reset aborts every accepted job of the queue. A context
       is freed once its job is written or aborted and drained, and a return
       record per job waits for the used ring instead.
     - top_needs_reset_isolation; top_fault_isolation_figures measures the
       other queue's throughput (met) and the faulted queue's idle time
       (missed, known issue); Murphi pipeline model
   * - 4
     - A queue reset right after a doorbell whose avail.idx read is slow
       reports done at once. After re-enable the stale avail.idx answers the
       new read and zeroed entries are accepted. A doorbell latched during the
       reset polls the old ring.
     - high
     - A reset kills every outstanding read of the queue, keeps each tracker
       entry until its response arrives, and reports done only with nothing
       outstanding. It leaves the queue disabled with its doorbell latch clear,
       and doorbells to a disabled or resetting queue are dropped.
     - top_doorbell_during_reset, top_queue_reset_stale_read,
       top_queue_reset_late_reads; Murphi message model
   * - 5
     - A queue is disabled while one job computes and another walks, then
       given new ring addresses and re-enabled. The walking job fails and both
       used elements land on the new ring.
     - medium
     - Ring addresses and size are locked until the queue is inactive. Clearing
       enable stops acceptance, and accepted jobs finish and return on the
       original ring.
     - top_disable_mid_job
   * - 6
     - An MXFP4 job of 256 x 256 x 1024 with A not transposed needs one line
       per scale row, twice the scale region, so half the rows use wrong
       scales and the job reports success.
     - high
     - The MX scale region is two 32 KiB halves, enough for one line per scale
       row in either orientation.
     - dv/unit/seq/run.sh (mx_full: every scale load of a full super-tile in
       every transpose combination); top_mxfp4_super_tile is in ``make long``
       and has not been run
   * - 7
     - An E4M3 NaN element is decoded as a normal number in both the cell and
       the check column, so a finite wrong value is reported as success.
     - medium
     - The feeder detects NaN elements and NaN E8M0 scales, feeds zero into the
       array and flags the block, and the accumulator gives the canonical NaN.
     - top_fp_nan_propagation
   * - 8
     - An INT4 job with K = 3 reads a non-zero padding nibble, and the cell and
       the check column both include it, so D is wrong and passes the check.
     - medium
     - The feeder zeroes every element at or beyond K, to the nibble, and every
       row beyond M and column beyond N, without reading the scratchpad.
     - top_int8_edge_padding; top_four_bit_padding (INT4 and MXFP4)
   * - 9
     - Tile-buffer entries that passed the check wait unprotected until
       writeback or post, and a misrouted scratchpad address returns
       consistent but wrong data. An estimated 1.5 % to 3.8 % of upsets
       become silent misses.
     - medium
     - Tile-buffer entries carry parity checked on every read, all lanes check
       their row sums once more before writeback, and the line address is
       folded into the SECDED check bits.
     - top_upset_retry with a tile-buffer upset; the upset campaign sample on
       the small build (suite fault_small); the server campaign
       (``make campaign``) has not been run
   * - 10
     - A four-bit operand with K = 65,535 needs lda = 65,536, a full FP32 D does
       not fit one 4 GiB descriptor, and a 32-bit cycle budget is too short for
       the largest job.
     - medium
     - Leading dimensions are 32 bits, the format word is 16 bits, the budget
       counts units of 256 cycles, and D may span one to eight descriptors of
       whole rows.
     - top_d_multi_descriptor; top_command_field_limits not yet written
   * - 11
     - The edge build has 32-byte lines, but the scratchpad was described with
       64-byte lines of eight codewords.
     - low
     - A line is one memory beat, with one codeword RAM per eight bytes.
     - make lint, make elab and the top_edge suite of make test
   * - 12
     - A context freed by an aborted job of a faulted queue is given to another
       queue's job while the old return record still names it. A later reset
       of the faulted queue then aborts the new job, waits for its writes and
       charges it with the old job's errors.
     - high
     - A freed context's result is latched in the return record and the
       context number is dropped. Completion writes are tagged with queue and
       record slot, and aborts match only contexts the queue owns.
     - Murphi pipeline model (a 25-state counterexample without the fix);
       top_context_reuse_isolation
   * - 13
     - Two jobs queued together where the second reads the first one's D as
       its A. The second job's loads run during the first job's compute, so it
       multiplies stale data and both report success.
     - medium
     - A format-word bit orders a job's operand reads after every earlier D
       write of its queue. Without it the order is free, and the specification
       says so.
     - top_ordered_dependency; the sequencer's unit testbench checks the
       ordered hold
   * - 14
     - Dead operand reads of one queue, to memory that answers very late, sit
       on shared IDs in front of another queue's reads and fill the shared
       tracker entries, so the other queue stops.
     - high
     - Each queue has its own operand and D ID (NUM_QUEUES + q), and one queue
       can hold only a capped share of tracker entries and write credits.
     - dv/unit/rdma/run.sh (one queue streams beside 32 dead reads of
       another); top_dead_reads_isolation
   * - 15
     - A guest posts work while its queue is disabled, and its doorbell is
       dropped. After re-enable nothing makes the queue read avail.idx, so the
       job never completes.
     - high
     - A successful enable acts as a doorbell, so the queue reads avail.idx
       and runs the normal clear-and-re-read sequence before it idles.
     - top_enable_acts_as_doorbell; Murphi message model
   * - 16
     - An upset in a valid or pass-start tag in the row skew makes every cell
       of the row and the check column skip the same product, so the row is
       wrong and all checks agree. These tags alone use up the 1 % miss limit.
     - medium
     - Control tags carry parity from where they are made, checked every cycle
       (bubbles included) where the chains leave the array, and a mismatch
       marks the pass bad.
     - dv/unit/array/run.sh (control-tag upsets); the upset campaign sample
       on the small build; the server campaign has not been run
   * - 17
     - The cycle budget had no defined start. Counted from dispatch, a job that
       waits for another queue's long pass is aborted, and counted from its
       first pass, a stalled first load is never timed out.
     - medium
     - The count starts at the job's first operand request and pauses while
       the job is loaded and waits only for another job's passes to leave the
       array. The specification states the tolerance a testbench allows.
     - top_budget_expiry, top_budget_shared, top_budget_stalled_load (a
       first load whose reads answer after the budget has run out)
   * - 18
     - MXFP4 at 4,096 products a cycle ends 128 blocks of 32 a cycle on the
       server build. Each block needs one rounded FP32 add in K order, so 64
       fold adders hold MXFP4 to half its MACs, and folding two blocks in one
       add is not bit-exact.
     - high
     - Each lane has two fold paths, one per half row, each with its own INT32
       adder, converter, FP32 fold adder and tile-buffer bank, so the server
       build has 128 FP32 fold adders against the 64 that the requirements
       name. The MAC count is the feature.
     - top_mxfp4_k_sweep, top_rate_mxfp4 (small and wide lists);
       dv/unit/acc/run.sh (both halves); dv/unit/feed/run.sh (MXFP4 one K
       pair a cycle in every orientation)
   * - 19
     - A 256-cycle MXFP4 pass reads 96 E8M0 scale lines beside its element
       lines, so a feeder read path sized for INT4 holds MXFP4 to about 80 %.
     - medium
     - The feeder reads scale lines on a scratchpad port of its own, at most
       0.375 lines a cycle beside one line a cycle for each of A and B.
     - dv/unit/feed/run.sh (rates in every orientation); top_rate_mxfp4;
       dv/unit/spad/run.sh (pass pattern with scale reads)
   * - 20
     - At 256-cycle passes a slot has 172 to 235 cycles to write back 128
       lines of FP32 partials and preload 128. One after the other over one
       path, the last lanes preload late on every pass.
     - medium
     - Writeback writes go out on the accumulator's own scratchpad port and
       preload reads on a second port, so the two run at the same time.
     - dv/unit/acc/run.sh (back-to-back passes with concurrent writeback and
       preload); dv/unit/spad/run.sh (pass pattern with both ports);
       top_int4_mxfp4_alternate
   * - 21
     - INT8 with M = N = 256 and K = 513. A one-element pass follows a
       512-cycle pass at once. If its end tag rides the real element with the
       bubbles after it, two cells of one half tree drain in the same cycle
       and the pass and its retry both fail.
     - high
     - A short INT pass puts its bubbles before its last element, so the end
       tags of one cell are always at least 32 cycles apart.
     - top_int_short_after_long (K = 513 and 520, small, wide and edge
       lists); dv/unit/feed/run.sh (int8_k513, int4_k520)
