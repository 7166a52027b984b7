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
   * - top_rate_int8, top_rate_int4, top_rate_e4m3, top_rate_mxfp4
     - One more K step costs fewer products a cycle than the array's peak in
       three of the four orientations on the edge and server builds, and the
       fourth (A not transposed, B transposed) comes out above the peak in
       some runs, which the test now counts as a failure because such a span
       difference is not array time (see Targets).
   * - coverage (``make coverage``)
     - 4 of the 115 cover points of the test plan are not hit by the
       small-build tests: the avail.idx and used.idx wraps (reached only by
       ``make long``), and 64 reads and 32 writes outstanding
       (top_port_limits peaks at 57 reads and 16 writes). CHECKSUM detail 2
       was hit in the last run, but no test aims at it: tile-buffer upsets in
       the tried tests never reached the writeback window.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Status
   * - 575 MHz (1.74 ns) on ASAP7
     - Missed after two attempts. Edge build, each unit buffered and timed on
       its own with the port delays of the constraints at its boundary
       (``make synth BUILD=edge``): worst slack -933 ps (ring), then cmpl
       -747, post -551, acc -520, feed -398, rdma -383, wdma -274 and ras
       -29 ps. seq, spad and csr pass, and the MAC cell (+728 ps) and check
       cell (+38 ps) pass on their own. That table was taken on the RTL
       before this tree's changes to post, rdma, wdma and acc, which were
       made to shorten those paths (the post lane alone went from -551 to
       -113 ps and rdma from -383 to -297 ps) and have not been timed in the
       whole build. The array as a whole and the buffered units together
       have not been timed. The server build has not finished synthesis: Yosys
       spent over an hour in memory optimization and was stopped.
   * - 99 % of single-bit upsets detected or corrected
     - The server campaign of 2,000 upsets (``make campaign``) has not been
       run. A partial campaign of 1,142 upsets on the small build
       (``dv/fault/campaign.sh -b small -n 1200``, stopped by its time limit)
       gave 933 without effect, 197 corrected, 9 detected, 2 wrong results and
       1 hang, so 98.6 % of the upsets with an effect were detected or
       corrected. The misses are in the accumulator's unprotected pass record
       (u_acc.pass_r, two wrong results) and a converter valid flag
       (s2_valid_r, one hang).
   * - Products a cycle in each format and orientation
     - One more K step, orientations An Bn, At Bn, An Bt and At Bt. Server
       build, K 256 (``make perf``): INT8 1,389, 721, 2,283 and 1,390
       against 2,048; E4M3 1,545, 772, 2,958 and 1,531 against 2,048; MXFP4
       1,218, 743, 3,125 and 1,170 against 4,096. Edge build, K 128, with
       three accumulator slots (``make test``): INT8 308, 170, 499 and 316
       against 512; INT4 370, 220, 1,796 and 379 against 1,024. The server
       figures were taken with two slots. The span method cannot isolate
       array time, since no register counts array cycles, and the An Bt
       figures above the peak show it. MXFP4 feeds one K pair every other
       cycle by the architecture, which caps it at 2,048 products a cycle on
       the server build against the 4,096 of the requirements.
   * - One beat a cycle from the read engine at 250-cycle latency
     - One queue reaches 0.84 beats a cycle (server) because one queue may
       hold at most 32 of the 64 tracker entries, which keeps a queue with
       dead reads from starving the others (``dv/unit/rdma/run.sh``).
   * - D stores of INT8 rows
     - Rows that follow each other in memory share one burst up to the 4 KiB
       page end, and INT8 rows of a row block store at 0.584 beats a cycle
       (server) and 0.458 (edge) at 250-cycle B latency
       (``dv/unit/wdma/run.sh``, store_throughput). Rows with a pitch larger
       than the row length still take one burst each, and joins stop between
       row blocks and between descriptors.
   * - CI within ten minutes
     - Not met. The complete CI run (lint, elab, test, coverage, formal and
       mutants side by side) took 3,652 s at the last landing. In the final
       rehearsal of this tree on the development machine, coverage took
       3,031 s and the 16 mutant rows 4,455 s (the accumulator rows about 800
       s each), beside the server testbench's build and runs.

Weaknesses found by review, probes and unit tests
-------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Weakness
     - Detail
   * - Accumulator registers without protection
     - The pass record (u_acc.pass_r) and the converters' valid flags carry
       no parity or voting. The partial small-build campaign found two
       wrong results and one hang there (see Targets).
   * - Feeder registers still without protection
     - The per-context idle countdowns only move the idle report when upset.
       An upset in a poison report register gives a spurious UNCORRECTABLE
       status, never a silent error. The MX scale side channel is outside the
       integer-mode target. The dropped-pass report is now voted.
   * - Array control tags within a cell
     - The cells' own tags carry parity, and a flagged cell drops its drain
       and sum, so the pass fails its checks and is retried. If the lost
       drain is column 0 and the row's next block follows at the minimum
       32-cycle spacing (server build), that next block is marked bad too,
       so one upset can cost two retries or fail the job with a checksum
       status, but the result is never silent. The array unit test has not
       been run against a cell that ignores the parity, so it is not shown
       that this test can fail.
   * - Three tile-buffer slots and very short passes
     - A 64-cycle INT4 pass on the edge build may still wait for a slot,
       because a slot's tail (skew, settle, writeback or stream) lasts longer
       than two such passes. This follows from the slot timing and has not
       been measured.
   * - Faulted-queue idle figure
     - On the edge and server builds top_fault_isolation_figures prints a
       negative idle time for the faulted queue (-190 and -223 cycles),
       because its last used.idx B response comes before the last response to
       its own dead reads. The test counts the queue as idle at that response.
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

- Mutants (deliberate test bugs, ``dv/mutants/mutants.tsv``): 19 of the 30
  rows have a verdict, recorded at the end of the table. 17 are killed and 16
  of those run in CI after a check that every row's line is in the tree; m31
  (killed when tb_post reached its time limit) and m33 (waived as equivalent,
  the negated product term of the edge build's integer path is always zero)
  do not. m21 (the sign bit of a four-bit decode in the array package)
  survives tb_array and has no killing test yet. m29 hangs tb_acc and its
  unoptimized build reached the wall-clock limit before the testbench's own
  time limit, so it has no verdict. m08 and m13 were stopped unfinished, and
  m11, m14, m15, m20, m24, m25, m30 and m32 have not run.
- Coverage is measured on the small build only. The edge build's branches
  without FP are not counted, and CMD_INVALID detail 3 has no cover point
  because the small build accepts every format.
- ``make formal`` proves completion order and nothing lost or duplicated across
  a queue reset, but the chain walker's bounded progress only to depth 16, and
  the four-queue completion harness is run in Verilator only.
- ``make pnr`` (the OpenROAD flow on ASAP7) and the gate-level check of the
  synthesized netlist have not been run.
- The server upset campaign (``make campaign``) has not been run.
- Of the 27 tests of the reduced build that run on the server build only in
  ``make long`` (``dv/tests/server_long.list``), 13 have run on the server build
  and passed (top_int8_transpose, top_ring_malformed, top_disable_mid_job,
  top_enable_acts_as_doorbell, top_error_log, top_operand_read_error,
  top_dwrite_error, top_queue_reset_mid_job, top_queue_reset_tile_store,
  top_doorbell_during_reset, top_reset_block_alone, top_budget_expiry,
  top_four_bit_padding). top_int8_multi_super and top_scrub_idle_line were
  stopped without a verdict, and the other 12 pass on the small and edge
  builds but have not run on the server build.
