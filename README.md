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
SymbiYosys with yices and bitwuzla, and eqy, and Python 3.11 with the packages in `dv/requirements.txt`.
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
| `mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv` and the LDPC decoder's 30 of `dv/mutants/ldpc_mutants.tsv`, see `doc/mutants.rst` and `doc/ldpc/mutants.rst` |
| `throughput` | back-to-back 16,384-bit jobs at eight engines (outside CI) |
| `regress` | the mixed random test at eight engines on more seeds and epochs (`SEEDS`, `EPOCHS`, outside CI) |
| `accuracy` | fixed-point against floating-point decoding in the model (outside CI) |
| `synth` | ASAP7 synthesis and timing at the slow corner of both blocks at their full sizes (outside CI) |
| `pnr` | layout unit by unit through the OpenROAD flow, then `gate`, then the LDPC decoder's `pnr-ldpc` (outside CI) |
| `gate` | the reduced top's synthesized netlist in Icarus from X, control outputs and one bit-exact job under three power-up draws (outside CI) |
| `throughput-ldpc`, `regress-ldpc`, `accuracy-ldpc` | the LDPC decoder's throughput on its reference code, its tests at more epochs, and its bit-true model against floating-point layered decoding (outside CI) |
| `synth-ldpc`, `pnr-ldpc`, `gate-ldpc` | the LDPC decoder's full-size synthesis, its layout unit by unit, and its layout build's netlist in Icarus from X (outside CI) |

The shipped parameter sets are the default (8 engines, W = 32, L = 8, 16,384)
and (P, W, L, maximum block) = (1, 32, 8, 16,384), (1, 64, 7, 1,024),
(2, 16, 5, 1,024), (4, 48, 6, 1,024), (8, 64, 5, 1,024) and (4, 32, 8, 2,048).

Most of the CPU time of the test command goes into Verilator builds. Every
module of one top-level parameter set runs on one build, the Verilator runtime
is compiled once for each set of compiler flags into `build/verilated` and
copied into later builds, models are compiled at `-O1`, and the mutants and
five top-level builds collect no coverage (test plan, sections Code coverage
and Builds and run time).

The turbo decoder's targets were timed in a fresh clone with `/usr/bin/time -v`
around each make target, on two cores (`taskset -c 0,1`, so `JOBS` is 2),
while a layout and other jobs kept the load average near 20 on the machine's
eight cores. CPU time is user plus system time. The figures before the build
changes were taken on the same machine with two pytest workers and no pinning,
with the formal tasks and the mutants run one at a time.

| Target | CPU time before | CPU time after | Wall time after, two cores |
|---|---|---|---|
| `lint`, `elab` | 2.6 min | 2.1 min | 2.2 min |
| `test` | 110.1 min | 82.6 min | 57.8 min |
| `coverage` | 0.03 min | 0.05 min | 0.05 min |
| `formal` | 16.0 min | 24.3 min | 14.4 min |
| `mutants` | 61.1 min | 44.2 min | 22.5 min |
| total | 189.8 min | 153.2 min | 97.0 min |

The formal proofs did not change, so their rise from 16.0 to 24.3 CPU-minutes
comes from the busier cores of the pinned run, and its other figures carry the
same kind of excess. The table's run started four formal tasks at a time.
`make formal` now starts one a core, at most four, and on two cores that took
21.6 CPU-minutes and 12 min of wall time.

After that table, the RAM wrapper, FIFO and arbiter tests were merged into four
builds, each holding every size of one variant in one testbench, where they
had taken 48. Every mutant of either table now runs the cheapest test that
kills it, often one cocotb test of a module (`COCOTB_TEST_FILTER=<name>` in
its test column), and eqy proves M12 as one partition instead of 327. The
changed tests and mutant rows were timed again on six cores at a load average
of 30 to 50 and their savings taken from the table's figures: the turbo
decoder's `test` comes to about 75.7 CPU-minutes and its `mutants` to about
33.4, about 135.6 CPU-minutes for its targets in all. The LDPC decoder's part,
timed the same way, is about 18 CPU-minutes of tests, 20 of mutants, 3 of
formal and 2 of lint and elaboration, about 43 in all.

The whole of `.ci/run` was then run once on two cores (`taskset -c 0,1`, so
`JOBS` is 2) from a clean clone with an empty HOME, while a layout and other
jobs ran on the other six cores. Its first stages (`lint`, `elab`, `test` and
`coverage`) took 109.9 CPU-minutes and 59.6 min of wall time and passed the
tests (262 passed, 1 skipped by design), but `coverage` failed on an LDPC
exclusion that named a line which a later change had moved. The run stopped
there, so `formal` and `mutants` were run on their own on the same two cores
from the corrected commit, and took 74.1 CPU-minutes and 38.9 min of wall time, every proof and both tables of 30 rows passing (the formal proofs about 12 min, the turbo table 16.8 min and the LDPC table 10.1 min). The two parts add up to
184.0 CPU-minutes and 98.5 min of wall time, within the 120-minute limit. A clean run of the same commit on six
cores (`taskset -c 2-7`) passed `lint`, `elab`, `test` (262 passed, 1 skipped),
`coverage` and `formal`, and then failed in `mutants` when the disk filled up,
after 45.8 min of wall time and 142.6 CPU-minutes. The mutant runner now
removes each row's build once the row has its result, which it had kept
(about 8 GB for both tables), and `make mutants` from the final commit on
eight cores then passed both tables of 30 rows in 7.3 min of wall time and
53.9 CPU-minutes, leaving 112 MB in `build/mutants`. A later clean run of `.ci/run`
from an empty HOME on all eight cores, while a layout ran beside it, passed in
22.4 min of wall time and 78.3 CPU-minutes (263 tests passed, 1 skipped).

## Synthesis

`make synth` runs the stock OpenROAD flow for ASAP7 (`FLOW_HOME` must point at
the flow's `flow` folder) up to its synthesis step and times the netlist with
OpenSTA at the slow corner, first for the turbo decoder at its full size
(`ATD_CONFIG=full`, in `build/synth`) and then for the LDPC decoder at its
full size (`ATD_CONFIG=ldpc`, in `build/synth-ldpc`, see LDPC decoder).
`ATD_CONFIG` on the command line selects one of them. The configuration is `syn/config.mk`, the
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
load between 5 and 28, it took 1 h 32 min of wall time with a peak of 4.1 GB
in one Yosys process (`/usr/bin/time -v make synth`).

## Layout

`make pnr` takes the design through the whole OpenROAD flow with the
configuration and SDC of `make synth`, at the slow (WC) and fast (BC) corners
with a 20 ps hold margin. It lays out the six units of `PNR_UNITS` at the
layout build's sizes (`make pnr-unit-<module>`), the engine's recursion unit
`atd_acs` at the engine's defaults (`make pnr-engine-atd_acs`) and the whole
engine at its defaults around its two hardened recursion blocks
(`make pnr-hier`), and then runs `make gate`. It fails when any layout misses
a criterion. It then lays out the LDPC decoder unit by unit
(`make pnr-ldpc`, see LDPC decoder). About 60,000 cells take 18 GB here, so the design is laid out
unit by unit. The smallest top with every unit (2 engines, W = 16, L = 5,
64-bit blocks, `ATD_CONFIG=layout`) has 246,440 cells, and the engine alone has
83,953 at its defaults, both above that size. The smaller window, LLR width and
block length of that build did not make the engine smaller, because most of
its cells are in its three recursion units, its boundary store and its control,
and smaller sizes have not been tried. The units of that top other than the engine are laid out alone at its
sizes, and of the engine its recursion unit `atd_acs`, which holds the
one-cycle add-compare-select loop, alone at its defaults. The whole top and
the flat engine remain available as `PNR_CONFIGS=layout` and
`PNR_CONFIGS=engine` for a machine with more memory.

The whole engine at its defaults is laid out hierarchically by `make pnr-hier`
(`ATD_CONFIG=hier`) through the flow's `BLOCKS` feature. Its forward recursion
unit and its two backward ones are first laid out alone as the blocks
`atd_acs_fwd` and `atd_acs_bwd`, wrappers in `syn/` that set `Backward` on
`atd_acs` (`make pnr-block-<block>`). Each block is checked like any other unit,
with the same SDC, and then gives the flow a LEF abstract and a timing model at
each corner. A block routes up to M5 under its own power grid, whose M5 stripes
are its power pins, so the engine connects them from its M6 stripes
(`syn/hier_pdn.tcl`) and routes over the blocks on M6 and M7. In the engine's
synthesis, `syn/hier_blocks.tcl` replaces the three units by the blocks' black
boxes by instance name, because the elaborated units keep no trace of
`Backward`. The flow's macro placer overlapped four RAMs with a block in trial
runs, so `syn/hier_macros.tcl` places the blocks and the RAMs by rule. The
blocks stand in a column at the right edge, spread over its height because they
have pins on every edge, and the RAMs, with their pins on one edge facing the
core, stand at the left and bottom edges.

The SDC holds every input that goes straight into a flop against the whole
clock insertion delay, so hold repair needs a buffer chain on each such input.
The flow's default limit of hold buffers (20 % of the instances) stopped the
first layout of the output stage in clock tree synthesis, with 1,430 endpoints
to repair. `syn/repair_timing.tcl`, sourced through the flow's `PRE_CTS_TCL`
and `PRE_GLOBAL_ROUTE_TCL` hooks, raises the limit to half the instances.

`syn/pnr_report.tcl` reads each run's reports and final database and prints
the wall time and peak memory of every step, routed and unrouted nets, the
router's DRC count, setup WNS and TNS, the worst hold slack and the worst
register to register setup slack at each corner, area and cells. It fails on a
missing report, figure or line that it cannot parse, and on a failed criterion.

| Unit | Sizes | Cells | Area | Routed nets, DRC | Setup WNS, WC and BC | Worst hold, WC and BC | Wall time, peak memory | Target that measured it |
|---|---|---|---|---|---|---|---|---|
| Interleaver `atd_ilv` | 2 engines, W = 16, 64-bit blocks | 7,227 | 967.7 µm² | 6,797, 0 | +438.2 ps, +819.9 ps | +65.5 ps, +32.7 ps | 7 min, 4.9 GB | `make pnr-unit-atd_ilv` |
| Extrinsic memories and networks `atd_xmem` | 2 engines, W = 16, 64-bit blocks | 13,219 | 1,846.8 µm² | 12,452, 0 | +432.3 ps, +790.8 ps | +59.7 ps, +25.4 ps | 15 min, 5.9 GB | `make pnr-unit-atd_xmem` |
| Iteration controller `atd_iter_ctrl` | 2 engines, W = 16, 64-bit blocks | 13,231 | 1,770.6 µm² | 12,684, 0 | +196.6 ps, +296.3 ps | +66.3 ps, +31.0 ps | 10 min, 7.9 GB | `make pnr-unit-atd_iter_ctrl` |
| Registers and queues `atd_regs` | 2 engines, W = 16, 64-bit blocks | 29,646 | 4,129.2 µm² | 28,409, 0 | +81.7 ps, +620.6 ps | +81.9 ps, +37.5 ps | 42 min, 11.2 GB | `make pnr-unit-atd_regs` |
| Output stage `atd_out_stage` | 2 engines, W = 16, 64-bit blocks | 15,374 | 2,045.2 µm² | 14,882, 0 | +162.1 ps, +278.9 ps | +81.0 ps, +35.9 ps | 10 min, 6.2 GB | `make pnr-unit-atd_out_stage` |
| Recursion unit `atd_acs` | engine defaults | 14,345 | 1,590.8 µm² | 13,986, 0 | +204.8 ps, +857.9 ps | +79.0 ps, +42.6 ps | 17 min, 5.9 GB | `make pnr-engine-atd_acs` |
| Forward recursion block `atd_acs_fwd`, routed up to M5 | engine defaults | 14,128 | 1,566.4 µm² | 13,771, 0 | +271.1 ps, +857.7 ps | +66.5 ps, +42.4 ps | 9 min, 5.7 GB | `make pnr-block-atd_acs_fwd` in `make pnr-hier` |
| Backward recursion block `atd_acs_bwd`, routed up to M5 | engine defaults | 14,880 | 1,653.8 µm² | 14,499, 0 | +261.6 ps, +877.1 ps | +70.6 ps, +42.8 ps | 9 min, 6.0 GB | `make pnr-block-atd_acs_bwd` in `make pnr-hier` |
| Engine `atd_siso` around the three blocks, fourth attempt, RTL before the registered fill gate | engine defaults | 79,048 | 25,271.8 µm² | 72,714, 0 | -63.0 ps (TNS -2,887.6 ps), +573.0 ps | +67.8 ps, +26.2 ps | not kept, the whole `make pnr` took 5.1 h | `make pnr` (`make pnr-hier`) |
| Engine `atd_siso` around the three blocks, third attempt, same RTL | engine defaults | 52,791 in synthesis, three of them blocks, 79,048 after global routing | 25,271.8 µm² after global routing | not routed: detailed routing stopped unfinished in its second pass, after the first left 19,281 violations | +11.1 ps after global routing, TNS 0 | +21.9 ps after global routing | 29 min up to global routing, then 54 min of detailed routing over two runs at over 23 GB | `make pnr-hier` |
| Engine `atd_siso` around the three blocks, second attempt, earlier RTL and constraints | engine defaults | 53,557 in synthesis, 71,417 after global routing | 25,331 µm² | not routed: detailed routing stopped when the session that ran it ended | -293.0 ps at WC after global routing (TNS -820.4 ps), BC not reached | not reached | 73 min up to global routing, 2.3 GB | `make pnr-hier` |
| Engine `atd_siso` around the three blocks, first attempt, earlier RTL and constraints | engine defaults | 53,557 in synthesis, three of them blocks | not reached | not routed: detailed placement failed in clock tree synthesis | not reached | not reached | 2 h 48 min with both blocks, 4.9 GB | `make pnr-hier` on an earlier floorplan |
| Input stage `atd_in_stage`, earlier constraints, unfinished | 2 engines, W = 16, 64-bit blocks | 33,736 in synthesis, 39,189 after global routing | not reached | not routed: stopped in the fourth pass of detailed routing, with 1,233 violations left after the third | +5.6 ps at WC after global routing, TNS 0, BC not reached | not reached | 81 min up to global routing, then 2 h 24 min of detailed routing at up to 12.5 GB | `make pnr-unit-atd_in_stage` |

The rows marked as earlier were run with a minimum output delay of +20 ps,
which charged 40 ps too little for hold at every output, and the engine's on
the RTL before its neighbour beta outputs were registered. Every other row was
measured on the release RTL with the current constraints, one layout at a time
with `PNR_CORES=8` on this eight-core machine while tests ran beside it. Each
of those units and both blocks pass every criterion. In the recursion unit and
both blocks the worst path at WC runs between registers, and in the other units
it starts or ends at a port, whose budget of 40 % of the cycle outside the unit
is pessimistic for a path between two units. The recursion unit registers
every port, and the blocks route below M6. The input stage passed every
criterion with the current constraints in the plain `make pnr` run that then
failed on the engine (make runs it before the engine and stops at the first
failure), but that run kept no figures, so its row gives the earlier
unfinished layout.

The whole engine at its defaults has been laid out hierarchically four times.
The first two ran on the RTL before its neighbour beta outputs were registered,
with the earlier constraints. The first stopped in clock tree synthesis, where
detailed placement could not legalize the input and hold buffers near the
blocks, and the clock pin then moved to the middle of the top edge and the
bottom margin widened. The second reached global routing with every
register-to-register path met and failed setup only on output ports, worst
-293.0 ps on `nbr_beta_o`, so the boundary store now sends `nbr_beta_o`,
`nbr_beta_valid_o` and `nbr_beta_sel_o` from flops loaded a cycle earlier from
the same sources. On that RTL and with the current constraints the third
attempt met setup and hold after global routing (+11.1 ps, +21.9 ps) but was
not routed here, because its detailed routing grew past the machine's 23 GB on
eight threads. The fourth ran in a plain `make pnr` from a clean checkout of the
same RTL on an eight-core machine with 24 GB (`PNR_CORES=4`). It routed every
net with no DRC violation, held hold (+67.8 ps at WC, +26.2 ps at BC) and met
setup at BC, but missed setup at WC by 63.0 ps (TNS -2,887.6 ps), with
the worst path between registers, the backward block's outputs counted as
registers, at +3.0 ps. That run kept no path report.

The same RTL was taken here again up to global routing to read its paths (WC,
global routing parasitics, after the flow's repair). The register clock tree is
seven buffers deep, so its insertion delay is 390 to 490 ps at WC and about
250 ps at BC, while the RAM macros are clocked at about 200 ps. Because the
SDC credits an input with only 40 ps for hold, every input that reaches a flop
carries a chain of hold buffers of about the BC insertion delay, which costs
about 700 ps at WC, and repair puts a second chain at a flop that a shorter
input path also reaches. These inputs were left with +12.7 ps (`engine_idx_i` to
the control's done flop through the inactive-engine compare) and +16 to +31 ps
(`nbr_beta_valid_i` and `nbr_beta_sel_i` to the 512 enables of the received
beta registers). The outputs lose the insertion delay instead, and were left
with +14.0 ps (`chan_rd_en_o` and `addr_req_o`) and +87 to +167 ps (the read
and write request FIFO outputs `rd_req_addr_o`, `rd_req_tag_o` and
`wr_req_addr_o`, through the read pointer's multiplexer). The path from the
backward block's `cap_o` through the boundary store into the registered
`nbr_beta_o` was left with +11.1 ps. Wider sink clusters in clock tree
synthesis (30 to 60 sinks, 50 to 100 um) made the insertion delay larger,
not smaller, in trial runs from the placed design.

The control now drives `chan_rd_en_o` and `addr_req_o` from two flops and one
AND gate: the fill gate and the window buffer's issue ready are each loaded
with their next cycle's value, and twin assertions check both against the
functions they replace in every cycle. A layout of the engine with that change
was started but had not reached detailed routing when these figures were
written, so the engine has no layout on the current RTL.

`make gate` synthesizes the `layout` top once and simulates its netlist in
Icarus with the ASAP7 cell models and the project's macro models, in four runs
that start from X with no initial values in the netlist. The first checks that
`s_axis_tready_o`, `m_axis_tvalid_o`, `pready_o`, `pslverr_o` and `irq_o` are
known from the first cycle of reset through a whole K = 40 job (soft output,
cap 1) up to its first output beat, and that this beat's TLAST, TID and TUSER
are known and TID is the job's tag. Its macro words stay X. The other three
runs decode the same job bit-exact against the model, each under its own
power-up draw (`power-up 1` to `power-up 3`), whose seed is derived from its
name and the test seed (`SEED`) and printed in the log. The macro models are
compiled with `ATD_MACRO_RANDOM_INIT` and given the seed as `+atd_macro_seed`,
so every word starts random, each instance from the seed mixed with a hash of
its path. Each of these runs checks the same outputs through reset and a table
load, then gives every flop without reset that is still X a random value from
the same seed, as silicon has at power-up. The random values are needed because
X in unwritten state passes through gates whose RTL ignores it (the engine's
branch sum in the first half, which the RTL sets to zero, and its forward
metric load), so the netlist would show X where the hardware result is defined.
Every macro word read before it is written is logged. All four runs pass on the
netlist of the current RTL (246,491 cells, 26 macros, 38 min 44 s beside two
layouts and a test run); the counts below were taken on the release RTL before
the fill gate change (246,440 cells). In each draw 24,423 of
the 24,900 flops without reset are still X after the table load, no macro word
is X, and 40 words of the window buffers' response arrays are read before any
write. These reads fall in the job's first half, in which the response arrays
are not written and the RTL discards their data. The whole target took 27 min
18 s here (17.7 CPU-minutes) at a peak of 2.7 GB while a layout and a test run
shared the machine.

## Release 1.0

Release 1.0 has every feature above, and no data corruption or hang is known.
The VERSION register at 0x074 reads 0x00010000 (major 1, minor 0), and the ID
register reads 0x41544443. The release is not signed off, because `make pnr`
does not pass: the whole engine misses setup at WC after routing, and two
units of the LDPC decoder, which `make pnr` now also lays out, stop in clock
tree synthesis (see Layout, LDPC decoder and the known issues). The figures below are measured on the release
RTL unless the row says otherwise.

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Throughput, 16,384-bit blocks, 8 engines, 6 iterations, random permutation | at least 230 Mb/s | 242.4 Mb/s (36,022 cycles a block, counted from the first input beat of the second of six back-to-back jobs to the last output beat); 292.6 Mb/s between consecutive packets | `make throughput` |
| Accuracy, log-MAP, 1,024-bit blocks, BER 1e-4 | within 0.25 dB of floating point | 0.923 dB against 0.883 dB, a gap of 0.039 dB | `make accuracy` |
| D2 network efficiency, 8 engines, random permutation, K = 16,384 | at least 60 % for the throughput target | 0.889 and 0.905 (reads), 0.901 and 0.912 (writes) on two tables | `test_atd_xmem` in `make test` |
| Completion bound | every job within the stated bound | held in every job of the bound test | `test_top_bound` in `make test` |
| Clock, slow corner, before placement, full size | 533 MHz (1,875 ps) | worst setup slack +325.5 ps, TNS 0 (worst path from `paddr_i` into the register file's lock counters), on the RTL before `irq_o`, the engine's neighbour beta outputs and its fill gate were registered | `make synth` |
| Cells at full size, before placement | none stated | 803,174 cells, among them 91,403 flops and 228 macros, on the same RTL | `make synth` |
| Clock after layout, every unit laid out | 1,875 ps at WC and BC, setup and hold | met by `atd_ilv`, `atd_xmem`, `atd_iter_ctrl`, `atd_regs` and `atd_out_stage` (worst setup +81.7 ps at WC in `atd_regs`, worst hold +25.4 ps at BC in `atd_xmem`), by the recursion unit `atd_acs` at the engine's defaults (+204.8 ps at WC) and by both hardened recursion blocks (`atd_acs_fwd` +271.1 ps, `atd_acs_bwd` +261.6 ps at WC). The whole engine around these blocks was routed with no violation and missed setup at WC by 63.0 ps (TNS -2,887.6 ps) on the RTL before its fill gate was registered, and has no layout on the current RTL. The input stage passed in the same `make pnr` run, whose figures were not kept | `make pnr-unit-<module>`, `make pnr-engine-atd_acs`, `make pnr-hier` |
| Routed area | none stated | 967.7 µm² (`atd_ilv`), 1,846.8 µm² (`atd_xmem`), 1,770.6 µm² (`atd_iter_ctrl`), 4,129.2 µm² (`atd_regs`), 2,045.2 µm² (`atd_out_stage`) and 1,590.8 µm² (`atd_acs`). The whole design has not been laid out | `make pnr-unit-<module>`, `make pnr-engine-atd_acs` |
| Gate-level netlist of the reduced top | control outputs known from X, one job bit-exact | control outputs known through reset and a whole job, the job bit-exact under three power-up draws of the flops left unknown and of the macro words (246,491 cells with the registered fill gate, 26 macros) | `make gate` |
| RTL coverage over all tests | 90 % of lines and branches | 100 % of lines (2,550) and branches (917) after exclusions, all 32 cover points hit | `make coverage` |
| Mutants | 30 faults, at most two waived | 27 killed, 1 proved equivalent (M12), 2 waived (M08, M35). M09 and M11 left the table with their lines, and M34 and M35 were drawn in their places | `make mutants` |
| Formal proofs | ordering, nothing lost or duplicated, progress within a bound | 25 tasks proved, one of them bounded (write network at four engines, depth 6, beside its unbounded proof), and one bounded search that shows the read offer bound of 4 cycles is reached at two engines. Both networks are proved at two, four and eight engines, their count checks at two and four | `make formal` |

Every unit alone at the parameters of the full-size build, at the slow corner
before placement. The engine row is one of the eight engines.

| Unit | Module | Cells | Flops | Macros | Worst setup slack | Target that measured it |
|---|---|---|---|---|---|---|
| Engine, before its fill gate was registered | `atd_siso` | 83,953 | 8,450 | 16 | +165.6 ps | `make synth SYNTH_DESIGN=atd_siso` |
| Recursion unit of the engine | `atd_acs` | 11,304 | 606 | 0 | +504.1 ps | `make synth SYNTH_DESIGN=atd_acs` |
| Extrinsic memories and networks | `atd_xmem` | 87,106 | 16,231 | 16 | +556.5 ps | `make synth SYNTH_DESIGN=atd_xmem` |
| Input stage | `atd_in_stage` | 46,011 | 5,772 | 16 | +164.8 ps | `make synth SYNTH_DESIGN=atd_in_stage` |
| Interleaver | `atd_ilv` | 4,864 | 835 | 20 | +461.3 ps | `make synth SYNTH_DESIGN=atd_ilv` |
| Iteration controller | `atd_iter_ctrl` | 10,428 | 1,561 | 0 | +267.2 ps | `make synth SYNTH_DESIGN=atd_iter_ctrl` |
| Output stage | `atd_out_stage` | 10,768 | 853 | 48 | +282.4 ps | `make synth SYNTH_DESIGN=atd_out_stage` |
| Registers and queues | `atd_regs` | 24,480 | 4,725 | 0 | +424.0 ps | `make synth SYNTH_DESIGN=atd_regs` |

The worst unit paths run from an input port to an output port, with 40 % of
the cycle outside the unit at each end, so they are pessimistic for paths
between two units. The engine's worst path runs from its engine index input to
its segment base register, and its worst register-to-register path, at
+549.3 ps, is in the add-compare-select step of its acquisition recursion
unit. The recursion unit registers its ports, so its
worst path is that loop.

## Known issues

- The release is not signed off, because `make pnr` does not pass. Every unit
  of `PNR_UNITS`, the engine's recursion unit and both hardened recursion
  blocks pass with the current constraints (the input stage without kept
  figures, see Layout). The whole engine (`make pnr-hier`) was routed once, on
  the RTL before its fill gate was registered, with no DRC violation and hold
  met, and missed setup at WC by 63.0 ps (TNS -2,887.6 ps). Its input paths
  into flops, its output paths and the path from the backward block into
  `nbr_beta_o` are all tight behind the register clock tree's insertion delay
  (see Layout). Only `chan_rd_en_o` and `addr_req_o` have been changed since,
  and the engine has not been laid out again. The whole reduced top
  (246,440 cells with 26 macros at `ATD_CONFIG=layout`) is larger than the
  60,000 cells that take 18 GB here, so it has not been laid out whole.
- `make pnr` also runs `make pnr-ldpc`, whose units `atd_ldpc_app` and
  `atd_ldpc_lpu_write` stop in clock tree synthesis (see the LDPC decoder's
  known issues).
- The gate-level bit-exact job is checked under three seeded power-up draws of
  the flops without reset and of the macro words. This is a sample, not a
  proof that no result depends on power-up state. The run that stays at X
  checks the control outputs only up to the first output beat, and could fail
  through X pessimism without a hardware fault.
- The network proofs run at two, four and eight engines with request and
  response queues of the shipped depths and banks of 4 words. The count checks
  (commits never exceed accepted writes, a response only with a read
  outstanding, idle means none in flight) are proved at two and four engines
  only, and the eight-engine tasks were not run against deliberate faults. The
  latency bounds (reads 21, 39 and 75 cycles, writes 11, 21 and 41 at two, four
  and eight engines) are proved but not shown to be reached, and the read offer
  bound is shown reached at two engines only. The extra cycle that one-entry
  response queues would add is checked by a bounded search only. The eight-engine
  read tasks took about 6 minutes each here.
- Mutant M08 (an interleaver load flag) is waived as equivalent by reasoning,
  because eqy could not prove it.
- Near the hand-over from loaded to decoding and near the end of a half, the
  ports cannot tell which case an abort met, so the abort record may enter at
  t+3 or t+8, or at t+4 or t+8. The testbench keeps every reading the
  specification allows there.
- The abort tests check cycles only in their directed cases. The random aborts
  check the beats each job took, the records, packets and stray counts, but not
  when a record arrived, and they check the halves of a decoding abort only to
  be below the model's count. The reservation of an aborted queued or loading
  job's tag is checked only as a PUSH refused after the record. The
  specification gives no cycle in which the input stage takes the next job
  after a packet ends except after an abort, so `abort_without_effect` waits
  100 cycles before its abort.
- The directed test of an abort during the fill of an early-ended packet
  (`test_top_abort_fill`) runs at one and two engines, and times the fill to
  the cycle only where the writer never holds the input back (K a multiple of 8
  with at least 16 kept LLRs in every 8 steps).
- At two engines the CRC final-check cases at start and at the D2 barrier cannot
  occur and are skipped: both checks end within 103 cycles of the short job's
  start, and its D2 barrier comes at least 320 cycles after it. Four final-check
  cases still read the iteration controller (the pass at the start of half 4,
  the pass at the D2 barrier, the pass before the hand-over and the capped check
  after the hand-over while idle), because the interface specification gives no
  port event for the end of a D2 half or for the hand-over. Their port checks
  use a 46-cycle hand-over bound that the specification implies through the
  completion bound but does not state alone.
- The aim of `crc_final: delayed_check_passes_at_barrier` is calibrated from
  the block's timing and misses at seed 2 with eight engines (the pass falls
  at the start of half 4). CI runs seed 1, where it hits. At K = 1,024 the
  aborted final-check case has a margin of 6 to 7 cycles in its port check.
- The macro models return X after a cycle without a read, and Verilator turns
  each X into a random value that is fixed per assignment for the run, so a
  reader that took an unread word whose random value happened to be harmless
  would pass. The top-level macro runs (`test_top_macros`) use seed 1 only,
  and the engine's macro run in `make test` covers one parameter set
  (1, 16, 5, 2,048); the others, among them the 64-word macros of W = 48 and
  64, run with `ATD_SISO_MACROS=all`.
- The RAM wrappers have no reset, so their read hold and row select flops in
  the macro build start at random values. They steer only read data, which no
  reader takes before its own read. The recursion unit's copies of the trellis
  selects and the max-log flag have no reset either. They are loaded every
  cycle and settle before the first step of a half (`StepOnSettledConfig`).
- The random regression converges between 15 and 71 % of its good jobs per
  seed (12 of 22 at seed 1), and its aborts are aimed only where the outcome
  can be predicted from the ports. `make regress` passed on seeds 1 to 45 and
  100 to 102 at 10 epochs and on seeds 61 to 63 at 60 epochs, but it runs
  pytest without `-s`, so a passing seed's log has no shares, and it runs every
  seed in one folder. Its 60-epoch runs reset once, and seed 63 decoded only 3
  jobs after its reset.
- The bench library's STRAY_COUNT check allows for jobs that the block has
  already ended only at the random test's check point. Another test that reads
  STRAY_COUNT while jobs decode could fail the same way without a design fault.
- `test_top_reset`, `test_top_backpressure`, `test_top_errors` and
  `test_top_queues` run at one engine unless `ATD_SWEEP=1`. They passed on
  seeds 2 to 6 at one engine, and `test_top_abort` on seeds 1 to 6 at one, two
  and eight engines.

## LDPC decoder

The repository also holds a layered LDPC decoder, `atd_ldpc_top`, a companion
block that is usable alone. It decodes quasi-cyclic LDPC codes whose base
matrix, shifts and lifting size the host loads at run time into one of four
profiles, with a layered normalized or offset min-sum schedule that processes
one circulant a cycle across `LANES` check lanes. It has its own register file,
streams and interrupt, and shares only the RAM wrappers, the FIFO, the reset
synchronizer and the assertion macros with the turbo decoder.

```
 APB4 ──► atd_ldpc_regs ──jobs──► atd_ldpc_in ──loaded──► atd_ldpc_ctrl ──done──► atd_ldpc_out ──► AXI4-Stream out
            │      ▲                 ▲     │                │ entries │ issue        │    │
   commands ▼      │ records  AXI4-Stream  │ words          │         ▼              │    │ records
       atd_ldpc_prof ◄─────────────────────┼────────────────┘    atd_ldpc_lpu        │    └──► atd_ldpc_regs
                                           ▼                          │ reads, writes │ drain
                                    atd_ldpc_app (two APP buffers) ◄──┴───────────────┘
```

### Features

- Profiles of lifting size 2 to `LANES`, up to 72 column blocks, 48 layers, 512
  circulants and row degrees of 2 to 24, loaded over APB and checked by a
  validation of 11 rules that reports the first rule that failed. A profile is
  locked from the push of a job that names it to the job's status record.
- Normalized min-sum (factor a/8, a = 4 to 8) or offset min-sum (b = 0 to 7)
  chosen per job, with saturating APP and Q values of L + 2 bits.
- An exact early stop (every check passed and no APP sign changed in an
  iteration), an iteration cap of 1 to 63, and a count of the checks that
  failed in the last iteration.
- The turbo decoder's input framing by tag, with rescale and saturation,
  punctured leading column blocks, filler bits, trailing erasures and counts of
  saturated and erased inputs.
- Two APP buffers, so loading, decoding and draining of consecutive jobs
  overlap. Hard decisions of the information bits or the whole codeword, with
  optional soft output.
- 16-entry descriptor and completion queues, a level interrupt, abort by tag at
  every stage.
- `LANES` of 32, 64, 96 or 128 (default 96) and `LLR_WIDTH` of 5 to 8 (default
  8).

The interface is specified in [doc/ldpc/interface.rst](doc/ldpc/interface.rst),
the structure in [doc/ldpc/architecture.rst](doc/ldpc/architecture.rst), the
tests in [doc/ldpc/test_plan.rst](doc/ldpc/test_plan.rst), and the review of
the plan in the LDPC section of [doc/design_review.rst](doc/design_review.rst).
Software uses [sw/atd_ldpc_regs.h](sw/atd_ldpc_regs.h). The RTL is in
`rtl/ldpc/` with the file list `rtl/atd_ldpc.f`, the model in
`dv/model/atd_ldpc_model/`, the tests in `dv/tests/ldpc/`, and the reference
code with its generator in `dv/tests/cases/`.

The shipped builds, linted, elaborated and tested with the turbo decoder's in
`make lint elab test`, are (`LANES`, L) = (96, 8), (32, 5), (64, 6) and
(128, 7). The top-level tests run on the first three and the layer
processor's testbench on (32, 5), (96, 8) and (128, 6).

### Results

The VERSION register reads 0x00000001 (0.1): the block is not released.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Throughput, reference code (Z = 96, K = 1,152, 76 circulants), `LANES` = 96, 10 iterations, stopping off, back-to-back jobs | at least 300 Mb/s | 399.8 Mb/s, 1,536 cycles a job at the ports, 1,530 of them decoding. A layer waits 5.08 cycles on the scoreboard and 1.34 for the drain at the end of an iteration on average, and never for a full Q FIFO or finalize queue | `make throughput-ldpc` |
| Accuracy, reference code, L = 8, 10 iterations, stopping off, BPSK over AWGN, BER 1e-4 | within 0.3 dB of floating-point layered sum-product | 1.904 dB against 1.831 dB, a gap of 0.074 dB, with normalized min-sum at a = 7 and a channel LSB of 1/4. Floating-point layered min-sum needs 2.321 dB, 0.417 dB more than the bit-true decoder | `make accuracy-ldpc` |
| Bit-exactness | every job | every job of every top-level test matches the model, packets and status records | `make test` |
| Completion bound | every job within the stated bound | every job of the bound tests, which include the worst hazard profile, both profiles of finding L2 and a sink that stalls about half the cycles. Worst 9,343 of 11,017 cycles, 188 of them stalled by the sink, on the hazard profile at (96, 8) | `test_ldpc_bound` in `make test` |
| Coverage of the LDPC RTL over its tests | 90 % of lines and branches, the test plan's cover points | 99.3 % of the lines (1,648 of 1,659) and 98.6 % of the branches (716 of 726) of `rtl/ldpc/` after 8 exclusions, and every one of its 53 cover points hit | `make coverage` |
| Formal proofs at small sizes | the scoreboard, every entry written once an iteration, no write after an aborted job's buffer is freed, the rotator | all four proved by k-induction, unbounded, each with its concurrent twin in the RTL, 2.6 CPU-minutes | `make formal` |
| Mutants | 30 faults, at most two waived | 27 killed, N23 proved equivalent by eqy, N11 and N25 waived as equivalent. N26 did not build and N03 lost its line, and N31 and N32 were drawn in their place | `make mutants` |
| Clock, slow corner, before placement, full size (`LANES` = 96, L = 8) | 533 MHz (1,875 ps) | worst setup slack +349.0 ps, TNS 0, on the RTL before three units registered their port paths | `make synth-ldpc` |
| Cells at full size, before placement | none stated | 277,972 cells (38,859 flops) and 104 macros, on the same RTL | `make synth-ldpc` |
| Gate-level netlist of the layout build (`LANES` = 32, L = 5) | control outputs known from X, one job bit-exact | control outputs known through reset and a profile load, one job of 56 LLRs bit-exact, from X with no power-up values (102,995 cells, 40 macros) | `make gate-ldpc` |
| Layout, unit by unit at (32, 5) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | met by seven of the nine units (worst setup +15.0 ps at WC in `atd_ldpc_regs`, worst hold +20.7 ps at BC in `atd_ldpc_lpu_read`). `atd_ldpc_app` and `atd_ldpc_lpu_write` stop in clock tree synthesis | `make pnr-ldpc-unit-<module>` |

### Synthesis

`make synth-ldpc`, the same as `make synth ATD_CONFIG=ldpc`, synthesizes
`atd_ldpc_top` at its full size (`LANES` = 96, L = 8) from `rtl/atd_ldpc.f`
into `build/synth-ldpc` with the turbo decoder's constraints, which apply to
every port of either top. `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=<module>`
synthesizes one unit alone at the full size, and `ATD_CONFIG=ldpc-layout`
selects the layout build (`LANES` = 32, L = 5).

The one-read-one-write wrapper builds every LDPC memory above 4,096 bits from
fakeregfile macros.

| Memory | Words x bits | Macros |
|---|---|---|
| APP buffers, two | 72 x 960 | 15 `fakeregfile_128x64` each |
| Check memory | 48 x 2,112 | 33 `fakeregfile_64x64` |
| Sign memory | 512 x 96 | 8 `fakeregfile_128x64` |
| Q FIFO | 64 x 1,056 | 17 `fakeregfile_64x64` |
| Profiles, four | 512 x 16 | 4 `fakeregfile_128x64` each |

The Q FIFO's entry fields (64 x 19 bits) and the layer processor's finalize
queue (2 x 2,117 bits) are kept in flops. The finalize queue is a packed array,
so synthesis infers no memory for it.

Each of the worst paths at full size has three stages, one of which takes
about 1,075 ps: a gate of the smallest size drives the read address, write
address or an enable of all 33 check-memory macros. Synthesis does not see the
macro pin loads, and placement buffers these nets. The deepest path without
such a stage runs from the input stage's beat FIFO through the packer into its
free-space count (26 stages, +620.3 ps, measured on an earlier RTL). The run
took 1 h 02 min of wall time at a peak of 1.6 GB in one Yosys process, while
other jobs kept the load between 20 and 50. The layout build has 102,995 cells
(16,546 flops) and 40 macros, with a worst slack of +524.9 ps, so it is above
the 50,000 cells that a whole layout here allows.

Every unit alone at the full size:

| Unit | Module | Cells | Flops | Macros | Worst setup slack | Worst register to register | Target that measured it |
|---|---|---|---|---|---|---|---|
| Input stage | `atd_ldpc_in` | 18,495 | 2,477 | 0 | +544.3 ps | +544.5 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_in` |
| Profile store | `atd_ldpc_prof` | 3,183 | 464 | 16 | +624.0 ps | +1,351.2 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_prof` |
| APP memory | `atd_ldpc_app` | 17,776 | 1,930 | 30 | +436.3 ps | +988.3 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_app` |
| Decode controller | `atd_ldpc_ctrl` | 3,071 | 625 | 0 | +160.6 ps | +1,141.4 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_ctrl` |
| Layer processor | `atd_ldpc_lpu` | 202,294 | 26,969 | 58 | -235.1 ps | +484.2 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_lpu` |
| Rotator, one of the layer processor's two | `atd_ldpc_rotate` | 29,595 | 3,101 | 0 | +825.0 ps | +1,419.7 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_rotate` |
| Output stage | `atd_ldpc_out` | 22,881 | 3,996 | 0 | +674.6 ps | +999.7 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_out` |
| Registers and queues, before its tags went out from flops | `atd_ldpc_regs` | 25,269 | 4,198 | 0 | -43.7 ps | +956.7 ps | `make synth ATD_CONFIG=ldpc SYNTH_DESIGN=atd_ldpc_regs` on the earlier RTL |

A unit's ports carry 40 % of the cycle outside the unit at each end. Three
units had combinational paths from an input port to an output port, which
failed that budget alone and met timing in the top: the input stage from
`abort_tag_i` to `load_start_o`, the register file from its tag query through
the descriptor queue to the input stage, and the finalize part of the layer
processor from `scale_i` to `record_o`. The input stage now registers its
buffer claim, the descriptor queue sends its tags and valid bits from flops to
the input stage, which matches them itself, and the finalize part scales the
minima a cycle early into flops. No port of the top changed cycle for cycle.
The layer processor's remaining negative slack at full size is the check
memory's unbuffered fan-out described above, from its `issue_i` port. The rows
of the input stage and the layer processor come from the current RTL, the
others from the RTL before these changes, whose units they did not touch
except the register file.

### Layout and gate level

The layout build (`LANES` = 32, L = 5, `ATD_CONFIG=ldpc-layout`) has about
103,000 cells, twice what a whole layout here can take, so it is laid out unit
by unit with the turbo decoder's configuration and SDC (clock 1,875 ps,
separate minimum and maximum delays on every port, checked by
`syn/pnr_report.tcl`). `make pnr-ldpc-unit-<module>` lays out one unit alone at
the layout build's sizes, and `make pnr-ldpc` lays out every unit of
`PNR_LDPC_UNITS` in turn and then runs `make gate-ldpc`. The layer processor
alone has 50,641 cells, at that limit, so its read, finalize and write parts
are laid out in its place. Its check memory (8 `fakeregfile_64x64`) and the
few cells around the three parts are in no unit layout.

Each unit at the layout build's sizes, at the slow corner before placement, from
the flow's synthesis step of its target:

| Unit | Module | Cells | Flops | Macros | Worst setup slack | Target |
|---|---|---|---|---|---|---|
| Decode controller | `atd_ldpc_ctrl` | 3,071 | 625 | 0 | +160.6 ps | `make pnr-ldpc-unit-atd_ldpc_ctrl` |
| Profile store | `atd_ldpc_prof` | 3,194 | 464 | 16 | +627.2 ps | `make pnr-ldpc-unit-atd_ldpc_prof` |
| APP memory | `atd_ldpc_app` | 4,261 | 458 | 8 | +768.8 ps | `make pnr-ldpc-unit-atd_ldpc_app` |
| Output stage | `atd_ldpc_out` | 11,999 | 2,253 | 0 | +674.8 ps | `make pnr-ldpc-unit-atd_ldpc_out` |
| Input stage | `atd_ldpc_in` | 12,502 | 1,517 | 0 | +478.9 ps | `make pnr-ldpc-unit-atd_ldpc_in` |
| Layer processor, finalize part | `atd_ldpc_lpu_final` | 14,524 | 1,396 | 0 | +241.1 ps | `make pnr-ldpc-unit-atd_ldpc_lpu_final` |
| Layer processor, read part | `atd_ldpc_lpu_read` | 14,784 | 2,337 | 4 | +282.2 ps | `make pnr-ldpc-unit-atd_ldpc_lpu_read` |
| Layer processor, write part | `atd_ldpc_lpu_write` | 23,584 | 3,345 | 4 | +335.2 ps | `make pnr-ldpc-unit-atd_ldpc_lpu_write` |
| Registers and queues | `atd_ldpc_regs` | 24,765 | 4,198 | 0 | +85.3 ps | `make pnr-ldpc-unit-atd_ldpc_regs` |

Each unit laid out, one at a time with `PNR_CORES=4` beside other layouts on
this eight-core machine. The wall time is the sum of the flow's steps.

| Unit | Cells | Area | Routed nets, DRC | Setup WNS, WC and BC | Worst hold, WC and BC | Wall time, peak memory |
|---|---|---|---|---|---|---|
| `atd_ldpc_ctrl` | 5,085 | 584.9 µm² | 4,933, 0 | +79.4 ps, +237.1 ps | +26.2 ps, +26.2 ps | 10 min, 2.5 GB |
| `atd_ldpc_prof` | 7,881 | 5,169.2 µm² | 7,078, 0 | +220.6 ps, +562.7 ps | +68.1 ps, +30.4 ps | 17 min, 4.7 GB |
| `atd_ldpc_out` | 17,062 | 2,085.9 µm² | 16,583, 0 | +241.9 ps, +667.8 ps | +60.3 ps, +24.6 ps | 33 min, 5.6 GB |
| `atd_ldpc_in` | 16,232 | 1,872.1 µm² | 15,859, 0 | +271.6 ps, +786.3 ps | +64.3 ps, +29.2 ps | 26 min, 4.9 GB |
| `atd_ldpc_lpu_final` | 19,225 | 2,201.2 µm² | 19,002, 0 | +152.2 ps, +273.2 ps | +70.0 ps, +33.3 ps | 40 min, 5.6 GB |
| `atd_ldpc_lpu_read` | 25,101 | 3,939.2 µm² | 24,876, 0 | +33.2 ps, +219.5 ps | +60.2 ps, +20.7 ps | 43 min, 7.1 GB |
| `atd_ldpc_regs` | 28,532 | 3,837.8 µm² | 27,545, 0 | +15.0 ps, +209.8 ps | +83.1 ps, +35.5 ps | 100 min, 9.1 GB |
| `atd_ldpc_app` | not reached | | | | | stopped in clock tree synthesis after 3,195 hold buffers, at the limit of half the instances |
| `atd_ldpc_lpu_write` | not reached | | | | | stopped in clock tree synthesis at 40 % utilization, where detailed placement could not legalize 11,963 hold buffers. A trial at 25 % stopped in clock tree synthesis at the limit of half the instances as hold buffers, so the unit keeps the common 40 % |

Each passing unit passes every criterion. `atd_ldpc_regs` was laid out on the
RTL in which a register file's input-to-output paths (from the profile store's
lock and state to its write strobes and `pslverr_o`) had synthesis slacks from
+85.3 ps, and met timing after routing with +15.0 ps.

`make gate-ldpc` synthesizes the top of the layout build and simulates its
netlist in Icarus with the ASAP7 cell models and the project's macro models, in
one run that starts from X. The netlist has no initial values, every macro word
starts at X, and no flop is given a value. The run checks that
`s_axis_tready_o`, `m_axis_tvalid_o`, `pready_o`, `pslverr_o` and `irq_o` are
known at every falling edge from the first cycle of reset on. It then loads and
validates one profile over APB (Z = 8, 7 column blocks, 3 layers, 13
circulants) and decodes one job of 56 LLRs at Eb/N0 = 1.5 dB (normalized
min-sum, cap 6, early stop, soft output), whose packet and status record the
testbench compares with the model. The job reached its cap after 6 iterations
with one failed check, bit-exact. 11,978 of the 12,621 flops without reset were
still X after the profile load, and no X from unwritten state reached the
packet or the record. The target took 11 min 39 s, 8 min 12 s of it
synthesis, at a peak of 1.2 GB, on the RTL of an earlier commit (edb26e9).

### Known issues

- The block is not released: the VERSION register reads 0.1. Two of its unit
  layouts fail in clock tree synthesis (see Layout and gate level), so
  `make pnr-ldpc` and with it `make pnr` fail. `atd_ldpc_app`, with 8 macros in
  4,261 cells, needs more hold buffers than half its instances, for a reason
  not yet read from its paths. `atd_ldpc_lpu_write` could not legalize 11,963
  hold buffers at 40 % utilization, and at 25 % it reached the limit of hold
  buffers instead (12,701 inserted). The layer processor's check memory and
  lane mask are in no unit layout, because the processor is laid out as its
  three parts.
- The formal proofs of the controller use a free layer processor with delays
  of at most two cycles per event and profiles of 2 to 6 entries on 4 columns,
  so they never reach the 64-entry in-flight limit or columns from 4 up. The
  retire bound of 24 cycles holds only at that size. The layer processor is
  proved with at most 8 entries in flight. No single proof connects the
  controller and the layer processor.
- The completion bound is checked for every job whose window saw no abort of
  another job, as the specification's bound assumes.
- The abort tests accept either outcome where an abort meets a job as it moves
  from one state to the next, as the specification allows, and check the
  iterations of an aborted decoding job only to grow with a later abort.
- Verilator does not count an `if` arm whose body ends in `return`, so the
  saturation arms of the read and write sides, the offset arm of the scaling
  and a few rule arms of the profile validation show as uncovered though the
  tests reach them (`test_ldpc_races: app_and_q_saturation`,
  `test_ldpc_corners`). They are not excluded.
- The layer processor's Q FIFO never filled in any run, so it has no cover
  point. It is full only in the controller's own testbench.
- Mutants N11 and N25 are waived as equivalent by reasoning. N11 was proved by
  eqy once, at `LANES` = 96 in 13 minutes, which is too long for CI, and eqy
  cannot prove N25 on the descriptor queue alone. N24 is killed by the
  assertion `AbortOfLockedJob`, written after it survived every test, which
  states that a queue abort removes only jobs that locked their profile.
- The rules that the ports cannot date to the cycle (a PUSH in the same cycle
  as a completion with its tag, a validation verdict or the end of a tag
  reservation, and an IRQ_STATUS write in the same cycle as a new cause) and the
  saturation of STRAY_COUNT and the completion count are not tested.
