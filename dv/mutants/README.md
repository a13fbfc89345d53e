# RTL mutants

The mutants are deliberate test bugs. Each one changes a single line of the RTL, and the test named
beside it must notice. They measure the tests, never the design, and they are never applied to the
files under rtl/.

## The table

mutants.tsv holds 31 rows. draw.py collected every line of the units' RTL that one of its fixed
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
line, and the file name follows the file, when an RTL change moves it. A row is removed only when it no longer builds or its line has gone, and a
later draw only appends rows.

The rewrite of bry_unpack for whole-flit parsing removed the lines of M11, M19, M22 and M29, so those rows left the
table. Four rows (M31 to M34) were then appended by draws with the seeds berehynia-2, berehynia-4 and berehynia-5, with
their tests named before the first run.

M35 is not drawn. It negates the bank select of the one-port RAM wrapper, rtl/prim/bry_ram_1rw.sv, a
file that draw.py does not read, because draw.py draws from the units' files only. The wrapper's one
instance is the replay RAM of bry_replay, hence the unit column. The wrapper selects a bank only when
it maps the array onto fakeram7 tiles, which it does with BRY_ASAP7_MACROS defined, so the row's test
runs on the simulator that MACROS=1 builds. The default simulator does not elaborate the line, so no
test on it can fail for this row. Its test was named after a run of 85 of the 87 top-level lines of the
list (all but drop_catch_up, which needs another reorder depth, and the line that dumps flits) against a
tiled copy with the row applied: 13 of the 85 runs failed, each on the a_release_data assertion of
bry_link_order_sva, which reports a released flit that does not carry its payload. With the error limit
raised so that the run goes on past the assertion, rand_traffic seed 5, double_loss and
retrain_during_replay also show wrong data and responses to the AXI BFMs at the ports.

| column | content |
|---|---|
| id | row name, M01 onwards |
| unit | unit the line belongs to |
| file | RTL file, relative to the repository |
| line | line number in that file when the table was drawn |
| kind | control or data |
| old | the line as drawn, without indentation |
| new | the line after the operator |
| test | pack_unit, protect_unit or reorder_unit, or a top-level test and its seed, followed by the DEPTH=N, REORDER_DEPTH=N or MACROS=1 fields of its list line when it runs on another simulator |

## Running

`make mutants` runs the rows listed in ci.list. You can also call the script directly, with the ids
you want or with `ALL=1` for every row:

```
BUILD=build bash dv/mutants/run.sh M07 M21
ALL=1 BUILD=build bash dv/mutants/run.sh
```

For each row, run.sh copies rtl/ to $BUILD/mutants/<id>/rtl, checks that the line still reads as the
old text and swaps in the new text with the same indentation. A unit row runs that unit's run.sh
with RTL_DIR pointing at the copy and with no time limit around it, because the unit script limits
each of its own builds and runs. A top-level row builds the two-instance testbench from the copy
with the runner's own Verilator options (the evaluation code is compiled at -Og) and runs dv/run_test.sh with the
seed and error rates from dv/tests/regress.list. The list line is the one with the test's name and seed whose
simulator fields match those of the test column, and the copy is built with those settings. Before the rows, the unmodified design runs every
test once, and the script stops if any of them fails. The unmodified design is built once for each set of
simulator settings that the rows name, the builds side by side, and the rows of a setting start once its build is done. Up to four rows run at a time.

## Outcomes

| outcome | meaning | counts as a kill |
|---|---|---|
| killed | the test fails, an assertion fires or the testbench watchdog ends it | yes |
| survived | the test passes | no |
| no build | the copy does not compile | no |
| timeout | a wall-clock limit stopped a build or run, and no run of the test failed | no |
| line gone | the line no longer holds the old text | no |
| no test | the row names no test yet | no |

A top-level build is stopped after 30 minutes of wall-clock time (60 minutes when it builds with one
compile job) and a top-level test after 45 minutes. A unit testbench script stops each of its own
builds and runs at the limits given in Verification, section Running the tests, and exits with
status 124 when it stopped one and no run failed. The time that a unit build or run waits for a slot
of the job pool does not count against its limit. The cycle watchdog of a testbench is not a
wall-clock limit, and a test that it ends is killed.

The script exits non-zero when any row it ran was not killed, unless known.list names that row with
a one-line reason (`M12 reason`). A survivor must either get a test that kills it or be shown to be
equivalent with eqy or mcy, and at most two rows may be waived.

## Equivalent rows

M21 and M25 survive their tests, and both are proved equivalent with eqy. Each one changes a
reset value that no output can observe. In bry_protect_rx, found_missing is read only through
fixed_bad and check_bad, which travel with fixed_valid and check_valid. In bry_pack, sb_buf is read
only while sb_valid is set, and every cycle that sets sb_valid also loads sb_buf. You can run the
proofs with:

```
make formal PROOF=m21_eq BUILD=build
make formal PROOF=m25_eq BUILD=build
```

formal/mutant_eq/run.sh takes the row from mutants.tsv and applies it to a copy of the file in the
build folder, as the mutation runner does. It then runs eqy with the unit in rtl/ as the gold
design and the copy as the gate design. The layout wrapper with flat ports (bry_protect_rx_flat or
bry_pack_flat in syn/) wraps the unit, so every output port of the unit is compared. bry_pack keeps
its default sizes.

eqy matches registers and nets by name and proves one partition for each matched signal, with the
matched inputs of the partition assumed equal in both designs. The registers listed below are left
unmatched, so that each partition holds them as state and sees the valid flag next to the changed
register. Every partition is proved by k-induction in sby (smtbmc with bitwuzla), at depth 2 first
and at depth 6 where depth 2 does not close. The unmatched registers start undefined in the gold
design, and eqy compares only the bits that the gold design defines. Every matched net is
compared, not only the outputs.

| proof | unit | unmatched registers | partitions | closed at depth 2 | closed at depth 6 | wall time |
|---|---|---|---|---|---|---|
| m21_eq | bry_protect_rx | found_valid, found_missing, fixed_valid, fixed_bad, check_valid, check_bad | 121 | 115 | 6 | 282 s |
| m25_eq | bry_pack | sb_valid, sb_buf | 195 | 195 | 0 | 138 s |

The wall times were measured with two eqy jobs on a shared 8-core machine. The script stops eqy
after 30 minutes and reports a proof that has not closed by then as a failure.

Two control rows in formal/mutant_eq/controls.tsv show that the set-up can fail. C21 sets
found_valid in reset, which raises fec_flit after reset. C25 sets sb_valid in reset, which sets
row0_ready and so payload.valid. `make formal PROOF=m21_control` and `PROOF=m25_control` pass only
when eqy finds the copy not equivalent with a counterexample trace. eqy reports the first matched
signals that differ. m21_control left 7 of 93 partitions unproved, 6 of them with a trace, and in
the fec_flit trace the flag rises in the gate design only, four cycles after reset. m25_control
left 3 of 133 unproved, all with a trace (row0_ready, flit_row0[0] and flit_row1[0]).
