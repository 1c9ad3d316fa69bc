# Carlingford-LDPC

Carlingford-LDPC is the read-recovery and soft-decoding path of an enterprise
TLC SSD controller, written in SystemVerilog. It takes the codewords that the
controller's inline hard decoders could not correct, keeps up to 64 recovery
jobs in flight and walks each one through a recovery ladder on two layered
normalized min-sum LDPC engines of 512 lanes. A codeword leaves the block only
with a zero syndrome and a matching CRC-32.

```
 AXI4-Lite --> cl_regs ---- descriptors ---> cl_sched <---- events from every unit
                 ^  <----- completions -------'   |  sense and decode commands
                 |                                v
 sense requests <--------------------------- cl_sense <--- sense data (AXI4-Stream, 128 bit)
                                   staging writes |
 AXI4 manager <--> cl_axi <--- clients -----------'
 (256 bit)          ^   ^                         cl_soft loader (with cl_descr)
                    |   '--- cl_post data out          | LLR columns
                    |                                  v
                    '------- cl_soft reads       cl_dmem banks <---> cl_ldpc (2 engines)
                                                       | hard decisions
                                                       v
                                                    cl_post (syndrome, CRC, data out)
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
| `dv/tb/` | engine unit testbench and top-level testbench |
| `dv/mutants/` | mutant draw script, runner and table |
| `dv/tests/cases/` | test inputs written by the project |
| `syn/` | behavioral models of the ASAP7 macros for netlist checks |
| `doc/` | specification (reStructuredText) |
| `sw/` | register header |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and
`make test`. It needs Verilator 5.052, slang, Yosys with `read_slang`, GCC,
zlib and Python 3 with venv; `make setup` installs NumPy and galois into
`build/venv`. `.ci/run` installs the rest and calls `make ci`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the builds without history and without XOR; waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | code table check, C model unit tests, engine unit testbench, top-level tests |
| `make perf-soft`, `make perf-hard` | C-model decoding performance on 10,000 codewords (outside CI) |
| `make mutants` | the planted-fault runs of the units whose own tests pass |

## Planted faults

`dv/mutants/mutants.tsv` holds 30 deliberate one-line test bugs, drawn once
with `dv/mutants/draw.sh` and planted only in copies of the tree. `make ci`
runs the 27 rows that are neither waived nor proved equivalent. The rows that
share a testbench are planted together in one copy, each behind a run-time
selection (`+mutant=N`) that exists only in that copy, so the Z = 256
top-level and engine testbenches are built once for all of them. In the last
run all 27 were killed by their test, seven of them (M01, M15, M19, M22, M24,
M26, M30) by the testbench's cycle watchdog. One row (M12) was proved
equivalent with eqy, and two survivors (M06, M23) are waived with their
reasons in the table. The mutant part of `make ci` took 797 s with two jobs
(`make ci` pinned to two cores of the shared 8-core development machine).

## Features that work today

- The top level `cl_top` with its final ports: AXI4-Lite registers, the
  64-entry descriptor and completion rings on chip, the 256-bit AXI4 manager
  with 32 outstanding bursts, the sense request and sense data streams, and
  the interrupt.
- 64 job contexts with generations, descriptor checks, and the HARD and RETRY
  steps end to end: decode of the failed read, the retry walk from the history
  entry through the page type's table, staging of every sense in the buffer,
  erased-page detection on the first hard read, history write-back, and a
  completion record with every field.
- Descrambling with the page-seeded LFSR and jump-ahead, hard-mode LLR
  mapping, and loading at 256 LLRs per cycle.
- Two full-parallel layered normalized min-sum engines of 512 lanes each:
  one circulant per cycle, overlapped layers with a column scoreboard, exact
  early termination, APP initialization overlapped with the output pass, bit
  for bit equal to the C model.
- cl_post's independent syndrome, CRC-32, shortened-bit and corrected-bit
  checks; data out only with a zero syndrome and a matching CRC; miscorrection
  handling.
- Error handling for failed senses, wrong-length and unknown-tag responses,
  SLVERR and DECERR on staging writes, decode input reads and data out, bad
  descriptors and a full completion ring.

## Measured results

Each figure names the make target that measured it. Targets are those of the
requirements.

| figure | target | measured | make target |
|---|---|---|---|
| cycles per iteration (10-iteration decodes, bank start to output start) | at most 350 | 300.4 (280 in steady state) | `make tb-engine` (perf run) |
| cycles per codeword per engine, 10 iterations, loading overlapped | at most 3,700 | 3,003 | `make tb-engine` (perf run) |
| engine hazard stall cycles with the generated column order | | 0 | `make tb-engine` (perf run) |
| 3-bit soft decoding at raw BER 0.8%, 10,000 codewords (C model) | at least 99% | 100.00% (10,000) | `make perf-soft` |
| hard decoding at raw BER 0.35%, 10,000 codewords (C model) | at least 99% | 99.96% (9,996) | `make perf-hard` |
| undetected miscorrections delivered, all tests | 0 | 0 | `make test`, `make perf-soft`, `make perf-hard` |
| girth of the code at Z = 512 | at least 8 | 6 (30 closed 6-cycle classes) | `make code-check` |
| RTL bit-exact with the C model | 300 codewords | 320 random decodes plus the directed ones, every one bit-exact | `make tb-engine` |
| last sense beat of a SOFT3 read to decoder start | at most 700 cycles | not measured (soft path not built) | |

The performance runs define raw BER as the fraction of stored bits whose
center read at zero offsets differs from the programmed bit, with the NAND
model calibrated per page type; `make perf-soft` took 10 s and
`make perf-hard` 12 s on 8 cores.

## Known issues

| item | reason |
|---|---|
| girth 6, not 8 | the search reached 30 closed 6-cycle classes at Z = 512 after two approaches (seeded random search with cycle checks, and a C search over the whole matrix); 66 weight-4 columns on 6 rows appear to need a larger Z or an algebraic construction (`doc/code_design.rst`) |
| VALLEY, SOFT2, SOFT3 and XOR steps not built | cl_vref, the soft slots of cl_soft and cl_xor are later work; jobs with only these steps complete UNCORRECTABLE with reason NO_STEP. The C model implements them |
| SECDED, memory error injection and decode restarts not built | later work; the `restarts` field of the completion is always 0 |
| abort and watchdog not built | later work, with their tests (design review R1, R2, R4) |
| 700-cycle soft read latency not measured | needs the soft path |
| coverage and formal targets not written | later work, once every unit runs at the top level |
| synthesis, timing and layout not run | `make synth` and `make pnr` are not written yet; the 384 MHz pipelining is by design estimate only |
| min memory tiling | the 6 x 9,728-bit row memory of each engine maps onto 348 small fakeram7 macros; a narrower, deeper organization is to be chosen before layout |
| CI time | pinned to two cores of the shared 8-core machine while other jobs ran (`make -j2 ci` with two Verilator build jobs), `make ci` passed in 3,055 s (51 minutes), over the 30-minute limit for 2 cores. Its mutant part took 797 s of that (1,004 s in a separate `make mutants` run with `MUTANT_JOBS=2`). The Z = 512 testbench builds, the Yosys elaboration, the two Z = 256 mutant builds and the seven rows caught only by the cycle watchdog (80 to 215 s each) take most of it |
| engine test corner | the engine testbench never reached an iteration in which every row passes while an APP value still changes sign; its early-stop test uses the sign(Q) versus old APP case instead |
