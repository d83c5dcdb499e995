# Athos-TDEC

Athos-TDEC is a turbo decoder for rate-1/3 parallel concatenated codes built
from two identical 16-state recursive systematic encoders. It decodes blocks of
40 to 16,384 bits with P parallel sliding-window SISO engines that share two
banked extrinsic memories through a conflict network. Generator polynomials,
puncturing pattern, interleaver and the decoding algorithm are chosen at run
time for each job. The RTL is hand-written SystemVerilog for one clock near
533 MHz on ASAP7.

```
 APB4 ──► atd_regs ──jobs──► atd_in_stage ──loaded jobs──► atd_iter_ctrl ──► status
             │                 ▲     │ channel memory (2 buffers x P banks)   │
             │ tables          │     ▼                                        │ half config
             ▼           AXI4-Stream │                                        ▼
          atd_ilv ──addresses──►  atd_siso x P  ◄──reads/writes──► atd_xmem (X, Y: P banks,
                                     │                                read and write networks)
                                     ▼ decisions
                               atd_out_stage ──► AXI4-Stream out
```

## Features

- Eight engines by default (1, 2, 4 or 8), windows of 16 to 64 steps with an
  acquisition of one window, channel LLRs of 5 to 8 bits.
- Log-MAP with a max* correction table, or max-log with extrinsic scaling,
  chosen per job. Run-time feedback and feedforward polynomials, terminated and
  unterminated blocks, periodic puncturing of period 1 to 16.
- Two host-loaded interleaver tables of up to 16,384 entries with validation
  and locking, so one table loads while jobs use the other.
- Double-buffered channel memory and output buffer, so loading, decoding and
  draining of consecutive jobs overlap.
- Early stopping by hard-decision stability or a CRC with a run-time
  polynomial of degree 8 to 32, an iteration cap per job, abort by tag.
- Input framing by tag, so a lost or malformed packet never shifts data onto
  another job. Status records report iterations used, convergence, CRC result,
  length errors and counts of saturated and erased inputs.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
structure in [doc/architecture.rst](doc/architecture.rst), and the review of
the plan in [doc/design_review.rst](doc/design_review.rst). Software uses
[sw/atd_regs.h](sw/atd_regs.h).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/atd.f`, lint waivers in `rtl/lint/` |
| `dv/model/` | NumPy reference model: encoder, floating-point and bit-true decoders |
| `dv/tests/` | cocotb tests: unit, engine, network and top level |
| `doc/` | specification, architecture, design review, test plan |
| `syn/` | ASAP7 synthesis set-up |
| `sw/` | register header |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
SymbiYosys and eqy, and Python 3.11 with the packages in `dv/requirements.txt`.
The test command is

```
make lint elab test coverage formal mutants
```

`.ci/run` installs the Python packages, checks that the tools are present and
runs that command.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on every shipped parameter set, waivers in `rtl/lint/verilator.vlt` |
| `elab` | Yosys reads each shipped build and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `test` | model, unit, engine, network and top-level tests (pytest and cocotb), fixed seeds, assertions on, random initial state |
| `coverage` | line and branch coverage of the RTL collected by `test`, and the cover points |
| `formal` | SymbiYosys proofs at small sizes, see `doc/formal.rst` |
| `mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, see `doc/mutants.rst` |
| `throughput` | back-to-back 16,384-bit jobs at eight engines (outside CI) |
| `accuracy` | fixed-point against floating-point decoding in the model (outside CI) |
| `synth` | ASAP7 synthesis and timing at the slow corner (outside CI) |

The shipped parameter sets are the default (8 engines, W = 32, L = 8, 16,384)
and (P, W, L, maximum block) = (1, 32, 8, 16,384), (1, 64, 7, 1,024),
(2, 16, 5, 1,024), (4, 48, 6, 1,024), (8, 64, 5, 1,024) and (4, 32, 8, 2,048).

## Synthesis

`make synth` runs the stock OpenROAD flow for ASAP7 (`FLOW_HOME` must point at
the flow's `flow` folder) up to its synthesis step and times the netlist with
OpenSTA at the slow corner. The configuration is `syn/config.mk`, the
constraints are in `syn/constraint.sdc` (clock 1,875 ps, separate minimum and
maximum delays on every port). With `ATD_ASAP7_MACROS` defined, the RAM
wrappers build every array above 4,096 bits from the platform's fakeram7 and
fakeregfile macros, whose simulation models are in `rtl/wrap/asap7/`.
`ATD_CONFIG=layout` selects the reduced set (2 engines, 2,048-bit blocks)
meant for place and route, which has not been run.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Throughput, 16,384-bit blocks, 8 engines, 6 iterations, random permutation | at least 230 Mb/s | 241.8 Mb/s (36,123 cycles a block, counted from the first input beat of the second of six back-to-back jobs to the last output beat); 291.8 Mb/s between consecutive packets | `make throughput` |
| Accuracy, log-MAP, 1,024-bit blocks, BER 1e-4 | within 0.25 dB of floating point | 0.923 dB against 0.883 dB, a gap of 0.039 dB | `make accuracy` |
| D2 network efficiency, 8 engines, random permutation, K = 16,384 | at least 60 % for the throughput target | 0.889 and 0.905 (reads), 0.901 and 0.912 (writes) on two tables | `test_atd_xmem` in `make test` |
| Completion bound | every job within the stated bound | held in every job of the bound test | `test_top_bound` in `make test` |
| Clock, slow corner, before placement | 533 MHz (1,875 ps) | full size: worst setup slack -270.5 ps, every failing path in the engines' boundary-metric capture; after the fix, the engine alone: +86.1 ps, ACS loop +570.3 ps | `make synth`, `make synth SYNTH_DESIGN=atd_siso` |
| Cells at full size, before placement | none stated | 1,282,585 cells (180,828 flops) and 124 macros | `make synth` |
| RTL coverage over all tests | 90 % of lines and branches | 99.8 % of lines and 99.6 % of branches after exclusions, all 25 cover points hit | `make coverage` |
| Mutants | 30 faults, at most two waived | 28 killed, 1 proved equivalent, 1 waived | `make mutants` |

## Known issues

- The full-size design has not been synthesized again since the engines'
  boundary-metric capture was re-registered. Its last figure, -270.5 ps of
  setup slack at the slow corner, predates that fix, and the engine alone now
  meets 533 MHz with +86.1 ps.
- `make pnr` does not exist yet, so no layout, routed timing, hold check at
  the fast corner or gate-level simulation from X has been run.
- The full-size design has 1,282,585 cells before placement, far above the
  size the plan expected. The output stage keeps 32,768 flops of hard-decision
  RAM that could share the soft-output macros.
- The network proofs run at two engines only. At four engines k-induction of
  the write network did not finish in ten minutes, and no bound on the read
  latency has been proved (see `doc/formal.rst`).
- Mutant M08 (an interleaver load flag) is waived as equivalent by reasoning,
  because eqy could not prove it. Mutant M29 is killed only by a check of an
  internal port, since the field it corrupts has no effect at the ports.
- Rescale values of +2 and -2 are not exercised by any test, and the path in
  which a job's final CRC check turns a capped or aborted job into a converged
  one is not reached (both are listed as coverage gaps in `make coverage`).
- The reference model does not limit loaded jobs to the two channel buffers,
  so abort tests give it a job's beats only once the block has taken them.
