Known issues
============

This is the one list of failing tests, missed or unmeasured targets and
features not yet built. Each line gives the reason. A test listed here still
runs in ``make test``, and ``dv/tests/known_failures.list`` keeps it from
failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - csr_reset_values
     - STATUS.SPAD_READY is not wired from the scratchpad's post-reset clear to
       the register file, so it reads 0.
   * - top_ring_malformed, top_error_log
     - A job that fails its walk is logged twice, once by abx_ras and once by
       abx_cmpl when its used element is written. Only the second is
       specified.
   * - top_disable_mid_job, top_doorbell_during_reset
     - Jobs returned after a disable or a queue reset carry a used length of 0
       instead of the length the specification gives.
   * - top_operand_read_error
     - A READ_ERROR status carries detail 0 instead of the operand's detail
       code.
   * - top_dwrite_error, top_budget_expiry
     - After a D write error or a budget expiry the job is never returned, so
       its queue stalls.
   * - top_needs_reset_isolation, top_queue_reset_mid_job,
       top_queue_reset_tile_store
     - A used-ring error or a queue reset with a job in flight never finishes
       (the cycle watchdog ends the test). Queue isolation after a fault is
       therefore not shown.
   * - top_fp_drain_spacing, top_four_bit_padding, top_fp_nan_propagation
     - E4M3 and MXFP4 results differ from the reference model (short last
       blocks, K not a multiple of 32, NaN propagation).
   * - top_used_idx_wrap
     - Runs 65,600 jobs, too long for the regular lists, so it is in
       ``dv/tests/small_long.list`` and has not been run to its end.
       ``top_ring_idx_wrap`` covers the wrap of avail.idx and used.idx in the
       regular list.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Status
   * - At least 85 % MAC utilization on a 512 x 512 x 1024 INT8 job (server)
     - Not measured at the top level. The sequencer's unit testbench gives
       96.2 % with behavioural neighbours (``dv/unit/seq/run.sh``).
   * - At most 200 cycles between queued 256 x 256 x 256 jobs
     - Not measured at the top level.
   * - 99 % of single-bit upsets detected or corrected
     - The fault-injection campaign is not built.
   * - Faulted or reset queue idle within 1,000 cycles, other queue at 80 %
     - Not met: the queue-reset and needs-reset tests above hang.
   * - One beat a cycle from the read engine at 250-cycle latency
     - One queue reaches 0.84 beats a cycle (server) because one queue may
       hold at most 32 of the 64 tracker entries, which keeps a queue with
       dead reads from starving the others (``dv/unit/rdma/run.sh``).
   * - D stores of INT8 rows
     - 0.26 to 0.28 beats a cycle at 250-cycle B latency, because 16 write
       credits per queue cover about 64 beats of short rows
       (``dv/unit/wdma/run.sh``).
   * - CI within ten minutes
     - Not met. The server testbench alone takes minutes to compile with
       Verilator, and the suites run three builds.

Weaknesses found by review and unit tests
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Weakness
     - Detail
   * - A retried pass of the last K step reaches post-processing out of
       row-block order
     - The sequencer retries a bad last-K-step pass after later passes of the
       row band. Post-processing completes a row block on its last tile, so a
       retry at that point can stall or misplace the block.
   * - FP partial-sum preload can fall behind under heavy scratchpad
       contention
     - In FP modes the accumulator buffers drained values until the partials
       arrive. On the server build more than about one refused request in ten
       overflows that buffer. The pass is reported bad, never silent, but a
       job could fail with CHECKSUM.
   * - Vector half reuse relies on timing
     - The sequencer frees a bias and scale half when the super-tile's last
       pass is done. Post-processing reads the vector lines a few cycles after
       accepting a beat, so only the memory round trip protects the data.
   * - Walker reads of an aborted context
     - The read engine kills walker reads only when their queue is killed. An
       abort of a walking context without a queue kill would let its read
       return after the context is reused. Today every such abort comes with
       a queue kill.
   * - INT4 rate with a directly stored operand
     - INT4 reaches a K pair every cycle only with A not transposed and B
       transposed. In the other orientations each pair needs two lines on one
       feeder port, so INT4 runs at the INT8 rate. A fix needs a four-bit panel
       layout with K pairs interleaved by the read engine.
   * - Feeder control state without parity
     - About 1,500 feeder flops in the server build (pass table, request tags,
       address counters) carry no parity. An upset there can read a wrong line
       without detection, which counts against the fault-injection target.
   * - Feeder port conflicts in INT8 with neither operand transposed
     - Both feeder ports then need one line a cycle, and every bank conflict
       between them becomes a bubble. Utilization at the top level depends on
       how rarely they collide and is not measured yet.
   * - Unit testbenches not yet in the regression
     - abx_feed, abx_array, abx_csr and abx_ras have unit testbenches in
       progress that are not run by ``make test``. abx_cmpl has no unit
       testbench; the top-level suites and a SymbiYosys harness in progress
       exercise it.

Features and sign-off steps not yet built
-----------------------------------------

- The coverage, formal and mutants targets are not yet in CI. The mutant table
  (``dv/mutants/mutants.tsv``) is drawn, and no mutant has been run.
- make synth and make pnr (the OpenROAD flow on ASAP7) have not been run.
- The fault-injection campaign over array, accumulator and feeder registers.
- The E4M3 and MXFP4 paths are built but fail their top-level tests (above).
