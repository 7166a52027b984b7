Known issues
============

This is the one list of failing tests, missed or unmeasured targets and
features not yet built. Each line gives the reason. A test listed here still
runs, and ``dv/tests/known_failures.list`` keeps it from failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top_job_error_kinds
     - After an error response on a descriptor-table read the queue enters
       needs-reset, but LAST_ERROR shows the READ_ERROR (0x05) of an earlier
       job instead of RING_READ_ERROR (0x21) on the small build, because
       NEEDS_RESET shows a few cycles before the fault reaches LAST_ERROR
       through the log. A fix that took queue faults into LAST_ERROR on
       arrival and released job entries on the used.idx B response passed
       this test on the small and edge builds, but its return counters broke
       their own bound in the ras formal harness, so it is not in this tree.
   * - top_fault_isolation_figures
     - The faulted queue was idle 2,611 cycles (small), 5,499 (edge) and
       11,182 (server) after its last response, against 1,000, because an
       aborted job kept its panel halves until the pass issue reached them.
       Its halves are now released at once, and the test passes on the small
       build (73 cycles) and the edge build. The line stays until it has
       passed on the server build.
   * - top_register_races
     - A RING_CORRUPT entry of queue 1 appears a second time in the error
       log after it was popped and the queue was reset, with no new ring
       traffic of queue 1. The ring unit and the ras log were traced sending
       it once, so the cause lies between them and the register block's log.
   * - top_spad_double_bit
     - After the job that read the two-bit errors fails with POISON, a later
       job (after_poison_q1, 16 x 9 x 40 on queue 1) also returns POISON and
       writes no D, while after_poison_q0 (one column tile, K = 24) returns
       OK. The unit that reports the second poison has not been found.
   * - top_ras_random_stress
     - The test overflowed its own descriptor table on the edge and server
       builds. It now posts a job only when the table has room and passes on
       the small and edge builds; it has not been run again on the server
       build.
   * - top_perf_queue_gap
     - Two queued 256 x 256 x 256 INT8 jobs span 26,082 cycles against 16,051
       for one, a gap of 1,839 cycles against the 200-cycle target (see
       Targets).
   * - top_rate_int8, top_rate_int4
     - On the edge build, one more K step of 128 costs more array time than
       its products need in three of the four orientations (see Targets).
   * - coverage (``make coverage``)
     - 17 of the 115 cover points of the test plan are not hit by the
       small-build tests: CHECKSUM detail 1 and 2, POISON after a retry,
       the avail.idx and used.idx wraps (reached only by ``make long``),
       NOT_RETURNED, two log events in one cycle, ERR_POP meeting an
       overflow, an interrupt raised by an error, IRQ_ACK meeting a
       completion, RREADY and BREADY low, 64 reads and 32 writes
       outstanding, and AW, W and AR stalls on the register port. Tests for
       six of them run on the edge build only, which coverage does not
       measure.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Status
   * - At least 85 % MAC utilization on a 512 x 512 x 1024 INT8 job (server)
     - Met with A and B not transposed (88.4 %, ``make perf``,
       top_perf_gemm_nn). The three other orientations are in the same list
       and have not been run.
   * - At most 200 cycles between queued 256 x 256 x 256 jobs
     - Missed after two attempts, best figure 1,839 cycles (``make perf``,
       top_perf_queue_gap). The handover between jobs runs at the normal
       pass spacing. Each 256-cycle pass takes about 313 cycles, because the
       accumulator holds two tile-buffer slots and a slot stays busy for
       about 2.4 passes (pass, skew, settle, wait for the head, stream to
       post). A third slot, or a slot that takes its next pass while it
       streams, is the fix and is not built.
   * - 575 MHz (1.74 ns) on ASAP7
     - Missed after two attempts. Best figure: worst slack -100,701 ps on the
       edge build before buffering (``make synth BUILD=edge``). The run with
       buffer trees built before placement ran out of memory, so no buffered
       figure exists. Logic depth to pipeline: the accumulator's tile-buffer
       row mux into the scratchpad write data (28 levels), the error log's
       head check through its round-robin grant (25), the scratchpad's SECDED
       encoder into the crossbar (22), and the feeder and sequencer load
       logic (12). The server build has not finished synthesis.
   * - 99 % of single-bit upsets detected or corrected
     - The server campaign of 2,000 upsets (``make campaign``) has not been
       run. The small-build sample of 50 upsets detects or corrects every
       upset that had an effect.
   * - Faulted or reset queue idle within 1,000 cycles
     - Met on the small build, 73 cycles for the faulted queue and 183 for
       the reset queue, and the test passes on the edge build
       (top_fault_isolation_figures, ``make test``). The server build has not
       run it with the fix; its last figure, before the fix, was 11,182.
   * - Job on another queue keeps 80 % of its solo throughput
     - Met on every build (span ratio 1.009 small, 1.079 edge, 1.035 server
       with a 256 x 256 x 256 INT8 job, top_fault_isolation_figures).
   * - Products a cycle in each format and orientation
     - Edge build, one more K step of 128 (top_rate_int8, top_rate_int4),
       orientations An Bn, At Bn, An Bt and At Bt: INT8 357, 186, 694 and 386
       against 512; INT4 386, 222, 1,907 and 391 against 1,024. The An Bt
       figures exceed the peak, so the span difference is not array time
       alone and the method needs a count of array cycles. The server rate
       tests (INT8, E4M3, MXFP4) are in ``make perf`` and have not been run.
       MXFP4 feeds one K pair every other cycle by the architecture, which
       gives 2,048 products a cycle on the server build against the 4,096 of
       the requirements.
   * - One beat a cycle from the read engine at 250-cycle latency
     - One queue reaches 0.84 beats a cycle (server) because one queue may
       hold at most 32 of the 64 tracker entries, which keeps a queue with
       dead reads from starving the others (``dv/unit/rdma/run.sh``).
   * - D stores of INT8 rows
     - 0.26 to 0.28 beats a cycle at 250-cycle B latency, because each D row
       is its own burst and 16 write credits per queue cover about 64 beats of
       short rows (``dv/unit/wdma/run.sh``). Joining rows that follow each
       other in memory into one burst up to 4 KiB reached 0.669 beats a cycle
       in the unit testbench, but wrote bytes outside D in most top-level
       tests, so it is not in this tree.
   * - CI within half an hour
     - Not met. The last complete CI run, with lint, elab and test alone,
       took 2,853 s, most of it the server testbench's build and runs.
       Coverage, formal and mutants now run beside them; a complete run of
       the six has not been timed.

Weaknesses found by review, probes and unit tests
-------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Weakness
     - Detail
   * - Feeder registers still without protection
     - The report of dropped passes from the feeder to the accumulator
       (o_skip_valid, o_skip_seq) is one register: a lost report leaves an
       accumulator slot waiting, a false one retires a live pass. A voted
       report was tried and taken back, because its unit test's false report
       trips the accumulator's assertion that a report names an aborted pass.
       The per-context idle countdowns only move the idle report when upset.
       An upset in a poison report register gives a spurious UNCORRECTABLE
       status, never a silent error. The MX scale side channel is outside the
       integer-mode target.
   * - Array control tags within a cell
     - The cell's own control tags carry no parity. The accumulator lane
       catches broken drain sequences and tag mismatches, and the upset
       campaign has not yet confirmed that this is enough. A parity bit that
       made a flagged cell drain at once was tried and taken back, because
       that drain can meet another cell's drain in the same row.
   * - Voted feeder registers in synthesis
     - With the earlier synthesis script all eight voter modules of the edge
       netlist kept one flop per bit, so the three copies were merged. The
       script now puts the keep attribute on every flop behind a kept
       register and ``syn/report.py`` fails when a voter has fewer than
       three flops per bit. The fix is shown on abx_feed_port alone; the full
       build has not been synthesized with it.
   * - Server simulation speed
     - The flat server testbench runs at about 160 cycles per CPU-second,
       because Verilator emits the MAC cell's code once per instance. The
       hierarchical build (``ABX_HIER=1``) compiles each repeated cell once and
       built the server testbench in 795 s under a full CI load, but in one of
       two CI runs its parallel make entered the post lane's folder before the
       makefile was written and the small build failed, so it is off by
       default. Its run speed has not been measured.
   * - Scrubber and unowned double-bit errors
     - A double-bit codeword that no job owns is counted again on every sweep
       until something writes over it. This is the specified behaviour.
   * - Slow memory delays later jobs
     - Jobs use the array in dispatch order, so a job whose reads are slow
       without an error delays the jobs dispatched after it on every queue
       until its cycle budget expires. A job without a budget is not bounded.
   * - Unit test scripts
     - The scripts of the accumulator, post, ring, feeder, array and ras unit
       testbenches still carry their own build and run steps instead of the
       shared runner ``dv/unit/run_unit.sh``.

Features and sign-off steps not yet built
-----------------------------------------

- Mutants (deliberate test bugs, ``dv/mutants/mutants.tsv``): rows m01, m03,
  m06, m18 and m23 left the table because their lines are gone, and m31 to
  m35 were drawn in their place. Five rows have run and were killed (m02, m10
  and m34 by the completion harness, m05 by the read engine testbench, m12
  by the register block testbench), and only these run in CI, after a check
  that every row's line is in the tree. m33 is waived as equivalent (the
  negated product term of the edge build's integer path is always zero).
  m04 and m07 ran without a verdict (wall-clock limits on an overloaded
  machine) and the other 22 rows have not run, so no survivor is known yet
  and those rows do not run in CI.
- Coverage is measured on the small build only. The edge build's branches
  without FP are not counted, and CMD_INVALID detail 3 has no cover point
  because the small build accepts every format.
- ``make formal`` proves completion order and nothing lost or duplicated across
  a queue reset, but the chain walker's bounded progress only to depth 16, and
  the four-queue completion harness is run in Verilator only.
- ``make pnr`` (the OpenROAD flow on ASAP7) and the gate-level check of the
  synthesized netlist have not been run.
- The server upset campaign and the full-size MXFP4 super-tile test
  (``make long``) have not been run.
- Of the 23 tests of the reduced build that run on the server build only in
  ``make long`` (``dv/tests/server_long.list``), 5 have run on the server build
  and passed. The other 18 pass on the small and edge builds but have not run
  on the server build yet.
