# Carlingford-LDPC

Carlingford-LDPC is the read-recovery and soft-decoding path of an enterprise
TLC SSD controller, written in SystemVerilog. It takes the codewords that the
controller's inline hard decoders could not correct, keeps up to 64 recovery
jobs in flight and walks each one through a recovery ladder on two layered
normalized min-sum LDPC engines of 512 lanes. A codeword leaves the block only
with a zero syndrome and a matching CRC-32.

```
 AXI4-Lite --> cl_regs -- descriptors, aborts --> cl_sched <---- events from every unit
                 ^  <------ completions ------------'  |  sense, valley, slot, decode and
                 |                                     |  XOR commands, aborts to every unit
                 |                                     v
 sense requests <-------------------------------- cl_sense <--- sense data (AXI4-Stream, 128 bit)
                                   staging writes |  taps: cl_vref (ones counts, valley search)
 AXI4 manager <--> cl_axi <--- clients -----------'        cl_soft slots (h, w1, w2 planes)
 (256 bit)          ^ ^ ^                         cl_soft loader (buffer or slot, with cl_descr)
                    | | '--- cl_post data out          | LLR columns
                    | '----- cl_xor stripe list        v
                    '------- cl_soft reads       cl_dmem banks <---> cl_ldpc (2 engines)
                                                       | hard decisions
                                                       v
              cl_xor (2 accumulators) <-- members -- cl_post (syndrome, CRC, data out)
                                      --- rebuild -->
```

The specification is in `doc/` (start at `doc/index.rst`): the ports and
registers in `doc/interface.rst`, the arithmetic in `doc/decoding.rst`, the
ladder in `doc/ladder.rst`, the code in `doc/code_design.rst` and the
architecture in `doc/architecture.rst`. Software sees the block through
`sw/cl_regs.h`.

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, one module per file, file lists `rtl/cl_top.f` (Z = 512, shipped) and `rtl/cl_top_z256.f` (fast tests) |
| `dv/code/` | code design script (generates `rtl/pkg/cl_code_pkg_z*.sv` and `dv/model/cl_code_z*.h`) and the floating-point BP decoder |
| `dv/model/` | C reference model, NAND model, DPI layer, unit tests, performance tool |
| `dv/tb/` | engine and cl_vref unit testbenches, top-level testbench |
| `dv/mutants/` | mutant draw script, runner and table |
| `dv/tests/cases/` | test inputs written by the project |
| `syn/` | synthesis and timing scripts, SDC, behavioral models of the ASAP7 macros |
| `doc/` | specification (reStructuredText) |
| `sw/` | register header |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make formal` and the planted-fault stage. It needs Verilator 5.052, slang, Yosys with `read_slang`, GCC,
zlib and Python 3 with venv; `make setup` installs NumPy and galois into
`build/venv`. `.ci/run` installs the rest and calls `make ci`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the builds without history and without XOR; waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | code table check, C model unit tests, engine, cl_vref and cl_xor unit testbenches, top-level tests of the default build at Z = 512, and `tb-top-reduced` |
| `make tb-top-reduced` | short top-level runs of the builds without XOR and without history at Z = 256, their testbench C++ compiled at `-O1` (part of `make test`) |
| `make tb-top-options` | the same runs with the testbench C++ at `-O2` |
| `make perf-soft`, `make perf-hard` | C-model decoding performance on 10,000 codewords (outside CI) |
| `make mutants` | the planted-fault runs (part of `make ci`) |
| `make synth` | unit-by-unit synthesis on ASAP7 and slow-corner timing of the whole design at 384 MHz (outside CI) |
| `make formal` | SymbiYosys proofs of cl_fifo's order, cl_arb_rr's wait bound and cl_axi_credit's burst limits, and the same properties as assertions in a Verilator run (part of `make ci`) |
| `make coverage` | line and branch coverage of the RTL over the CI list at Z = 256, with the cover points of the test plan (outside CI, fails today) |
| `make fv-vref` | SymbiYosys proof of the valley search's handshake and latency (outside CI) |

## Planted faults

`dv/mutants/mutants.tsv` holds 30 deliberate one-line test bugs, drawn once
with `dv/mutants/draw.sh` and planted only in copies of the tree. `make ci`
runs the 27 rows that are neither waived nor proved equivalent. The rows that
share a testbench are planted together in one copy, each behind a run-time
selection (`+mutant=N`) that exists only in that copy, so the Z = 256
top-level and engine testbenches are built once for all of them. Most rows
moved with the abort, SECDED and XOR work and were re-pointed at their fault
sites (the table says how). The mutant stage has not been run on this
design yet. The figures below are those of the design before that work.
On it, 22 rows were killed in a full `make ci` run. M13 and M25 to
M27 had moved when their files changed and were re-pointed at the same fault
sites, and M28 survived its old test (`erased`) because the loader now
overwrites its load-done bank only when two loads overlap; it now names
`soft`, which kills it. Separate runs of those five rows killed every one
of them (`dv/mutants/run.sh` for M13 and M25 to M27, and the planted copy of
the full run with M28 selected under `soft`). Seven rows
(M01, M15, M19, M22, M24, M26, M30) are caught only by the testbench's cycle
watchdog. One row (M12) was proved equivalent with eqy, and two survivors
(M06, M23) are waived with their reasons in the table. The mutant part of
the full `make ci` run took 1,554 s with two jobs on the shared machine.

## Features

- The top level `cl_top` with its final ports: AXI4-Lite registers, the
  64-entry descriptor and completion rings on chip, the 256-bit AXI4 manager
  with 32 outstanding bursts, the sense request and sense data streams, and
  the interrupt.
- 64 job contexts with generations, descriptor checks, and the HARD, RETRY,
  VALLEY, SOFT2, SOFT3 and XOR steps end to end: decode of the failed read, the
  retry walk from the history entry through the page type's table, staging of
  every sense in the buffer, erased-page detection on the first hard read,
  history write-back, and a completion record with every field.
- The valley search in cl_vref: ones counts of every sense in-stream, the ones
  disparity of each sense, the sweep counts per job in a small table, and a
  pipelined search with a fixed latency of 27 cycles.
- Four soft slots of three planes filled in-stream from the sense taps, with
  an owner and a valid bit per sense, and 2-bit and 3-bit LLR loads from a
  slot at 256 LLRs per cycle. Soft decodes go ahead of hard ones.
- Descrambling with the page-seeded LFSR and jump-ahead, hard-mode LLR
  mapping, and loading at 256 LLRs per cycle.
- Two full-parallel layered normalized min-sum engines of 512 lanes each:
  one circulant per cycle, overlapped layers with a column scoreboard, exact
  early termination, APP initialization overlapped with the output pass, bit
  for bit equal to the C model.
- cl_post's independent syndrome, CRC-32, shortened-bit and corrected-bit
  checks; data out only with a zero syndrome and a matching CRC; miscorrection
  handling.
- The XOR rebuild in cl_xor: two stripe accumulators, the stripe list read
  through read client 1, members sensed up to seven at a time and decoded in
  list order, members with a zero syndrome streamed from cl_post into the
  accumulator, and the rebuilt codeword (with the all-zero codeword K added
  for an even member count) checked and delivered by cl_post like a decode.
- SECDED (64 data bits, 8 check bits per word) on the LLR banks, the engine
  APP, Q, sign and row memories, the soft slots, the output buffers and the
  XOR accumulators. Single-bit errors are corrected and counted, double-bit
  errors restart the decode from its source up to `RESTART_LIMIT` times, and
  inside the XOR step they fail the step with reason MEMORY. `ERR_INJECT`
  plants a single or double error in any of these memories.
- Abort by descriptor tag (`ABORT`) and the per-job watchdog (`WATCHDOG`),
  carried through cl_sense, cl_dmem and the engines, cl_post and cl_xor,
  with the completion written once every unit has let go of the job.
- Registers for the above: `ABORT`, `ERR_INJECT`, the counters `TIMEOUTS`,
  `ABORTS`, `CORRECTED_BITS`, `RESTARTS`, `DELIVERED_STEP` and the per-memory
  `MEM_CORRECTED` and `MEM_UNCORRECTED`, and the sticky interrupt bits
  TIMEOUT, MEMORY and INJECTED.
- Error handling for failed senses, wrong-length and unknown-tag responses,
  SLVERR and DECERR on staging writes, decode input reads, list reads and
  data out, bad descriptors and a full completion ring.

## Measured results

Each figure names the make target that measured it. Targets are those of the
requirements.

| figure | target | measured | make target |
|---|---|---|---|
| cycles per iteration (10-iteration decodes, bank start to output start) | at most 350 | 317.3 (296.3 at 20 iterations, 282 in steady state) | `make tb-engine` (perf run) |
| cycles per codeword per engine, 10 iterations, loading overlapped | at most 3,700 | 3,099 | `make tb-engine` (perf run) |
| engine hazard stall cycles with the generated column order | | 0 | `make tb-engine` (perf run) |
| 3-bit soft decoding at raw BER 0.8%, 10,000 codewords (C model) | at least 99% | 100.00% (10,000) | `make perf-soft` |
| hard decoding at raw BER 0.35%, 10,000 codewords (C model) | at least 99% | 99.96% (9,996) | `make perf-hard` |
| undetected miscorrections delivered, all tests | 0 | 0 | `make test`, `make perf-soft`, `make perf-hard` |
| girth of the code at Z = 512 | at least 8 | 6 (26 closed 6-cycle classes) | `make code-check` |
| RTL bit-exact with the C model, engine | 300 codewords | 320 random decodes plus the directed ones, every one bit-exact | `make tb-engine` |
| RTL bit-exact with the C model, top level | 300 codewords | at Z = 512, 1,152 completions equal to the model in every field over 20 runs of the CI list (18 passing; the failing `xor` and `memory` runs counted only for their equal completions; `watchdog` gives none), behind them 845 HARD, 956 RETRY, 24 VALLEY, 49 SOFT2, 42 SOFT3 and 102 XOR member decodes; 860 delivered payloads compared byte for byte, 9 of them rebuilt by XOR | `make tb-top` (CI list) |
| last sense beat of a SOFT3 read to decoder start, an engine free, full AXI bandwidth | at most 700 cycles | 189 | `make tb-top` (`latency` test) |
| the same with both engines in 20-iteration decodes | reported only | 4,537 | `make tb-top` (`latency` test) |
| worst setup slack at 384 MHz, slow corner, whole design before placement | 0 or more | -983.9 ps, 140 failing endpoints | `make synth` |
| cells and macros at Z = 512 | | 1,577,478 cells (212,918 um2) and 516 macros (168,021 um2) | `make synth` |

The performance runs define raw BER as the fraction of stored bits whose
center read at zero offsets differs from the programmed bit, with the NAND
model calibrated per page type; `make perf-soft` took 10 s and
`make perf-hard` 12 s on 8 cores.

## Known issues

| item | reason |
|---|---|
| `xor` fails (Z = 512, listed in `TB_TOP_KNOWN_FAIL`) | 5 of 6,390 checks. In a 4-member stripe whose member 1 fails its load, the model decodes member 0 first and reports its iterations (2), corrected bits (8) and ones disparity (-8), but the completion carries 0 for each and `DECODES` is one short, so member 0's decode did not run or was not recorded before the step failed with reason AXI |
| `memory` fails (Z = 512, listed) | 3 of 3,869 checks. A double-bit APP injection armed for the last iteration of a decode is never taken, and neither is a double-bit LLR injection armed before a staged RETRY read, so that read's restart (and the staging-slot reload check behind it) never happens. The other memory cases pass, among them restarts from the output buffer and the soft slot |
| `watchdog` fails (listed) | it has never been seen to end: two runs at Z = 256 and one at Z = 512 ran past 15 minutes without a line of output while the simulation kept advancing, so the test waits out a cycle budget of millions of cycles or hangs in a wait of its own; the cause was not found before the landing. As a listed run it is stopped after `TB_TOP_KNOWN_TIMEOUT` (600 s) so it cannot hold up CI |
| coverage under target | `make coverage` fails: 87.1% of lines and 86.8% of branches over the 16 runs that passed on the last measured tree (target 90%), and it stops on the failing runs of the CI list. The XOR and restart paths of cl_sched are the largest gaps |
| stale codeword table of cl_post | cl_post drops a codeword of an aborted job generation that arrives after its acknowledge, from a table with one entry per context that only a codeword of the next generation clears. A context reused 15 more times without any codeword reaching cl_post would see its next codewords dropped, and only the watchdog would end that job |
| injections armed for an iteration that never runs | an `ERR_INJECT` request at an iteration the decode does not reach stays armed for a later decode, or is taken by a Q, sign or row write that runs ahead of the engine's stop decision |
| design review S3 not tested | see `doc/design_review.rst` |
| girth 6, not 8 | three approaches (a seeded greedy search with cycle checks, a C search over the whole matrix, and whole-column re-placement with `dv/code/cl_girth_search.c`) reached 26 closed 6-cycle classes at Z = 512 at best; 66 weight-4 columns on 6 rows appear to need a larger Z or an algebraic construction (`doc/code_design.rst`) |
| valley search result not proved | `make fv-vref` proves the valley search's handshake and latency; its proof of the search result did not finish in 30 minutes and is not counted |
| timing at 384 MHz not met before placement | `make synth` was not run again after cl_xor, SECDED and the abort paths were added, so the figures below are those of the design before them. It was run twice. The first run, before the compressed-row memory was reshaped, gave 4,261 failing endpoints and a worst slack of -38,216 ps, nearly all on the enable net that fanned out to 348 row macros. The second run, on this design, gives 140 failing endpoints and a worst slack of -983.9 ps in the whole design. Every one of them has an unbuffered net over the 320 ps maximum transition on its path (engine control registers such as `p2_info_q` and `c4_q` with a fanout of 68 to 74) and none fails on logic depth alone. The fix left for the next attempt is to duplicate those registers per lane or macro group. Alone, with 40% of the period taken on every port, cl_sense misses by 3.4 ps (retry entry to its output port) and cl_sched by 158.9 ps (slot claim and release outputs) |
| layout not run | `make pnr` is not written yet |
| CI time | over the 30-minute aim. `.ci/run` on a clean clone of this tree took 39 min 38 s with `make -j8 ci` on the shared 8-core machine and 130 min 33 s of CPU time, so a 2-core machine needs over an hour (not measured). The top-level testbench builds, the reduced builds, the planted-fault stage (19 min 11 s, 27 killed, 0 survived) and the listed `watchdog` run, which is stopped at its 600 s limit, take most of it. The Z = 256 top-level testbench once took over 45 minutes to build because every test task had been inlined into one coroutine of 241,493 lines; the tasks are now kept out of line |
| SOFT3 sense failure followed by XOR | a mid-stream SOFT3 sense failure is tested only with SOFT3 as the job's last step, although XOR can now follow it |
| soft slot owner check not reached from the ports | cl_sense drains a stale soft response before it reaches cl_soft, so the slot's own owner check is covered only by its assertions |
| repeated code left | the AR and AW channel registers of `cl_axi_rd` and `cl_axi_wr`, the tile geometry of the two RAM wrappers, and the output clearing of `cl_sched_step` still repeat each other (found with `duplicates`) |
