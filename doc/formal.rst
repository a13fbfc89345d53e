Formal verification
===================

The SymbiYosys proofs check, at small sizes, the properties that simulation
misses most easily: the AXI handshake rules of the two ports, exactly-once and
in-order delivery of sequenced flits, credit bounds and a response bound on a
clean channel. The unit harnesses wrap ``bry_axi_sub`` and ``bry_axi_mgr``
alone in a free environment. The sequencing harness joins two
``bry_replay`` and ``bry_reorder`` pairs through a channel that loses and
spoils flits. The credit and response harnesses join two sides of
``bry_pack``, ``bry_replay`` and ``bry_reorder`` through the same channel, and
a framing harness connects ``bry_pack`` to ``bry_unpack``.

Running the proofs
------------------

=====================================================================  ==================================================
Command                                                                What it does
=====================================================================  ==================================================
``make formal``                                                        Every proof
``make formal PROOF=seq_order``                                        One proof
``make formal PROOF=formal/ci.list``                                   The proofs that CI runs, at the depths of the list
``bash formal/run.sh NAME DIR``                                        The same without make, work files in DIR
=====================================================================  ==================================================

Each proof is one ``.sby`` file in ``formal/``. ``run.sh`` runs the tasks of
every selected proof together, at most three at a time (``FORMAL_JOBS``
changes the limit), reports each task as it starts, with its time limit, and
as it ends, with its wall time, its processor time and the one-minute load
average. It then prints one line per proof with the result of every task, its
engine, its depth (or ``unbounded``) and both times, and last the longest task
against its limit. It exits non-zero when any task fails, errors, times out or
stays undecided.
A proof whose units are missing from ``rtl/`` is reported as ``FAIL (missing
unit ...)``, and one whose engines call a program that is not installed
(``sby``, ``yosys``, ``yosys-abc``, ``yosys-smtbmc`` or the SMT solver, such
as ``bitwuzla`` or ``yices-smt2``) as ``FAIL (missing tool ...)``. Work files
go to ``build/formal/NAME_TASK``, the sby output of each task to
``build/formal/NAME_TASK.log``, and the copy of the ``.sby`` file that the
tasks run to ``build/formal/NAME.sby``. When ``run.sh`` is started inside the
job pool of ``.ci/run``, each task holds one slot of the pool while it runs.

Yosys reads the design with ``read_slang -D SYNTHESIS``, which leaves out the
units' own concurrent assertions (Yosys takes neither ``|->`` nor ``##``). The
formal copy of every property is a single clocked expression over registered
history in the harness. The scripts map memories to flops (``memory_map``), so
that data bits outside every property are removed with the logic they feed.

The link-layer units take their slot width as a parameter (``SlotW`` of
``bry_replay``, ``bry_reorder`` and the flit, payload and release interfaces),
whose default is the product's 128 bits. The parameter changes widths only.

Time limits
-----------

Every task has its own wall-clock limit, a ``TASK: timeout SECONDS`` line in
the ``[options]`` of its ``.sby`` file, and nowhere else. sby stops a task at
its limit, and the task fails. ``run.sh`` fails a proof before any of its
tasks starts if one of them has no limit or a limit above 1,800 s. ``make
formal`` and the CI step use the same limits, and a bounded task that CI runs
at a smaller depth keeps the limit of its full depth.

A limit is three times the largest processor time of the task at its full
depth in the runs below, rounded up to a whole minute, with at least 300 s and
at most 1,800 s. The processor time stands in for the run time on an idle
machine, which the shared machine does not offer. It is the user and system
time of sby and of every program that sby starts (Yosys, yosys-smtbmc, the SMT
solver and yosys-abc). These run one after another, each on one thread. A
k-induction task runs its base case beside its induction step, but the base
case ends within seconds. The floor of 300 s keeps the short tasks, which need
5 s to 55 s of processor time and up to 111 s of wall time, clear of start-up
delays and of load.

The table gives one run of ``make formal`` (all five proofs, three tasks at a
time, under ``taskset -c 5-7``) on the RTL after the split of
``bry_protect_rx`` into three stages and of ``bry_replay`` into four parts.
The sequencing, credit and response harnesses hold the split ``bry_replay``,
and ``seq_order`` reads its entry map, free list and replay RAM by
hierarchical reference. ``bry_pack`` and ``bry_unpack_place`` were split
after this run. On the present RTL, ``credit_bound`` and ``resp_bound`` at
their full depths passed in the CI proof step (``resp_bound`` bmc 376 s) and,
for the framing tasks of ``credit_bound``, in ``make formal
PROOF=credit_bound`` run alone (framing 198 s). The machine (8 cores) was shared with two layout runs
and with other simulator builds on the same cores. The load is the
one-minute load average when the task ended. Sampled every 30 s, it lay
between 11 and 19 during the run. The run took 2,316 s (39 minutes) with
2,042 s of processor time, and every task passed. Its largest process held
0.93 GB.

The limits were set before the splits, from an earlier run of ``make
formal`` under ``taskset -c 0-5`` at load averages of 7 to 19 and from the CI
runs under `Proofs in CI`_. The last column gives the processor time of that
earlier run, which took 41 minutes and passed every task.

================================  ==========================  =========  ==============  =====  ======  ======  ==============
Task                              Engine and depth            Wall time  Processor time  Load   Limit   Result  Processor time
                                                                                                                before splits
================================  ==========================  =========  ==============  =====  ======  ======  ==============
``axi_sub_handshake`` ``prove``   abc pdr, unbounded          103 s      28 s            17.02  300 s   pass    32 s
``axi_sub_handshake`` ``rlast``   smtbmc bitwuzla, depth 13   400 s      96 s            16.91  420 s   pass    113 s
``axi_sub_handshake`` ``cover``   smtbmc yices, depth 24      29 s       8 s             17.12  300 s   pass    13 s
``axi_mgr_handshake`` ``prove``   abc pdr, unbounded          76 s       21 s            17.02  300 s   pass    18 s
``axi_mgr_handshake`` ``wlast``   smtbmc bitwuzla, depth 20   738 s      187 s           14.16  780 s   pass    237 s
``axi_mgr_handshake`` ``cover``   smtbmc yices, depth 24      31 s       9 s             17.15  300 s   pass    9 s
``seq_order`` ``prove``           smtbmc bitwuzla, unbounded  429 s      113 s           17.04  480 s   pass    142 s
``seq_order`` ``prove_drop``      smtbmc bitwuzla, unbounded  197 s      64 s            16.88  300 s   pass    89 s
``seq_order`` ``bmc``             abc bmc3, depth 31          1028 s     315 s           15.50  1380 s  pass    442 s
``seq_order`` ``bmc_drop``        abc bmc3, depth 31          927 s      292 s           14.46  1200 s  pass    382 s
``seq_order`` ``cover``           smtbmc yices, depth 28      14 s       5 s             13.27  300 s   pass    5 s
``seq_order`` ``cover_drop``      smtbmc yices, depth 28      22 s       8 s             13.12  300 s   pass    10 s
``credit_bound`` ``induct``       smtbmc bitwuzla, unbounded  85 s       38 s            14.03  300 s   pass    52 s
``credit_bound`` ``cover``        smtbmc yices, depth 20      219 s      79 s            16.40  360 s   pass    87 s
``credit_bound`` ``frame``        abc bmc3, depth 14          769 s      227 s           17.77  1020 s  pass    331 s
``credit_bound`` ``frame_cover``  smtbmc yices, depth 14      328 s      95 s            17.87  480 s   pass    121 s
``resp_bound`` ``bmc``            abc bmc3, depth 44          721 s      340 s           11.62  1020 s  pass    324 s
``resp_bound`` ``return``         abc bmc3, depth 44          111 s      39 s            17.16  540 s   pass    171 s
``resp_bound`` ``cover``          smtbmc yices, depth 30      150 s      78 s            13.93  360 s   pass    91 s
================================  ==========================  =========  ==============  =====  ======  ======  ==============

On a loaded machine a task gets less than a whole core, and its wall time
grows with the load. In the run of the table the wall time was 1.9 to 4.2
times the processor time, and more than three times in 12 of the 19 tasks.
These still passed because they needed less processor time than in the runs
that set their limits. ``rlast`` of ``axi_sub_handshake``, ``wlast`` of
``axi_mgr_handshake`` and ``prove`` of ``seq_order`` ended 20 s, 42 s and 51 s
short of their limits, so at a load average near 17, three tasks at a time on
three shared cores, they can time out. In the earlier run, at 1.7 to 3.1
times, ``bmc`` and ``bmc_drop`` of ``seq_order`` and ``frame`` of
``credit_bound`` came within 16 s, 34 s and 33 s of the limits that were
later set from it. The load average alone does not set the slowdown. In the
CI runs and the ``seq_order`` run below it was 1.1 to 2.1 times at similar
load averages. Fewer tasks at a time (``FORMAL_JOBS=1`` or ``2``) give each
task a larger share of the machine, as explained under `Proofs in CI`_.

On the same RTL the processor time of a task changes from run to run by up
to a quarter. ``cover`` of ``resp_bound`` needed 91 s in the earlier full run
and 113 s in the first CI run. After the splits most tasks needed less, and
``return`` of ``resp_bound`` needed 39 s against 167 s to 173 s before, while
``bmc`` of ``resp_bound`` needed 340 s against 317 s to 328 s. The CI runs set the limits of ``rlast`` and ``wlast``, of
``frame_cover`` and of the ``cover`` tasks of ``credit_bound`` and
``resp_bound``.

Before the splits, a run of ``make formal PROOF=seq_order`` with these limits,
three tasks at a time under ``taskset -c 0-5``, passed in 8 minutes at
one-minute load averages between 14 and 20. Its tasks took 222 s, 117 s,
499 s, 396 s, 11 s and 16 s in the order of the table, with 143 s, 84 s,
359 s, 295 s, 7 s and 11 s of processor time.

The mutant equivalence proofs (``make formal PROOF=m21_eq`` and
``PROOF=m25_eq``) run under eqy, two jobs at a time, with a single limit of
1,800 s for the whole proof (``EQY_LIMIT`` in ``formal/mutant_eq/run.sh``). At
one-minute load averages between 15 and 18 they passed in 195 s and 237 s,
with 316 s and 409 s of processor time.

Proofs
------

The results below are those of the ``make formal`` run under `Time
limits`_, on the RTL after the splits, which gives the time of every task.

=====================  =======================================================  ============================  ======
Proof                  Shows                                                    Engine and depth              Result
=====================  =======================================================  ============================  ======
``axi_sub_handshake``  R and B on ``s_axi`` hold VALID and payload until        ``prove``: abc pdr,           pass
                       READY. B comes only for a write whose WLAST was          unbounded
                       accepted. W is accepted only after its AW, and the
                       write table never exceeds ``MaxOutstanding``.
                       R comes only for an outstanding read, with RLAST         ``rlast``: smtbmc             pass
                       exactly on its last beat.                                bitwuzla, depth 13
``axi_mgr_handshake``  AW, W and AR on ``m_axi`` hold VALID and payload until   ``prove``: abc pdr,           pass
                       READY. No W beat is presented before the AW of its       unbounded
                       burst.
                       WLAST is exactly on beat ``len+1``.                      ``wlast``: smtbmc             pass
                                                                                bitwuzla, depth 20
``seq_order``          Every DATA flit that ``bry_replay`` takes is released    ``prove``: smtbmc bitwuzla,   pass
                       by the far ``bry_reorder`` exactly once, in order and    k-induction depth 10,
                       with its own payload, and the helper invariants hold.    unbounded, reorder depth 4
                                                                                ``prove_drop``: smtbmc        pass
                                                                                bitwuzla, k-induction depth
                                                                                10, unbounded, reorder
                                                                                depth 2
                       The same to a bounded depth.                             ``bmc``: abc bmc3, depth 31,  pass
                                                                                reorder depth 4
                                                                                ``bmc_drop``: abc bmc3,       pass
                                                                                depth 31, reorder depth 2
``credit_bound``       For every channel and direction the sender's credits     ``induct``: smtbmc            pass
                       in use never exceed the far pool, and the far buffer     bitwuzla, k-induction depth
                       never holds more than the sender counts in use,          4, unbounded
                       provided no buffer receives more than was sent.
                       ``bry_unpack`` finds exactly the messages that           ``frame``: abc bmc3,          pass
                       ``bry_pack`` built and pushes no more than was sent.     depth 14
``resp_bound``         On a clean channel, while any response waits between     ``bmc``: abc bmc3, depth 44   pass
                       the far staging and the near ``bry_axi_sub``, one
                       leaves the near buffer at least every 33 cycles.
                       A lagging returned credit count moves at least every     ``return``: abc bmc3,         pass
                       13 cycles.                                               depth 44
=====================  =======================================================  ============================  ======

Every proof also has cover tasks that must reach each antecedent of its
properties. A cover that is not reached fails the proof, so a vacuous proof
cannot pass. The covers of ``seq_order`` are listed below. Those of the unit
proofs reach a stalled R or B beat, a remote and a local completion and a W
burst that completes while AWREADY stays low, all by step 6.

The R and WLAST properties of the unit proofs depend on lengths held in tables
and FIFOs, and abc pdr did not converge on them within 15 minutes, either as
written or with a single watched burst, so they are proved to a bounded
depth. The solver time grows about threefold per step past step 11, which
sets the depths of 13 and 20.

Proofs in CI
------------

The ``formal`` step of ``.ci/run`` runs ``make formal PROOF=formal/ci.list
FORMAL_JOBS=3`` beside the mutants, in the job pool that every CI step
shares, so at most three tasks run at once and each holds one slot. The list
names the proofs that CI runs. Its ``skip`` lines name the proofs that CI
leaves out, each with the reason, and ``run.sh`` prints them as ``not run``.
A list that neither runs nor leaves out one of the five proofs, or that
cannot be read, fails the step before any task starts, so a new proof cannot
stay out of CI unnoticed. The step installs nothing. A missing tool, or a
task that fails, times out or stays undecided, fails it.

CI runs ``axi_mgr_handshake`` and ``axi_sub_handshake`` whole, and
``seq_order`` with its ``bmc`` and ``bmc_drop`` tasks at depth 24 in place of
31, to keep the step short. At depth 31 they need up to 442 s and 382 s of
processor time, and at depth 24 they needed 61 s to 100 s in the runs below.
Depth 24 still spans step 23, at which ``cover_drop`` reaches the delivery of
a dropped flit. The unbounded
``prove`` and ``prove_drop`` tasks run in CI unchanged, and ``make formal
PROOF=seq_order`` keeps depth 31. ``credit_bound`` and ``resp_bound`` run
whole.

Inside the pool of ``.ci/run``, ``run.sh`` hands back the slot of the step
and takes one slot for each task while sby runs it. The time limit of a task
starts only once it holds its slot. The pool has one slot per core, so on a
machine with two cores at most two tasks of the step run at once, or one
beside another CI job, whatever ``FORMAL_JOBS`` says.

The kernel shares the processors between the login sessions that have work
(``sched_autogroup_enabled`` is 1), and every task of the step runs in one
session, so the tasks divide that session's part of the machine between
them. With the builds of other sessions on the machine, a task can take
several times its processor time, and the limits allow three times.

The table gives two runs of the step alone, each started in a job pool of six
slots as ``.ci/run`` makes it under ``taskset -c 0-5``, on the 8-core machine
shared with other builds. The one-minute load average, sampled every 15 s,
lay between 11 and 19 in run 1 and between 12 and 20 in run 2. The limit
column gives the present limits. Run 1 ran with 60 s less for ``rlast`` and
for the ``cover`` tasks of ``credit_bound`` and ``resp_bound``, and run 2 with
60 s less for ``wlast`` and ``frame_cover``, until the processor times of each
run raised them.

================================  ==========================  ======  ============  =========  ===========  =========
Task                              Engine and depth            Limit   Run 1                    Run 2
                                                                      Wall          Processor  Wall         Processor
================================  ==========================  ======  ============  =========  ===========  =========
``axi_mgr_handshake`` ``prove``   abc pdr, unbounded          300 s   31 s          15 s       30 s         19 s
``axi_mgr_handshake`` ``wlast``   smtbmc bitwuzla, depth 20   780 s   360 s         229 s      342 s        241 s
``axi_mgr_handshake`` ``cover``   smtbmc yices, depth 24      300 s   13 s          8 s        15 s         11 s
``seq_order`` ``prove``           smtbmc bitwuzla, unbounded  480 s   235 s         158 s      217 s        156 s
``seq_order`` ``prove_drop``      smtbmc bitwuzla, unbounded  300 s   102 s         82 s       126 s        92 s
``seq_order`` ``bmc``             abc bmc3, depth 24          1380 s  169 s         100 s      119 s        91 s
``seq_order`` ``bmc_drop``        abc bmc3, depth 24          1200 s  101 s         61 s       88 s         64 s
``seq_order`` ``cover``           smtbmc yices, depth 28      300 s   9 s           5 s        8 s          7 s
``seq_order`` ``cover_drop``      smtbmc yices, depth 28      300 s   14 s          9 s        15 s         12 s
``axi_sub_handshake`` ``prove``   abc pdr, unbounded          300 s   44 s          30 s       47 s         33 s
``axi_sub_handshake`` ``rlast``   smtbmc bitwuzla, depth 13   420 s   261 s         122 s      147 s        99 s
``axi_sub_handshake`` ``cover``   smtbmc yices, depth 24      300 s   16 s          9 s        13 s         9 s
``credit_bound`` ``induct``       smtbmc bitwuzla, unbounded  300 s   90 s          55 s       58 s         49 s
``credit_bound`` ``cover``        smtbmc yices, depth 20      360 s   171 s         109 s      116 s        96 s
``credit_bound`` ``frame``        abc bmc3, depth 14          1020 s  517 s         290 s      387 s        284 s
``credit_bound`` ``frame_cover``  smtbmc yices, depth 14      480 s   189 s         132 s      170 s        142 s
``resp_bound`` ``bmc``            abc bmc3, depth 44          1020 s  522 s         317 s      449 s        328 s
``resp_bound`` ``return``         abc bmc3, depth 44          540 s   307 s         167 s      240 s        173 s
``resp_bound`` ``cover``          smtbmc yices, depth 30      360 s   144 s         113 s      115 s        93 s
The whole step                                                        1133 s, pass             922 s, pass
================================  ==========================  ======  ============  =========  ===========  =========

Earlier runs of the step, with limits of 600 s for ``seq_order`` and 1,500 s
for the unit proofs, took 482 s to 797 s at load averages between 5 and 23.
One of them failed, because ``prove`` of ``seq_order`` reached its limit at
603 s.

Sequencing proof
----------------

``bry_seq_fv`` holds two ``bry_replay`` and ``bry_reorder`` pairs at sequence
width 4, replay depth 4 and slot width 4, so the send window is 4 flits. Each
``bry_replay`` sends through a ``bry_fv_channel`` to the far ``bry_reorder``,
and each ``bry_reorder`` returns its ack, NAK and peer header state to its own
``bry_replay``. A payload source (``bry_fv_source``) stands in for
``bry_pack`` and an order checker (``bry_fv_order``) for ``bry_unpack``.

The channel registers each row for one cycle. On any flit it can instead
deliver a spoiled flit, whose two rows arrive with ``valid`` low and with free
header and slot content, which is how ``bry_protect`` delivers a flit that
fails its CRC or FEC check. A lost flit looks the same to ``bry_reorder``, so
one input covers loss and corruption. The loss pattern is free in every cycle.

The link control of both sides is held in RUN with ``data_ok`` high,
``clear`` low and ``full_resend`` low. ``NAK_HOLDOFF`` is 4 and
``REPLAY_TIMEOUT`` is 16, scaled to the short round trip of the harness, and
the timeout still starts full resends.

The source offers a new flit in any cycle (a free input) and numbers its flits
with a 5-bit tag. The payload is data-independent: neither unit looks at slot
content, so one watched flit per run is enough. A free, constant tag selects
the watched flit, which alone carries a one in bit 0 of slot 0 and in bit 1
of slot 8. The checker counts releases and asserts, for each release:

- a flit is in flight (``a_release_sent``), so nothing is released twice or
  made up;
- its sequence number is the release count modulo 16 (``a_release_seq``);
- its two marked bits are set exactly when the release count equals the
  watched tag (``a_release_data``), so the released flit is the one sent with
  that count, with both rows.

``a_tag_room`` keeps the number of flits in flight below 31 so the 5-bit tags
never alias, and ``a_row1_taken`` checks that ``bry_replay`` takes row 1 of a
payload in the cycle after row 0.

==============  =============  ==================================================  ======
Task            Reorder depth  Cover                                               Step
==============  =============  ==================================================  ======
``cover``       4              a release (``c_release``)                           5
``cover``       4              the release of a lost DATA flit                     17
                               (``c_lost_released``)
``cover_drop``  2              a release                                           5
``cover_drop``  2              a DATA flit dropped beyond the reorder buffer       7
                               (``c_drop``)
``cover_drop``  2              the release of a lost DATA flit                     17
``cover_drop``  2              the release of a flit dropped beyond the buffer     23
                               (``c_drop_delivered``)
==============  =============  ==================================================  ======

Both cover tasks run to depth 28 with smtbmc yices and took 14 s and 22 s in
the run under `Time limits`_.

What the sequencing harness cuts, and why:

- Data flows from side 0 to side 1 only. Every header, NULL or DATA, carries
  the ack and NAK state, so flits sent by side 1 change nothing that side 1
  receives. Both units are the same RTL, so the other direction is the same
  proof.
- ``full_resend`` (a retrain) is held low. The replay timeout starts the same
  full resend inside the proof.
- The clear is held low. A clear fails every outstanding transaction, so
  exactly-once does not extend across it.
- Only the two marked bits of the payload are compared, so Yosys removes the
  other data bits of both buffers. Every bit of a row takes the same path
  through the RAM word and the output register, and the bound checker
  compares every slot at product size.

Unbounded proof
~~~~~~~~~~~~~~~

The ``prove`` and ``prove_drop`` tasks prove the checker's assertions at
reorder depth 4 and 2 by k-induction over 10 cycles (smtbmc with bitwuzla), so
``prove_drop`` covers the drop path without a bound. The induction closes only with
helper invariants that tie the state of the sending ``bry_replay`` to that of
the receiving ``bry_reorder`` and the checker. They are single-expression
assertions in ``bry_seq_fv`` over the units' registers, which the harness reads
by hierarchical reference. Every one of them is asserted, none is assumed, so
the same run proves them together with the delivery properties. The task uses
the harness and the cuts described above and constrains no further input.

In the table, N is the sender's ``next_seq``, B its ``base``, C its ``cum`` and
R the receiver's release point (``rel_q``). A flit counts as received when it
lies up to 8 (the window plus ``ReorderDepth``) behind R, or is held in the
reorder buffer.

=======================  ==============================================================
Assertion                States
=======================  ==============================================================
``a_inv_window``         C lies between B and N, and N is at most 4 (the window)
                         ahead of B.
``a_inv_rel_behind``     R lies at most ``ReorderDepth`` flits further behind N than C
                         does.
``a_inv_cum_received``   Every flit from B up to C has been received.
``a_inv_map``            The map's valid bits lie within B to N, and a flit in that
                         range whose bit is clear has been received.
``a_inv_entries``        The free list's write pointer is its read pointer plus its
                         count, and every replay entry is exactly one of never used,
                         free or mapped.
``a_inv_replay_data``    The two marks stored for each mapped flit match the tag of its
                         sequence number. Row 1 can instead be in the write-holding
                         register or be written in this cycle.
``a_inv_sack``           A running SACK walk covers only received flits of the window,
                         its end lies before N, and the distance from its position to N
                         plus that from B to N is at most 8.
``a_inv_hold``           While the write-holding register is full, no new flit is
                         taken.
``a_inv_source``         N equals the source's count, and the source offers row 1
                         exactly in the row 1 cycle of a new flit.
``a_inv_reorder``        Every held flit lies below N, and both banks hold its marks
                         and bank 1 its sequence number.
``a_inv_released``       R equals the checker's release count plus the flits in the
                         output pipeline, and the 5-bit count of flits in flight agrees.
``a_inv_quiet``          The quiet direction holds no flit and sends only NULL flits.
=======================  ==============================================================

The SACK bound holds because the SACK walk waits only while the cumulative walk
runs, and one of the two moves in every cycle, while N moves at most once in two
cycles. An ack reaches C through the receiver's four header stages, the far
channel register and the peer header register, so the induction must span that
path. At depth 7 smtbmc returns a counterexample in which a stale release point
in header stage 3 turns into an ack for a flit that was never received.

In ``make formal PROOF=seq_order``, one task at a time at a load average
between 13 and 14, ``prove`` took 235 s and ``prove_drop`` 101 s. A separate
sby run of ``prove`` took 347 s at a load average near 11. Three tasks at a
time at load averages between 18 and 21 they took 351 s and 136 s. A separate
sby run of ``prove`` took 273 s at a load average near 12, beside the same
task with an induction length of 11 (283 s) and with smtbmc and boolector
(stopped unfinished after 352 s), so neither change replaces the present
setting. The solver makes the difference, and the helper invariants are
unchanged: earlier runs of the same induction with yices took 1,529 s to 1,640 s for ``prove`` and
490 s for ``prove_drop``. With bitwuzla at depth 7 the induction fails within 30 s on
``a_inv_cum_received``, the counterexample described above.

Assertions on the ack and NAK fields at each stage of the ack path would let a
shorter induction close. A version with them and a replay timer
invariant, at depth 6, was stopped undecided after about 10 minutes, so they
are not part of the harness.

Earlier, abc pdr ran 540 s without a result on the same properties, reaching
frame 17 at most, and did no better in three other forms of the harness.

Bounded tasks
~~~~~~~~~~~~~

The bounded tasks reach depth 31, that is 31 cycles after reset, and check the
helper invariants as well. ``bmc_drop`` runs at reorder depth 2. With a window
of 4 flits and the harness round trip, the sender moves roughly one flit every
three cycles (an estimate from the pipeline stages, not a measurement), so
depth 31 covers about 10 flits and a loss with its resend, but not a wrap of
the 16 sequence numbers. Solver time roughly doubles per step from step 26.
They are the longest tasks of the proofs, with up to 442 s and 382 s of
processor time (see `Time limits`_). CI runs both at depth 24 (see `Proofs in
CI`_). The other engines were slower on ``bmc``: smtbmc with bitwuzla took
801 s, and smtbmc with yices was stopped at step 22 after 8 minutes, so the
bounded tasks stay on abc bmc3.

Credit proof
------------

``credit_bound`` proves the credit property in two parts, which together with
``seq_order`` cover the whole loop. A single model of two linked sides with
``bry_unpack`` does not finish, for the reasons given in `Why the link proofs
are split`_.

Credit transport
~~~~~~~~~~~~~~~~

``bry_credit_fv`` holds two ``bry_link_fv_core`` sides (``bry_pack``,
``bry_replay`` and ``bry_reorder``) at sequence width 4 and replay and reorder
depth 4, with R and W pools of 4 beats and AW, AR and B pools of 4 entries. Two
``bry_fv_channel`` instances join them, and each can lose or spoil any flit in
either direction. The link control is held in RUN with ``NAK_HOLDOFF`` 4,
``REPLAY_TIMEOUT`` 16 and ``RESP_WEIGHT`` 2, as in the sequencing harness.

Both packers may find any message staged in any cycle, and every receive buffer
may be drained in any cycle. ``bry_fv_rxbuf`` stands in for the buffers of
``bry_unpack``. It counts pushes and pops per channel and reports the count of
pops as the freed count, which is the rule of ``bry_unpack``. Its pushes are
free, except that a buffer never receives more entries than the far packer has
sent (``m_push_sent``). That assumption is the framing property, which the
second part proves on the real units. The payload is zero, because nothing on
this path reads it.

For both directions and all five channels, ``a_in_use_bound`` asserts that the
sender's credits in use never exceed the pool, and ``a_held_bound`` that the far
buffer never holds more than the sender counts in use. The ``induct`` task
proves them by k-induction over 4 cycles (smtbmc with bitwuzla), so the proof
is unbounded. The induction closes with four helper invariants, which are
asserted, not assumed:

=================  ==============================================================
Assertion          States
=================  ==============================================================
``a_inv_held``     The far buffer holds the entries pushed and not freed.
``a_inv_order``    Sent minus pushed, pushed minus freed and freed minus returned
                   add up to at most the pool, so the four counts lie in that
                   order.
``a_inv_channel``  A credit count in the channel register lies between the
                   returned and the freed count of its channel.
``a_inv_peer``     So does the count in the header register of ``bry_reorder``.
=================  ==============================================================

Message framing
~~~~~~~~~~~~~~~

``bry_frame_fv`` feeds one ``bry_unpack`` from one ``bry_pack`` through a
queue of two flits that releases a flit in any cycle, in order and at most one
a cycle, which is how ``bry_reorder`` releases the flits that ``seq_order``
proves it delivers. The packer gets back, in order, any credit count up to the
freed count. Staging and draining are free, and so is the data, except for the
marks that ``bry_fv_mark`` puts into the top bits of every data and strobe slot:
a body bit, an R bit, the slot's place in its beat and a strobe bit. Headers and
PAD slots leave those bits clear.

=================  ==============================================================
Assertion          States
=================  ==============================================================
``a_frame``        The parser marks as headers exactly the slots without the body
                   bit.
``a_push_sent``    For every channel, ``bry_unpack`` has pushed no more entries
                   than ``bry_pack`` has sent.
``a_push_count``   Five cycles after a flit is released, ``bry_unpack`` pushes
                   exactly the entries that the marks of the flit show
                   (``bry_fv_count``): the beats whose last data slot it holds,
                   and its AW, AR and B headers.
``a_row1_taken``   The queue takes row 1 of a flit in the cycle after row 0.
=================  ==============================================================

In simulation, ``a_held_bound`` of ``bry_link_credit_sva`` checks the
consequence of framing in every top-level test.

The ``frame`` task proves these assertions with abc bmc3 to depth 14. By then
three flits have reached the parser, a message has run into the next flit
(``c_carry``, step 11) and every channel has been pushed (step 11). The solver
time triples with every step from step 11, so depth 15 would need about
1,000 s of processor time and could not be given a limit of three times that
within 30 minutes.

What the credit proof cuts, and why the property still holds for the real
units:

- ``bry_protect`` and ``bry_lsm`` are left out. The channel presents a spoiled
  flit with both rows invalid and a free header, which is how ``bry_protect``
  presents a flit that fails its CRC or FEC check. A corrupted flit that passes
  the CRC is outside every proof.
- ``bry_axi_sub`` and ``bry_axi_mgr`` are replaced by free staging and free
  draining. Anything they can stage or take is among those choices, and the
  packer checks credit for every message whatever is staged.
- In the transport part, ``bry_fv_rxbuf`` counts like ``bry_unpack`` and pushes
  no more than the framing part allows. That part is bounded, so the whole
  credit property is unbounded only under the framing assumption, which holds
  to depth 14 on the real units.
- The transport part carries a zero payload. Neither ``bry_replay`` nor
  ``bry_reorder`` reads slot content, and ``seq_order`` proves that they
  deliver every slot unchanged.
- The framing part connects the two units without ``bry_replay`` and
  ``bry_reorder``. ``seq_order`` proves that they deliver the packer's flits
  exactly once and in order, and the queue covers any release timing they
  have, up to two flits behind.

=================  ===============================================  ======
Task               Cover                                            Step
=================  ===============================================  ======
``cover``          an empty R or W pool (``c_pool_empty``)          3
``cover``          an empty AW, AR or B pool                        6
``cover``          a credit returned to an empty pool               9 to 17
                   (``c_credit_back``), every channel
``frame_cover``    two flits released in consecutive cycles         8
                   (``c_back_to_back``)
``frame_cover``    a message carried into the next flit             11
                   (``c_carry``)
``frame_cover``    a push into every buffer (``c_push``)            11
=================  ===============================================  ======

Response bound proof
--------------------

``bry_resp_fv`` uses the same two sides on a clean channel in both directions.
The far side stages the responses of a free far memory as ``bry_axi_mgr``
does, R beats in ``bry_axi_mgr_rstage`` and B responses in a ``bry_fifo``, both
4 deep. Requests (AW, AR and W) are staged freely beside them and compete for
the far packer. The near side sends only NULL flits, which carry its acks and
credits. Its own requests would travel in the other direction, where they
change no header that the far side receives.

Each near buffer is a ``bry_fv_rxbuf`` that every released flit fills five
cycles after its release, with the entries that its marks show. That is
the latency and the count that ``a_push_count`` proves on ``bry_unpack``. An
entry can leave in the cycle after its push, because ``bry_fifo`` writes it
straight into its prefetch stage while that has room. The
near buffers give up an R beat and a B response in every cycle, as
``bry_axi_sub`` does while the near manager holds READY high. Requests leave
their buffers freely.

A response is pending from the cycle the far staging takes it until it leaves
the near buffer. ``a_resp_bound`` asserts that while any response is pending,
one leaves the near buffer at least every N = 33 cycles. ``bry_axi_sub``
presents it on ``s_axi`` from its output register in the next cycle, so one
reaches the port at least every 34 cycles.

N is the round trip of the harness in the worst case, in which the far packer
has used all 4 R credits and the next R message waits for them:

=====================================================  ======
Step                                                   Cycles
=====================================================  ======
last beat leaves the near buffer, freed count updated  1
wait for a row 0 header with the R count               up to 9
channel, header and returned count registers           3
end of a W message in progress (37 slots)              up to 4
issue of row 0 until ``bry_replay`` takes it           up to 3
row 0 sent until the near ``bry_reorder`` releases it  3
beat ending in the next flit                           up to 2
release until the beat leaves the near buffer          6
closed send window until the ack returns (estimate)    up to 2
**Total**                                              **33**
=====================================================  ======

The R count waits because each header carries the count of one channel, in
turn, one flit each. The R header of the next message follows in the last row
of a W message that started while R had no credit.

The rows come from the RTL and from cover traces, except the last, which is
an allowance for the ack path. The proof checks the total. ``a_credit_return``
also checks the first three rows on their own: while the far packer's returned
count of a channel lags the near freed count, it moves at least every 13
cycles. That check, in the ``return`` task, can fail within a few credit returns, so
the depth covers many of them, while a wait longer than N could first show
near step 44.

The ``bmc`` task proves the bound with abc bmc3 to depth 44. The far packer
runs out of R credit by step 4 (``c_credit_wait`` shows a wait while it has
none, at step 7) and the first response leaves the near buffer at step 15, so
the depth covers one wait for returned credit. An earlier run of the harness
with N = 24 found no longer wait either, to depth 38. The solver takes about
2 s to reach step 36 and then 20 to 70 s a step, 294 s to step 43 at a load
average near 9, which sets the depth.

================  ================================================  ======
Task              Cover                                             Step
================  ================================================  ======
``cover``         a wait while the far packer has no R credit       7
                  (``c_credit_wait``)
``cover``         an R beat leaves with more responses behind it    15
                  (``c_resp_delivered``)
``cover``         a wait of 16 cycles (``c_resp_late``)             19
================  ================================================  ======

Why the link proofs are split
-----------------------------

The earlier harness held two whole sides (``bry_axi_sub``, ``bry_axi_mgr``,
``bry_pack``, ``bry_replay``, ``bry_reorder`` and ``bry_unpack``) at the
product's widths, because the message layout fixes a slot at 128 bits and a
beat at 8 slots. Yosys read and mapped it in about 2.5 minutes with 2.2 GB. Its
credit assertions then reached 429,382 flop bits in multi-bit cells, mostly the
W staging of ``bry_axi_sub`` (64 beats of 1,152 bits a side, 154,692 bits for
both), the R staging of ``bry_axi_mgr`` (134,558), the R and W buffers of
``bry_unpack`` (43,824), the replay and reorder rows (31,776) and the parser's
pipeline (12,376).

The beats reach the credit counts because the parser sizes a message as if one
started at every slot, from the tag, beat count and full flags in bits 21:0.
Any slot can be a header as far as the netlist shows, so the low bits of every
128-bit piece of every staged beat feed the credit counts through the packer's
slot select, the replay and reorder rows and the parser. The staging and buffer
RAMs start with free contents, so cutting the port data to 2 bits did not make
those bits constant, and cells such as ``$shiftx`` and memory words kept all
1,024 bits until ``techmap`` split them. After ``techmap`` and ``opt_clean`` 11
bits of every slot stay in the cone.

==========================================  =========  =======================================
Model                                       Flop bits  Result in 600 s
==========================================  =========  =======================================
two sides with ``bry_unpack``, both ways    8,758      abc bmc3 to step 16, smtbmc yices
                                                       covers of the first credit return at
                                                       steps 17 to 23
two sides with ``bry_unpack``, one way      4,414      abc bmc3 to step 16, smtbmc yices to
                                                       step 14, abc pdr no result
``bry_pack`` straight into ``bry_unpack``              abc bmc3 to steps 12 to 14 in 40 to
                                                       120 s, tripling with every step
==========================================  =========  =======================================

In the first two models each side held ``bry_pack``, ``bry_replay``,
``bry_reorder`` and ``bry_unpack`` with free staging and draining, and the
first carried data both ways.

The last model has no link at all, and restricting it to R and B traffic,
cutting the credit returns or checking only the pushes against the sent counts
scaled the same way. Framing from the packer to the unpacker is therefore what
the solver cannot carry far, so the proofs above bound it on its own and keep
the link models free of slot content. The preparation scripts run ``techmap``
and ``opt_clean`` before ``opt -fast``, which keeps the framing model's
preparation near 70 s.

Concurrent checkers
-------------------

Every property is also written as concurrent SVA in a checker that Verilator
runs.

======================================  ===================================================
Property                                Checker
======================================  ===================================================
R and B hold, B after WLAST, RLAST      ``bry_axi_sub_sva`` (``a_r_hold``, ``a_b_hold``,
                                        ``a_b_after_wlast``, ``a_r_known``, ``a_rlast``,
                                        ``a_w_after_aw``, ``a_writes_bound``)
AW, W and AR hold, W after AW, WLAST    ``bry_axi_mgr_sva`` (``a_aw_hold``, ``a_w_hold``,
                                        ``a_ar_hold``, ``a_w_after_aw``, ``a_wlast``)
Flit delivery                           ``bry_link_order_sva`` (``a_release_sent``,
                                        ``a_release_seq``, ``a_release_data``,
                                        ``a_tag_room``)
Credits                                 ``bry_link_credit_sva`` (``a_in_use_bound``,
                                        ``a_held_bound``)
Response bound                          ``bry_link_resp_sva`` (``a_resp_r_bound``,
                                        ``a_resp_b_bound``)
======================================  ===================================================

The cover of a W burst that completes while AWREADY stays low is also in
``bry_axi_mgr_wfirst_sva`` in ``formal/``, which binds itself to
``bry_axi_mgr``.

``bry_link_order_sva`` and ``bry_link_credit_sva`` span both instances, so
they are bound into the two-instance testbench, once per direction. The order
checker keeps every payload that ``bry_replay`` takes, at full width, by its
count since the sender's last reset or clear, and compares each flit that the
far ``bry_reorder`` releases with it. From a clear or reset of the sender it
skips the checks until the receiver has cleared too, because flits of the old
sequence can still be released in between. The credit checker skips its
checks from a clear of either side until the other side has cleared, because
the far buffer keeps its entries until its own clear.

Both checkers also held in every run listed under `Response bound in
simulation`_.

Response bound in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bry_link_resp_sva`` is bound into the two-instance testbench once per
direction. It counts the R beats and B responses that the far ``m_axi`` has
accepted and the near ``s_axi`` has not yet returned. For R and B separately,
it counts the cycles in which at least one response is owed, none is returned
on that channel and the near manager refuses none (VALID high with READY
low). A return or a refusal restarts the count, which must stay below

   N = 2 x (31 + C)

where 31 + C is the ack loop of the interface specification (Replay timeout)
and C is the channel round trip. The checker reads C from the two channel
models, so N follows a test that changes the delay. With 87 cycles each way
C is 174 and N is 410 cycles. At the modeled round trip of 192
cycles N would be 384.

The first ack loop covers the crossing of one response. It waits in the R or
B staging of ``bry_axi_mgr`` behind at most one request message, which
``RESP_WEIGHT`` lets through after that many responses and which takes at
most 37 slots (5 cycles). It then goes out in the next flit and takes the
one-way delay, the receive and release stages, the 6 cycles from release to
the head of the receive buffer and ``bry_axi_sub``. Together these are
shorter than the ack loop, which holds both one-way delays and 31 cycles of
pipeline. The second ack loop covers a sender that still waits for acks or
credits on their way when a check window opens. Credit does not otherwise
hold a response back while the near manager takes responses. The R pool of
512 beats exceeds the 180 or so beats that one credit loop holds in flight,
and the B pool of 64 entries equals the number of writes that can be
outstanding.

The count restarts, and the check is held off, in these windows:

- while either instance is not ``LINK_UP`` (``data_ok`` low), which covers
  training, retraining and the link-state handshake;
- from a clear or reset of either instance until both have cleared and the
  far ``m_axi`` has completed every request issued before its clear, an AR or
  AW presented at the clear included. The far manager port discards those
  responses and the near port completes its own requests with SLVERR, so the
  count of owed responses restarts at zero;
- around replays: while the near receiver reports a NAK, for 4 cycles after
  the far replay unit resends a flit, and for one ack loop after the channel
  model spoils or drops a flit in either direction. A lost flit in the
  reverse direction can stall the far sender on acks or credits, and the ack
  loop covers that stall.

The check is disabled around replays rather than given a bound that covers
them. The recovery figures of one lost flit (192 + 24 cycles) and of a
corrupted resend (216 + ``NAK_HOLDOFF`` + 2 cycles) are checked against
their own limits by ``lost_flit``, ``resend_corrupt`` and ``drop_catch_up``.

A response that the near port completes locally (an illegal burst, or SLVERR
after a clear) lowers the count, which stops at zero. Such a completion can
hide an owed response from the check for a while, but never makes it fail.

The checker was run in the 55 top-level runs that the regression list held
when these figures were taken, at the list's seeds and error rates, and held
in all of them. The table gives the longest wait of either direction and
channel. Cycles checked are the cycles with a response owed while the check
ran, summed over both directions, and held off are those in an excused
window.

======================================================  ============  =====  =======  ========
Test                                                    Longest wait  N      Checked  Held off
======================================================  ============  =====  =======  ========
``rd_stream``, seed 3                                   110           410    35,311   0
``mix_bidir``, seed 1                                   114           410    71,634   0
``rand_traffic``, seed 1                                115           410    9,610    0
``rand_traffic``, seed 5, FLIT_ERR 200, BYTE_ERR 20     172           410    2,591    7,598
``replay_storm``, seed 11, FLIT_ERR 1000, BYTE_ERR 100  65            410    26,491   8,970
``peer_reset``, seed 1                                  110           410    999      0
``link_fail``, seed 1                                   115           410    4,047    982
``held_ready_reset``, seed 1                            114           410    8,349    0
``retrain``, seed 1                                     116           410    15,823   1,610
``lost_flit``, seed 1                                   110           410    14,000   306
``drop_catch_up``, seed 1, REORDER_DEPTH 128            110           410    2,365    1,276
``reset_quiet``, seed 1, 600 cycles from A to B         624           1,436  1,892    0
The other 41 runs                                       57 to 119     410
======================================================  ============  =====  =======  ========

In most runs the longest wait is about 110 cycles, the time that the first
response after a pause takes to cross (87 cycles of it in the channel), well
inside the first ack loop of N. The table leaves out ``bring_up`` and
``regs``, which carry no responses, so their check never runs.

To see the check fail, a copy of the RTL (not kept) held the head of the R
receive buffer back from ``bry_axi_sub`` for 2,000 cycles after its first 100
beats. ``rd_stream`` (seed 3) then stopped at cycle 2,013 on
``a_resp_r_bound`` of the B to A checker, 410 cycles into the hold, with 532 R
beats owed. The same was not tried for B.

Not proved
----------

- Nothing crosses ``bry_protect`` or ``bry_lsm``. Training, retraining, link
  failure and the clear are outside the sequencing, credit and response
  harnesses.
- The unit proofs of RLAST and WLAST are bounded.
- CI runs the bounded ``seq_order`` tasks to depth 24, not 31.
- Framing from ``bry_pack`` to ``bry_unpack`` is proved to depth 14 only, and
  the unbounded credit proof assumes it.
- The response bound is proved to depth 44, on a clean channel, with requests
  sent from one side only, and up to the near receive buffers, which stand in
  for ``bry_unpack``. Around replays it is checked only in simulation, by
  ``bry_link_resp_sva``.
