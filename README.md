# Iola-SDM

Iola-SDM is an exact log-MAP soft demapper in synthesizable SystemVerilog.
It takes up to four equalized symbols (z, w) per cycle on AXI4-Stream,
optional prior LLRs on a second stream, and returns 32 posterior or
extrinsic LLRs per beat. It serves square QAM from QPSK to 4096-QAM on
per-axis level slices and loaded constellations of up to 256 points on
point units, with one clock near 533 MHz on ASAP7.

```
s_axis_sym ---+                        +--> iol_axis  (128 level slices) --+
              +--> iol_ingress --> iol_sched                               +--> iol_fold --> iol_post --> m_axis_llr
s_axis_prior -+        ^              |  +--> iol_point (64 point units) --+                    |
                       |              |            ^ table read port                           |
apb <------------> iol_regs <---------+------------+               credits <-------------------+
```

The specification is in `doc/`: `interface.rst` (ports, streams, registers,
reset), `numerics.rst` (fixed-point formats, the max* table and the error
study), `architecture.rst` (units, pipeline, latency, credits) and
`design_review.rst`. Software uses `sw/iol_regs.h`.

## Features

- Square QAM, 4 to 4096 points, at min(Lanes, 64/sqrt(M)) symbols per cycle.
- Loaded tables of 2 to 256 points in two banks, 64/M symbols per cycle
  capped at four, and two or four passes for 128 and 256 points.
- Priors per bit with a programmable LSB weight, posterior or extrinsic
  output, max* with an interpolated 8-segment correction or max-log, output
  LSB weight 1/8 to 2 with symmetric rounding and saturation.
- Eight mode profiles, bank swapping at frame boundaries (optionally tied to
  a profile index), sticky status with interrupt enables, and counters.
- Build parameters in one struct: `Lanes` 1 to 4, `MaxQamLog2` 6 to 12,
  `TableDepth` 16 to 256, `LlrWidth` 4 to 8.

## Use

| Command | What it does |
| --- | --- |
| `make setup` | installs the pinned Python packages |
| `make ci` | the test command: lint, elab, test, coverage and the mutant rows |
| `make lint` | Verilator `-Wall` and slang on every build in the list |
| `make elab` | Yosys reads the design and checks for latches, loops and undriven nets |
| `make test` | model checks, the fold unit testbench and the top-level cocotb tests |
| `make targets` | the full accuracy and GMI measurement on the RTL |
| `make error-study` | the accuracy and GMI study on the bit-exact model |
| `make synth` | ASAP7 synthesis and slow-corner timing at 533 MHz |
| `make pnr` | OpenROAD layout of the blocks in `PNR_BLOCKS` at the WC and BC corners, outside `make ci` |
| `make coverage` | line, branch and cover-point coverage of the RTL |
| `make builds` | the top-level regression on every build of the range set |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | planted one-line faults against their catching tests |

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, the
OpenROAD flow scripts for ASAP7, Python 3.11 with cocotb 2.1.0,
cocotbext-axi 0.1.28, cocotbext-apb 1.1.0 and NumPy. CI runs `bash .ci/run`,
which installs the Python packages and runs `make ci`.

## Measured results

The targets are the requirements' figures. Each result names the command
that measured it.

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Unsaturated LLRs within 1 LSB (8-bit, LSB 1/4, 0 to 45 dB, every square order, 8-PSK, 16-PSK, 64-point table) | at least 99.9% | 100% on the RTL | `make targets` |
| Worst unsaturated LLR error | at most 2 LSB | 0.89 LSB on the RTL | `make targets` |
| Saturated LLRs with the wrong sign | none | none | `make targets` |
| GMI loss at three Es/N0 points per order, 10,000 symbols each | at most 0.01 bit per symbol | at most 0.0055 bit on the RTL (4096-QAM, 22.1 dB) | `make targets` |
| The same figures on the bit-exact model, with the max-log loss (up to 0.206 bit for 4096-QAM at 22 dB) | as above | all met | `make error-study` |
| Issue rate over 4,000-symbol frames, every mode, with and without priors, no backpressure | ceil(N/S)P cycles | one slot per cycle | `make test` |
| Single-pass latency, one-symbol frame | at most 28 cycles | 24 cycles (20 to 24 at smaller builds) | `make test` |
| Planted one-line faults (deliberate test bugs in copies of the RTL, `dv/mutants/table.csv`) | every row killed or waived | 30 of 30 killed | `make mutants` |
| Line and branch coverage of the RTL, with the exclusions in `dv/coverage/exclusions.txt` | 90% | 100% lines, 100% branches, all 33 cover points hit | `make coverage` |

`make test` runs a reduced accuracy and GMI set (400 symbols per SNR point
and 2,000 per GMI point) so that CI stays short. The table above gives the
full set.

## Known issues

- `make synth` has not yet produced a timing report for the full default
  design. One flat run reached the end of ABC technology mapping (about
  2.7 million generic gates, 30 minutes of Yosys front end at 10.3 GB, then
  105 minutes of ABC) but was stopped before the netlist was written, so
  the 533 MHz slow-corner timing of the complete block is not measured and
  no path has been pipelined on the strength of it. A complete flat run
  needs about 2.5 hours and 13 GB on a quiet machine.
- `make pnr` (layout at both corners) and the gate-level check of the
  synthesized netlist in Icarus are not built yet.
- `make formal` (SymbiYosys proofs of ordering, credits, LLR count and
  bounded progress, described in `doc/formal.rst`) is not yet part of
  `make ci`. The ingress is proved at two lanes only, and no proof bounds
  the scheduler's wait for returned credits, so progress from input to
  output is only partly proved.
- X propagation is not checked in simulation. Verilator is two-state, so
  the RTL carries no `$isunknown` assertions, and the check of control
  outputs from X belongs to the gate-level run in Icarus, which is not built
  yet.
- Several cover points are hit by only one test on its fixed seed (a
  MATCH swap, a refused table write to a busy bank, a counter write racing
  an increment), and the two-beat push into the output FIFO is rare in the
  suite. `make coverage` fails if a cover point is lost.
- Mutant M019 matters only in builds where the fold never sees a
  multi-pass table, so its catching test runs the `l1-q6-t16-w4` build.
