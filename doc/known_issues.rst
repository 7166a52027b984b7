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
   * - pass number upset on a block's first drain, integer, and pass number
       upset on the only pass's first drain (``dv/unit/acc/run.sh``, server
       configuration only, ``make long``)
     - On the server configuration of ``dv/unit/acc/run.sh`` (seed 1, suite
       acc_server of ``make long``), one upset of the pass number on a
       block's first drain marked 7 passes bad instead of 1, streamed wrong
       beats for one tile and left 6 tile streams unsent at the testbench's
       time-out, which is a hang. The next test, with the upset on the only
       pass's first drain, also failed (7 streams left), possibly left over
       from the first. Both tests pass on the small and edge configurations.
       The cause has not been found. The run was stopped after about 95
       minutes with 23 tests passed and these 2 failed, so the tests after
       them have not run on the server configuration.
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
     - Missed after three attempts. The edge build, timed whole at the slow
       corner (``make sta BUILD=edge``) on this tree before the bank hints
       between the feeder's ports were registered, misses by 463.3 ps with 1,276
       failing endpoints. Every failing path starts at feeder port B's
       stuck-request output and runs through port A's next request, port B's
       request and the scratchpad bank arbiter's ready into the feeder's
       operand generator A, the read engine, the accumulator, the
       scratchpad, post or the write engine. That chain came with the change
       that lets port B pass bank conflicts with port A. The paths of the
       previous attempt (post's staging-line merge, the feeder's idle output
       into ras, the scratchpad ready into the write engine's issue queue,
       the edge accumulator lane) now meet the clock in their units. The
       server build was timed whole only before these changes (-204.2 ps)
       and since then only unit by unit for post (+198.8 ps), the
       accumulator lane (+227.2 ps), the write engine (+227.7 ps) and the
       ras context (+333.5 ps). With the bank hints registered, the edge
       feeder alone meets the clock with +265.6 ps, but the whole design has
       not been timed again.
   * - 99 % of single-bit upsets detected or corrected
     - Measured only in part, after three attempts. The third server campaign
       (``dv/fault/campaign.sh -b server -n 2000 -j 4``, seed 2026), on this
       tree's RTL before the timing fixes, was stopped after 436 of its 2,000
       upsets (0 to 111, 500 to 605, 1,000 to 1,108 and 1,500 to 1,608),
       because its four simulations ran at 1.4 to 7.3 upsets a minute in all
       on a loaded machine. 381 had no effect, 47 were corrected and 8
       detected (seven by tile-buffer parity at writeback, one by a second
       checksum mismatch after its retry), with no wrong result and no hang.
       So 100.00 % of the 55 upsets with an effect were detected or
       corrected, which is 12.61 % of all upsets. At the best pace seen the
       whole campaign needs four to five hours. The second campaign, on an
       older accumulator, stopped after 1,681 upsets with 100.00 % of 237,
       and the first reached 98.92 % with two hangs in the lane stash
       pointers, since protected. 30 upsets fired the array cell's bubble
       assertions after a product or negate bit was flipped in an idle
       cycle, all without a wrong result. You can summarize a stopped or
       running campaign with ``dv/fault/campaign.sh -S`` on its folder.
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
       server configuration built in 1,641 s and ran about 95 minutes on a
       shared machine, with 23 tests passed and 2 failed (Failing tests),
       before it was stopped, so it runs in ``make long`` (suite acc_server)
       and CI runs the small and edge configurations.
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
  criterion. csr (15,949 cells at the layout build's sizes) was stopped in
  detailed routing after 1 h 42 min on a loaded machine, with 1,792
  violations left at 80 % of the second pass; global routing had no overflow
  and an estimated worst setup slack of +258.6 ps at WC. ras and cmpl have
  not been run. At the reduced layout sizes (``ABX_BUILD_PNR_MIN``: 2 x 8
  array, integer formats, one post lane, four banks) the flow's synthesis
  step gives array 25,842 cells, post 33,619, ring 39,339, acc 46,915, spad
  62,490 and wdma 71,282 (feed 73,077 and rdma about 83,000 at nearby
  settings), and none of them has been laid out. Smaller sizes need
  parameters that the package lacks: the line width follows the port, which
  cannot go below 256 bits, the array needs at least 2 x 8, and the sizes
  of rdma, wdma and spad are fixed in their own unit packages.
- The read and write engines cast their per-queue caps (32 and 16) to
  counters sized from ``AXI_MAX_RD`` and ``AXI_MAX_WR``. Below 32 read and
  16 write tracker entries the cap becomes zero and no operand read or D
  write is issued. No build uses such values, and nothing checks for them
  at elaboration.
- The server upset campaign (``make campaign``) has not run to its end (see
  Targets). The first 14 rows of ``dv/tests/fault_server.list`` (upset
  retries, stash upsets) pass on the server build on this tree's RTL.
  top_preload_upset_retry (seeds 109 to 111), top_mxfp4_tag_upset,
  top_hazard_upset_retry and top_row_upset_waiting have not run there. They
  run in ``make long`` and not in CI, because the server fault-injection
  testbench takes 22 to 45 minutes to build.