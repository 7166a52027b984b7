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
| wide (simulation only) | `rtl/abx_wide.f` | 8 x 32 + check column | all four | 256 KiB | 512 bits | 8 |
| gate-level (`make gl` only) | `ABX_BUILD_GL` | 4 x 8 + check column | INT8, INT4 | 16 KiB | 256 bits | 2 |

The file lists also name `rtl/lib/abx_req_buf.sv`, a library module that no unit uses yet.

## Features

- Eight (server) or four (edge) split-ring job queues with direct and indirect chains, one to eight D descriptors, chain and command validation, NO_NOTIFY handling, and in-order completion per queue with batched used.idx writes.
- M/N/K loop nest over 256 x 256 super-tiles in K steps of 512 (server), double-buffered in the scratchpad, with up to three jobs overlapped. A retried pass completes its row block in order, and bias and scale halves are freed on a release from post-processing.
- MAC cells with separate multiply and accumulate stages for INT8, INT4, E4M3 and MXFP4, a check column computing A x (B row sums), operand and control-tag parity checked where the chains leave the array, and parity on each cell's own tags. Each half row drains through its own pipelined OR tree, so INT4 and MXFP4 run at one K pair a cycle (4,096 products a cycle on the server build).
- A feeder whose control state is triplicated with a majority vote or carries SECDED, four-bit panels stored as row pairs so that INT4 and MXFP4 feed one K pair a cycle in every orientation, E8M0 scale lines read on a scratchpad port of their own, and a short last MXFP4 block padded with zero elements to 32.
- Accumulator lanes with two fold paths each, one per half row, with INT32 accumulation and FP32 block folding (128 FP32 fold adders on the server build), three tile-buffer slots so that passes follow each other without waiting, checksum compare over both halves and one retry of a failed pass, parity on every tile-buffer entry, and partial-sum writeback and preload on two scratchpad ports so that they run at the same time.
- Post-processing with scale, bias, ReLU or clamp and requantization to INT8, E4M3 or FP32, or raw INT32 output.
- A 16-bank scratchpad with (72,64) SECDED that folds the line address into the check bits, a scrubber with its own counters and a post-reset clear reported in STATUS.SPAD_READY.
- Read engine with a 64-entry tracker, per-ID order queues, realignment and an operand kind in every read error. Write engine with byte strobes, D rows that follow each other in memory joined into one burst up to the 4 KiB page end, reserved completion credits and per-job B tracking.
- Job aborts on read and write errors, cycle budget, needs-reset and queue reset, with every unit draining its own work. One error-log entry per failed job, stray responses logged with their ID, per-queue interrupts with count and timer coalescing, and a 64-bit count of the cycles in which the array is busy with a pass (ARRAY_BUSY).

The specification that verification works from is `doc/interface.rst`. The C register header is `sw/include/abx_regs.h`. `doc/design_review.rst` keeps the review table and `doc/known_issues.rst` lists every failing test, missed target and feature not yet built.

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage formal mutants
```

`.ci/run` adds the results of the six targets into one `N passed, N failed` line, and it prints the wall time and CPU time of each target. On a machine with six cores or more it starts the six targets side by side. On fewer cores it runs them in two lanes, test and then coverage in one, and lint, elab, formal and mutants one after another in the other, with one suite and one test at a time, so that each simulation gets close to a whole core. It compiles every Verilator build through ccache, with the cache in `build/ccache`, and gives each build a fixed number of compile jobs so that the targets fit in memory. The top-level testbench compiles the design at -O1 and the files that hold only the tests' initial processes at -O0, because the tests are a quarter of the C++ but more than half of its compile time when optimized. The mutant runner compiles each generated file on its own and starts a row once its test command has passed unmutated, so a row rebuilds only the files that its line changes. Each row names the shortest test command that was seen to kill it, a unit testbench on one build (one random seed for the sequencer), without C++ optimization where its test is short.

CI runs three builds at the top level:

- small: the small list and the upset tests with a 50-upset campaign sample (`dv/tests/small.list`, `dv/tests/fault_small.list`), on the fault-injection testbench with the cover properties and coverage instrumentation (suite top_small, `dv/cov/run.sh -t`).
- wide: the server list (`dv/tests/server.list`) on a reduced build with the server build's 512-bit port, eight queues, all four formats and 32 columns, on 8 rows (`rtl/abx_wide.f`, suite top_wide). A 16-cycle MXFP4 block fills a half row's drain tree exactly as it does on the server build.
- edge: the edge list (`dv/tests/edge.list`, suite top_edge).

The unit testbenches run in `make test` on the small build with coverage instrumentation and without C++ optimization, and on the edge and server builds optimized. `make coverage` in CI reads the data of suite top_small and of the units' small builds instead of building and running them again, so one build serves both targets.

The server list on the server build (suite top_server, `dv/tests/server.list`) runs in `make long` and not in `make test`, because its testbench takes about 20 minutes to compile. Every test of that list also runs in CI on the wide build. The longest test on the server build, top_port_limits of the server long list (`dv/tests/server_long.list`), takes 2,630,665 cycles and ran 6,894 s at about 380 cycles a second on a loaded machine.

`taskset -c 0,1 bash .ci/run` on a clean clone of this tree with an empty HOME took 5,469 s of wall time (91.2 minutes, limit 120) and 9,829 s of CPU time (user and system, `/usr/bin/time -v`), with 1,956 passed and 0 failed, and its largest process peaked at 5.5 GB. The lane of lint, elab, formal and mutants ended after 3,099 s, and the test lane set the total. The table below gives that run's figures.

| CI target or suite, two-core run | wall | CPU |
|---|---|---|
| top_small (small, fault-injection testbench with coverage), 113 of 113 pass | 1,176 s | 1,111 s |
| top_wide (wide), 50 of 50 pass | 600 s | 561 s |
| top_edge (edge), 83 of 83 pass | 1,343 s | 1,298 s |
| test (the three suites above and the unit testbenches) | 5,464 s | 6,585 s |
| mutants (29 rows) | 2,146 s | 2,271 s |
| elab | 381 s | 381 s |
| formal | 425 s | 437 s |
| lint | 147 s | 146 s |
| coverage (reads the data of test) | 5 s | 5 s |

| target | what it runs | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the server, edge and small builds (waivers with reasons in `rtl/lint/abx.vlt`) | yes |
| `make elab` | Yosys `read_slang` on each build, failing on a latch, a combinational loop, an undriven or a multiply driven net (`syn/elab.tcl`). The MAC cell, the check cell, the accumulator lane, the scratchpad response block and the post lane are read and checked once on their own. In the whole design each of them is a stub in which every output port depends on each input port that reaches it inside the module without passing a register, so a loop through one of them is still found. | yes |
| `make test` | the `test` group of `dv/suites.list`: the C reference model with its NumPy and ml-dtypes checks, the unit testbenches, and the top-level lists of the small build (with the upset tests and a 50-upset campaign sample), the wide build and the edge build; it ends with `N passed, N failed` | yes |
| `make long` | the server list on the server build (suite top_server), long seeds, the 65,600-job used.idx wrap, the avail.idx wrap, the full-size MXFP4 super-tile and the small-build tests on the server build (`dv/tests/small_long.list`, `dv/tests/server_long.list`), and the upset tests with four campaign upsets on the server build (`dv/tests/fault_server.list`), and the server configuration of the accumulator unit testbench | no |
| `make perf` | the performance targets on the server build (`dv/tests/server_perf.list`) | no |
| `make campaign` | the register upset campaign on the server build (`dv/fault/campaign.sh`, 2,000 upsets by default) | no |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points (`dv/cov/`), from the small-build top-level list, the upset tests and the unit testbenches; fails below 90 % or on a missed cover point. With `COVERAGE_ARGS="-u build/test/top_small"` it reads the top-level data that suite top_small of `make test` left. | yes |
| `make mutants` | the table of deliberate test bugs in `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against the test named in its row | yes |
| `make formal` | the SymbiYosys proofs in `formal/` and a Verilator run of each harness with its concurrent assertions | yes |
| `make synth BUILD=server\|edge` | Yosys synthesis for ASAP7 with the hierarchy kept and every adder built as a Kogge-Stone prefix tree, one run for the shared modules, one for each unit and one for the top, reusing parts whose sources have not changed; then `make sta`; also checks that every voted register keeps its three copies; needs `FLOW_HOME` | no |
| `make pnr [PNR_UNITS=...]` | the stock OpenROAD flow on ASAP7, each unit laid out alone from `pnr/config.mk` and `pnr/abx.sdc` at the sizes of the layout build (`ABX_BUILD_PNR`) or, for ring, post, wdma, rdma, array, feed, spad and acc, of the reduced layout build (`ABX_BUILD_PNR_MIN`); `pnr/run.sh` skips a unit whose preprocessed sources, settings and tools match its last finished run and resumes a stopped one; then `make pnr-check` (`pnr/check.py`), which fails a unit on a DRC violation, an unrouted net, negative setup or hold slack at the WC or BC corner, a port without its minimum and maximum delay, or a report it cannot read; needs `FLOW_HOME` | no |
| `make gl` | synthesizes the gate-level build (`ABX_BUILD_GL`) for ASAP7 in one Yosys run, with the RAM wrappers as behavioural arrays and each synchronous reset kept as a gate at its flop (`syn/gl_synth.tcl`), then simulates the netlist in Icarus with the platform's cell models from X: the twelve control outputs of `abx_top` low in reset and known on every cycle after it, and one INT8 job whose D, status block and used ring are checked against the reference model (`dv/gl/`); needs `FLOW_HOME` | no |
| `make sta BUILD=server\|edge` | timing of an existing netlist at the slow corner with OpenSTA: each repeated module is timed alone and leaves a timing model, each unit is timed whole with those models and with buffers at its ports, and the whole design is timed flat from the buffered units, with the port delays of the constraints only at the ports of `abx_top`; `syn/report.py` judges each unit on its register-to-register slack and the whole design on its worst slack | no |
| `make model` | the two Murphi models of the ring protocol (Debian package rumur) | no |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, OpenSTA, SymbiYosys, gcc, ccache (CI installs it), Python 3 with venv (the suites install NumPy and ml-dtypes from PyPI themselves), OpenROAD-flow-scripts for the ASAP7 platform, and rumur for `make model`. `dv/run_tests.sh` runs each test with its output buffered by line (`stdbuf -oL`), so a test stopped at its time limit keeps its progress lines. Tests that fail for a known reason are named in `dv/tests/known_failures.list` and do not fail a run. The list also names the coverage target, because the two wrap cover points (cp_avail_idx_wrap, cp_used_idx_wrap) are reached only in `make long`. `.ci/run` lets `make coverage` fail on those two alone and fails the run on any other missed cover point or coverage failure. With `ABX_HIER=1`, `dv/run_tests.sh` builds the MAC cell, the check cell and the accumulator and post lanes as Verilator hierarchical blocks (`dv/tb/abx_tb.vlt`), so each is compiled once. It is off by default, because it ran the server testbench about five times slower than the flat build.

## Measured results

Each figure below names the target or script that measured it. Targets that are missed or not yet measured are in `doc/known_issues.rst`.

| measurement | result | measured by |
|---|---|---|
| MAC utilization, 512 x 512 x 1024, server, 250-cycle read latency, 10 % ready backpressure, orientations An Bn / An Bt / At Bn / At Bt | INT8: 94.0 % (139,417 cycles) / 95.6 % (137,102) / 92.0 % (142,522) / 93.9 % (139,649), target 85 % (at most 154,202 cycles). E4M3 93.9 / 95.1 / 92.3 / 93.5 %, INT4 88.8 / 91.7 / 83.1 / 88.9 %, MXFP4 81.8 / 82.3 / 80.9 / 81.7 %, no target for these three. | `make perf` (top_perf_gemm_nn, _nt, _tn, _tt, with +FORMAT=) |
| Gap between two queued 256 x 256 x 256 INT8 jobs, server, target 200 cycles | Worst of the four orientations 55 cycles (At Bn: one job spans 14,286 cycles and two jobs 22,533, so the second adds 8,247 cycles for its 8,192 cycles of passes). An Bn 36, An Bt 0, At Bt -12 cycles. The solo job and the pair share one orientation and 64-byte aligned buffers in each measurement, and the -12 cycles show that the comparison still carries an error of about that size. | `make perf` (top_perf_queue_gap) |
| Faulted or reset queue idle after its last response, target 1,000 cycles | Small: faulted queue 110 cycles, reset queue 32. Edge: reset queue 177, faulted queue idle before its last response. Server: reset queue 514, faulted queue idle before its last response. | `make test` (top_fault_isolation_figures, small and edge), `make long` (server) |
| Span of a job on another queue beside the faulted one, shared over solo | 1.000 (small, 64 x 64 x 64), 1.059 (edge, 128 x 128 x 256), 1.039 (server, 256 x 256 x 256), target at most 1.25 | `make test` (top_fault_isolation_figures, small and edge), `make long` (server) |
| Upset campaign, small build | 600 upsets in INT8 and INT4 jobs (seed 2026): 546 without effect, 51 corrected, 3 detected, none missed, so every upset with an effect was detected or corrected. | `dv/fault/campaign.sh -b small -n 600 -s 2026`; `dv/fault/campaign.sh -b small -n 50` (suite fault_small of `make test`) |
| Upset campaign, server build | 2,000 upsets in INT8 and INT4 jobs (seed 2026), run to the end: 1,740 without effect, 234 corrected, 26 detected, no wrong result and no hang, so 100.00 % of the 260 upsets with an effect were detected or corrected (13.00 % of all upsets), target 99 %. 695 upsets fell in the array, 965 in the accumulator and 340 in the feeder. 106 upsets of a product or negate bit in an idle cycle fired the array cell's bubble assertions, 102 of them without effect and 4 corrected, and one upset of a cell's drain flag fired the array's check that a half row drains one cell a cycle, without effect. Four simulations took 38 minutes at about 230 cycles a second each on a loaded machine. | `make campaign CAMPAIGN_JOBS=4`, built with `ABX_OPT_FAST=-O2` |
| Products a busy array cycle (ARRAY_BUSY), orientations An Bn / At Bn / An Bt / At Bt | Small: INT8 63.9 / 64.0 / 64.0 / 64.0 against 64, E4M3 63.9 / 64.0 / 64.0 / 64.0 against 64, INT4 and MXFP4 128.0 in every orientation against 128. Edge: INT8 511.0 / 512.0 / 512.0 / 512.0 against 512, INT4 1,020.0 / 1,024.0 / 1,024.0 / 1,024.0 against 1,024. Server: INT8 and E4M3 2,043.0 / 2,044.0 / 2,048.0 / 2,048.0 against 2,048, INT4 and MXFP4 4,086.0 / 4,082.0 / 4,096.0 / 4,096.0 against 4,096. | `make test` (top_rate_int8, top_rate_e4m3, top_rate_int4, top_rate_mxfp4 in suites top_small and top_edge), `make perf` (server) |
| Feeder rate, small build, all four orientations | INT8 and E4M3 one K a busy cycle, INT4 and MXFP4 one K pair a busy cycle, in every orientation, with the testbench's A, B and scale ports answering without and with the scratchpad's bank conflicts | `dv/unit/feed/run.sh` |
| Array busy cycles over the span of a 512 x 512 x 1024 job, server, sequencer with behavioural neighbours (250-cycle loads at 90 % acceptance) | INT8 100 %, INT4 99.2 % (4,064 of 4,096 products a cycle), MXFP4 99.6 % (4,080 of 4,096); 97.9 % over the whole run from the first load | `dv/unit/seq/run.sh` (perf_gemm) |
| Read engine, 8-beat rows of one queue, 250-cycle latency, 10 % ready backpressure | 0.859 beats a cycle (server), 0.890 (edge) | `dv/unit/rdma/run.sh` |
| Write engine, INT8 D rows of a row block, 250-cycle B latency, 10 % ready backpressure | 0.576 beats a cycle (server), 0.453 (edge) | `dv/unit/wdma/run.sh` (store_throughput) |
| Scratchpad, pass access pattern with all eight ports active (accumulator writeback and preload at once, feeder scale reads), and every requester on one bank | Pass pattern 6.33 lines a cycle (server), 6.64 (small), 5.72 (edge, no scale reads), worst wait 6 cycles. One bank: worst wait 24 cycles against a bound of 27. | `dv/unit/spad/run.sh` |
| Timing, whole design, ASAP7, slow corner, 1.74 ns, server build | 8,391,925 cells, 1,271,326 flops, 1,585 RAM macros, 1,754,012 um2. Worst setup slack +67.2 ps (`u_ras/g_ctx[3].u_ctx/o_abort` to `u_seq/run_r`), no failing endpoint, worst hold slack +73.8 ps. Reset input, timed like every other input: setup slack +118.6 ps, hold slack +161.8 ps. | `make -j2 synth BUILD=server STA_JOBS=2` (runs `make sta BUILD=server`) |
| Timing, whole design, ASAP7, slow corner, 1.74 ns, edge build | 2,170,191 cells, 368,036 flops, 396 RAM macros, 462,641 um2. Worst setup slack +64.7 ps (`u_feed/u_port_a/o_sp_req` through the scratchpad bank arbiter's ready into `u_feed/u_port_b`), no failing endpoint, worst hold slack +73.8 ps. Reset input, timed like every other input: setup slack +162.5 ps, hold slack +182.3 ps. | `make synth BUILD=edge` (runs `make sta BUILD=edge`) |
| Coverage, small build, top-level list, upset tests and unit testbenches | lines 99.4 % (1,004 of 1,010 points), branches 98.8 % (1,901 of 1,924), 113 of 115 cover points hit (the avail.idx and used.idx wraps only in `make long`), excluded points listed with reasons | `make coverage` (in the eight-core `.ci/run` at commit 23a986d) |
| Mutants (deliberate test bugs) | 30 rows with a verdict: 29 killed, 1 waived as equivalent (m33). The 29 killed rows run in CI, and all of them were killed in the eight-core `.ci/run` at commit 23a986d and in the two-core run. | `make mutants` |
| Formal | completion order per queue and across the four queues of the used-ring writer proved (k-induction), nothing lost or duplicated across a queue reset proved (abc pdr), the chain walker's phase bounds (abc pdr) and its whole-walk bound (k-induction on the proved phase bounds) proved on two queues and two contexts, all without a depth limit. Tables below. | `make formal` |
| Top-level suites | Small build, in CI: the small list, the upset tests of `dv/tests/fault_small.list` and a 50-upset campaign sample on the fault-injection testbench with coverage, all pass. Wide build, in CI: the 50 tests of the server list, all pass. Edge build, in CI: 83 tests, all pass. Every top-level test fails on any simulator error, so also on a failed RTL assertion after an upset. Server build: the 50 tests of the server list, the 30 tests of the server long list, the 23 tests of suite fault_server and the 21 rows of `dv/tests/server_perf.list` pass, none fails. The accumulator unit testbench's server configuration (suite acc_server, 101 tests) passes. | `make test` (suites top_small, top_wide, top_edge); `make perf`; `make long` (suites top_server, server_long, fault_server, acc_server) |
| Layout, ASAP7, 1.74 ns, layout build (4 x 8 array, 32 x 32 super-tiles, K step 64, 32 KiB scratchpad, 256-bit port, two queues, two contexts, two post lanes) | seq: 16,763 cells, worst setup slack +254.3 ps (WC) and +495.1 ps (BC), worst hold slack +23.2 ps (WC) and +40.6 ps (BC), 38 minutes with three cores, 5.6 GB. csr: 15,780 cells, setup +274.4 ps (WC) and +489.3 ps (BC), hold +25.5 ps (WC) and +38.0 ps (BC), 48 minutes with two cores, 5.5 GB. ras (25 % core utilization, because its 4,021 pins need a longer die edge): 21,834 cells, setup +246.8 ps (WC) and +779.3 ps (BC), hold +22.1 ps (WC) and +34.8 ps (BC), 42 minutes with three cores, 7.5 GB. cmpl: 30,794 cells, setup +257.9 ps (WC) and +487.4 ps (BC), hold +58.1 ps (WC) and +42.3 ps (BC), 58 minutes with two cores, 8.6 GB. array, at the reduced layout build's sizes (`ABX_BUILD_PNR_MIN`, 2 x 8 array with integer formats): 27,245 cells, setup +214.3 ps (WC) and +991.7 ps (BC), hold +52.4 ps (WC) and +41.4 ps (BC), 30 minutes with three cores, 7.8 GB. Each with no DRC violation, every net routed and no negative slack, on a shared machine. On this tree `pnr/run.sh` finds the inputs of seq, csr and ras (the unit's preprocessed sources, the settings, the SDC, the report script and the tool versions) equal to those of their layouts and reports them up to date. The source files, the SDC, the report script and the config of cmpl and array are unchanged since their layouts. The other seven units have not been laid out (`doc/known_issues.rst`). | `make pnr PNR_UNITS="seq ras" PNR_CORES=3`, `make pnr PNR_UNITS="csr cmpl" PNR_CORES=2`, `make pnr PNR_UNITS=array PNR_CORES=3`, `make pnr-check` |
| Gate-level check, gate-level build (`ABX_BUILD_GL`), ASAP7 cell models in Icarus | 544,423 cells. From X, the twelve control outputs of `abx_top` are low in reset and known on every one of 1,155 checked cycles; one INT8 job with its used ring: 278 bytes of D, status and used ring and 65,530 bytes of host memory equal to the model. Synthesis and Icarus run 25 minutes 51 s together on a loaded machine, 6.0 GB peak. | `make gl` |
| Murphi ring models | 833,747 and 337,702 states, no error | `make model` |
| Full-size MXFP4 super-tile, 256 x 256 x 1024 in every transpose combination, server | 4 jobs, 1,048,576 D bytes equal to the model | `make long` (top_mxfp4_super_tile) |

### Timing

Yosys runs once for the shared modules (the MAC cell and the other repeated modules, each synthesized once), once for each unit and once for the top with the units as black boxes, and the parts are joined into one netlist. Every adder is built as a Kogge-Stone prefix tree, because with Yosys's default adder map ABC rebuilt long carries as a ripple of majority gates. Every voter keeps three flops per bit on both builds.

The table gives each unit's worst register-to-register slack at the slow corner against 1.74 ns, timed whole with its repeated modules as timing models, and the whole design timed flat with the port delays of the constraints only at its own ports. The constraints hold no timing exception. The reset input is timed like every other input, with the same 30 % input budget, and `syn/report.py` fails the table on a negative or missing reset slack. The reset meets the clock in every unit and in the whole design on both builds.

| unit | edge (ps) | edge worst path | server (ps) | server worst path |
|---|---|---|---|---|
| acc (lanes as models) | +268.4 | `u_slots/u_ctl/copy_r` to `g_lane[0].u_lane/i_slot` | +178.1 | same |
| acc lane alone | +173.6 | into `half_sum` | +312.1 | into `half_sum` |
| array (cells as models) | +1,242.9 | `g_row[31].u_chk/o_bsum` to `check_mask_r` | +1,131.8 | `g_row[55].u_chk/o_a` to `check_mask_r` |
| cmpl | +688.7 | `fail_slot` to `outstanding_r` | +581.8 | `fail_slot` to `cw_r` |
| csr | +573.3 | queue event to `counter_value` | +399.5 | same |
| feed | +185.0 | `u_ptr/copy_r` to `u_port_a/i_op` | +169.0 | `u_ptr/copy_r` to `u_port_b/i_op` |
| post | +488.9 | `u_in/read_ptr_r` to `g_lane[0].u_lane/i_value` | +198.8 | `u_out/read_ptr_r` to `out_beat` |
| ras | +538.4 | `u_log/rd_ptr_r` to `u_log/job_entry` | +551.1 | `u_log/rd_ptr_r` to `u_log/job_head_r` |
| rdma | +248.8 | `g_gen[3].u_gen/o_burst` to `u_slots/pending_r` | +144.4 | `u_slots/busy_r` to `u_slots/pending_r` |
| ring | +261.1 | `u_poll/own_err` to `u_poll/fetched_r` | +99.9 | same |
| seq | +342.7 | `u_issue/ent_valid_r` to `half_cnt_r` | +409.0 | same |
| spad | +699.3 | response address to the bank address | +534.9 | response valid to `u_corr/count_r` |
| wdma | +198.3 | `u_read/u_dburst_fifo/u_prefetch/read_ptr_r` to `u_read/filled_r` | +261.4 | row input to the D burst FIFO |
| whole design | +64.7 | `u_feed/u_port_a/o_sp_req` through the scratchpad bank arbiter into `u_feed/u_port_b/i_sp_ready` | +67.2 | `u_ras/g_ctx[3].u_ctx/o_abort` to `u_seq/run_r` |

`make synth BUILD=edge` from an empty build folder took 26 minutes for synthesis and timing together, and `make -j2 synth BUILD=server STA_JOBS=2` 54 minutes, on a machine that ran layouts and simulations beside them. On the server build the next worst path of the whole design (+80.3 ps) runs from a feeder port's scratchpad request into the feeder's pointer register.

The chain that sets the worst slack of the edge build runs from a feeder port's line address through the scratchpad's bank hash and arbiter to the other requesters' ready. Each feeder port presents its address from a voted register through one line choice, chooses the next cycle's line for both outcomes of its shown request, and its operand generator takes a step with the handshake as the last select. With the port delays of the constraints at their own ports, the accumulator (-38.3 ps edge, -31.1 ps server), its lane (-10.2 ps edge, -6.5 ps server), the scratchpad (-10.8 ps edge) and post's FP multiplier (-204.9 ps) fall short, each on a path from an input port (`syn/report.py`). The flat timing replaces those budgets with the real drivers, and none of those paths fails there.

### Formal proofs

| harness, task | build | engine | depth | time in `make -j 2 formal` |
|---|---|---|---|---|
| `abx_fv_walk` prove (`a_grant`, `a_read`, `a_reads`, `a_rows_fair`, `a_rows_job`, `a_fail_report`, `a_hold`) | fv | abc pdr | unbounded | 85 s |
| `abx_fv_walk` age (`a_walk`) | fv | smtbmc yices | unbounded (k-induction, depth 2) | 3 s |
| `abx_fv_cmpl` prove (completion order across four queues) | small | smtbmc bitwuzla | unbounded (k-induction, depth 1) | 215 s |
| `abx_fv_cmpl_queue` prove (completion order per queue) | small | smtbmc bitwuzla | unbounded (k-induction, depth 1) | 13 s |
| `abx_fv_ras` prove (nothing lost or duplicated across a queue reset, and no reset end in the cycle after a fault of the queue arrives at the log) | small | abc pdr | unbounded | 13 s |

`make -j 2 formal` took 216 s of wall time and 426 s of CPU on two cores, while other builds ran on the other six. Each harness also runs in Verilator with the same properties as concurrent assertions.

### Chain walker bounds

The walker harness is proved on the formal build (`ABX_BUILD_FV`, the small build with two queues and two contexts). That is the smallest size at which two contexts of two queues contend for the read port, the row counter and the failure report. The harness models a read port that stalls at most one cycle in a row and answers a read within three cycles of its issue. The `prove` task proves the phase bounds by PDR, each together with invariants on the explicit state of the walker, the row counter and the harness. The `age` task proves the whole-walk bound by k-induction at depth 2 and assumes the phase bounds and their invariants. That is sound because the `prove` task proves them on the same build without the assumption, so `make formal` runs `age` after `prove`.

| bound | limit | result |
|---|---|---|
| read request to its grant (`a_grant`) | 5 cycles (12 stated) | proved |
| grant to the context's next grant or next state (`a_read`) | 19 cycles | proved |
| reads granted in one walk (`a_reads`) | 22 | proved |
| other jobs counted first while a context waits for the row counter (`a_rows_fair`) | 1 | proved |
| one job in the row counter (`a_rows_job`) | 170 cycles | proved |
| failure to its report (`a_fail_report`) | 4 cycles | proved |
| hold after a descriptor-table read error (`a_hold`) | 3 cycles | proved |
| whole walk (`a_walk`) | 843 cycles (938 stated): 22 reads of at most 14 cycles and one more wait (322), two row counts of other jobs and its own (515), then the failure report | proved |

On the small build (four queues, eight contexts) PDR did not prove the phase bounds in 40 minutes. There the bounds rest on the `bmc` task of `formal/abx_fv_walk.sby` (depth 16 from reset, passed, outside CI) and on the random Verilator run of `make formal`, which completes 3,179 walks in 200,000 cycles.
