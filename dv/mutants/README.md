# Mutation testing

We check the tests by planting one-line faults in the RTL and expecting the
named test to fail. Every mutant is applied to a copy of the tree under
`build/mutants/<id>/`, never to `rtl/`, and nothing in the product can switch
one on.

## Table

`table.tsv` holds one row per mutant.

| column | contents |
| --- | --- |
| id | `m01` onwards, in draw order |
| file, line | RTL file and line number, moved along when edits above it shift the line |
| unit, class | unit of the file, and control or data |
| operator | operator from the fixed list in `draw.py` |
| test | unit target (`unit-loop`) or top-level run as name.variant.seed |
| old, new | the line before and after the fault, without indentation |
| note | `waived: <reason>`, `equivalent: <eqy file>` or empty |

The table is committed before any mutant is run. A row leaves it only when
its mutant does not build or its line is gone, and the removal is noted in a
comment line at the end of the table. Later draws only add rows
(`draw.py --add N`).

## Drawing

`draw.py` lists every line of `rtl/bdl_*.sv` (without the package and the top)
on which an operator of its fixed list applies, and classifies it as control
or data from the names it assigns or reads. One `shuf` of the candidates, fed
by a SHA-256 stream of a fixed seed, picks 15 lines of each class, with the
first line of every unit taken ahead of the rest. The fault on each line is
chosen from its operator sites by a hash of the row id.

## Running

`make mutants` runs every row, at most four at a time, and fails when a
mutant survives without a waiver or a passing eqy proof, or when a row does
not build. The runner checks that the old text is still on its line, or
exactly once elsewhere in the file, before it replaces it. A failing test,
assertion or cycle watchdog counts as a kill. A build error or a wall-clock
time-out does not.

Builds use `-O1` for the C++ and one job per mutant, so that a run takes
about 10 minutes on 8 cores. `make mutants-baseline` runs every test of the
table on the unchanged RTL with the same flags, and should be run after a
test changes.

Waivers are limited to two. An equivalence proof is an `.eqy` file in this
folder, run from the mutant copy, and it is proved again on every run.
