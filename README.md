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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and
Python 3.11 with the packages in `dv/requirements.txt`. The test command is

```
make lint elab test
```

`.ci/run` installs the Python packages and runs that command.

## Measured results

## Known issues
