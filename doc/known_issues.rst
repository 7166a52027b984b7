Known issues
============

This is the one list of failing tests, missed or unmeasured targets and
features not yet built. Each line gives the reason. A test listed here still
runs, and ``dv/tests/known_failures.list`` (for the server suites
of ``make long`` and ``make perf``, ``dv/tests/known_failures_server.list``)
keeps it from failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top_rate_int8, top_rate_e4m3, top_rate_int4, top_rate_mxfp4, server
       build only (``dv/tests/known_failures_server.list``)
     - On the tree before the feeder passed bank conflicts between its ports,
       with neither operand transposed, INT8 and E4M3 reached 1,938.2
       products a busy cycle against 2,048 (8,656 busy cycles for 8,192) and
       INT4 and MXFP4 3,905.3 against 4,096 (4,296 for 4,096). The same
       change brought the edge build's An Bn figures to the peak, but the
       server build has not run them since.
   * - top_context_reuse_isolation, server build only
       (``dv/tests/known_failures_server.list``)
     - With seed 75, queue 1 issued no operand read within the test's
       100,000 cycles of its doorbell, while queue 0 sat in needs-reset and
       eight INT8 jobs of 128 to 135 x 256 x 512 to 568 ran on queues 1 to 7.
       Every job later finished with D equal to the model. The specification
       bounds only the order of acceptance, so it is open whether the engine
       starts queue 1 last or the test's wait is too short for the server
       sizes. The wide build passes.
   * - coverage (``make coverage``)
     - 2 of the 115 cover points of the test plan are not hit by the
       small-build tests: the avail.idx and used.idx wraps, which only
       ``make long`` reaches. Lines and branches are above 90 % in every unit
       (``make coverage``, run on the tree of the last CI rehearsal).

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Status
   * - 575 MHz (1.74 ns) on ASAP7
     - Missed after two attempts. The whole design, timed flat at the slow
       corner (``make sta``), misses by 204.2 ps on the server build and by
       202.2 ps on the edge build. The paths that still fail are these. On
       the server build post's output queue head through the staging-line
       merge into ``acc_done_r`` (-204.2 ps). On both builds the feeder's
       pass-table correction into port A's operand and the transpose fill
       flags (-203.8 and -202.3 ps), the same correction through the
       feeder's context-idle output into the finalize arbiter of ras (-101.4
       and -94.2 ps), and feeder port B's request through the scratchpad
       bank arbiter's ready into the write engine's issue queue (-50.4 and
       -44.6 ps). The edge accumulator lane alone misses by 139.9 ps from the
       half's column register through its block sum and the join add. These
       figures come from the tree before the feeder's pass table was voted.
       With it, the edge feeder alone meets the clock with +302.0 ps and the
       correction is gone from the feeder's paths, but the whole design has
       not been timed again, and the server feeder has not been timed whole.
   * - 99 % of single-bit upsets detected or corrected
     - Measured only in part, after two attempts. The second server campaign
       (``make campaign``, that is ``dv/fault/campaign.sh -b server -n 2000
       -j 2``) was stopped after 1,681 of its 2,000 upsets (upsets 0 to 837
       and 1,000 to 1,842), on the RTL with the protected lane stash and
       preload counters and with the drain-tree registers in the sample.
       1,444 had no effect, 204 were corrected and 33 detected, with no
       wrong result and no hang. So 100.00 % of the 237 upsets with an effect
       were detected or corrected, which is 14.10 % of all upsets, and no
       upset was missed. Upsets 838 to 999 and 1,843 to 1,999 have not run.
       The first attempt (1,179 upsets, before the stash was protected)
       reached 98.92 % with two hangs in the lane stash pointers. You can
       summarize a stopped or running campaign with ``dv/fault/campaign.sh
       -S`` on its folder.
   * - Products a cycle in each format and orientation
     - Measured as products a busy array cycle from ARRAY_BUSY (``make
       test``, top_rate_int8, top_rate_int4, top_rate_e4m3 and
       top_rate_mxfp4), orientations An Bn, At Bn, An Bt and At Bt. Small
       build: INT8 63.9, 64.0, 64.0 and 64.0 against 64, E4M3 64.0 in every
       orientation, INT4 and MXFP4 128.0 in every orientation. Edge build:
       INT8 511.0, 512.0, 512.0 and 512.0 against 512, INT4 1,020.0,
       1,024.0, 1,024.0 and 1,024.0 against 1,024. Every orientation reaches
       the tests' 99 % of the peak. Server build, on the tree before the
       feeder passed bank conflicts between its ports (``make perf``): INT8
       and E4M3 1,938.2, 2,044.0, 2,048.0 and 2,048.0 against 2,048, INT4
       and MXFP4 3,905.3, 4,082.0, 4,096.0 and 4,096.0 against 4,096. The
       utilization of a 512 x 512 x 1024 job was measured in INT8 in every
       orientation and in INT4 and MXFP4 with neither operand transposed
       (README). The other rows of E4M3, INT4 and MXFP4 have not run.
   * - One beat a cycle from the read engine at 250-cycle latency
     - One queue reaches 0.859 beats a cycle (server) because one queue may
       hold at most 32 of the 64 tracker entries, which keeps a queue with
       dead reads from starving the others (``dv/unit/rdma/run.sh``).
   * - D stores of INT8 rows
     - Rows that follow each other in memory share one burst up to the 4 KiB
       page end, and INT8 rows of a row block store at 0.576 beats a cycle
       (server) and 0.453 (edge) at 250-cycle B latency
       (``dv/unit/wdma/run.sh``, store_throughput). Rows with a pitch larger
       than the row length still take one burst each, and joins stop between
       row blocks and between descriptors.
   * - CI within half an hour on eight cores
     - Missed after two attempts. The best run on eight cores is the CI run
       of the previous landing, 2,466 s against the 1,800 s aimed at. On
       this tree ``.ci/run`` on six cores (``taskset -c 2-7``, on a clean
       clone with an empty HOME, while a two-core run held the other two cores
       for its first 21 minutes) took
       2,169 s (9,391 s of CPU), and the test target alone took 2,154 s,
       with the accumulator unit testbench last. Within 100 minutes on two
       cores is met (README).

Weaknesses found by review, probes and unit tests
-------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Weakness
     - Detail
   * - Accumulator state without protection
     - Only the MX record queue and the column scale chain, which serve FP
       passes, are unprotected. The fold hazard check reads the voted fold
       stages (top_hazard_upset_retry, ``dv/unit/acc/run.sh``). A writeback
       request or stream beat that waits keeps its values in a voted
       register, so an upset of the head row register (``row_r``) under it
       has no effect (top_row_upset_waiting). An upset of ``row_r`` before
       its line is sent still fails the job with CHECKSUM detail 2. Preload
       reads reach the scratchpad only from a voted request register, and
       top_preload_upset_retry with ``pre_row_r`` (seed 99 small, seed 136
       edge) ran with 2 and 5 upsets into a changing counter, each retried,
       with no assertion failure.
   * - Assertion failures in upset tests
     - The upset lists run with ``+verilator+error+limit+1000``, and a test's
       verdict comes from its own result line and exit code, so an RTL
       assertion that fails after an upset does not fail the test. On the
       edge build top_stash_upset_retry (seed 128) logged two failures of
       the fold-loop assertion of ``abx_acc_half.sv`` after upsets of a
       stash column bit, and on the small build top_mxfp4_tag_upset logged
       one failure in ``abx_array_cell.sv``. Both tests still checked D and
       passed. The cause of the fold-loop failure is not known, because the
       property cannot fail in the RTL without an upset of its own inputs.
   * - Timing of the voted accumulator registers
     - Every read of a voted register passes through a majority gate, also
       on paths into the output-row and scratchpad-address adders. The lane
       stash adds two majority gates (read pointer, then the entry's slot)
       before the pop decision. The server accumulator lane alone, with two
       fold paths and the converter in separate stages, meets the clock with
       +17.5 ps, its worst path at the join of the two half sums (synthesized
       with ``syn/synth.tcl`` and timed with ``syn/sta.tcl`` on the lane
       alone). The accumulator as a whole has not been timed, nor have the
       voted hold and preload request registers added to its writeback,
       stream and preload paths.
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
       status, but the result is never silent. With a copy of the cell that
       ignores its tag parity, ``dv/unit/array/run.sh`` fails on the small
       and edge builds, first on the cell's own assertion and, with that
       assertion removed as well, on the testbench's drain count.
   * - Three tile-buffer slots and very short passes
     - A 64-cycle INT4 pass on the edge build waits for a slot, because a
       slot's tail (skew, settle, writeback or stream) lasts longer than two
       such passes. An INT4 pass now preloads behind a busy slot's
       writeback, as MXFP4 does, but is accepted only when its preload ends.
       The array idles 13.2 % of the time between passes of an INT4 job with
       one K step of 128, and 6.6 % after a K step of 256. INT8 passes of the
       same job do not wait (``CONFIGS=edge dv/unit/acc/run.sh``, slot test).
   * - Faulted-queue idle figure
     - On the edge and server builds top_fault_isolation_figures prints a
       negative idle time for the faulted queue (-190 and -223 cycles),
       because its last used.idx B response comes before the last response to
       its own dead reads. The test counts the queue as idle at that response.
   * - Server simulation speed
     - The flat server testbench runs at about 215 cycles a second, because
       Verilator emits the MAC cell's code once per instance. The hierarchical
       build (``ABX_HIER=1``) compiles each repeated cell once, but it ran
       top_fp_drain_spacing at 44 cycles a second against 215 for the flat
       build, started side by side, so it stays off by default.
   * - Scrubber and unowned double-bit errors
     - A double-bit codeword that no job owns is counted again on every sweep
       until something writes over it. This is the specified behaviour.
   * - Slow memory delays later jobs
     - Jobs use the array in dispatch order, so a job whose reads are slow
       without an error delays the jobs dispatched after it on every queue
       until its cycle budget expires. A job without a budget is not bounded.
   * - Two runs of one build folder
     - Two runs of ``dv/run_tests.sh`` cannot share a build folder, because
       each deletes the folder's logs when it starts. Each test's output now
       goes to its log line by line, so a test stopped by its wall-clock
       limit keeps its progress lines.
   * - Accumulator unit testbench on the server configuration
     - The accumulator testbench's test program builds without C++
       optimization, because gcc takes over an hour to optimize it. Its
       server configuration built in 1,341 s and ran 38 minutes on a shared
       machine without a verdict before it was stopped, so it runs in ``make
       long`` (suite acc_server) and CI runs the small and edge
       configurations.
   * - Unit test scripts
     - Every unit testbench script builds and runs through the shared runner
       ``dv/unit/run_unit.sh``. The accumulator testbench's own code still
       compiles without C++ optimization, because gcc takes over an hour to
       optimize its test program, and only the RTL beside it compiles with
       ``-O1``. The feeder and array testbenches now also build with
       ``--x-assign unique``, like the others.
   * - Post-processing per tile with bias, scale and FP32 output
     - Post takes about 185 cycles for a 64 x 32 tile on the server build
       with bias, scale and FP32 output at 80 % scratchpad acceptance, not
       the 128 of the plan, because each beat writes a whole staging line. FP
       passes shorter than about 190 cycles are then post-bound. At 256-cycle
       passes no tile is late (``dv/unit/post/run.sh``, paced test: the last
       beat 71 cycles before the next pass ends on the server build, 26 on
       edge at 128-cycle passes, 37 on small at 64-cycle passes). At 32-cycle
       passes on the small build one tile of 64 was one cycle late.
   * - Missing first drain of a half row
     - When the first drain of a half row is missing in MXFP4 (an upset cell
       at column 16 on the server build), the half's walk is shifted and can
       spill into a pass that follows at once, which is then marked bad and
       retried too. The result is never silent. This comes from reading the
       RTL, and the tests at the half boundary passed.
   * - Feeder unit testbench and bank conflicts
     - The feeder testbench models bank conflicts only among the feeder's
       own A, B and scale ports, not the accumulator, post, DMA or scrubber
       ports. MXFP4 scale-line poison is not tested in the feeder testbench.
   * - Feeder port bank hints
     - The bank hints of each port's two-request window carry no check
       bits. An upset only changes the order of two lines of one chunk.
   * - Idle cycles between feeder passes
     - With bank conflicts, INT4 passes of one chunk on the small build lose
       3 cycles in 259 between passes (``dv/unit/feed/run.sh``,
       rate_int4_direct_banks), because the ends of A and B chunks can still
       meet on a bank and a port holds only 8 responses.
   * - Rate test criterion
     - The 99 % of the peak that the rate tests require in every orientation
       is the testbench's allowance for late lines, not a figure of the
       requirements.
   * - Upset test of MXFP4 cell tags
     - top_mxfp4_tag_upset finds the cell's tag registers by name
       (``g_row[r].g_col[c].u_cell.*_r``), so a renamed flop makes it fail
       with "no tag register found" until the name is given with ``+TAG=``
       or ``+CELL=``.

Features and sign-off steps not yet built
-----------------------------------------

- Mutants (deliberate test bugs, ``dv/mutants/mutants.tsv``): every row has
  a verdict, recorded at the end of the table. 29 are killed and run in CI,
  and m33 is waived as equivalent. m19 left the table because its line of
  the accumulator lane is gone, and m36 was drawn in its place; it survived
  the array testbench until the data-upset tests were made to fail on a pass
  that no upset touched (the negated product term of the edge
  build's integer path is always zero). m21 is killed by the feeder
  testbench, because the four-bit decode it changes feeds only the B row
  sums of the check column. m35 is killed by the post-processing
  testbench, which checks the same FP32 adder alone. m29 and m31 are killed
  by their testbench's own time limit.
- Coverage is measured on the small build only. The edge build's branches
  without FP are not counted, and CMD_INVALID detail 3 has no cover point
  because the small build accepts every format.
- The chain walker's bounds are proved without a depth limit only on the
  formal build (two queues, two contexts). At the small build's four queues
  and eight contexts PDR did not prove the phase bounds in 40 minutes. There
  the bounds rest on a check to depth 16 from reset (the ``bmc`` task of
  ``formal/abx_fv_walk.sby``, outside CI) and on the random Verilator run of
  ``make formal``.
- Layout (``make pnr``): only seq has been laid out, and it meets every
  criterion. csr, ras and cmpl (15,949, 19,021 and 27,487 cells at the layout
  build's sizes) were not run in the time available. ring, post, wdma, rdma,
  array, feed, spad and acc have 46,306 to 139,180 cells even at the layout
  build's sizes, and the parameter package cannot make them smaller without
  changing other sizes, so they have not been laid out. ``make pnr`` also ran
  a unit's whole flow again from its synthesis output although its finished
  layout was current. The cause was not found.
- Gate-level check (``make gl``): not passed. Icarus ran out of memory
  (stopped at 7.0 GB, about 12 GB needed) while it compiled the 1,006,236-cell
  small-build netlist on a shared machine, so neither the reset-from-X check
  nor the INT8 job has run on the netlist.
- The server upset campaign (``make campaign``) has not run to its end (see
  Targets). The first six upset tests of ``dv/tests/fault_server.list``
  passed on the server build, and the eleven stash and preload rows added
  since have not run there. They run in ``make long`` and not in CI, because
  the server fault-injection testbench takes 22 to 36 minutes to build.
- Of the 30 tests of ``dv/tests/server_long.list``, which run on the server
  build only in ``make long``, 29 have run on the server build and passed.
  These runs were on the RTL before the protected accumulator stash and the
  registered fence gather of the read tracker. They include
  top_port_read_limit (576,425 cycles, 64 reads outstanding for 3,986
  cycles), top_port_write_limit (140,316 cycles, 32 writes outstanding for
  41,331 cycles) and the polling version of top_scrub_idle_line (263,549
  cycles). top_port_limits has no verdict there. It needs about 2.5 million
  cycles, and no run has gone past 600,000 cycles without an error.
