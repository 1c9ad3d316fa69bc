# Carlingford-LDPC

Carlingford-LDPC is the read-recovery and soft-decoding path of an enterprise
TLC SSD controller, written in SystemVerilog. It takes the codewords that the
controller's inline hard decoders could not correct, keeps up to 64 recovery
jobs in flight and walks each one through a recovery ladder on two layered
normalized min-sum LDPC engines of 512 lanes. A codeword leaves the block only
with a zero syndrome and a matching CRC-32. This is release 1.0.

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

The specification is in `doc/`, starting at `doc/index.rst`. The ports and
registers are in `doc/interface.rst`, the arithmetic in `doc/decoding.rst`,
the ladder in `doc/ladder.rst`, the code in `doc/code_design.rst`, the
architecture in `doc/architecture.rst`, the testbenches and proofs in
`doc/verification.rst`, and synthesis, layout and the gate-level checks in
`doc/implementation.rst`. Software sees the block through `sw/cl_regs.h`.

## Features

- `cl_top` with AXI4-Lite registers, 64-entry descriptor and completion rings
  on chip, a 256-bit AXI4 manager with 32 outstanding bursts, the sense
  request and sense data streams, and an interrupt.
- 64 job contexts with generations and descriptor checks, each job running the
  HARD, RETRY, VALLEY, SOFT2, SOFT3 and XOR steps as needed, with history
  write-back, erased-page detection and a completion record.
- A pipelined valley search in cl_vref over ones counts taken in-stream.
- Four soft slots of three planes filled in-stream, and 2-bit and 3-bit LLR
  loads at 256 LLRs per cycle. Soft decodes go ahead of hard ones.
- Descrambling with the page-seeded LFSR and jump-ahead.
- Two full-parallel engines of 512 lanes, one circulant per cycle, with
  overlapped layers and exact early termination, bit for bit equal to the C
  model.
- Syndrome, CRC-32 and shortened-bit checks in cl_post, independent of the
  engines.
- The XOR rebuild in cl_xor with two stripe accumulators, its result checked
  and delivered like a decode.
- SECDED on the LLR banks, engine memories, soft slots, output buffers and XOR
  accumulators, with decode restarts on double-bit errors and error injection
  through `ERR_INJECT`.
- Abort by descriptor tag (`ABORT`) and a per-job watchdog (`WATCHDOG`).
- Event and memory error counters, and sticky interrupt bits.
- Handling of failed senses, wrong-length and unknown-tag responses, SLVERR
  and DECERR on staging writes, decode input reads, list reads and data out,
  bad descriptors and a full completion ring.
- Build options without XOR (`CL_NO_XOR`) and without the history table
  (`CL_NO_HISTORY`).

## Measured results

Each target is a requirement of the block. The figures come from the release
tree unless the row says otherwise. Raw BER is the fraction of stored bits
whose center read at zero offsets differs from the programmed bit, with the
NAND model calibrated per page type. Synthesis, layout and the gate-level
checks are in `doc/implementation.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| cycles per iteration, 10-iteration decodes, bank start to output start | at most 350 | 317.7 (296.5 at 20 iterations) | `make tb-engine` (perf run, Z = 512) |
| cycles per codeword per engine, 10 iterations, loading overlapped | at most 3,700 | 3,101 | `make tb-engine` (perf run, Z = 512) |
| engine hazard stall cycles with the generated column order | reported only | 0 | `make tb-engine` (perf run) |
| 3-bit soft decoding at raw BER 0.8%, 10,000 codewords (C model) | at least 99% | 100.00% | `make perf-soft` |
| hard decoding at raw BER 0.35%, 10,000 codewords (C model) | at least 99% | 99.96% | `make perf-hard` |
| undetected miscorrections delivered | 0 | 0 | `make test`, `make perf-soft`, `make perf-hard` |
| girth of the code at Z = 512 | at least 8 | 6 (26 closed 6-cycle classes) | `make code-check` |
| RTL bit-exact with the C model, engine (Z = 512) | 300 codewords | 320 random decodes and the directed ones, 12 of 12 runs | `make tb-engine` |
| RTL bit-exact with the C model, top level (Z = 512) | 300 codewords | 300 completions equal to the model in every field in `random` seed 1, and 464 over the 7 runs of the list at Z = 512, with 346 payloads compared byte for byte | `make tb-top-ci` |
| the rest of the CI list (Z = 256) | every run passes | 30 of 30 runs passed, with 1,281 completions equal to the model and 1,033 payloads compared | `make tb-top-ci` |
| the CI list on the RAM macro models (Z = 256) | reported only | 21 runs passed on an earlier tree, with 1,426 completions and 1,145 payloads | `make tb-top TB_TOP_Z=256 TB_TOP_MACROS=1` |
| last sense beat of a SOFT3 read to decoder start, an engine free | at most 700 cycles | 190 | `make tb-top-ci` (`latency` run) |
| the same with both engines in 20-iteration decodes | reported only | 4,543 | `make tb-top-ci` (`latency` run) |
| proofs (listed in `doc/verification.rst`) | every one proven | 17 of 17, the two bounded valley search proofs at 32 and 52 cycles, their whole search | `make formal` |
| RTL line coverage, top-level tests at Z = 256 | at least 90% | 98.56% | `make coverage` |
| RTL branch coverage, top-level tests at Z = 256 | at least 90% | 97.12% | `make coverage` |
| cover points of the test plan | all | 7 of 7 | `make coverage` |
| planted faults | every row killed, at most two waived | 27 killed, 1 proven equivalent, 2 waived with reasons | `make mutants` |
| whole design at 384 MHz, slow corner, before placement | no negative setup slack on data pins | +141.5 ps, no failing endpoint (1,967,618 cells, 792 macros), on the tree before the boundary registers of cl_regs, cl_sched, cl_sense, cl_soft and cl_xor, whose units alone have no failing endpoint on the release tree | `make synth` |
| `.ci/run` | about half an hour, 75 CPU minutes | 13 min 53 s and 66 CPU minutes on 8 cores beside a layout, 17% of the compiles ccache hits (empty cache at start) | `make ci` |

## Building and testing

The test command is `make ci`. It runs `make lint`, `make elab`, `make test`,
`make formal` and `make coverage`, and then the planted-fault rows with
`make mutants`. It needs Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys with Yices, Bitwuzla and ABC, GCC, zlib and Python 3 with venv.
`make setup` installs NumPy and galois into the build folder. `.ci/run`
installs the rest, including ccache, and calls `make -j$(nproc) ci`. Every
CI target writes below `BUILD` (`build` unless given).

Synthesis, layout and the gate-level checks run outside CI. They need
OpenROAD-flow-scripts with its ASAP7 platform in `$FLOW_HOME`, OpenSTA and
Icarus Verilog. A unit over the size a layout allows is laid out at Z = 256,
at a reduced size or as sub-modules, as listed in `pnr/units.txt`.

| target | what it does |
|---|---|
| `make ci` | every check below that is marked CI |
| `make lint` | Verilator `-Wall` and slang on the default build and the builds without history and without XOR, with waivers in `rtl/lint/verilator.vlt` (CI) |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops and undriven or multiply driven nets (CI) |
| `make test` | all of `make code-check`, `make model-test`, the unit testbenches, `make tb-top-ci`, `make tb-top-reduced`, `make perf-soft` and `make perf-hard` (CI) |
| `make code-check`, `make model-test` | code table check, and the C model unit tests at both sizes |
| `make tb-engine`, `make tb-vref`, `make tb-xor`, `make tb-sched` | unit testbenches of the engine with cl_dmem, cl_vref, cl_xor and cl_sched |
| `make tb-top-ci` | the top-level CI list, 7 runs at Z = 512 and the rest at Z = 256 on the coverage build (CI) |
| `make tb-top` | the whole top-level CI list at `TB_TOP_Z` (512 unless given; `TB_TOP_MACROS=1` puts the RAM wrappers on the ASAP7 macro models) |
| `make tb-top-reduced`, `make tb-top-options` | short top-level runs of the builds without XOR and without history at Z = 256, at `-Og` or at `TB_TOP_OPT_FAST` |
| `make tb-top-extra` | top-level runs kept out of CI for time |
| `make tb-top-seeds` | the random and stress tests of the top level with the seeds in `SEEDS` (2 to 8 unless given) at Z = 256, every run to the end and a table of results |
| `make perf-soft`, `make perf-hard` | C-model decoding performance on 10,000 codewords |
| `make formal`, `make fv-vref` | SymbiYosys proofs and the same properties as assertions in two Verilator runs (CI), and the valley search proofs alone |
| `make coverage` | line, branch and cover point coverage at Z = 256, failing on a short figure or a missed cover point (CI) |
| `make coverage-sole` | the coverage records that one run alone reaches, to choose the coverage list from the whole one (`COV_TESTS='$(COV_TESTS_ALL)'`) |
| `make mutants` | planted-fault runs of `dv/mutants/mutants.tsv` (CI) |
| `make synth` | unit synthesis on ASAP7 and slow-corner timing of the whole design at 384 MHz |
| `make pnr`, `make pnr-report` | layout of the builds in `pnr/units.txt` with the stock OpenROAD flow (`PNR_UNIT` names some), and their result table |
| `make gate-netlist`, `make gate-smoke` | a unit netlist from the flow's synthesis (`UNIT=<unit>` or `UNIT=all`), and top-level runs with it in place of the RTL |
| `make gate-xreset`, `make gate-xreset-selftest` | reset of a netlist from X in Icarus with every control output checked, and the check's own cases |

## Folder layout

| folder | content |
|---|---|
| `rtl/` | RTL, one module per file, with the file lists `rtl/cl_top.f` (Z = 512, shipped) and `rtl/cl_top_z256.f` (fast tests) |
| `dv/code/` | code design script, which generates `rtl/pkg/cl_code_pkg_z*.sv` and `dv/model/cl_code_z*.h`, and the floating-point BP decoder |
| `dv/model/` | C reference model, NAND model, DPI layer, unit tests and performance tool |
| `dv/tb/` | engine, cl_vref, cl_xor, cl_sched and top-level testbenches with their shared includes |
| `dv/formal/` | proof harnesses and their Verilator runs |
| `dv/coverage/` | coverage exclusions with their reasons, cover points and report script |
| `dv/mutants/` | planted-fault table, draw script and runner |
| `dv/tests/cases/` | test inputs written by the project |
| `syn/` | synthesis and timing scripts, SDC and models of the ASAP7 macros |
| `pnr/` | layout flow settings, unit list, SDC, result table and gate-level checks |
| `doc/` | specification (reStructuredText) |
| `sw/` | register header |

## Known issues

No run of the top-level CI list is expected to fail (`TB_TOP_KNOWN_FAIL` is empty).
Each miss below gives its best figure.

| issue | reason |
|---|---|
| The code has girth 6, not 8. The best code found has 26 closed 6-cycle classes at Z = 512 | Three searches, the last with `dv/code/cl_girth_search.c`, stopped there. 66 weight-4 columns on 6 rows appear to need a larger Z or an algebraic construction |
| Not every build of `pnr/units.txt` has a passing layout with the current SDC, and the whole design was never laid out | A layout takes about half an hour to an hour per 30,000 cells and two run at a time. The results are in `doc/implementation.rst` (Layout). With the current port clock cl_vref, cl_regs, cl_sched (whole), cl_sched_abort, cl_sched_queues, cl_sense_hist, cl_sense_jobs16, cl_xor, cl_post_syndrome, cl_soft_map, cl_descr, cl_soft_load, cl_dmem_dispatch, cl_ldpc_ctrl, cl_post_crc, cl_post_count, cl_axi_rd_buffer, cl_ldpc_shifter at half size and the RAM wrappers of the Q words, the compressed rows, the edge signs and the ECC seen bits pass. cl_ldpc_out misses hold by 59.2 ps, cl_post_buffer setup by 20.9 ps and hold by 5.3 ps, cl_sense_ingest hold by 3.1 ps (one attempt), cl_post_out hold by 30.3 ps (one attempt, `column_valid_i` to `inject_done_o`, a path the sub-module build cuts), and cl_axi and cl_dmem_bank failed placement (rows below). With the earlier port clock and the release RTL, the RAM wrapper of the APP words pass, and cl_ldpc_lanes passed on an earlier tree with an older SDC. cl_soft (11.2 ps hold) missed with the earlier port clock on an earlier tree and was not laid out again. cl_sense_jobs16 (the whole of cl_sense with 16 of its 64 job rows) passes on the release tree. The whole of cl_sched and cl_xor pass on the release tree. The full cl_ldpc_shifter (34,490 cells, one attempt) ran out of memory in detailed routing with the machine to itself, and has no result |
| cl_soft (two slots, 128 lanes) missed hold at the slow corner by 11.2 ps, on paths from inputs (`rst_ni` removal and `rd_data_i[54]`) into registers (`make pnr PNR_UNIT=cl_soft`, one attempt, with the earlier port clock and before the registered injection report) | The earlier port clock launched an input at the fast corner's earliest sink in the slow corner's hold check, which the current one no longer does (cl_soft_load, which missed by 2.0 ps the same way, now passes). Setup was met at both corners and hold at the fast one. A second attempt needs about three hours and the router's 19.2 GB, so the machine nearly to itself |
| cl_axi fails layout: hold repair after clock tree synthesis adds 9,113 to 11,307 hold buffers and detailed placement then fails (`make pnr PNR_UNIT=cl_axi`, three attempts, the last with the current port clock at 15% core utilization) | The flow builds one clock tree for the 20 macros (2 to 3 buffers deep) and one for the registers (5 deep), so the registers get the clock up to 137 ps after the earliest macro at the fast corner and 183 ps at the slow corner. The port clock per corner cut the worst hold before repair from -240.1 to -99.5 ps, but the buffers moved to paths inside the unit, from registers to the macros' write data pins. A balanced macro and register tree or a floorplan with macro rows was not tried |
| cl_ldpc_out misses hold by 59.2 ps at the fast corner on `abort_i` to `decode_abort_o` (`make pnr PNR_UNIT=cl_ldpc_out`, one attempt) | The only path from an input straight to an output of this sub-module build. It has 4.3 ps of setup slack, so hold buffers would break setup. Inside cl_ldpc_engine the output goes straight to a register of cl_ldpc_ctrl, so the path has a whole period less one input budget there. Registering it would delay the abort past the cycle in which the control may report the decode done, and was not done |
| cl_post_buffer misses setup by 20.9 ps at the slow corner and hold by 5.3 ps at the fast one, on `read_limit_i` to `read_done_o` (`make pnr PNR_UNIT=cl_post_buffer`, one attempt) | Its only path from an input straight to an output, cut by the sub-module build: inside cl_post_out it runs from a state register to registers. The setup virtual clocks also charge it with the flip-flop spread of both corners |
| cl_dmem_bank fails layout: hold repair after clock tree synthesis adds 28,326 hold buffers and detailed placement then fails (`make pnr PNR_UNIT=cl_dmem_bank`, one attempt) | As in cl_axi, with 36 macros: 4,943 endpoints missed hold before repair, the worst at a macro's write data pin (-93.0 ps, not repaired). Its flip-flops get the clock 466.9 to 589.6 ps after the edge at the slow corner. Setup also missed by 413.0 ps before repair on its path from an input straight to `inject_done_o`. A second attempt has not been made |
| Setup at the ports is timed against one pair of virtual clocks for both corners, the latest flip-flop arrival of either corner for inputs and the earliest for outputs | OpenSTA keeps one reference pin for a port's minimum and maximum delay, and the reference pins serve hold. Setup is exact for inputs at the slow corner and on the safe side elsewhere, by up to the spread of the flip-flop arrivals over both corners on a path from an input straight to an output (279.2 ps in cl_dmem_bank) |
| Gate-level top-level runs use the flow's synthesized netlists, without clock tree or hold buffers, and only cl_vref has run as a routed netlist | Few whole units have a routed layout at the shipped size, and the gate-level testbench runs in 2-state Verilator. The reset check from X has run on every routed netlist in the layout tables and passed (`make gate-xreset`) |
| The staging monitor does not compare a fill whose first burst got SLVERR while a failed sense of its context is pending | Testbench limit. Such a fill leaves no data to tie to its sense response |
| The proofs run at reduced sizes, some with stand-ins for queues, RAMs or the step stage | Proof limit. What each proof leaves out is listed in `doc/verification.rst` |
| The soft slot owner check is not reached from the ports | Testbench limit. cl_sense drains a stale soft response before it reaches cl_soft, so only the slot's assertions cover the check |
| Aborted jobs keep their contexts while a unit or the sense request port stalls, and descriptors wait once all 64 are held | A context is held until its queued entries leave and its shown sense request has been taken and answered, to avoid a dead entry meeting a later job with the same 4-bit generation. The completion itself does not wait for the sense request port |
| While one XOR job has more than 7 members out (sensed or decoding, not yet accumulated), the other XOR job's member records, list error and memory events wait | The scheduler's XOR lane holds 7 members of a job, and a record it cannot place would block the shared event path for both jobs. The count is cleared only when the accumulator is freed, so a failed member keeps it raised until then. The other job can therefore wait on the first one's sensing, though an abort or expiry of it never waits |
| In cl_sense a killed staged read still waits in plan stage D for a free staging slot of its job before it leaves as withdrawn, and the commands behind it wait too | Found by reading, not run. It delays other jobs' sense commands, not an abort, while the sense port is stalled. That a slot always frees again was not proven |
| A data-out write error of a job stopped by an abort or expiry before its result is counted in `AXI_ERRORS` but not logged, while a read error of an aborted decode input load is logged | cl_post logs code 3 with the DELIVERY_ERROR result, and a stopped job's codeword is dropped without one. The interface states the rule. Found by a seed sweep of `stall_abort` (seed 29) |
| `duplicates rtl` still pairs `cl_ram_1p` with `cl_ram_1r1w` | A shared module would pass the macro address straight from input to output, and synthesis buffers every such bit |
