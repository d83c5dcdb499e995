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
| `pnr` | layout unit by unit through the OpenROAD flow, then `gate` (outside CI) |
| `gate` | the reduced top's synthesized netlist in Icarus from X, control outputs and one bit-exact job (outside CI) |

The shipped parameter sets are the default (8 engines, W = 32, L = 8, 16,384)
and (P, W, L, maximum block) = (1, 32, 8, 16,384), (1, 64, 7, 1,024),
(2, 16, 5, 1,024), (4, 48, 6, 1,024), (8, 64, 5, 1,024) and (4, 32, 8, 2,048).

## Synthesis

`make synth` runs the stock OpenROAD flow for ASAP7 (`FLOW_HOME` must point at
the flow's `flow` folder) up to its synthesis step and times the netlist with
OpenSTA at the slow corner. The configuration is `syn/config.mk`, the
constraints are in `syn/constraint.sdc` (clock 1,875 ps, separate minimum and
maximum delays on every port). With `ATD_ASAP7_MACROS` defined, the RAM
wrappers build an array from the platform's fakeram7 and fakeregfile macros
when it holds more bits than the wrapper's `MaxFlopBits`, 4,096 unless an
instance sets it. The engine sets it to 0, so its window, boundary and alpha
buffers are macros at every size. The simulation models of the macros are in
`rtl/wrap/asap7/`. `make synth SYNTH_DESIGN=<module>` synthesizes one unit
alone at its default parameters, which are those of the full-size build.

The full-size synthesis is flat and takes most of its time in technology
mapping of the whole top. On this 8-core machine, while other jobs kept the
load between 5 and 20, it took 1 h 27 min of wall time with a peak of 4.3 GB in
one Yosys process (`/usr/bin/time -v make synth`).

## Layout

`make pnr` takes the design through the whole OpenROAD flow with the
configuration and SDC of `make synth`, at the slow (WC) and fast (BC) corners
with a 20 ps hold margin, and then runs `make gate`. About 60,000 cells take
18 GB here, so the design is laid out unit by unit. The smallest top with every
unit (2 engines, W = 16, L = 5, 64-bit blocks, `ATD_CONFIG=layout`) has
242,981 cells and the engine alone 80,393 at its defaults and 84,777 at
W = 16, L = 5, all above that size. The units of that top other than the engine
are laid out alone at its sizes (`PNR_UNITS`, `make pnr-unit-<module>`), and
of the engine its recursion unit `atd_acs`, which holds the one-cycle
add-compare-select loop, at its defaults (`PNR_ENGINE_UNITS`,
`make pnr-engine-<module>`). The whole top and the whole engine remain
available as `PNR_CONFIGS=layout` and `PNR_CONFIGS=engine` for a machine with
more memory.

`syn/pnr_report.tcl` reads each run's reports and final database and prints
the wall time and peak memory of every step, routed and unrouted nets, the
router's DRC count, setup WNS and TNS, the worst hold slack and the worst
register to register setup slack at each corner, area and cells. It fails on a missing report, figure or line that it cannot
parse, and on a failed criterion.

| Unit | Sizes | Cells | Area | Routed nets, DRC | Setup WNS, WC and BC | Worst hold, WC and BC | Wall time, peak memory | Target that measured it |
|---|---|---|---|---|---|---|---|---|
| Interleaver `atd_ilv` | 2 engines, W = 16, 64-bit blocks | 7,253 | 970.1 µm² | 6,838, 0 | +442.2 ps, +825.6 ps | +65.7 ps, +33.8 ps | 66 min, 3.5 GB | `make pnr-unit-atd_ilv` |
| Extrinsic memories and networks `atd_xmem` | 2 engines, W = 16, 64-bit blocks | 13,219 | 1,846.8 µm² | 12,452, 0 | +432.3 ps, +790.8 ps | +59.7 ps, +25.4 ps | 54 min, 5.3 GB | `make pnr-unit-atd_xmem` |
| Recursion unit `atd_acs` (add-compare-select) | engine defaults | 16,290 | 1,690.1 µm² | 15,976, 0 | -769.0 ps, -165.4 ps (register to register +512.5 ps, +1,241.9 ps) | +62.1 ps, +38.6 ps | 51 min, 4.8 GB | `make pnr-engine-atd_acs` |
| Iteration controller `atd_iter_ctrl` | 2 engines, W = 16, 64-bit blocks | 13,231 | 1,770.6 µm² | 12,684, 0 | +196.6 ps, +296.3 ps | +66.3 ps, +31.0 ps | 29 min, 7.2 GB | `make pnr-unit-atd_iter_ctrl` |

The interleaver, the extrinsic memories with their networks and the iteration
controller pass every criterion. The recursion unit fails setup only on paths from its input ports,
which carry the SDC's external budget of 40 % of the cycle at both ends. In the
engine these paths run between the neighbouring units' registers, and the
engine synthesized whole has +223.4 ps. Its add-compare-select loop, register
to register, has +512.5 ps at WC after routing (see the known issues). The
output stage, the register file, the input stage and the engine's other parts
have not been laid out yet. The wall times were measured while other jobs
loaded the machine.

`make gate` synthesizes the `layout` top and simulates its netlist in Icarus
with the ASAP7 cell models and the project's macro models, in two runs that
both start from X with no initial values. The first checks that
`s_axis_tready_o`, `m_axis_tvalid_o`, `pready_o`, `pslverr_o` and `irq_o` are
known from the first cycle of reset through a whole K = 40 job (soft output,
cap 1) up to its first output beat, and that this beat's TLAST, TID and TUSER
are known and TID is the job's tag. The second checks the same outputs through
reset and a table load, then gives every flop without reset that is still X
a seeded random value, as silicon has at power-up, and decodes the same job
bit-exact against the model. Macro words stay X, because the simulator's
interface does not reach the arrays of the macro models in the netlist. The random values are needed
because X in unwritten state passes through gates whose RTL ignores it (the
engine's branch sum in the first half, which the RTL sets to zero, and its
forward metric load), so the netlist would show X where the hardware result is
defined. Both runs pass on the netlist of the release RTL (242,981 cells, 26
macros). Synthesis and simulation took 25 min here at a peak of 2.6 GB.

## Release 1.0

Release 1.0 has every feature above, and no data corruption or hang is known.
The VERSION register at 0x074 reads 0x00010000 (major 1, minor 0), and the ID
register reads 0x41544443. The release is not yet signed off, because
`make pnr` has not laid out every unit (see the known issues). The figures
below are measured on the release RTL unless the row says otherwise.

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Throughput, 16,384-bit blocks, 8 engines, 6 iterations, random permutation | at least 230 Mb/s | 242.4 Mb/s (36,022 cycles a block, counted from the first input beat of the second of six back-to-back jobs to the last output beat); 292.6 Mb/s between consecutive packets | `make throughput` |
| Accuracy, log-MAP, 1,024-bit blocks, BER 1e-4 | within 0.25 dB of floating point | 0.923 dB against 0.883 dB, a gap of 0.039 dB | `make accuracy` |
| D2 network efficiency, 8 engines, random permutation, K = 16,384 | at least 60 % for the throughput target | 0.889 and 0.905 (reads), 0.901 and 0.912 (writes) on two tables | `test_atd_xmem` in `make test` |
| Completion bound | every job within the stated bound | held in every job of the bound test | `test_top_bound` in `make test` |
| Clock, slow corner, before placement, full size | 533 MHz (1,875 ps) | worst setup slack +293.1 ps, TNS 0 (worst path from `paddr_i` into the register file's lock counters) | `make synth` |
| Cells at full size, before placement | none stated | 782,688 cells (90,934 flops) and 228 macros | `make synth` |
| Clock after layout, every unit laid out | 1,875 ps at WC and BC, setup and hold | met by `atd_ilv`, `atd_xmem` and `atd_iter_ctrl` (worst setup +196.6 ps at WC, worst hold +25.4 ps at BC). `atd_acs` misses setup on its port paths (-769.0 ps at WC) and has +512.5 ps register to register. The other units have not been laid out | `make pnr-unit-<module>`, `make pnr-engine-atd_acs` |
| Routed area | none stated | 970.1 µm² (`atd_ilv`), 1,846.8 µm² (`atd_xmem`) and 1,690.1 µm² (`atd_acs`), 1,770.6 µm² (`atd_iter_ctrl`). The whole design has not been laid out | `make pnr-unit-<module>`, `make pnr-engine-atd_acs` |
| Gate-level netlist of the reduced top | control outputs known from X, one job bit-exact | control outputs known through reset and a whole job, the job bit-exact after power-up values are drawn for the flops left unknown (242,981 cells, 26 macros) | `make gate` |
| RTL coverage over all tests | 90 % of lines and branches | 100 % of lines (2,482) and branches (883) after exclusions, all 32 cover points hit | `make coverage` |
| Mutants | 30 faults, at most two waived | 28 killed, 1 proved equivalent (M12), 1 waived (M08) | `make mutants` |
| Formal proofs | ordering, nothing lost or duplicated, progress within a bound | 16 tasks proved, one of them bounded (write network at four engines, depth 6), and one bounded search that shows the read offer bound of 4 cycles is reached at two engines | `make formal` |

Every unit alone at the parameters of the full-size build, at the slow corner
before placement. The engine row is one of the eight engines.

| Unit | Module | Cells | Flops | Macros | Worst setup slack | Target that measured it |
|---|---|---|---|---|---|---|
| Engine | `atd_siso` | 80,393 | 8,221 | 16 | +223.4 ps | `make synth SYNTH_DESIGN=atd_siso` |
| Extrinsic memories and networks | `atd_xmem` | 87,106 | 16,231 | 16 | +556.5 ps | `make synth SYNTH_DESIGN=atd_xmem` |
| Input stage | `atd_in_stage` | 45,697 | 5,774 | 16 | +164.8 ps | `make synth SYNTH_DESIGN=atd_in_stage` |
| Interleaver | `atd_ilv` | 4,864 | 835 | 20 | +461.3 ps | `make synth SYNTH_DESIGN=atd_ilv` |
| Iteration controller | `atd_iter_ctrl` | 10,428 | 1,561 | 0 | +267.2 ps | `make synth SYNTH_DESIGN=atd_iter_ctrl` |
| Output stage | `atd_out_stage` | 10,768 | 853 | 48 | +282.4 ps | `make synth SYNTH_DESIGN=atd_out_stage` |
| Registers and queues | `atd_regs` | 25,958 | 4,754 | 0 | +445.6 ps | `make synth SYNTH_DESIGN=atd_regs` |

The worst unit paths run from an input port to an output port, with 40 % of
the cycle outside the unit at each end, so they are pessimistic for paths
between two units. The engine's worst path runs from its engine index input to
its segment base register. The engine's worst register-to-register path was
its forward ACS loop at +571.3 ps before its buffers moved into macros.

## Known issues

- The release is not signed off, because `make pnr` has not laid out every
  unit. `atd_ilv`, `atd_xmem` and `atd_iter_ctrl` at the layout build's sizes
  pass, and the engine's `atd_acs` fails setup on its port paths (below).
  `atd_out_stage`, `atd_regs`, `atd_in_stage` and the engine's parts other
  than `atd_acs` have not been laid out, because each layout took 30 to 66
  minutes here and they run one at a time. The whole reduced top (242,981
  cells with 26 macros at `ATD_CONFIG=layout`) and the whole engine (80,393
  cells at its defaults, 84,777 at W = 16, L = 5) are larger than the 60,000
  cells that take 18 GB here, so neither has been laid out whole.
- `atd_acs` laid out alone fails setup (WNS -769.0 ps at WC, -165.4 ps at BC)
  on paths from its input ports to its output ports and registers, which
  carry the SDC's external budget of 40 % of the cycle at both ends. In the
  engine these paths run between the neighbouring units' registers. Its
  register to register paths, among them the add-compare-select loop, have
  +512.5 ps at WC and +1,241.9 ps at BC, every net is routed with no DRC
  violation, and hold is met. This is the first layout attempt at the
  engine's critical loop, and no second has been made.
- The gate-level bit-exact job starts from one seeded draw of power-up values
  for the flops without reset still unknown after the table load, because X
  in unwritten state passes through gates whose RTL ignores it. Macro words
  stay X, because the simulator's interface does not reach the memory arrays
  of the macro models in the netlist. A real read of unwritten state during
  the job would therefore show as a mismatch for that draw only, not as a
  certain X. The run that
  stays at X checks the control outputs only up to the first output beat, and
  could fail through the same pessimism without a hardware fault.
- The read network's latency bound (21 cycles) is proved at two engines only,
  and its held-offer bound (2P cycles) at two, four and eight engines with
  request and response queues of the shipped depths and banks of 4 words. The
  extra cycle that one-entry response queues would add is checked by a bounded
  search only. At four engines only the write network's exactly-once delivery
  is checked, as a bounded proof of depth 6, because k-induction does not
  finish in ten minutes.
- Mutant M08 (an interleaver load flag) is waived as equivalent by reasoning,
  because eqy could not prove it.
- The interface specification gives no latency for an abort against beats that
  the block has already accepted. The abort tests therefore accept the abort
  landing up to three beats or 24 cycles on either side of the write to ABORT.
- At two engines the CRC final-check cases at start and at the D2 barrier are
  skipped, because the long job's final check ends before the short job can
  reach its barrier there. The final-check cases confirm where the check fell
  by internal signals of the iteration controller, so renaming them breaks
  the test.
- The macro models return X after a cycle without a read, and Verilator turns
  each X into a random value that is fixed per assignment for the run, so a
  reader that took an unread word whose random value happened to be harmless
  would pass. The top-level macro runs (`test_top_macros`) use seed 1 only,
  and the engine's macro run in `make test` covers one parameter set
  (1, 16, 5, 2,048); the others, among them the 64-word macros of W = 48 and
  64, run with `ATD_SISO_MACROS=all`.
- The RAM wrappers have no reset, so their read hold and row select flops in
  the macro build start at random values. They steer only read data, which no
  reader takes before its own read.
- The random regression in CI converges on about half of its good jobs (12 of
  22 at seed 1), and its aborts are aimed only where the outcome can be
  predicted from the ports.
