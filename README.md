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

## Repository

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
| `regress` | the mixed random test at eight engines on more seeds and epochs (`SEEDS`, `EPOCHS`, outside CI) |
| `accuracy` | fixed-point against floating-point decoding in the model (outside CI) |
| `synth` | ASAP7 synthesis and timing at the slow corner (outside CI) |
| `pnr` | layout of the reduced builds through the OpenROAD flow, then `gate` (outside CI) |
| `gate` | the reduced top's synthesized netlist in Icarus from X, one bit-exact job (outside CI) |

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
`make synth SYNTH_DESIGN=<module>` synthesizes one unit alone at its default
parameters, which are those of the full-size build.

The full-size synthesis is flat and takes most of its time in technology
mapping of the whole top. On this 8-core machine, while other jobs kept the
load near 30, it took 1 h 49 min of wall time with a peak of 4.6 GB in one
Yosys process (`/usr/bin/time -v make synth`).

## Layout

`make pnr` takes the builds named by `PNR_CONFIGS` through the whole OpenROAD
flow with the configuration and SDC of `make synth`, at the slow (WC) and fast
(BC) corners with a 20 ps hold margin, and then runs `make gate`. The builds
are `layout`, the top at 2 engines, W = 16, L = 5 and 64-bit blocks, the
smallest build that has every unit, and `engine`, one `atd_siso` at its
defaults. `syn/pnr_report.tcl` reads each run's reports and final database and
prints the wall time and peak memory of every step, routed and unrouted nets,
the router's DRC count, setup WNS and TNS and the worst hold slack at each
corner, area and cells. It fails on a missing report, figure or line that it
cannot parse, and on a failed criterion.

Neither build has been laid out. The `layout` top synthesizes to 352,961 cells
and the engine alone to 120,643 cells, and about 60,000 cells already take
18 GB of the 24 GB here. Smaller windows or LLRs do not help, because at
W = 16 the engine's alpha store falls below the macro threshold and the engine
grows to 140,121 cells. The flow and the report script have been run through
routing on `atd_crc` alone (9,983 cells, every net routed, no DRC violation,
setup WNS +397.6 ps at WC and +805.8 ps at BC, worst hold +61.7 ps at WC and
+27.4 ps at BC), as a check of the flow only.

`make gate` synthesizes the `layout` top and simulates its netlist in Icarus
with the ASAP7 cell models and the project's macro models, with no initial
values. It checks that `s_axis_tready_o`, `m_axis_tvalid_o`, `pready_o`,
`pslverr_o` and `irq_o` are known from the first cycle of reset on, and that
one job (K = 40, soft output, cap 1) decodes bit-exact against the model. It
passed on the RTL at the start of this work and fails on the current RTL (see
the known issues). Synthesis and simulation take 48 min here at a peak of
3.6 GB.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Throughput, 16,384-bit blocks, 8 engines, 6 iterations, random permutation | at least 230 Mb/s | 242.4 Mb/s (36,022 cycles a block, counted from the first input beat of the second of six back-to-back jobs to the last output beat); 292.6 Mb/s between consecutive packets | `make throughput` |
| Accuracy, log-MAP, 1,024-bit blocks, BER 1e-4 | within 0.25 dB of floating point | 0.923 dB against 0.883 dB, a gap of 0.039 dB | `make accuracy` |
| D2 network efficiency, 8 engines, random permutation, K = 16,384 | at least 60 % for the throughput target | 0.889 and 0.905 (reads), 0.901 and 0.912 (writes) on two tables | `test_atd_xmem` in `make test` |
| Completion bound | every job within the stated bound | held in every job of the bound test | `test_top_bound` in `make test` |
| Clock, slow corner, before placement, full size | 533 MHz (1,875 ps) | worst setup slack +215.8 ps, TNS 0, on the RTL at the start of this work (worst path in the output stage, the engines at +401.3 ps or better). The RTL changed since then is timed unit by unit in the table below, and the full-size run of the final RTL had not finished | `make synth` |
| Cells at full size, before placement | none stated | 1,266,693 cells (181,748 flops) and 124 macros on the RTL at the start of this work. The output stage has since gone from 192,053 to 10,768 cells and from 32 to 48 macros (unit table) | `make synth` |
| RTL coverage over all tests | 90 % of lines and branches | 100 % of lines (2,473) and branches (879) after exclusions, all 32 cover points hit | `make coverage` |
| Mutants | 30 faults, at most two waived | 28 killed, 1 proved equivalent, 1 waived | `make mutants` |
| Formal proofs | ordering, nothing lost or duplicated, progress within a bound | 13 tasks proved, one of them bounded (write network at four engines, depth 6) | `make formal` |

Every unit alone at the parameters of the full-size build, at the slow corner
before placement. The engine row is one of the eight engines.

| Unit | Module | Cells | Flops | Macros | Worst setup slack | Target that measured it |
|---|---|---|---|---|---|---|
| Engine | `atd_siso` | 120,650 | 15,831 | 5 | +158.0 ps | `make synth SYNTH_DESIGN=atd_siso` |
| Extrinsic memories and networks | `atd_xmem` | 87,106 | 16,231 | 16 | +556.5 ps | `make synth SYNTH_DESIGN=atd_xmem` |
| Input stage | `atd_in_stage` | 45,697 | 5,774 | 16 | +164.8 ps | `make synth SYNTH_DESIGN=atd_in_stage` |
| Interleaver | `atd_ilv` | 4,864 | 835 | 20 | +461.3 ps | `make synth SYNTH_DESIGN=atd_ilv` |
| Iteration controller | `atd_iter_ctrl` | 10,428 | 1,561 | 0 | +267.2 ps | `make synth SYNTH_DESIGN=atd_iter_ctrl` |
| Output stage | `atd_out_stage` | 10,768 | 853 | 48 | +282.4 ps | `make synth SYNTH_DESIGN=atd_out_stage` |
| Registers and queues | `atd_regs` | 25,776 | 4,754 | 0 | +492.8 ps | `make synth SYNTH_DESIGN=atd_regs` |

The worst unit paths run from an input port to an output port, with 40 % of
the cycle outside the unit at each end, so they are pessimistic for paths
between two units. The engine's worst register-to-register path is its forward
ACS loop at +571.3 ps.

## Known issues

- No layout has been run. The smallest top with every unit and the engine
  alone are several times larger than the 60,000 cells that take 18 GB here,
  so `make pnr` has been run on `atd_crc` only. Routed timing, the hold check
  at the fast corner and the DRC check of the decoder are therefore missing,
  and the block is not released. The window buffers of each engine (7,616
  bits in 11 arrays of at most 1,056 bits) stay in flops below the macro
  threshold and make up much of the engine's size.
- `make gate` fails on the final RTL. It passed on the netlist of the `layout`
  build at the start of this work, but after the changes to the engines,
  networks, output stage and register file the first hard beat of the K = 40
  job carries X in all 40 decision bits (bits past K are 0), so the test stops
  at 984.9 ns. The control outputs are known throughout. The same test on the
  RTL at the same parameters passes in Verilator from a random initial state,
  and every RTL test does the same and stays bit-exact, which points to an
  uninitialized register whose value is masked in two-state simulation, but
  the cause has not been found and a real dependence on the power-up state is
  not ruled out.
- The read network's latency bound (21 cycles) is proved at two engines only.
  At four engines only the write network's exactly-once delivery is checked,
  as a bounded proof of depth 6, because k-induction does not finish in ten
  minutes. No bound on how long the read network holds a refused offer is
  stated or proved.
- Mutant M08 (an interleaver load flag) is waived as equivalent by reasoning,
  because eqy could not prove it.
- The interface specification gives no latency for an abort against beats that
  the block has already accepted. The abort tests therefore accept the abort
  landing up to three beats or 24 cycles on either side of the write to ABORT.
- The CRC final-check tests run at one engine only, because their cases are
  timed for that build, and the abort tests run at one engine in `make test`.
- The RAM wrapper's `HoldRead` option, cleared in the output stage, removes
  the read hold flops only in the macro build. The flop model used in
  simulation holds its output either way, so a reader that relied on the held
  word would pass simulation and fail in the macro build. Only
  `test_top_crc` and `test_top_blocks` have been run with the macro models.
- The random regression in CI converges on only 14 to 26 % of its jobs, and
  its aborts are aimed only where the outcome can be predicted from the ports.
