# Mutants

The rows of `table.csv` are deliberate test bugs. Each one is a single-line fault that is planted in a private copy of the RTL under `build/mutants/`, never in `rtl/` itself, and the copy is then run against the one test that the row names. A mutant is killed when that test fails, including a failure raised by the testbench's own cycle watchdog. A build error or a wall-clock time-out never counts as a kill.

## Table

| Column | Meaning |
| --- | --- |
| `id` | Row name, never reused |
| `unit` | Unit that owns the file |
| `file`, `line` | Mutated file and the line where the old text was last found |
| `class` | `control` or `datapath`, as the draw classified the line |
| `operator` | Fault operator that produced the new text |
| `old`, `new` | Line before and after the fault, without indentation |
| `test` | pytest node id that must catch the fault |
| `status` | `killed`, `survived`, `build-error`, `gone`, `timeout` or `test-error` from the last run |
| `disposition` | For a survivor, `equivalent: ...` or `waived: ...` with its reason |

The lines were drawn once with `shuf`, seeded with `iola-sdm`, by these commands:

```
scripts/mutants.py draw ingress --files rtl/iol_ingress.sv rtl/iol_prior_gearbox.sv rtl/iol_skid.sv --count 5 --control 3 --test ...
scripts/mutants.py draw sched --count 4 --control 2 --test ...
scripts/mutants.py draw axis --files rtl/iol_axis.sv rtl/iol_mult.sv rtl/iol_prior_sum.sv --count 4 --control 2 --test ...
scripts/mutants.py draw point --count 4 --control 0 --test ...
scripts/mutants.py draw fold --files rtl/iol_fold.sv rtl/iol_maxstar.sv --count 4 --control 2 --test ...
scripts/mutants.py draw post --files rtl/iol_post.sv rtl/iol_llr_fifo.sv rtl/iol_regarray.sv --count 5 --control 3 --test ...
scripts/mutants.py draw regs --files rtl/iol_regs.sv rtl/iol_table.sv --count 4 --control 3 --test ...
```

The point unit has no control lines, so the other units carry its share of the 15 control rows. Row M015 did not elaborate (slang rejects its out-of-range lane index) and was pruned, and M031 was drawn in its place by `scripts/mutants.py draw point --count 1 --control 0 --test ...`. The catching test of each row was then chosen by hand as the fastest test that exercises the line. Lines inside `ifndef SYNTHESIS` blocks, comments, declarations, parameter overrides of instances, elaboration checks and the generated level table are never drawn.

## Running

Run every row with `make mutants`, or the rows of some units with `make mutants UNITS="fold post"`. The script refuses rows that differ from the committed table, so you must commit new rows before any run. It first runs each catching test on an unchanged copy and stops if one fails, then runs up to three mutants at a time, each building with two jobs. `make mutants-ci` runs the units listed in `CI_MUTANT_UNITS` in the Makefile. A unit joins that list once every one of its rows is killed or has a disposition. A run of all 30 rows took about 13 minutes with three mutants at a time, and each top-level mutant spends most of its 60 to 95 seconds in the Verilator build.

## Rules

A row leaves the table only through `scripts/mutants.py prune`, which removes rows whose status is `build-error` or `gone`. Later draws only add rows. A survivor needs a new test that kills it or an equivalence proof, and at most two rows may be waived.
