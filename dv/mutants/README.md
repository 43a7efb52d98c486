# Mutants

## 1 Design

Every row of mutants.tsv is a deliberate test bug, a one-line change of the
RTL that its test must catch. A row is applied to a copy of the repository,
never to the product, and its test then runs on the copy. No row is a switch
or option of the design.

The table holds 60 rows, 30 for the scheduler's units and 30 for the
line-card manager's. Its columns are listed in the following table.

| Column | Contents |
|---|---|
| id | Row number, unique in the table |
| unit | Unit of the row, as named in ci_units.txt |
| file | RTL file that the row changes |
| line | Line that the row changes. When edits above it move the line, the copy finds it by its text, if that text is unique in the file |
| class | control for a line that holds a condition, state update or handshake, data for any other |
| old | Text of the line, without its indent |
| new | Text that replaces it |
| test | Test that must catch the row, as kind:name:build:seed of the test lists |

## 2 Drawing

draw_mutants.py drew the lines and the operators. For one unit it lists every
line of the given files to which an operator of its fixed list applies,
leaving out declarations, reset conditions, loop headers and elaboration
checks, and gives each line the first operator of the list that applies. It
orders the lines with shuf from a readable seed name and takes control and
data lines in equal numbers, or one more control line for an odd count. New rows are appended, and the script never
rewrites a row.

After the draw, a row's test was changed to the cheapest test that catches
it, mostly a unit testbench at N = 4 or the manager's formal build. Rows 37
and 39 left the table with the ownership flip-flops that they changed, and
rows 61 and 62 were drawn in their place, both from the ownership logic of
rz_lc_buffer.

## 3 Running

The mutant targets are listed in the following table.

| Target | What it does |
|---|---|
| make mutants | mutant-report and mutant-equivalence, each as a part of its own |
| make mutant-report | Runs every row of the units in ci_units.txt and reports the outcome of each |
| make mutant-equivalence | Runs the equivalence proofs of the rows that have a mutant_<id>.eqy or mutant_<id>.sby file here |
| make mutant-proofs | mutant-equivalence alone, with the closing table of its part |

run_mutants.py writes one make rule per row, and the rows of one test run one
after another, so that each later row finds the objects of its unchanged
files in the compiler cache. A row is killed when its test builds and then
fails. The testbench's cycle watchdog counts as a failure of the test. A
build error, a wall-clock time-out, a run stopped from outside, a line that
cannot be found and a missing outcome are no kill. make mutant-report fails
on every row that is not killed, unless the row survived and is waived. The
wall-clock limit of 90 minutes only catches a hung simulator.

prove_mutants.py applies a row to a copy and compares it with the unchanged
RTL at N = 4. The eqy run compares the two designs cut at matched registers.
The sby run instantiates both from reset in one design, with the copy's
modules renamed by the suffix _mutant, and proves equal outputs by
k-induction. A row is equivalent when one of its runs passes. A run that ends
without a verdict, or a row that no run decides, fails the target.

## 4 Waivers

A surviving row may be waived only in waivers.tsv, with the reason written
beside it. At most two rows may be waived, and a waiver without a reason or
a third waiver fails make mutant-report. Row 14 is the only waiver. It is
equivalent to the design, which mutant_14.sby proves by k-induction at depth
2. mutant_14.eqy leaves the list register partitions unknown and does not
decide the row.
