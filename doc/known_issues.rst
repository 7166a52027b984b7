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
   * - coverage (``make coverage``)
     - 2 of the 115 cover points of the test plan are not hit by the
       small-build tests: the avail.idx and used.idx wraps
       (cp_avail_idx_wrap, cp_used_idx_wrap), which only ``make long``
       reaches. ``.ci/run`` waives these two by name, and any other missed
       cover point fails the run. Lines and branches are above 90 % in every
       unit (``make coverage`` in ``.ci/run`` at commit 23a986d).

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Status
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
     - Missed. On eight cores ``.ci/run`` on a clean clone with an empty HOME
       took 2,771 s (11,026 s of CPU) at commit 23a986d, with 1,958 passed
       and 0 failed, against the 1,800 s aimed at, while up to five server
       simulations ran beside it. The test target took 2,757 s, with the edge
       suite last (1,783 s). The two-core run fits the 120 minutes that CI
       allows (README).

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
   * - Preload row counter upsets on the server build
     - The three top_preload_upset_retry rows of
       ``dv/tests/fault_server.list`` pass, but each lands only 1 of its 16
       upsets in a register whose value is changing, so each row rests on a
       single effective upset.
   * - Timing of the voted accumulator registers
     - Every read of a voted register passes through a majority gate, also
       on paths into the output-row and scratchpad-address adders. The lane
       stash adds two majority gates (read pointer, then the entry's slot)
       before the pop decision. The accumulator, timed whole with its lanes
       as models, meets the clock register to register with +268.4 ps (edge)
       and +178.1 ps (server), and its lane alone with +173.6 ps and
       +312.1 ps, the lane's worst path at the join of the two half sums
       (``make synth``).
   * - Feeder registers without protection
     - The per-context idle countdowns only move the idle report when upset.
       An upset in a poison report register gives a spurious UNCORRECTABLE
       status, never a silent error. The MX scale side channel is outside the
       integer-mode target. The dropped-pass report is voted.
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
       such passes. An INT4 pass preloads behind a busy slot's
       writeback, as MXFP4 does, but is accepted only when its preload ends.
       The array idles 13.2 % of the time between passes of an INT4 job with
       one K step of 128, and 6.6 % after a K step of 256. INT8 passes of the
       same job do not wait (``CONFIGS=edge dv/unit/acc/run.sh``, slot test).
   * - Faulted-queue idle figure
     - On the edge and server builds top_fault_isolation_figures prints a
       negative idle time for the faulted queue (-194 and -148 cycles),
       because its last used.idx B response comes before the last response to
       its own dead reads. The test counts the queue as idle at that response.
   * - Server simulation speed
     - The flat server testbench runs at about 240 to 540 cycles a second on
       a loaded machine (``make long``, server long list), because Verilator
       emits the MAC cell's code once per instance, so top_port_limits runs
       for about two hours (README). The hierarchical
       build (``ABX_HIER=1``) compiles each repeated cell once, but it ran
       top_fp_drain_spacing at 44 cycles a second against 215 for the flat
       build, started side by side, so it stays off by default.
   * - Port limit test on the server build
     - top_port_limits checks that no more than 64 reads and 32 writes are
       outstanding, but on the server build it peaked at 56 reads and 24
       writes, so it does not reach either limit there. top_port_read_limit
       and top_port_write_limit hold the port at exactly 64 reads and 32
       writes, so the limits are reached by those two tests.
   * - Ring monitor reads after a block reset
     - The ring monitor takes reads in issue order and waits for each to
       finish, and a read dropped by a block reset never finishes, so after a
       block reset with reads outstanding it checks no later read (neither
       the entry order nor the avail.idx re-reads). Its check that each job's
       ring entry comes from a read issued after a covering avail.idx read
       counts only jobs whose command block is read from its own address, and
       it has run on the small, edge and wide builds, not on the server
       build.
   * - Scrubber and unowned double-bit errors
     - A double-bit codeword that no job owns is counted again on every sweep
       until something writes over it. This is the specified behaviour.
   * - Slow memory delays later jobs
     - Jobs use the array in dispatch order, so a job whose operand reads or
       D writes are answered slowly without an error delays the jobs
       dispatched after it on every queue until its cycle budget expires. A
       job without a budget is not bounded.
   * - Two runs of one build folder
     - Two runs of ``dv/run_tests.sh`` cannot share a build folder, because
       each deletes the folder's logs when it starts. Each test's output
       goes to its log line by line, so a test stopped by its wall-clock
       limit keeps its progress lines.
   * - Accumulator unit testbench on the server configuration
     - The accumulator testbench's test program builds without C++
       optimization, because gcc takes over an hour to optimize it. Its server
       configuration built in 531 s and ran its 101 tests in about an hour on
       a loaded machine, all passed (seed 1), so it runs in
       ``make long`` (suite acc_server) and CI runs the small and edge
       configurations.
   * - Pass number check at a block's first column
     - A half skips ahead to a later queued pass only when the block's first
       two drains carry the same pass number, so the drain input reaches
       the owner selection in the same cycle. Both builds timed whole pass
       on those paths. The accumulator lane alone misses by 10.2 ps (edge)
       and 6.5 ps (server) from its drain and slot ports with the
       constraints' input delay (``syn/report.py``).
   * - Unit test scripts
     - Every unit testbench script builds and runs through the shared runner
       ``dv/unit/run_unit.sh``. The accumulator testbench's own code
       compiles without C++ optimization, because gcc takes over an hour to
       optimize its test program, and only the RTL beside it compiles with
       ``-O1``. Every unit testbench builds with ``--x-assign unique``.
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
  and m33 is waived as equivalent. m36 is killed by the array testbench's
  data-upset tests, which fail on a pass that no upset touched. m21 is killed
  by the feeder testbench, because the four-bit decode it changes feeds only
  the B row sums of the check column. m35 is killed by the post-processing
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
- Layout (``make pnr``): seq, csr, ras and cmpl have been laid out at the
  layout build's sizes, and array at the reduced layout sizes, and each meets
  every criterion (README). post, ring, acc, rdma, wdma, feed and spad have
  not been laid out. At the reduced layout sizes (``ABX_BUILD_PNR_MIN``: 2 x 8
  array, integer formats, one post lane, four banks, and the smaller read
  engine, write engine and feeder buffers of that build) the flow's synthesis
  step gives post 35,509 cells, ring 39,339, acc 48,672, rdma 51,453, wdma
  56,479, feed 57,262 and spad 62,709, and none of them has been laid out.
  The bulk of acc, rdma, wdma, feed and spad grows with the line width and
  the array, not with a queue or buffer depth: the
  realignment and strobe shifters, the feeder's transpose buffers, the
  scratchpad's nine decoders and its crossbar, and the accumulator lanes. The
  line width follows the port, which cannot go below 256 bits, and the array
  needs at least 2 x 8, so these five units stay above 40,000 cells.
