# Abony-MXU

Abony-MXU is a low-precision matrix engine for a server SoC. It takes GEMM jobs from split-ring job queues in host memory, computes D = act(scale x (A x B) + bias) on an output-stationary MAC array with a checksum column, and writes D, a status block and a used element back through one 512-bit AXI4 manager port. Software configures it through a 32-bit AXI4-Lite port. The design is hand-written SystemVerilog on one clock with one synchronous active-low reset.

```
 AXI4-Lite --> abx_csr <--> abx_ras (queue state, watchdog, errors)
                  | doorbells, ring addresses
               abx_ring --chain reads--+
                  | ready jobs          |
               abx_seq --operand loads--+--> abx_rdma <== AXI4 AR/R
                  | passes              |        | realigned lines
               abx_feed <-- lines -- abx_spad <--+
                  | skewed operands        ^  ^
               abx_array --drain--> abx_acc  |  (partial sums)
                                       |      |
                                    abx_post -+  (D staging)
                                                 |
 abx_cmpl --status, used ring--> abx_wdma <------+  ==> AXI4 AW/W/B
```

## Builds

One package (`rtl/pkg/abx_cfg_pkg.sv`) defines the builds, selected by a define.

| build | file list | array | formats | scratchpad | port | queues |
|---|---|---|---|---|---|---|
| server | `rtl/abx_server.f` | 64 x 32 + check column | INT8, INT4, E4M3, MXFP4 | 1 MiB | 512 bits | 8 |
| edge | `rtl/abx_edge.f` | 32 x 16 + check column | INT8, INT4 | 256 KiB | 256 bits | 4 |
| small (simulation only) | `rtl/abx_small.f` | 8 x 8 + check column | all four | 32 KiB | 256 bits | 4 |

## Features

- Eight (server) or four (edge) split-ring job queues with direct and indirect chains, one to eight D descriptors, chain and command validation, NO_NOTIFY handling, and in-order completion per queue with batched used.idx writes.
- M/N/K loop nest over 256 x 256 super-tiles in K steps of 512 (server), double-buffered in the scratchpad, with up to three jobs overlapped. A retried pass completes its row block in order, and bias and scale halves are freed on a release from post-processing.
- MAC cells with separate multiply and accumulate stages for INT8, INT4, E4M3 and MXFP4, a check column computing A x (B row sums), operand and control-tag parity checked where the chains leave the array.
- A feeder whose control state is triplicated with a majority vote or carries SECDED, and four-bit panels stored as row pairs so that INT4 feeds one K pair a cycle in every orientation.
- Accumulator lanes with INT32 accumulation and FP32 block folding, checksum compare and one retry of a failed pass, parity on every tile-buffer entry, and FP partial-sum preload under flow control.
- Post-processing with scale, bias, ReLU or clamp and requantization to INT8, E4M3 or FP32, or raw INT32 output.
- A 16-bank scratchpad with (72,64) SECDED that folds the line address into the check bits, a scrubber with its own counters and a post-reset clear reported in STATUS.SPAD_READY.
- Read engine with a 64-entry tracker, per-ID order queues, realignment and an operand kind in every read error. Write engine with byte strobes, 4 KiB splitting, reserved completion credits and per-job B tracking.
- Job aborts on read and write errors, cycle budget, needs-reset and queue reset, with every unit draining its own work. One error-log entry per failed job, stray responses logged with their ID, and per-queue interrupts with count and timer coalescing.

The specification that verification works from is `doc/interface.rst`. The C register header is `sw/include/abx_regs.h`. `doc/design_review.rst` keeps the review table and `doc/known_issues.rst` lists every failing test, missed target and feature not yet built.

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`.ci/run` starts the six targets side by side and adds their results into one `N passed, N failed` line.

| target | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the server, edge and small builds (waivers with reasons in `rtl/lint/abx.vlt`) | yes |
| `make elab` | Yosys `read_slang` on each build, failing on a latch, a combinational loop, an undriven or a multiply driven net (`syn/elab.tcl`). The MAC cell and the post lane are checked once on their own and stand as blackboxes in the whole design. | yes |
| `make test` | the `test` group of `dv/suites.list`: the C reference model with its NumPy and ml-dtypes checks, the unit testbenches, the top-level lists of the small, edge and server builds, and a 50-upset sample of the upset campaign on the small build; it ends with `N passed, N failed` | yes |
| `make long` | long seeds, the 65,600-job used.idx wrap, the avail.idx wrap and the full-size MXFP4 super-tile (`dv/tests/small_long.list`, `dv/tests/server_long.list`) | no |
| `make perf` | the performance targets on the server build (`dv/tests/server_perf.list`) | no |
| `make campaign` | the register upset campaign on the server build (`dv/fault/campaign.sh`, 2,000 upsets by default) | no |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points (`dv/cov/`), from the small-build top-level list, the upset tests and the unit testbenches; fails below 90 % or on a missed cover point | yes |
| `make mutants` | the table of deliberate test bugs in `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against the test named in its row | yes |
| `make formal` | the SymbiYosys proofs in `formal/` and a Verilator run of each harness with its concurrent assertions | yes |
| `make synth BUILD=server\|edge` | Yosys synthesis for ASAP7 with the hierarchy kept, buffer trees built before placement by OpenROAD's `repair_design`, and timing at the slow corner (`syn/`); also checks that every voted register keeps its three copies; needs `FLOW_HOME` | no |
| `make model` | the two Murphi models of the ring protocol (Debian package rumur) | no |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, OpenSTA, SymbiYosys, gcc, Python 3 with venv (the suites install NumPy and ml-dtypes from PyPI themselves), OpenROAD-flow-scripts for the ASAP7 platform, and rumur for `make model`. Tests that fail for a known reason are named in `dv/tests/known_failures.list` and do not fail a run. The list also names the coverage target while cover points are missed; missed cover points are then its only failure that does not fail the run. With `ABX_HIER=1`, `dv/run_tests.sh` builds the MAC cell, the check cell and the accumulator and post lanes as Verilator hierarchical blocks (`dv/tb/abx_tb.vlt`), so each is compiled once. It is off by default because its parallel make once failed to find a block's makefile.

## Measured results

Each figure below names the target or script that measured it in this tree. Targets that are missed or not yet measured are in `doc/known_issues.rst`.

| measurement | result | measured by |
|---|---|---|
| MAC utilization, 512 x 512 x 1024 INT8, server, 250-cycle read latency, 10 % ready backpressure, A and B not transposed | 148,319 cycles against a limit of 154,202, 88.4 % (target 85 %). The other three orientations have not been run. | `make perf` (top_perf_gemm_nn) |
| Gap between two queued 256 x 256 x 256 INT8 jobs, server | 1,839 cycles (target 200): two jobs span 26,082 cycles, one alone 16,051. A trace of the same test on the small build puts the loss in the accumulator's two tile-buffer slots, not in the handover between jobs. | `make perf` (top_perf_queue_gap) |
| Faulted queue idle after its last response | 73 cycles (small), reset queue 183 cycles (small), target 1,000; the edge build passes the same check; the server build has not run it since the fix (11,182 before) | `make test` (top_fault_isolation_figures) |
| Span of a job on another queue beside the faulted one, shared over solo | 1.009 (small, 64 x 64 x 64), 1.079 (edge, 128 x 128 x 256), 1.035 (server, 256 x 256 x 256), target at most 1.25 | `make test` (top_fault_isolation_figures) |
| Upset campaign, small build | 50 upsets in INT8 and INT4 jobs: 42 without effect, 8 corrected, none detected, missed or hung, so all 8 upsets with an effect were corrected (16 % of all 50). The sample is too small to show the 99 % target, and the server campaign has not been run. The directed upset tests of `dv/tests/fault_small.list` pass. | `dv/fault/campaign.sh -b small -n 50` (suite fault_small of `make test`) |
| Products a cycle for one more K step of 128, edge build, orientations An Bn / At Bn / An Bt / At Bt | INT8 357 / 186 / 694 / 386 against 512, INT4 386 / 222 / 1,907 / 391 against 1,024. The An Bt figures exceed the peak, so the span difference holds more than array time. | `make test` (top_rate_int8, top_rate_int4 in suite top_edge) |
| Feeder rate, small build, all four orientations where listed | INT8 one K a cycle, E4M3 one K a cycle, INT4 one K pair a cycle in every orientation, MXFP4 one K pair every other cycle | `dv/unit/feed/run.sh` |
| Array busy cycles on a 512 x 512 x 1024 INT8 job, server, sequencer with behavioural neighbours (250-cycle loads at 90 % acceptance) | 131,072 of 136,217 cycles (96.2 %) | `dv/unit/seq/run.sh` (perf_gemm) |
| Read engine, 8-beat rows of one queue, 250-cycle latency, 10 % ready backpressure | 0.84 beats a cycle (server), 0.88 (edge) | `dv/unit/rdma/run.sh` |
| Scratchpad, pass access pattern with all ports active | 4.9 to 5.1 lines a cycle, worst wait 23 cycles against a bound of 25 | `dv/unit/spad/run.sh` |
| Synthesis, edge build, ASAP7 | 1,815,614 cells, 293,222 flops, 391 RAM macros, 402,874 um2. Every unit fails 1.74 ns before buffering (worst slack -100,701 ps at the second attempt, where nets of over 2,000 loads dominate). With the earlier script all eight voter modules kept one flop per bit; the script now keeps the three copies (shown on abx_feed_port alone). The buffered timing run ran out of memory, and the server build has not finished synthesis. | `make synth BUILD=edge` |
| Coverage, small build, top-level list and upset tests | lines 98.6 % (890 of 903 points), branches 96.9 % (1,679 of 1,732), 59 points excluded with reasons, 98 of 115 cover points hit; the unit testbenches were not yet in that run | `make coverage` |
| Mutants (deliberate test bugs) | 5 of 30 rows run, all killed; 1 waived as equivalent; 24 without a verdict | `make mutants` |
| Formal | completion order per queue proved (k-induction), nothing lost or duplicated across a queue reset proved (abc pdr), the chain walker's progress checked to depth 16 only | `make formal` |
| Top-level suites | Small build: 61 passed, 4 known failures. Edge build: 59 passed, 4 known failures. Server build: of the 41 tests in its list, 38 passed and 3 are known failures; 5 of the 23 tests of the server long list had run (top_int8_transpose, top_ring_malformed, top_disable_mid_job, top_enable_acts_as_doorbell, top_error_log), all passed. The known failures are named in `doc/known_issues.rst`. | `make test` (suites top_small, top_edge, top_server) |
| Murphi ring models | 833,747 and 337,702 states, no error | `make model` |
