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

`make mutants` runs every row and fails when a mutant survives without a
waiver, when an eqy proof fails or is undecided, when a row does not build,
or when more than two rows are waived. `make ci` runs the same rows through
`make mutants-ci`, which only allows the tests a longer time-out. The runner
checks that the old text is still on its line, or exactly once elsewhere in
the file, before it replaces it. A failing test, assertion or cycle watchdog
counts as a kill. A build error or a wall-clock time-out does not.

Builds use `-O1` for the C++ and one job per row. Every binary that a
row needs is built once from the unchanged RTL, in `build/mutants/base/`,
with its generated files split and not grouped. A mutant build verilates its
own copy the same way and takes every object whose generated source, and
every generated file that source includes, came out identical, so it
compiles only the few files that hold the changed module and links. When a
generated header differs (m18 changes one), nothing is shared and the
mutant is built in full, with the jobs of an unchanged build. The full loop
unit is built and run before the trim-only one, which is built only when the
first run passes. The recipes of `unit-sol-front`, `unit-sol-parts`,
`unit-loop-solver` and `unit-solver` verilate and compile in one step, so a
row on one of them builds its binaries in full before the target runs. A
build error there is still told apart from a kill.

A top-level row now builds in about 20 s after the shared build, against
200 s or more for a build of its own, and a loop row in about 3 s against
about 35 s per binary. The unchanged builds take a few minutes and are the
longest path of a run. `results.tsv` gives the build and run seconds of
every row. `make mutants-baseline` runs every test of the table on the
unchanged RTL with the same flags, and should be run after a test changes.

## Equivalent mutants

An equivalence note names an `.eqy` file in this folder. Such a row is not
simulated. Its mutant is planted as usual and eqy runs from the copy, with
the unchanged RTL as gold, on every run. A partition that eqy cannot prove,
including an undecided induction, fails the row.

| row | mutant | proof |
| --- | --- | --- |
| m01 | TUSER default of the egress | combinational, sat |
| m37 | write_data of the snapshot loaded on every armed cycle | temporal induction of length 1 on the write partition |
| m38 | reset value of remaining_low_zero in the timebase | k-induction of depth 3 on the partition of armed |

A register that differs between the copies is left unmatched, and the
partition that reads it is grouped with the state that tells when its value
is used, so that the induction can see it. For m37 the buffer macro is a
black box whose write data is masked to the cycles that write
(`fakeram_write_port.sv`), which is the behaviour of the macro and of its
simulation model, so only data that reaches the buffer is compared.

Waivers are limited to two.
