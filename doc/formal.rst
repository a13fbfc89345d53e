Formal verification
===================

The SymbiYosys proofs check, at small sizes, the properties that simulation
misses most easily: the AXI handshake rules of the two ports, exactly-once and
in-order delivery of sequenced flits, credit bounds and a response bound on a
clean channel. The unit harnesses wrap ``bry_axi_sub`` and ``bry_axi_mgr``
alone in a free environment. The sequencing harness joins two
``bry_replay`` and ``bry_reorder`` pairs through a channel that loses and
spoils flits. The link harness joins two instances of the link layer
(``bry_axi_sub``, ``bry_axi_mgr``, ``bry_pack``, ``bry_replay``,
``bry_reorder`` and ``bry_unpack``, without ``bry_protect`` and ``bry_lsm``)
through the same channel.

Running the proofs
------------------

=====================================================================  ==================================================
Command                                                                What it does
=====================================================================  ==================================================
``make formal``                                                        Every proof
``make formal PROOF=seq_order``                                        One proof
``make formal PROOF="axi_sub_handshake axi_mgr_handshake seq_order"``  The three proofs that pass, at full depth
``make formal PROOF=formal/ci.list``                                   The proofs that CI runs, at the depths of the list
``bash formal/run.sh NAME DIR``                                        The same without make, work files in DIR
=====================================================================  ==================================================

Each proof is one ``.sby`` file in ``formal/``. ``run.sh`` runs the tasks of
every selected proof together, at most three at a time (``FORMAL_JOBS``
changes the limit), reports each task as it starts, with its time limit, and
as it ends, with its run time and the load average. It then prints one line
per proof with the result of every task, its engine, its depth (or
``unbounded``) and its run time, and last the longest task against its limit.
It exits non-zero when any task fails, errors, times out or stays undecided.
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

Proofs
------

The run times below were measured with ``make formal PROOF=NAME``, three
tasks at a time, on an 8-core machine shared with other builds, at one-minute
load averages between 17 and 21. The cover tasks of the unit proofs took 37 s
(``axi_sub_handshake``) and 28 s (``axi_mgr_handshake``). In this run the
``bmc`` task of ``seq_order`` reached its 600 s limit after checking 29 of its
31 steps, so the full ``seq_order`` proof failed. In earlier runs at load
averages between 9 and 14, with ``seq_order`` one task at a time, the tasks
took 63 s, 202 s, 69 s, 402 s, 235 s, 101 s, 570 s and 501 s in the order of
the table, and every task passed.

=====================  =======================================================  ============================  ========  ======
Proof                  Shows                                                    Engine and depth              Run time  Result
=====================  =======================================================  ============================  ========  ======
``axi_sub_handshake``  R and B on ``s_axi`` hold VALID and payload until        ``prove``: abc pdr,           72 s      pass
                       READY. B comes only for a write whose WLAST was          unbounded
                       accepted. W is accepted only after its AW, and the
                       write table never exceeds ``MaxOutstanding``.
                       R comes only for an outstanding read, with RLAST         ``rlast``: smtbmc             167 s     pass
                       exactly on its last beat.                                bitwuzla, depth 13
``axi_mgr_handshake``  AW, W and AR on ``m_axi`` hold VALID and payload until   ``prove``: abc pdr,           46 s      pass
                       READY. No W beat is presented before the AW of its       unbounded
                       burst.
                       WLAST is exactly on beat ``len+1``.                      ``wlast``: smtbmc             326 s     pass
                                                                                bitwuzla, depth 20
``seq_order``          Every DATA flit that ``bry_replay`` takes is released    ``prove``: smtbmc bitwuzla,   351 s     pass
                       by the far ``bry_reorder`` exactly once, in order and    k-induction depth 10,
                       with its own payload, and the helper invariants hold.    unbounded, reorder depth 4
                                                                                ``prove_drop``: smtbmc        136 s     pass
                                                                                bitwuzla, k-induction depth
                                                                                10, unbounded, reorder
                                                                                depth 2
                       The same to a bounded depth.                             ``bmc``: abc bmc3, depth 31,  603 s     timeout
                                                                                reorder depth 4
                                                                                ``bmc_drop``: abc bmc3,       595 s     pass
                                                                                depth 31, reorder depth 2
``credit_bound``       For every channel the sender's credits in use never      ``check``: abc bmc3,          none      no result
                       exceed the far pool, and the far receive buffer never    depth 40
                       holds more than the sender counts in use.
``resp_bound``         On a clean channel, while any response waits between     ``check``: abc bmc3,          none      not run
                       the far ``m_axi`` and the near ``s_axi``, one reaches    depth 60
                       ``s_axi`` at least every 48 cycles.
=====================  =======================================================  ============================  ========  ======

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
31, because at depth 31 they run close to or past their 600 s limit on a
loaded machine (see `Bounded tasks`_). Depth 24 still spans step 23, at which
``cover_drop`` reaches the delivery of a dropped flit. The unbounded
``prove`` and ``prove_drop`` tasks run in CI unchanged, and ``make formal
PROOF=seq_order`` keeps depth 31. ``credit_bound`` and ``resp_bound`` are
left out, because the model preparation of their link harness does not
finish (see `Link harness`_).

The table gives four runs of the step alone, each in a job pool of eight
slots as ``.ci/run`` makes it, on the 8-core machine shared with other
builds. The first two ran four tasks at a time. The second failed, because
``prove`` of ``seq_order`` timed out, and the step now runs three at a time.

===============================  ==========================  ======  =============  ==============  ============  ============
Task                             Engine and depth            Limit   Run 1          Run 2           Run 3         Run 4
                                                                     4 at a time,   4 at a time,    3 at a time,  3 at a time,
                                                                     load 12 to 23  load 10 to 15   load 6 to 18  load 5 to 14
===============================  ==========================  ======  =============  ==============  ============  ============
``axi_mgr_handshake`` ``prove``  abc pdr, unbounded          1500 s  97 s           84 s            70 s          28 s
``axi_mgr_handshake`` ``wlast``  smtbmc bitwuzla, depth 20   1500 s  648 s          786 s           498 s         324 s
``axi_mgr_handshake`` ``cover``  smtbmc yices, depth 24      1500 s  38 s           41 s            41 s          18 s
``seq_order`` ``prove``          smtbmc bitwuzla, unbounded  600 s   556 s          603 s, timeout  362 s         234 s
``seq_order`` ``prove_drop``     smtbmc bitwuzla, unbounded  600 s   224 s          230 s           170 s         89 s
``seq_order`` ``bmc``            abc bmc3, depth 24          600 s   305 s          316 s           148 s         115 s
``seq_order`` ``bmc_drop``       abc bmc3, depth 24          600 s   208 s          244 s           99 s          79 s
``seq_order`` ``cover``          smtbmc yices, depth 28      600 s   16 s           17 s            14 s          10 s
``seq_order`` ``cover_drop``     smtbmc yices, depth 28      600 s   26 s           28 s            19 s          14 s
``axi_sub_handshake`` ``prove``  abc pdr, unbounded          1500 s  86 s           98 s            50 s          46 s
``axi_sub_handshake`` ``rlast``  smtbmc bitwuzla, depth 13   1500 s  194 s          281 s           171 s         171 s
``axi_sub_handshake`` ``cover``  smtbmc yices, depth 24      1500 s  24 s           45 s            18 s          16 s
The whole step                                                       665 s, pass    797 s, fail     658 s, pass   482 s, pass
===============================  ==========================  ======  =============  ==============  ============  ============

``prove`` of ``seq_order`` is the task closest to its limit. It needs about
230 s of processor time, and alone it took 229 s at a load average near 15.
The kernel shares the processors between the login sessions that have work
(``sched_autogroup_enabled`` is 1), and every task of the step runs in one
session, so the tasks divide that session's part of the machine between
them. With the builds of other sessions on the machine, the task took 234 s
to 603 s in the step. On a machine that runs only CI, the pool keeps one job
per core and the task should take close to its 229 s, but this has not been
measured.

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

Both cover tasks run to depth 28 with smtbmc yices and took 10 s and 15 s.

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
setting. Each task has a
``timeout`` of 600 s, the ten minutes given to one proof task. The solver
makes the difference, and the helper invariants are unchanged: earlier runs
of the same induction with yices took 1,529 s to 1,640 s for ``prove`` and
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
helper invariants as well. ``bmc_drop`` runs at reorder depth 2. With a window of
4 flits and the harness round trip, the sender moves roughly one flit every
three cycles (an estimate from the pipeline stages, not a measurement), so
depth 31 covers about 10 flits and a loss with its resend, but not a wrap of
the 16 sequence numbers. Solver time roughly doubles per step from step 26.
In ``make formal PROOF=seq_order``, one task at a time at a load average
between 10 and 13, they took 570 s and 501 s, close to their 600 s limit.
Three tasks at a time at load averages between 17 and 21, ``bmc`` timed out
at 603 s after checking 29 of its 31 steps, and ``bmc_drop`` passed in 595 s.
In a further run of the same six tasks, three at a time at load averages
between 8 and 12, ``bmc`` timed out again at 601 s (``prove`` took 395 s),
and that run was stopped before ``bmc_drop`` ended.
CI therefore runs both at depth 24 (see `Proofs in CI`_).
The other engines were slower on ``bmc``: smtbmc with bitwuzla took 801 s,
and smtbmc with yices was stopped at step 22 after 8 minutes, so the bounded
tasks stay on abc bmc3.

Link harness
------------

``bry_link_fv`` holds two ``bry_link_fv_side`` instances at sequence width 4,
replay and reorder depth 4, R and W buffers of 4 beats, AW, AR and B queues of
4 entries and ``MaxOutstanding`` 2, joined by two ``bry_fv_channel``
instances. ``bry_pack`` and ``bry_unpack`` build and parse messages whose
layout fixes the slot width at 128 bits, and the AXI data is 1,024 bits, so
this harness runs the units at the product's widths. The ``bry_link_if`` of
each side comes from the harness: ``clear`` low, ``open`` high, the handshake
state FRESH for one cycle, SYNC for two and then RUN, ``data_ok`` high in RUN.
The timers are registers loaded in reset with ``NAK_HOLDOFF`` 4,
``REPLAY_TIMEOUT`` 16 and ``RESP_WEIGHT`` 2.

Each ``s_axi`` is driven by a free manager that issues legal INCR bursts of one
or two beats with two IDs, and each ``m_axi`` by ``bry_fv_axi_mem``, an
in-order subordinate with free READY and VALID timing. Data on both ports is
cut to 2 bits, and addresses to 8 bits.

The credit properties read ``in_use`` of the sender's ``bry_pack`` and the
buffer counts of the far ``bry_unpack``. The response bound counts B and R
transfers that leave the far ``m_axi`` and reach the near ``s_axi``, and
asserts that while any is pending one reaches ``s_axi`` at least every 48
cycles, with READY held high by the near manager and no loss on the channel.

Neither proof has run to a result. With the preparation script now in
``credit_bound.sby`` (``hierarchy``, ``proc``, ``flatten``, ``memory_map``,
``opt -fast``), Yosys takes about four minutes to read and map the two
instances, and the ``check`` pass of the preparation that sby adds before the
engine then ran for ten minutes without finishing, so the bounded engine never
started. A version of the script that began with ``prep`` sat in its own
``check`` pass for six minutes before it was stopped. A second attempt
mapped every cell to single bits and kept only the input cone of the
assertions and assumptions: the cone still held about 1.3 million cells and
300,000 flop bits. Which paths pull the 1,024-bit beats into the cone has not
been analysed. ``resp_bound`` uses the same harness and
preparation and was not started. The depths in the table are starting values,
and the response bound of 48 cycles has not been checked against the harness
round trip. Both proofs therefore fail in ``run.sh``.

A smaller model would need ``bry_pack`` and ``bry_unpack`` to take a narrow
beat and slot width, which their message formats do not allow today, or a
harness that drives the packer's staging and the unpacker's outputs directly
in place of ``bry_axi_sub`` and ``bry_axi_mgr``.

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
C is 174 and N is 410 cycles. At the requirements' modeled round trip of 192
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

The checker was run in every top-level test of the regression list, at the
list's seeds and error rates, and held in all of them. The table gives the
longest wait of either direction and channel. Cycles checked are the cycles
with a response owed while the check ran, summed over both directions, and
held off are those in an excused window.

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
The other 43 runs                                       57 to 119     410
======================================================  ============  =====  =======  ========

In most runs the longest wait is about 110 cycles, the time that the first
response after a pause takes to cross (87 cycles of it in the channel), well
inside the first ack loop of N. ``bring_up`` and ``regs`` carry no responses, so their check
never runs.

To see the check fail, a copy of the RTL (not kept) held the head of the R
receive buffer back from ``bry_axi_sub`` for 2,000 cycles after its first 100
beats. ``rd_stream`` (seed 3) then stopped at cycle 2,013 on
``a_resp_r_bound`` of the B to A checker, 410 cycles into the hold, with 532 R
beats owed. The same was not tried for B.

Not proved
----------

- Nothing crosses ``bry_protect`` or ``bry_lsm``. Training, retraining, link
  failure and the clear are outside the sequencing and link harnesses.
- The unit proofs of RLAST and WLAST are bounded.
- CI runs the bounded ``seq_order`` tasks to depth 24, not 31.
- Liveness is not proved, because the response bound proof has not run. The
  bound is checked only in simulation, by ``bry_link_resp_sva``.
