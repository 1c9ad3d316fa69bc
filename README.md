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
| `rtl/` | RTL, one module per file, file lists `rtl/cl_top.f` (Z = 512, shipped) and `rtl/cl_top_z256.f` (fast tests), which add the code package to the shared list `rtl/cl_top_common.f` |
| `dv/code/` | code design script (generates `rtl/pkg/cl_code_pkg_z*.sv` and `dv/model/cl_code_z*.h`) and the floating-point BP decoder |
| `dv/model/` | C reference model, NAND model, DPI layer, unit tests, performance tool |
| `dv/tb/` | engine, cl_vref, cl_xor and cl_sched unit testbenches with their shared clock, reset and check includes (`dv/tb/common`), top-level testbench |
| `dv/formal/` | proof harnesses (SymbiYosys) and their random-stimulus runs in Verilator |
| `dv/coverage/` | coverage exclusions with their reasons, cover points of the test plan, report script |
| `dv/mutants/` | mutant draw script, runner and table |
| `dv/tests/cases/` | test inputs written by the project |
| `syn/` | synthesis and timing scripts, SDC, behavioral models of the ASAP7 macros |
| `pnr/` | layout of single units with the stock OpenROAD flow (flow settings, unit list, SDC, result table) and the gate-level checks |
| `doc/` | specification (reStructuredText) |
| `sw/` | register header |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make formal`, `make coverage` and the planted-fault stage. It needs Verilator
5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices, Bitwuzla and ABC, GCC, zlib and Python 3 with venv; `make setup` installs NumPy and galois into
`build/venv`. `.ci/run` installs the rest, including ccache, and calls
`make -j$(nproc) ci` with Verilator's C++ compiles going through ccache
(`OBJCACHE`).

`make ci` lists its longest chains first (the Z = 512 top-level testbench
build and its runs, the Z = 512 engine testbench build and its runs, the
coverage build and its runs, and `make elab`), and the top-level runs go
longest first for the same reason. Because each build first checks its
command line, make can start lint, elab and the reduced builds ahead of them.
The six lint runs and the two reduced builds are separate targets, so make
runs them side by side, and the model unit tests link one model library per
size.
The top-level testbench C++ is compiled at `-O1` (`TB_TOP_OPT_FAST`), and
the run-once code (constructors and reset) of every testbench at `-O0`. The
planted-fault stage runs last, with as many jobs as make was given.

Each testbench build goes into a folder named after its build, size and C++
level (for example `build/tb_top/default_z512_O1` and
`build/tb_top/no_xor_z256_O1`), so builds of both sizes can share one
`BUILD`. The folder keeps the Verilator command line in `command`, and a
build whose command line has changed is made again. Every build writes its
wall, user and system seconds to `build.time`, and every top-level, engine and
coverage run to a `.time` file beside its log.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the builds without history and without XOR; waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | code table check, C model unit tests, engine, cl_vref, cl_xor and cl_sched unit testbenches, top-level tests of the default build at Z = 512, and `tb-top-reduced` |
| `make tb-top-reduced` | short top-level runs of the builds without XOR and without history at Z = 256, their testbench C++ compiled at `-O1` (part of `make test`) |
| `make tb-top TB_TOP_MACROS=1` | the top-level tests with the RAM wrappers on the ASAP7 macro models of `syn/models` (`CL_ASAP7_MACROS`), whose read data is random outside the cycle after a read, built into a folder of its own (outside CI) |
| `make tb-top-options` | the same runs at the testbench C++ level `TB_TOP_OPT_FAST` (`-O1` unless given) |
| `make tb-top-extra` | the top-level runs kept out of the CI list for time, the `storm` mix with seeds 1 and 2, `abort_erased` and `status_counts` (outside CI) |
| `make perf-soft`, `make perf-hard` | C-model decoding performance on 10,000 codewords (outside CI) |
| `make mutants` | the planted-fault runs (part of `make ci`) |
| `make synth` | unit-by-unit synthesis on ASAP7 and slow-corner timing of the whole design at 384 MHz (outside CI) |
| `make pnr` | layout of the units in `pnr/units.txt` one after another with the stock OpenROAD flow on ASAP7 at 384 MHz, then their result table (`make pnr PNR_UNIT=<unit>` for one unit, `make pnr-report` for the table alone; outside CI) |
| `make gate-smoke UNIT=<unit>` | the top-level `smoke` test at Z = 256 with the unit's netlist from the flow's synthesis (`make gate-netlist UNIT=<unit>`) in place of its RTL, `UNIT=all` for every unit (outside CI) |
| `make gate-xreset UNIT=<unit>` | reset of the unit's routed netlist (or `GATE_XRESET_NETLIST`) from X in Icarus, with every valid, ready, enable, interrupt and named strobe output known afterwards, `UNIT=cl_top` for the whole netlist (outside CI). `make gate-xreset-selftest` runs the check on small netlists |
| `make formal` | SymbiYosys proofs of cl_fifo's order, cl_arb_rr's wait bound, cl_axi_credit's burst limits, the soft slots' ownership, the decode banks, the abort handshake, the engine's abort, the AXI buffers and write responses, both request queue sizes and the valley search's result, and the same properties as assertions in two Verilator runs (part of `make ci`) |
| `make coverage` | line and branch coverage of the RTL at Z = 256 from the runs of the CI list that reach records no other run reaches and the directed coverage tests, with the cover points of the test plan; fails on a short figure, a failed run, a missed cover point or an RTL line it can no longer find (part of `make ci`) |
| `make fv-vref` | the valley search proofs alone: handshake, latency and best vector of a search alone and of one behind another (run by `make formal`) |

### CI time

The aim is 30 minutes for `.ci/run` and the limit 120, on a machine that may
have only two cores, so the CPU time of `make ci` is what counts. We ran
`make -j2 ci` from a clean build folder, pinned to two cores of the shared
machine (`taskset -c 0,1`) and without ccache. It passed and took 87 min 29 s of
wall time and 7,577 s of user and 155 s of system CPU time (129 minutes).
The other users of the machine held the two cores in part (147% of CPU
for the run), so the wall time is longer than on a machine of its own. There
the CPU time alone needs about 65 minutes, over the 30-minute aim.
The last `.ci/run` on this tree, with the runs added since (28 top-level runs, the
scheduler testbench, 14 proofs), took 45 min 29 s of wall time on the 8-core
machine, shared with a layout, a synthesis and gate-level builds, with 9,217 s
of user and 206 s of system CPU time (157 minutes) and a cold ccache, so
about 79 minutes on two cores of its own. Every stage passed except the
planted-fault stage, which killed all 27 rows but failed on three rows whose
lines had moved (M04, M28 and M29). They were re-pointed and the stage was
run again alone (see Planted faults). The
earlier `.ci/run` figures (93 minutes of CPU time on 8 cores) had ccache hits
for two thirds of the compiles, which a first run on a clean machine does not
have. The builds and runs of the two-core run:

| part of `make -j2 ci` | CPU time |
|---|---|
| Z = 512 top-level testbench build at `-O1` | 647 s |
| Z = 512 CI list, 21 runs | 1,689 s |
| Z = 512 engine testbench build, run-once code at `-O0` | 661 s |
| Z = 512 engine runs, 12 | 693 s |
| reduced builds without XOR and without history at Z = 256, `-O1` | 350 s and 378 s |
| their runs, 4 each | 47 s and 51 s |
| cl_vref and cl_xor testbench builds | 89 s and 133 s |
| coverage build at `-O1` and its 12 runs | 1,013 s (build 468 s, runs 545 s) |
| planted-fault stage, 27 rows, all killed | 737 s of wall time with 2 jobs, the planted engine and top-level builds 391 s and 397 s |
| Z = 512 runs added to the CI list after this run, `abort_edges`, `reset_edges` and `abort_slots` | 123 s (50, 40 and 32 s), timed apart from it on the testbench binary of `make tb-top-build` |

The stages that have no build or run times of their own were timed alone,
each with `make -j2` from a clean build folder and without ccache:

| stage | CPU time |
|---|---|
| `make code-check`, with the Python environment | 58 s |
| `make model-test` | 30 s (52 s when each test compiled the model itself) |
| `make lint` | 166 s |
| `make elab` | 395 s, 7.7 GB peak (Yosys `check` takes 212 s of it, on one core) |
| `make formal` | 224 s for the 14 proofs and both simulations, on the shared machine under heavy load (231 s for the 11 proofs before the valley search result and 64-entry queue proofs) |

A Z = 256 top-level testbench build at `-O0` took 322 s of CPU time against
350 s to 378 s for the reduced builds at `-O1`, but its runs were five to
eight times slower (`errors` 60 s against 7 s, `hard_retry` 130 s against
17 s to 23 s, and `random` still running after 490 s), so the reduced and
planted builds stay at `-O1`.

## Planted faults

`dv/mutants/mutants.tsv` holds 30 deliberate one-line test bugs, drawn once
with `dv/mutants/draw.sh` and planted only in copies of the tree. `make ci`
runs the 27 rows that are neither waived nor proved equivalent, each against
the one test its row names. The rows that share a testbench are planted
together in one copy, each behind a run-time selection (`+mutant=N`) that
exists only in that copy, so the Z = 256 top-level and engine testbenches are
built once for all of them. Every run of the stage, the unselected ones
included, gets `+fail_fast`, which ends a run of either testbench at its
first failed check, and the unselected runs share the job pool with the
rows. Most rows moved with
the abort, SECDED and XOR work and were re-pointed at their fault sites (the
table says how).

After the last `.ci/run` three rows were re-pointed at lines that had moved,
and the stage alone (`make mutants` with the CI unit list and 6 jobs) then
killed all 27 rows with none left out, in 405 s of wall time.
In the two-core `make -j2 ci` run above the stage killed all 27 rows and
left none alive (737 s with 2 jobs), every killed row stopping at its first
failed check. A
row whose text is no longer at its line fails the stage until it is
re-pointed.
One row (M12) was proved equivalent with eqy, and two survivors (M06, M23)
are waived with their reasons in the table.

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
  plants a single or double error in any of these memories, and a request
  for an iteration that the next decode does not reach is retired with the
  read-only MISSED bit set.
- Abort by descriptor tag (`ABORT`) and the per-job watchdog (`WATCHDOG`),
  carried through cl_sense, cl_dmem and the engines, cl_post and cl_xor,
  with the completion written once every unit has let go of the job.
  cl_post drops the late codewords of an aborted generation until cl_dmem and
  cl_xor have acknowledged the abort, however often the context is reused.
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
| cycles per iteration (10-iteration decodes, bank start to output start) | at most 350 | 317.7 (296.5 at 20 iterations) | `make tb-engine` (perf run, Z = 512) |
| cycles per codeword per engine, 10 iterations, loading overlapped | at most 3,700 | 3,101 | `make tb-engine` (perf run, Z = 512) |
| engine hazard stall cycles with the generated column order | | 0 | `make tb-engine` (perf run) |
| 3-bit soft decoding at raw BER 0.8%, 10,000 codewords (C model) | at least 99% | 100.00% (10,000) | `make perf-soft` |
| hard decoding at raw BER 0.35%, 10,000 codewords (C model) | at least 99% | 99.96% (9,996) | `make perf-hard` |
| undetected miscorrections delivered, all tests | 0 | 0 | `make test`, `make perf-soft`, `make perf-hard` |
| girth of the code at Z = 512 | at least 8 | 6 (26 closed 6-cycle classes) | `make code-check` |
| RTL bit-exact with the C model, engine | 300 codewords | 320 random decodes plus the directed ones, every one bit-exact | `make tb-engine` |
| RTL bit-exact with the C model, top level | 300 codewords | at Z = 512, 28 of the 28 runs of the CI list pass, with 1,555 completions equal to the model in every field, behind them 1,144 HARD, 1,039 RETRY, 26 VALLEY, 63 SOFT2, 40 SOFT3 and 137 XOR member decodes; 1,246 delivered payloads compared byte for byte (845 HARD, 323 RETRY, 11 VALLEY, 27 SOFT2, 20 SOFT3, 20 XOR) | `make tb-top` (in `.ci/run`) |
| the same on the RAM macro models (`CL_ASAP7_MACROS`), Z = 256 | reported only | the 21 runs that the CI list had before `abort_edges`, `reset_edges`, `abort_slots`, `soft_hold` and `xor_hold` joined it pass, with 1,426 completions equal to the model in every field and 1,145 delivered payloads compared | `make tb-top TB_TOP_Z=256 TB_TOP_MACROS=1` |
| last sense beat of a SOFT3 read to decoder start, an engine free, full AXI bandwidth | at most 700 cycles | 190 | `make tb-top` (`latency` test) |
| the same with both engines in 20-iteration decodes | reported only | 4,542 | `make tb-top` (`latency` test) |
| proofs of the block's own properties (`doc/verification.rst`, Proofs) | every one proven | 12 proofs proven and both valley search BMCs passed, 224 s of CPU time (3 min 0 s wall with 2 jobs) for the whole target with both simulations | `make formal` |
| soft slots: one owner, writes only from it, no valid sense after release (`fv_soft_slots`) | proven | k-induction, depth 6, 1 s | `make formal` |
| request queue with 2 RAM entries (soft queue): order, no loss or duplication, withdrawal by key (`fv_dmem_queue`) | proven | k-induction, depth 4, 1 s | `make formal` |
| the same with 64 RAM entries (hard queue, `fv_dmem_queue_hard`) | proven | k-induction, depth 4, 9 s | `make formal` |
| decode banks: one decode per bank, one load per request taken (`fv_dmem_dispatch`) | proven | k-induction, depth 4, 1 s | `make formal` |
| abort handshake: one completion per abort, after all four acknowledgements, none for a latched outcome (`fv_sched_abort`) | proven | k-induction, depth 10, 5 s | `make formal` |
| engine abort: idle within 10 cycles, no issue, stream or done after it (`fv_ldpc_ctrl`) | proven | k-induction, depth 14, 11 s | `make formal` |
| AXI read buffer: order, flags, no loss or duplication (`fv_axi_rd_buffer`) | proven | k-induction, depth 10, 30 s | `make formal` |
| AXI write buffer: order, no loss or duplication (`fv_axi_wr_buffer`) | proven | PDR (unbounded), 54 s | `make formal` |
| write responses matched to their bursts (`fv_axi_wr`) | proven | PDR (unbounded), 8 s; the W data order of the same harness is checked only in its Verilator run (`fv_sim_block`), because PDR did not settle it in 900 s | `make formal` |
| valley search handshake, latency and best vector, ties and saturation included (`fv_vref_search`) | proven | BMC, 32 cycles (bounded, one whole search from reset), 37 s | `make fv-vref` |
| the same for a search taken right behind another (`fv_vref_search_behind`) | proven | BMC, 52 cycles (bounded, both searches whole), 41 s | `make fv-vref` |
| RTL line coverage, top-level tests at Z = 256 | at least 90% | 98.62% (4,356 of 4,417 lines) | `make coverage` (in `.ci/run`) |
| RTL branch coverage, top-level tests at Z = 256 | at least 90% | 97.14% (2,684 of 2,763 branch arms) | `make coverage` (in `.ci/run`) |
| cover points of the test plan hit | all | 7 of 7 | `make coverage` |
| worst setup slack at 384 MHz, slow corner, whole design before placement, data pins | 0 or more | +88.8 ps, 0 failing endpoints, every unit netlist synthesized from the same tree (worst path inside cl_soft, from one slot word register to another) | `make synth` |
| cells and macros at Z = 512 | | 2,221,334 cells (307,992 um2) and 766 macros (190,807 um2), on the tree before the small arrays of cl_regs and cl_sense moved to macros (see Synthesis) | `make synth` |

The performance runs define raw BER as the fraction of stored bits whose
center read at zero offsets differs from the programmed bit, with the NAND
model calibrated per page type; `make perf-soft` took 10 s and
`make perf-hard` 12 s on 8 cores.

## Synthesis

`make synth` synthesizes each unit with Yosys on ASAP7, with the RAM
wrappers on the platform's macros, and times each unit alone with 40% of the
period on every port and the whole design linked from the unit netlists, all
at the slow corner and 384 MHz. Before placement only data pins are timed,
because the flow buffers the reset tree in placement, so recovery, removal
and reset-pin transitions are left out. The report (`build/synth/report.txt`)
gives the five worst paths of each unit. On this tree every unit and the
whole design meet timing:

| unit | instances in cl_top | cells | cell area (um2) | macros | worst slack alone (ps) |
|---|---|---|---|---|---|
| cl_ldpc_lanes (one lane group of 64 lanes) | 16 | 50,108 | 6,845 | none | 684.4 |
| cl_ldpc_engine, outside its 8 lane groups | 2 | 115,916 | 14,562 | none | 917.5 |
| cl_dmem | 1 | 431,981 | 64,665 | 144 fakeram7_128x64, 200 fakeregfile_128x64, 146 fakeregfile_64x64 | whole design only |
| cl_regs | 1 | 16,999 | 2,293 | 7 fakeregfile_128x64, 17 fakeregfile_64x64 | 133.7 |
| cl_post | 1 | 149,812 | 19,898 | 18 fakeram7_128x64 | 318.7 |
| cl_soft | 1 | 121,345 | 16,134 | 120 fakeregfile_128x64 | 42.7 |
| cl_sense | 1 | 71,125 | 9,855 | 6 fakeregfile_128x64, 1 fakeregfile_64x64 | 159.6 |
| cl_sched | 1 | 65,124 | 9,035 | 8 fakeregfile_64x64 | 88.1 |
| cl_xor | 1 | 59,179 | 8,831 | 84 fakeram7_64x28 | 93.3 |
| cl_axi | 1 | 16,243 | 2,481 | 12 fakeregfile_32x46, 8 fakeregfile_64x64 | 463.3 |
| cl_vref | 1 | 4,961 | 648 | 21 fakeram7_64x21 | 228.2 |
| whole design | | 2,221,334 | 307,992 | 766 | 88.8 |

The cl_regs and cl_sense rows come from unit runs of
`make synth SYNTH_UNITS=cl_regs` and `make synth SYNTH_UNITS=cl_sense` after
the RAM wrappers' rule changed (see Memories in the architecture document),
the cl_axi row from `make synth SYNTH_UNITS=cl_axi` after its inputs got a
register stage in front of the buffer macros (15,454 cells, 2,196 um2 and
414.7 ps before), and the whole-design row is of the earlier tree. The
other unit rows predate the registered injection reports of cl_dmem, the
split of cl_sched and cl_soft into sub-modules and the size parameters of
cl_sense, cl_soft_slots and cl_post_out, and were not measured again. Before the change both units
kept their small arrays in flops: cl_regs had 228,057 cells (32,302 um2, of
which 211,093 cells were the ring, retry table and error log arrays) with 5
macros and 133.4 ps alone, and cl_sense 111,798 cells (15,638 um2) with no
macro and 160.6 ps alone. With the macros counted at their footprint, cl_regs
went from 33,706 um2 to 8,238 um2 (12,270 um2 with the 2 um keep-out rings)
and cl_sense from 15,638 um2 to 11,774 um2 (13,039 um2 with the rings). The
worst path of each unit alone runs from port to port (`log_valid_i` to
`log_ready_o` in cl_regs, `hist_upd_i` to `hist_req_ready_o` in cl_sense).
On the same netlists, OpenSTA's `report_checks -from` and `-to` the macros
gave 1,036 ps and 641 ps of slack out of and into them in cl_regs, and
933 ps and 720 ps in cl_sense.

The cl_sched row comes from before contexts were held for their queue
entries. With every job queue but the completion queue held, `make synth
SYNTH_UNITS=cl_sched` gives cl_sched 65,809 cells (9,145.4 um2) with the
same worst slack alone, 88.1 ps on the `desc_valid_i` to `desc_ready_o`
port path. The worst internal paths run from the step stage's event
register through the XOR verdict and the decode result logic into the free
list (178.2 ps) and the quarantined count (205.4 ps). The whole design was
not run again.

After the accumulator error mark, `make synth SYNTH_UNITS="cl_xor cl_post"`
gives cl_xor 59,044 cells with 142.3 ps alone and cl_post 149,627 cells with
318.7 ps alone.

The whole-design run also counts 20,956 maximum-transition violations. An
OpenSTA `report_check_types -max_slew -violators` on the same netlists put
18,949 of them on reset pins of the unbuffered reset tree and the other
2,007 on inputs of high-fanout data nets, which the flow buffers after
placement. Neither kind is counted in the pre-placement result.

The whole-design path that missed by 124.5 ps at the start of this work ran
from a cl_sched queue head through the event pick and `desc_ready_o` into
cl_regs, where the descriptor take advanced the ring head and its ripple
increment chose the ring read address. cl_regs now keeps the incremented head
in a register, so the late ready only selects between two addresses, and
cl_sched registers whether each soft and XOR queue head still waits. The
figures come from one run on this tree, with the units synthesized in four
parallel groups (`SYN_UNITS` with `SYN_STEPS=synth` in `syn/synth.sh`) and
then the timing steps of `make synth`. It took about 40 minutes of wall
time, 39 of them for cl_dmem in Yosys.

## Physical design and gate level

Each unit is laid out alone with the stock OpenROAD flow (`$FLOW_HOME`) on
ASAP7. `pnr/config.mk` gives the flow the unit's top module, size, parameters
and defines from `pnr/units.txt`, with the RAM wrappers mapped to the
platform's fakeram and fakeregfile macros as in `make synth`.
`pnr/cl_pnr.sdc` clocks the unit at 2,604 ps (384 MHz) with the 100 ps setup
uncertainty of synthesis, and every port gets the synthesis budget of 40% of
the period as its maximum input or output delay. For hold, an input changes
no earlier than 200 ps after the ideal clock edge, because the register that
drives it in the neighbouring unit sits on the same balanced clock tree and
launches one insertion delay and a clock-to-Q after the edge. An output may
change at the edge itself. Setup is repaired at the slow corner (WC), and the
routed unit is timed at both corners (WC and BC).

The flow writes into a build folder outside the tree (`PNR_WORK`,
`../pnr_runs` unless given) and runs one build at a time. Each line of
`pnr/units.txt` names a build, its unit of cl_top, its top module, Z, its
parameters and its core utilization, and `make pnr PNR_UNIT=<build or unit>`
runs the builds named. A build passes with every net routed, no DRC
violation left by the detailed router, and no negative setup or hold slack at
either corner. `make pnr-report` builds the table below from the flow's own
metrics, the worst slack of each corner being written into them by
`pnr/corners.tcl` at the end of the flow.

Two settings deal with the clock at the macros. `CTS_ARGS` in
`pnr/config.mk` asks for at most two macros on a clock buffer, because with
the flow's default of up to four 25 fF macro clock pins on one buffer the
clock reached cl_axi's macros 360 to 390 ps after its registers' inputs could
change. The flow did not follow it in the RAM wrapper build cl_dmem_emem_min,
where one buffer still drove five or six macros, and that layout first
stopped in clock tree synthesis: after placement parasitics, the clock
reached its macro clock pins at 273 ps against 119 ps at the registers that
write them (fast corner), and the flow's hold repair stopped at its limit of
buffers (20% of the instances) with -133 ps left. `pnr/hold_buffers.tcl`
raises that limit to the instance count in clock tree synthesis and global
routing, and with it the same placement met hold after 2,538 buffers (+8.9%
of the area). The cl_vref, cl_axi (first two runs) and lane group runs were
made before both settings, cl_regs, cl_descr, cl_post_crc, cl_ldpc_ctrl and
cl_sense_ingest before the second.

| unit | build | cells | macros | die (µm) | worst setup WC (ps) | worst hold WC (ps) | worst setup BC (ps) | worst hold BC (ps) | routed nets | DRC | run time | result | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| cl_vref | whole, Z = 512 | 6,545 | 21 | 73.1 x 73.1 | 652.5 | 64.3 | 1,110.3 | 9.1 | 6,684 | 0 | 73 min on 2 cores | pass | `make pnr PNR_UNIT=cl_vref` |
| cl_ldpc_engine | one lane group of 32 lanes instead of 64 (cl_ldpc_lanes, `LANES=32`), Z = 512 | 28,435 | 0 | 97.1 x 97.1 | 871.1 | 54.8 | 1,215.0 | 26.4 | 27,727 | 0 | 164 min on 4 cores (13 to the clock tree, then 151 from its result, the first run having been ended in global routing) | pass | `make pnr PNR_UNIT=cl_ldpc_lanes` |
| cl_ldpc_engine | cl_ldpc_ctrl alone, Z = 256 | 10,677 | 0 | 57.2 x 57.2 | 170.9 | 57.2 | 303.5 | 21.9 | 10,040 | 0 | 85 min on 8 shared cores | pass | `make pnr PNR_UNIT=cl_ldpc_ctrl` |
| cl_soft | cl_descr alone, Z = 256 | 7,837 | 0 | 53.3 x 53.3 | 722.4 | 68.0 | 1,132.7 | 31.1 | 7,566 | 0 | 27 min on 8 cores | pass | `make pnr PNR_UNIT=cl_descr` |
| cl_post | cl_post_crc alone, Z = 256 | 3,912 | 0 | 38.9 x 38.9 | 926.5 | 65.9 | 1,216.6 | 30.9 | 3,825 | 0 | 23 min on 8 shared cores | pass | `make pnr PNR_UNIT=cl_post_crc` |
| cl_sense | cl_sense_ingest alone, Z = 512 | 13,055 | 0 | 83.9 x 83.9 | 74.2 | 40.9 | 261.6 | 30.2 | 12,254 | 0 | 38 min on 8 shared cores | pass | `make pnr PNR_UNIT=cl_sense_ingest` |
| cl_dmem | cl_dmem_emem_min: the SECDED RAM wrapper of one engine's compressed rows (`cl_ram_ecc_1r1w`, 114 x 256 bits), Z = 256 | 7,669, 2,538 of them hold buffers | 5 | 72.4 x 72.4 | 941.5 | 43.5 | 1,242.0 | 18.3 | 7,594 | 0 | 43 min on 8 shared cores | pass on the second attempt. The first stopped in clock tree synthesis at the flow's hold buffer limit with -133.5 ps left (see above) | `make pnr PNR_UNIT=cl_dmem_emem_min` |
| cl_regs | whole, Z = 512, its small arrays in macros | 28,836 after global routing, 4,780 of them hold buffers | 24 | 145.9 x 145.9 | 5.7 after global routing | -5.2 after global routing | | | 28,202 in global routing | | over 47 min on 8 cores, unfinished | not finished: detailed routing was in its second iteration with about 8,000 violations left when the run was ended, so there is no routed result. After clock tree synthesis, with every macro on its own clock buffer, hold was met (+0.02 ps) | `make pnr PNR_UNIT=cl_regs` |
| cl_axi | whole, Z = 512 | 17,390 after placement | 20 | 147.5 x 147.5 (25% utilization) | 313.5 after placement, ideal clock | 9.4 after placement, ideal clock | | | | | 15 min to the failure | fail in clock tree synthesis, first two attempts, before the input register stage (see known issues) | `make pnr PNR_UNIT=cl_axi` |
| cl_axi | whole, Z = 512, third attempt, with the input register stage and `pnr/hold_buffers.tcl` | 28,355 after hold repair, 8,705 of them hold buffers | 20 | 151.5 x 151.5 (25% utilization) | no setup violation after clock tree synthesis | +0.03 after repair in clock tree synthesis | | | | | 16 min to the failure | fail: detailed placement could not place 109 hold buffers (see known issues) | `make pnr PNR_UNIT=cl_axi` |

The cell counts are the flow's own and include the tap cells. The run times
are wall-clock times on a machine shared with other builds and tests.

The whole design at Z = 512 is about 2.2 million cells and 766 macros, and
a layout takes about an hour per 30,000 cells, so each unit is laid out whole
where it has at most about 30,000 cells, otherwise at Z = 256, at a reduced
size or split into sub-modules laid out as their own tops with the unit's
port budgets. Three size parameters exist for this: `JOBS` of cl_sense (rows
of the job table, 64 in the unit), `SLOTS` of cl_soft_slots (4) and
`QUEUE_COLUMNS` of cl_post_out (24 at Z = 256). The other builds of
`pnr/units.txt` were synthesized by the flow (`PNR_TARGET=synth`) but not
laid out in the time:

| unit | builds in the list, not laid out | cells after the flow's synthesis | macros | what the unit's builds leave out |
|---|---|---|---|---|
| cl_xor | whole, Z = 256 | 31,155 | 56 | nothing |
| cl_dmem | cl_dmem_bank (engine 0), cl_dmem_dispatch, and the RAM wrappers of one engine's APP and Q lane groups and edge signs with the APP error filter, Z = 256 | 30,048, 12,272, 6,259, 7,176, 4,634 and 519 | 36, 2, 8, 9, 15 and 0 | the injection binding of cl_dmem_emem, whose whole build (62,353 cells, 8,890 port bits) is too large |
| cl_post | cl_post_buffer (`QUEUE_COLUMNS=12`), cl_post_syndrome, cl_post_count and cl_post_out with a 16-column queue (`QUEUE_COLUMNS=16`), Z = 256 | 24,304, 40,738, 2,515 and 32,193 | 10, 0, 0 and 10 | cl_post's own source pick, decisions and abort |
| cl_sched | cl_sched_queues, cl_sched_abort and cl_sched_core | 21,739, 16,324 and 26,958 | 0, 0 and 8 | nothing, but cl_sched_core misses its port budgets alone (see known issues) |
| cl_sense | the whole unit with a job table of 16 rows (`JOBS=16`) and cl_sense_hist, Z = 512 | 33,431 and 21,217 | 7 and 0 | 48 of the 64 rows of the job table |
| cl_ldpc_engine | cl_ldpc_shifter whole (`LANES=256`, `GROUPS=4`) and at half size (`LANES=128`, `GROUPS=2`), and cl_ldpc_out, Z = 256 | 34,490, 16,670 and 14,540 | 0 | the engine's own logic, which is wiring and one buffer |
| cl_soft | cl_soft_slots with two slots (`SLOTS=2`), cl_soft_map (the LLR mapping) and cl_soft_load (the load commands and slot read queues), Z = 256 | 25,827, 33,435 and 12,282 | 30, 0 and 0 | two of the four slots, and the unit's own beat intake, slot read request and load-done queue (1,565 cells) |
| cl_top | | 73 of its own | | only the units are laid out |

Before placement, with the unit SDC on the flow's netlist (`syn/sta.tcl`),
every new build meets timing except cl_sched_core and cl_soft_slots (see
known issues). The paths of cl_dmem_emem from the engine's write request to
the injection reports (`inject_done_o`, `inject_missed_o`) ran from port to
port and missed by 69 ps alone, so the reports now leave through registers, one
cycle later (doc/architecture.rst, Error injection).

`make gate-smoke UNIT="<units>"` builds the top-level testbench at Z = 256
with the netlists of the units named in place of their RTL and runs `smoke`
(`GATE_TESTS` names other runs). `UNIT=all` names every unit, so only the
top's own 73 cells stay RTL. Each netlist comes from the flow's own
synthesis of the unit at Z = 256 (`make gate-netlist UNIT=<unit>`) and is
simulated in Verilator with the platform's combinational cell models
(`*RVT*.v` and `empty.v`), the macro models in `syn/models`, and
edge-sampled models of the platform's flop cells (`pnr/gate_flops.sv`). The
platform's own flop models are left out of the Verilator build because
Verilator turns their primitives into writes made while the clock is high,
run one after another, so a flop could take the value its neighbour was
given on the same edge. That made the top-level `xor` run fail with the
cl_vref netlist, which the same netlist passes in Icarus with the platform's
models.

Verilator needs about 18 KB per cell, so the whole top as one model
(1,158,133 cells with the eight lane groups of each engine) would need over
20 GB. Each unit netlist is therefore verilated on its own into a library
behind a wrapper module of the same name (`--lib-create`), and the testbench
build takes the wrappers and libraries in place of the netlists. The largest
library, cl_dmem's, takes 4.0 GB and 20 minutes. The engine netlist calls the
lane group library for its lane groups, so UNIT must name cl_ldpc_lanes along
with cl_ldpc. `GATE_SPLIT=0` builds one model as before. A wrapper updates
every output of its unit from every input at once, so Verilator settles the
paths through the top by evaluating them again. With the cl_xor netlist the
accumulator upset of the `memory` run fails at once, because it flips bits in
cl_xor's array by name.

`make gate-xreset UNIT=<unit>` starts a netlist from X in Icarus with every
input held at zero, releases the reset after 8 cycles and checks 4 cycles
later (at 31,248 ps) that every control output is known. Control outputs are
those whose name contains valid, ready, irq or interrupt, or has en, enable,
re, we, ren or wen as a whole word, and the strobes listed for the unit in
`pnr/pnr.mk` (`GATE_XRESET_CONTROL_<unit>`, such as `abort_ack_o` and
`inject_done_o`). The check fails if a port of the netlist cannot be read, if
the clock, the reset or any control output is missing, if the run ends before
the check, or if an output is not reported. `make gate-xreset-selftest` shows
each of these cases on the small netlists in `dv/tests/cases/xreset`.
`UNIT=cl_top` runs the whole netlist: the flow's synthesis of the top's own
cells with the units as black boxes, and every unit netlist.

| check | netlist | result | make target |
|---|---|---|---|
| top-level `smoke`, Z = 256 | every unit from the flow's synthesis at Z = 256 (776,438 cells in distinct netlists, 1,158,133 with the lane groups, 456 macros), the top's own cells in RTL | passed (194 checks, 1 completion equal to the model in every field, its payload delivered) in 15 s | `make gate-smoke UNIT=all` |
| top-level `errors` and `xor`, Z = 256 | the same | both passed (1,968 and 5,624 checks, 37 completions equal to the model, 98 XOR member decodes and 8 rebuilt payloads behind them) in 141 s and 863 s | `make gate-smoke UNIT=all GATE_TESTS="errors:1 xor:1"` |
| top-level `smoke` and `errors`, Z = 256 | the same, with the cl_dmem, cl_regs and cl_axi netlists synthesized again after the engine memories' injection reports were registered and cl_axi's inputs got their register stage | both passed (194 and 1,979 checks, 25 completions equal to the model) | `make gate-smoke UNIT=all GATE_TESTS="smoke:1 errors:1"` |
| top-level `smoke`, Z = 256 | cl_post (95,176 cells, 10 macros), cl_sched (65,041 cells, 8 macros) and cl_xor (31,197 cells, 56 macros), each alone | each passed (194 checks) | `make gate-smoke UNIT=<unit>` |
| top-level `smoke`, `xor` and `errors`, Z = 256 | cl_vref and cl_axi from the flow's synthesis at Z = 256 (5,601 and 15,741 cells) | all three passed (194, 5,624 and 1,968 checks) | `make gate-smoke UNIT="cl_vref cl_axi" GATE_TESTS="smoke:1 xor:1 errors:1"` |
| top-level `smoke`, Z = 512 | routed cl_vref (`6_final.v` of `make pnr`, with its clock tree and hold buffers) | passed (181 checks, 1 completion equal to the model in every field) | `make gate-smoke UNIT=cl_vref GATE_Z=512 GATE_NETLIST=<run>/cl_vref/results/asap7/cl_vref/base/6_final.v` |
| reset from X | the whole top at Z = 256: the top's own cells and every unit from the flow's synthesis (1,158,524 cells, 456 macros) | 13 of 13 control outputs known. iverilog took 670 s and 12.3 GB, vvp 260 s and 4.6 GB | `make gate-xreset UNIT=cl_top` |
| reset from X | each unit of cl_top from the flow's synthesis at Z = 256 (cl_regs, cl_sched, cl_sense, cl_vref, cl_soft, cl_dmem, cl_ldpc with its lane groups, cl_post, cl_xor and cl_axi) | every control output known (11, 18, 15, 3, 9, 9, 5, 11, 8 and 10). cl_ldpc, the largest at 569,650 cells, took 78 s and 5.4 GB in iverilog | `make gate-xreset UNIT=<unit> GATE_XRESET_NETLIST=<netlist>` |
| reset from X | routed cl_post_crc and cl_ldpc_ctrl at Z = 256 (`6_final.v`) | 1 of 1 and 12 of 12 control outputs known | `make gate-xreset UNIT=<build>` |

The unit netlists of these runs come from an earlier tree. cl_dmem, cl_regs
and cl_axi were synthesized again after the engine memories' injection
reports were registered and cl_axi's inputs got their register stage, and
the second whole-top run and the whole-top reset check use those. cl_sched
and cl_soft have since been split into sub-modules with the same ports and
cycles, and cl_sense, cl_soft_slots and cl_post_out gained size parameters
whose defaults keep the shipped sizes. Those units were not synthesized again.

After reset only outputs outside the check stay X: data, addresses and
payload fields (at cl_top `m_axi_wdata_o`, `m_axi_wlast_o` and `sense_req_o`).
Three 1-bit outputs of the units are among them, `hist_req_write_o` of cl_regs,
`rebuild_error_o` of cl_xor and `m_axi_wlast_o` of cl_axi, each belonging to a
request whose valid is low at the check.

## Known issues

| item | reason |
|---|---|
| coverage list chosen on this tree | `make coverage` runs 12 of the 25 runs of the CI list and the coverage tests as they stood then: the runs of the CI list that reach a line or branch arm no other run reaches, the tests that own cover points and the directed coverage tests. The other 13 added no record on this tree, and the whole list (`make coverage COV_TESTS="$(COV_TESTS_ALL)"`, 1,711 s of CPU time with the build) gave the same 98.54% and 97.01%. The five runs added to the CI list since (`abort_slots`, `abort_edges`, `reset_edges`, `staging_failed_sense` and `staging_failed_sense_clean`) were not measured for coverage. After RTL changes a left-out run may again reach something the list does not, so the whole list should be run now and then |
| staging monitor after SLVERR behind a failed sense | the monitor ties each slot fill to its own sense response by the stream beats each response delivered. A fill whose first burst got SLVERR while a failed response of its context is pending leaves no data to tie, so it is not compared, and where two pending responses carry the same data on the first burst the fill is tied to the older one. Beats past the last whole beat of a failed response are not compared, because the interface leaves them undefined |
| girth 6, not 8 | three approaches (a seeded greedy search with cycle checks, a C search over the whole matrix, and whole-column re-placement with `dv/code/cl_girth_search.c`) reached 26 closed 6-cycle classes at Z = 512 at best; 66 weight-4 columns on 6 rows appear to need a larger Z or an algebraic construction (`doc/code_design.rst`) |
| proofs at reduced sizes only | the dispatch proof replaces both request queues of cl_dmem_dispatch with free stand-ins (the queues are proven on their own as cl_dmem_queue with 2 and 64 RAM entries). The valley search is proven at Z = 256 for a search alone after reset and for one right behind another, with its response taken at once. A held response and a second request later than the earliest cycle are left to the simulations (`make tb-vref` holds the response queue). cl_ldpc_ctrl is proven with one lane group at Z = 256. The soft slot proof replaces the plane RAMs with stand-ins whose read data is free, so it says nothing about the planes' contents. The abort proof covers cl_sched_abort with a model of the step stage's decision, not cl_sched_step itself |
| layout of most units not run | `make pnr` has laid out, all passing, cl_vref whole, a 32-lane lane group of the engine, cl_ldpc_ctrl, cl_descr, cl_post_crc, cl_sense_ingest and the SECDED RAM wrapper of one engine's compressed rows. cl_regs whole reached detailed routing and its run was not finished (see Physical design and gate level). The other builds of `pnr/units.txt`, which with the ones above leave out only small parts of each unit (listed there), were synthesized by the flow but not laid out, because a layout of one build at a time takes about an hour per 30,000 cells on the shared machine. cl_xor, the rest of cl_dmem, cl_post, cl_sched and cl_soft, and cl_regs therefore have no routed build, and the whole design was never laid out |
| cl_axi layout fails | the first two attempts (`make pnr PNR_UNIT=cl_axi`) failed. At 40% core utilization (a 117 µm die) detailed placement could not place 4 output buffers among the 1,893 pins. At 25% (147.5 µm) placement passed, but after clock tree synthesis 1,524 endpoints missed hold by up to 177.5 ps, the worst at write data pins of the buffer macros on paths from input ports through one buffer, with the clock at those macros 360 to 390 ps after the edge against the SDC's 200 ps minimum input delay, and the flow stopped at its limit of hold buffers with -93.3 ps left. The RTL was then changed: cl_axi's R beats and the write clients' beats pass one register before the buffer RAMs, and the RAMs' read enables come from registers, so no macro pin of cl_axi is reached from an input port (OpenSTA on `make synth SYNTH_UNITS=cl_axi`: 1,064 such pins before, none after), at the cost of 777 flops and one cycle (`latency` 189 to 190). The third layout, of this RTL and with `pnr/hold_buffers.tcl`, met hold after clock tree synthesis (+0.03 ps) with 8,705 hold buffers (+10.6% of the area), the worst endpoints before repair now being the new input registers (-270.5 ps against the 200 ps minimum input delay). Detailed placement then could not place 109 of those buffers, which crowd the input pins (about eight for each of the 1,000 or so input bits), so the run stopped in clock tree synthesis. After three attempts this miss stands. The hold buffers at the inputs come from the SDC's minimum input delay of 200 ps, which is below cl_axi's own clock insertion delay, so a minimum input delay taken from the unit's measured insertion delay, or a wider die, is the next thing to try |
| cl_sched_core and cl_soft_slots miss their port budgets alone | before placement, with the unit SDC on the flow's netlist, cl_sched_core misses on 7 endpoints, by up to 352.7 ps from `cfg_i` into the job queue pushes and by 144.4 ps from the abort block's done request to `desc_ready_o`. cl_soft_slots misses by 175.0 ps from `tap_i` to `rd_gnt_o` (298.5 ps with four slots). Each path ends in a register of the same unit, and the whole cl_sched meets timing alone with 89.5 ps, so only a cut that keeps these paths inside (the whole unit, 65,500 cells) would pass, and it is over the size a layout allows here |
| macro clocks late in the layout | the flow's clock tree reaches the macro clock pins of a RAM wrapper about 150 ps after the registers that write them (fast corner, placement parasitics), because each tree buffer drives several macros over long wires. Hold is then met by hold buffers (2,538 in the 7,669-cell RAM wrapper build, +8.9% of its area), which `pnr/hold_buffers.tcl` lets the flow insert, not by a balanced tree. A per-macro clock buffer placed at each macro would cost less and was not found among the flow's settings tried (`CTS_ARGS` with macro clustering of 1 or 2, buffer distance 10 µm) |
| gate-level runs on the synthesized netlists | the whole top passes `smoke`, `errors` and `xor` at Z = 256 with every unit netlist in place, and its whole netlist leaves reset from X with every control output known. The netlists come from the flow's synthesis, with no clock tree or hold buffers, and run in 2-state Verilator with edge-sampled flop models. Only cl_vref has run a top-level test as a routed netlist. The earlier `smoke` failure with an old cl_post netlist on the platform's flop models was not traced; the current netlist passes |
| CI time | `make -j2 ci` from a clean build folder, pinned to two cores of the shared machine and without ccache, took 87 min 29 s of wall time and 7,732 s of CPU time (129 minutes), and the last `.ci/run` on this tree 9,423 s of CPU time (157 minutes) on 8 cores with a cold ccache, so a machine with two cores of its own needs about 79 minutes, over the 30-minute aim and under the 120-minute limit (see CI time). The Z = 512 top-level runs, the coverage stage, the Z = 512 engine build and runs and the Z = 512 top-level build take most of it |
| soft slot owner check not reached from the ports | cl_sense drains a stale soft response before it reaches cl_soft, so the slot's own owner check is covered only by its assertions |
| generation wrap behind a queue head | generations are 4 bits. A context whose job ended while it had an entry in the decode, sense, valley, soft slot or XOR start queue is held, counted as quarantined, until the entry has left the queue, so a dead entry cannot meet a later job of the context with the same generation (`make tb-sched`). On the earlier RTL, which held contexts for the soft slot and XOR start queues only, `sense_wrap`, `decode_wrap` and `valley_wrap` each see the 16th later job of the aborted job's context send its command twice, and `sense_fill` overflows the sense queue's 64 places. What remains is the cost of the hold. While a unit stalls, every job aborted with a command queued for it keeps its context, so descriptors are held back once all 64 contexts are taken and flow again when the unit takes its commands |
| repeated code left | `duplicates rtl` still pairs the two plain RAM wrappers `cl_ram_1p` and `cl_ram_1r1w`. Their address split, row enables and read row select stay in each wrapper. In a shared module, the macro address (and, for an array of one macro row, the read data and the row enable) would pass straight from an input port to an output port, and synthesis puts a buffer on every such bit (about 20 um2 more for each RAM of `cl_axi`, measured with `make synth SYNTH_UNITS=cl_axi`). Their macro instantiations differ only in the macro's module name. It also pairs the `cl_axi_request` instances of `cl_axi_rd` and `cl_axi_wr` and the ports that `cl_regs` passes on to `cl_regs_local`. The rest of its pairs are alike only in shape (the generated code packages, type declarations, port lists) |
