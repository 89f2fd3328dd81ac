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

The point unit has no control lines, so the other units carry its share of the 15 control rows. Row M015 did not elaborate (slang rejects its out-of-range lane index) and was pruned, and M031 was drawn in its place by `scripts/mutants.py draw point --count 1 --control 0 --test ...`. The point unit's z and w selects later moved into their own module, `rtl/iol_point_unit.sv`, so the lines of M016 and M017 were gone and both rows were pruned, and M032 and M033 were drawn in their place by `scripts/mutants.py draw point --files rtl/iol_point_unit.sv --count 2 --control 0 --test ...`. The catching test of each row was then chosen by hand as the fastest test that exercises the line. Because every row compiles its own simulator, rows were later moved to the smallest build whose test still kills them: `l1-q6-t16-w4` where one lane and a 16-point table suffice, and `l3-q10-t64-w5` where the fault needs several lanes or a 64-point table. Each new test was run against its row and killed it before the table was changed. Six rows stay on the default build. M009 and M011 need tables of 128 or more points and M029 a MATCH swap, which no test of a smaller build offers, and M005, M010 and M024 survived `every_mode` on both smaller builds, M005 also `prior_frame_shapes` and M010 also `table_rates` there. Lines inside `ifndef SYNTHESIS` blocks, comments, declarations, parameter overrides of instances, elaboration checks and the generated level table are never drawn.

## Running

Run every row with `make mutants`, or the rows of some units with `make mutants UNITS="fold post"`. The script refuses rows that differ from the committed table, so you must commit new rows before any run. It runs `MUTANT_JOBS` rows at once (the core count, capped at one row per 4 GB of memory), each building with two jobs, and starts with the rows of the largest builds. Beside the rows it runs every catching test on an unchanged copy, and the run fails whatever the rows gave if one of these tests does not pass there. A row that has not finished after 30 minutes, its build included, is a time-out. `make mutants-ci` runs the units listed in `CI_MUTANT_UNITS` in the Makefile. A unit joins that list once every one of its rows is killed or has a disposition.

## Rules

A row leaves the table only through `scripts/mutants.py prune`, which removes rows whose status is `build-error` or `gone`. Later draws only add rows. A survivor needs a new test that kills it or an equivalence proof, and at most two rows may be waived.
