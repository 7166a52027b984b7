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
- M/N/K loop nest over 256 x 256 super-tiles in K steps of 512 (server), double-buffered in the scratchpad, with up to three jobs overlapped.
- MAC cells with separate multiply and accumulate stages for INT8, INT4, E4M3 and MXFP4, a check column computing A x (B row sums), operand and control-tag parity.
- Accumulator lanes with INT32 accumulation and FP32 block folding, checksum compare and one retry of a failed pass, parity on every tile-buffer entry.
- Post-processing with scale, bias, ReLU or clamp and requantization to INT8, E4M3 or FP32, or raw INT32 output.
- A 16-bank scratchpad with (72,64) SECDED that folds the line address into the check bits, a scrubber and a post-reset clear.
- Read engine with a 64-entry tracker, per-ID order queues and realignment. Write engine with byte strobes, 4 KiB splitting, reserved completion credits and per-job B tracking.

The specification that verification works from is `doc/interface.rst`. The C register header is `sw/include/abx_regs.h`. `doc/design_review.rst` keeps the review table and `doc/known_issues.rst` lists every failing test, missed target and feature not yet built.

## Running the checks

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the server, edge and small builds (waivers with reasons in `rtl/lint/abx.vlt`) |
| `make elab` | Yosys `read_slang` on each build, failing on a latch, a combinational loop, an undriven or a multiply driven net (`syn/elab.tcl`) |
| `make test` | every suite of `dv/suites.list`: the C reference model with its NumPy and ml-dtypes checks, the unit testbenches, and the top-level suites of each build; it ends with `N passed, N failed` |
| `make model` | the two Murphi models of the ring protocol (Debian package rumur), outside CI |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, gcc, Python 3 with venv (the suites install NumPy and ml-dtypes from PyPI themselves), and rumur for `make model`.

## Measured results

These figures come from the unit testbenches and the top-level suite as they ran in this tree. The top-level targets of the specification (MAC utilization, job-to-job gap, fault-injection coverage, faulted-queue isolation) have not been measured at the top level yet; `doc/known_issues.rst` lists them.

| measurement | result | measured by |
|---|---|---|
| Array busy cycles on a 512 x 512 x 1024 INT8 job, server build, sequencer with behavioural neighbours (250-cycle loads at 90 % acceptance) | 131,072 of 136,217 cycles (96.2 %) | `dv/unit/seq/run.sh` (perf_gemm) |
| Read engine, 8-beat rows of one queue, 250-cycle latency, 10 % ready backpressure | 0.84 beats a cycle (server), 0.88 (edge) | `dv/unit/rdma/run.sh` |
| Scratchpad, pass access pattern with all ports active | 4.9 to 5.1 lines a cycle, worst wait 23 cycles against a bound of 25 | `dv/unit/spad/run.sh` |
| Top-level suite, small build | INT8 GEMM (random sizes, K = 1, 32-cycle passes, edges, transposes, every output format, several D descriptors, several super-tiles), ring walks, wrap past 65,535 and resets under traffic pass against the C model; the failing tests are in `dv/tests/known_failures.list` | `make test` (suite top_small) |
| Murphi ring models | 833,747 and 337,702 states, no error | `make model` |
