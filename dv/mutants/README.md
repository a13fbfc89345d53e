# RTL mutants

The mutants are deliberate test bugs. Each one changes a single line of the RTL, and the test named
beside it must notice. They measure the tests, never the design, and they are never applied to the
files under rtl/.

## The table

mutants.tsv holds 30 rows. draw.py collected every line of the units' RTL that one of its fixed
operators can change, outside assertions, and split the lines into control and data by what they
contain. It then drew 15 lines of each kind once with shuf from a fixed random source and wrote the
first matching operator's result as the new text. draw.py leaves the test column empty. The column names
the test that is expected to catch the row. It was filled in before the first run. For M05 and M13 the first
choice (rand_traffic 1 and rand_traffic 5) let the mutant survive, and the column now names an existing test
that was seen to catch it. M05 later survived rand_traffic 2 in a CI run after changes to the RTL and the testbench (the cause
was not traced), and the column now names queue_full, which takes the B credit pool to zero and catches it through the credit checker. M03 survived rand_traffic 5, and M27 survived rand_traffic 5 and then
one_side_retrain, because no test built the case that each one breaks. Their column now names a test
written for each (full_resend_overtake and full_resend_held), which also turns on the channel model's check
of every resend run. The other columns of a row are never edited, except that the line number follows the
line when an RTL change moves it. A row is removed only when it no longer builds or its line has gone, and a
later draw only appends rows.

The rewrite of bry_unpack for whole-flit parsing removed the lines of M11, M19, M22 and M29, so those rows left the
table. Four rows (M31 to M34) were then appended by draws with the seeds berehynia-2, berehynia-4 and berehynia-5, with
their tests named before the first run.

| column | content |
|---|---|
| id | row name, M01 onwards |
| unit | unit the line belongs to |
| file | RTL file, relative to the repository |
| line | line number in that file when the table was drawn |
| kind | control or data |
| old | the line as drawn, without indentation |
| new | the line after the operator |
| test | pack_unit, protect_unit or reorder_unit, or a top-level test and its seed |

## Running

`make mutants` runs the rows listed in ci.list. You can also call the script directly, with the ids
you want or with `ALL=1` for every row:

```
BUILD=build bash dv/mutants/run.sh M07 M21
ALL=1 BUILD=build bash dv/mutants/run.sh
```

For each row, run.sh copies rtl/ to $BUILD/mutants/<id>/rtl, checks that the line still reads as the
old text and swaps in the new text with the same indentation. A unit row runs that unit's run.sh
with RTL_DIR pointing at the copy. A top-level row builds the two-instance testbench from the copy
with the Makefile's Verilator options (the C++ is compiled at -O0) and runs dv/run_test.sh with the
seed and error rates from dv/tests/regress.list. Before the rows, the unmodified design runs every
test once, and the script stops if any of them fails. Up to four rows run at a time.

## Outcomes

| outcome | meaning | counts as a kill |
|---|---|---|
| killed | the test fails, an assertion fires or the testbench watchdog ends it | yes |
| survived | the test passes | no |
| no build | the copy does not compile | no |
| timeout | the build ran past 30 minutes, or the test past 45 minutes, of wall-clock time | no |
| line gone | the line no longer holds the old text | no |
| no test | the row names no test yet | no |

The script exits non-zero when any row it ran was not killed, unless known.list names that row with
a one-line reason (`M12 reason`). A survivor must either get a test that kills it or be shown to be
equivalent with eqy or mcy, and at most two rows may be waived.
