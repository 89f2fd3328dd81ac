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
| `make ci` | the test command: lint, elab, one test run on coverage builds, formal and the mutant rows |
| `make lint` | Verilator `-Wall` and slang on every build in the list |
| `make elab` | Yosys reads the design and checks for latches, loops and undriven nets |
| `make test` | model checks, the fold unit testbench and the top-level cocotb tests |
| `make targets` | the full accuracy and GMI measurement on the RTL, AWGN and Rayleigh fading (`TARGETS_FILTER=fading` runs the fading cases only), and the long iterative-loop runs |
| `make error-study` | the accuracy and GMI study on the bit-exact model, AWGN and Rayleigh fading (`STUDY_CHANNELS=fading` runs one channel) |
| `make synth` | ASAP7 synthesis and slow-corner timing at 533 MHz, with area by unit and the worst paths (`SYN_TOP=iol_fold` times one unit alone) |
| `make gates` | synthesis of the `l1-q6-t16-w4` build and the gate-level tests on its netlist in Icarus, outside CI |
| `make gates-rtl` | the same gate-level tests on the elaborated RTL |
| `make pnr` | OpenROAD layout of the blocks in `PNR_BLOCKS` at the WC and BC corners, outside `make ci` |
| `make coverage` | line, branch and cover-point coverage of the RTL |
| `make test-coverage` | `make test` and `make coverage` from one run on coverage builds, as in `make ci` |
| `make builds` | the top-level regression on every build of the range set |
| `make formal` | SymbiYosys proofs at small sizes |
| `make mutants` | planted one-line faults against their catching tests |

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, the
OpenROAD flow scripts for ASAP7, Python 3.11 with cocotb 2.1.0,
cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, pytest-xdist and NumPy. CI runs
`bash .ci/run`, which installs the Python packages and runs `make ci`.

The tests run in parallel, one simulation per core, and the mutant rows one
per core, each capped by memory. Set `TEST_JOBS`, `MUTANT_JOBS` or
`BUILD_JOBS` on the make command line to use fewer cores. `make ci` runs the
suite once on coverage builds, which carry the same assertions as the test
builds, and takes both the test verdict and the coverage report from that
run.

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
| The same accuracy and GMI figures on flat Rayleigh fading with a one-tap equalizer (w per symbol) | as above | 100% within 1 LSB, worst 0.87 LSB, no sign error, GMI loss at most 0.0044 bit (4096-QAM, 24.4 dB) on the RTL | `make targets TARGETS_FILTER=fading` |
| The fading figures on the bit-exact model | as above | 100% within 1 LSB, worst 0.910 LSB, GMI loss at most 0.0033 bit, max-log loss up to 0.171 bit | `make error-study STUDY_CHANNELS=fading` |
| Issue rate over 4,000-symbol frames, every mode, with and without priors, no backpressure | ceil(N/S)P cycles | one slot per cycle | `make test` |
| Single-pass latency, one-symbol frame | at most 28 cycles | 24 cycles (20 to 24 at smaller builds) | `make test` |
| Planted one-line faults (deliberate test bugs in copies of the RTL, `dv/mutants/table.csv`) | every row killed or waived | 30 of 30 killed | `make mutants` |
| Line and branch coverage of the RTL, with the exclusions in `dv/coverage/exclusions.txt` | 90% | 100% lines, 100% branches, all 33 cover points hit | `make coverage` |
| Gate-level run of the synthesized `l1-q6-t16-w4` netlist (432,952 cells) in Icarus, started from X | one top-level test passes, every control output known after reset | 16-QAM example, random frames and reset from X all pass, no unknown control output | `make gates` |

`make test` runs a reduced accuracy and GMI set (400 symbols per SNR point
and 2,000 per GMI point) so that CI stays short. The table above gives the
full set.

The iterative loop places the block in a BICM-ID receiver with the
testbench's LDPC decoder model and runs four passes per point, each scored
bit-exactly. The table gives the information-bit error rate after the
first and the last pass, from the design's LLRs and from the
double-precision loop on the same channel. A point passes when the
design's errors after the last pass lie between those of the
double-precision loop at 0.25 dB above and below, as `doc/test_plan.rst`
explains, and the set-partitioned loop must also converge. These figures
come from `make targets` (32 codewords of 2304 bits per point).

| Loop | Es/N0 | Design, first / last pass | Double precision, first / last pass | Window (double at +0.25 / -0.25 dB) | Result |
| --- | --- | --- | --- | --- | --- |
| 16-QAM Gray, rate 3/4 | 10.0 dB | 1.39e-2 / 1.35e-2 | 1.27e-2 / 1.29e-2 | 2.48e-3 / 3.24e-2 | pass |
| 16-QAM Gray, rate 3/4 | 10.25 dB | 2.06e-3 / 2.33e-3 | 2.89e-3 / 2.48e-3 | 3.62e-5 / 1.29e-2 | pass |
| 16-QAM Gray, rate 3/4 | 10.5 dB | 3.62e-5 / 3.62e-5 | 3.62e-5 / 3.62e-5 | 1.81e-5 / 2.48e-3 | pass |
| 8-PSK set partitioning, rate 1/2 | 6.0 dB | 1.32e-1 / 1.25e-2 | 1.31e-1 / 5.81e-3 | 0 / 6.93e-2 | pass |
| 8-PSK set partitioning, rate 1/2 | 6.5 dB | 7.51e-2 / 0 | 7.34e-2 / 0 | 0 / 0 | pass |
| 8-PSK set partitioning, rate 1/2 | 7.0 dB | 2.77e-3 / 0 | 2.90e-3 / 0 | 0 / 0 | pass |

### CI time

The requirements aim at half an hour for `make ci`. The times below come
from one `bash .ci/run` on a clean clone on an 8-core, 23 GB machine, run
with `TEST_JOBS=6 MUTANT_JOBS=4 BUILD_JOBS=3` (below the defaults that
`make ci` derives from the core count and memory) while a full-design
synthesis held about 9 GB and one core beside it.

| Stage | Time | Command |
| --- | --- | --- |
| lint, six builds side by side | 17 s | `bash .ci/run` |
| elab | 32 s | `bash .ci/run` |
| formal, 30 tasks, every one proved | 176 s | `bash .ci/run` |
| test and coverage, 181 tests on 6 workers | 557 s | `bash .ci/run` |
| mutants, 30 rows (all killed), 4 at a time | 546 s | `bash .ci/run` |
| whole run | 22.2 minutes | `bash .ci/run` |

A 2-core machine has not been measured. An earlier run of the same stages
used about 104 minutes of CPU time, which puts a 2-core run near 55
minutes, inside the 120-minute limit of CI.

## Known issues

- `make synth` has not yet produced a timing report for the full default
  design, so its cells, area, WNS and TNS at 533 MHz are not measured. A
  flat run does not fit this 24 GB machine with the area script: Yosys
  holds about 9 GB through technology mapping, and ABC's area script
  (`strash; dch; map`) grew to 13.9 GB on the flat netlist and was stopped
  by the out-of-memory killer after 67 minutes. The speed script maps in
  about 2.4 GB but ran for more than two hours before. `make synth` now
  keeps every module above 10,000 gate equivalents as its own module, so
  that ABC maps one at a time. One such run passed the Yosys front end in
  about 35 minutes at 9 GB, mapped `iol_axis` and `iol_fold` (the largest,
  6.7 GB in ABC), and then mapped the kept multipliers and slices at about
  nine modules a minute, so a whole run needs about two hours. It had not
  finished when these figures were written. Every unit synthesized alone
  at the default size meets 1876 ps at the slow corner before placement,
  with at least 381 ps of setup slack (`make synth SYN_TOP=iol_fold`,
  `iol_regs`, `iol_sched`, `iol_maxstar`, `iol_slice`, `iol_point_unit`).
  `iol_axis` and `iol_point` have not been synthesized alone at the default
  size, so the fan-out of the issue slot into the 128 level slices has not
  been timed at full size.
- `make pnr` has laid out only iol_sched and iol_maxstar at their default
  builds, and both pass at WC and BC. The iol_ingress layout (26,059
  synthesized cells) was stopped in detailed routing with 993 violations
  left after the second pass. iol_regs at `TableDepth` 16 (36,557 cells) is
  not laid out. iol_post (104,837 cells at the default build) must be
  reduced or split before it can be laid out. iol_axis, iol_point, iol_fold
  and the top are not laid out.
- Unit layouts time their ports against a virtual clock with one fixed
  75 ps latency, the fast-corner insertion delay of a small unit, used at
  both corners. The WC input hold checks are therefore pessimistic, so the
  flow adds hold buffers (465 in iol_sched). The real timing between units
  is only approximated until the top is laid out.
- The bound on every symbol's output (1406 cycles at the default build) is
  proved only with `m_axis_llr_tready` held high, continuous input and
  posterior frames. No bound is proved for iterative frames or under output
  backpressure.
- X propagation is checked only at gate level. `make gates` runs three
  short tests from X on the netlist of the `l1-q6-t16-w4` build, and no
  other build is simulated at gate level. Verilator is two-state, so the
  RTL suite does not see X.
- The gate-level run uses zero cell delays and no SDF, and `make gates`
  does not time its netlist, so it checks function and reset from X only.
- `make gates-rtl` runs the Yosys elaboration of the RTL rather than the
  source files, because Icarus 13 does not parse the package's named
  assignment patterns.
- The outcome of a SAT_COUNT write in a cycle that also counts saturated
  LLRs is not checked, because SAT_COUNT is timed to the post unit and not
  to a port.
- The loss caused by clipping z and w at the ports is not measured by any
  target, because the reference runs on the same clipped codes.
- The Gray 16-QAM loop (`tests/top_loop.py::loop_gray_16qam`) checks only
  the Es/N0 window against the double-precision loop. With Gray labels the
  errors do not fall reliably between passes, so convergence is checked on
  set-partitioned 8-PSK only.
- Mutant M019 matters only in builds where the fold never sees a
  multi-pass table, so its catching test runs the `l1-q6-t16-w4` build.
