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
       needs-reset, but LAST_ERROR shows READ_ERROR (0x05) instead of
       RING_READ_ERROR (0x21). Seen on the small build; the edge and server
       builds pass.
   * - top_fault_isolation_figures
     - The faulted queue is idle 2,611 cycles (small), 5,499 (edge) and 11,182
       (server) after its last response, against the 1,000-cycle target. The
       other queue's throughput target is met.
   * - top_register_races
     - A RING_CORRUPT entry of queue 1 appears again in the error log after it
       was popped and the queue was reset. Neither the ring unit nor the log
       has been shown to raise it twice, so the cause is open.
   * - top_spad_double_bit
     - After the job that read the two-bit errors fails with POISON, a later
       job (after_poison_q1, on queue 1) also returns POISON instead of OK.
   * - top_ras_random_stress
     - On the edge and server builds the test's own descriptor table of one
       queue overflows, a testbench sizing fault. The small build passes.
   * - top_perf_queue_gap
     - Two queued 256 x 256 x 256 INT8 jobs span 26,082 cycles against 16,051
       for one, a gap of 1,839 cycles against the 200-cycle target
       (``make perf``).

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
       and have not been run yet.
   * - At most 200 cycles between queued 256 x 256 x 256 jobs
     - Missed at the first attempt: 1,839 cycles (``make perf``,
       top_perf_queue_gap). The cause has not been found yet.
   * - 99 % of single-bit upsets detected or corrected
     - Not met on the small-build sample (see Failing tests, fault_campaign).
       The server campaign of 2,000 upsets (``make campaign``) has not been
       run.
   * - Faulted or reset queue idle within 1,000 cycles
     - Missed at the first attempt: 2,611 cycles on the small build, 5,499
       on the edge build and 11,182 on the server build
       (top_fault_isolation_figures).
   * - Job on another queue keeps 80 % of its solo throughput
     - Met on every build (span ratio 1.009 small, 1.079 edge, 1.035 server
       with a 256 x 256 x 256 INT8 job, top_fault_isolation_figures).
   * - 575 MHz (1.74 ns) on ASAP7
     - Not met at the first attempt. The edge build synthesizes, and every unit
       fails before buffering (worst slack -112,350 ps in the feeder). Much of
       that is unbuffered fanout of over 2,000 loads, but the accumulator
       (28 levels), the error log (25) and the scratchpad crossbar (22) also
       have real logic depth to pipeline. The server build did not finish
       synthesis (stopped after 55 minutes on a loaded machine).
       ``make synth`` exits 1 while slack is negative.
   * - One beat a cycle from the read engine at 250-cycle latency
     - One queue reaches 0.84 beats a cycle (server) because one queue may
       hold at most 32 of the 64 tracker entries, which keeps a queue with
       dead reads from starving the others (``dv/unit/rdma/run.sh``).
   * - D stores of INT8 rows
     - 0.26 to 0.28 beats a cycle at 250-cycle B latency, because each D row
       is its own burst and 16 write credits per queue cover about 64 beats of
       short rows (``dv/unit/wdma/run.sh``). Merging contiguous rows into one
       burst up to 4 KiB is not built.
   * - CI within ten minutes
     - Not met. The server testbench takes about 16 minutes to build and the
       server elaboration about 14 CPU-minutes, so a clean CI run takes more
       than half an hour.

Weaknesses found by review, probes and unit tests
-------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Weakness
     - Detail
   * - Feeder registers still without protection
     - The per-context idle countdowns only move the idle report when upset.
       An upset in a poison report register gives a spurious UNCORRECTABLE
       status, never a silent error. The MX scale side channel is outside the
       integer-mode target.
   * - Array control tags within a cell
     - The cell's own control tags carry no parity. The accumulator lane
       catches broken drain sequences and tag mismatches, and the upset
       campaign has not yet confirmed that this is enough.
   * - Voted feeder registers in synthesis
     - The three copies rely on a keep attribute so that synthesis does not
       merge them. This has not been checked in a netlist.
   * - Server simulation speed
     - The server top-level testbench runs at about 160 cycles per CPU-second,
       because Verilator emits the MAC cell's code once per instance (2,048
       copies). The server upset campaign is sized by this.
   * - Scrubber and unowned double-bit errors
     - A double-bit codeword that no job owns is counted again on every sweep
       until something writes over it. This is the specified behaviour.
   * - Slow memory delays later jobs
     - Jobs use the array in dispatch order, so a job whose reads are slow
       without an error delays the jobs dispatched after it on every queue
       until its cycle budget expires. A job without a budget is not bounded.

Features and sign-off steps not yet built
-----------------------------------------

- The mutant table (``dv/mutants/mutants.tsv``) is drawn and ``make mutants``
  runs it, but no mutant has been run, so no unit's share is in CI yet. Mutant
  m01 names a line of ``rtl/feed/abx_feed.sv`` that is gone (the same action is
  now a voted kill flag) and leaves the table at its next run.
- The coverage target (90 % of lines and branches, with the test plan's cover
  points) is not built.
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
