Measured results
================

The figures below come from the two-instance testbench, with the channel's
one-way delay set so that the measured ack loop is 191 cycles against the
modeled 192. Unless a row says otherwise, the replay and reorder depths are
the default 256. Each row names the make target that measured it, and you
repeat a figure by running that target. The synthesis, gate-level and layout
figures are in Implementation.

Throughput
----------

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Error-free R data, 16-beat reads, one direction, 20,000 cycles
     - at least 104 B/cycle
     - 116.36 B/cycle
     - ``make test TEST=rd_stream SEED=3``
   * - R plus W data, 50/50 mix, each direction
     - at least 96 B/cycle
     - 114.59 B/cycle each way
     - ``make test TEST=mix_bidir SEED=1``
   * - ``replay_storm``, share of the error-free figure
     - at least 97%, 0 lost, duplicated or reordered
     - 99.8% (116.18 B/cycle), 0, 0, 0
     - ``make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100``
   * - ``replay_storm``, further seeds
     - at least 97%, 0 lost, duplicated or reordered
     - 99.9% at seed 12, 99.9% at seed 13, 0 lost, duplicated or reordered
     - ``make test TEST=replay_storm SEED=12 FLIT_ERR=1000 BYTE_ERR=100``,
       ``SEED=13``
   * - Peak reorder occupancy under ``replay_storm``
     - none stated, below the 256-flit reorder buffer
     - 106 to 189 flits at seeds 14 to 20, from the testbench's STATS line of
       the receiving instance
     - ``dv/sweep.sh build/tb dv/tests/sweep.list OUT``
   * - ``replay_storm`` with 4-beat reads
     - stated limit, no target
     - 94.2% (109.63 against 116.36 B/cycle) at seed 11. 85.6% to 92.5% at
       seeds 12 to 20 in the seed sweep, before the resend-run and retrain
       changes.
     - ``make test TEST=replay_storm_4beat SEED=11 FLIT_ERR=1000
       BYTE_ERR=100``, and ``dv/sweep.sh`` for seeds 12 to 20. The job list of
       that sweep was not kept in the repository.

The error-free reference is 116.36 B/cycle at every seed, yet the
``replay_storm`` figure exceeds 100% at 9 of 17 sweep seeds, so the
20,000-cycle window carries a few points of noise. Seed 21 passes at 97.6%.

Buffer depths of 128
--------------------

You build a simulator with other depths by adding ``DEPTH=n`` (replay and
reorder) or ``REORDER_DEPTH=n`` (reorder alone) to ``make test``. The reasons
for the default of 256 are given in Implementation (Buffer sizes).

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - ``replay_storm`` at depths of 128
     - at least 97%, 0 lost, duplicated or reordered
     - A miss. Seeds 1 to 30 give 95.28% at worst (110.87 against 116.36
       B/cycle, seed 14) and 99.48% at best (seed 7), with a median of
       97.19%. Of the 30 seeds, 12 fall below 97%. No transaction was lost,
       duplicated or reordered at any seed, and each failing run failed on
       its rate alone.
     - ``dv/sweep.sh build/tb_d128 dv/tests/sweep_depth128.list OUT`` after
       ``make sim DEPTH=128``
   * - ``replay_storm`` at a reorder depth of 128, replay depth 256
     - at least 97%, 0 lost, duplicated or reordered
     - 89.2% to 100.0% at seeds 14 to 20, below 97% at seeds 14, 15 and 20 (a
       miss), 0 lost, duplicated or reordered. Before the resend-run and
       retrain changes of ``bry_replay``, 92.4% to 99.0%, below 97% at five
       seeds.
     - ``dv/sweep.sh`` with ``replay_storm`` seeds 14 to 20 on the
       ``REORDER_DEPTH=128`` simulator. The job list of that sweep was not
       kept in the repository.

With the send window of 256 against a reorder buffer of 128, the receiver
drops flits that arrive too far ahead (97 to 364 a run in the earlier sweep)
and asks for them again. The efficiency then falls below 97% at three of
seven seeds (89.2% at worst), and at five before the resend-run changes. Both
depths default to 256, where every seed run reaches the target.

With both depths at 128 the receiver dropped no flit ahead of its reorder
buffer in the 30-seed sweep. The sending instance ran out of replay entries
instead, and its STATS line counts 182 to 788 null flits a run that were sent
for want of a free entry.

Seed sweeps
-----------

``dv/sweep.sh build/tb LIST OUT`` runs the top-level tests of a job list two
at a time and prints one result line per run. When the list holds
``replay_storm`` runs, it then prints their worst, best and median share of
the error-free figure. You build the simulator first with ``make sim``. The
sweep cannot set the depths itself, so you give it the folder of a simulator
built with ``DEPTH=n`` (``build/tb_d128`` for ``make sim DEPTH=128``).

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Seed sweep, default depths
     - every run passes
     - Measured before the resend-run and retrain changes of ``bry_replay``,
       not repeated since. 212 of 212 runs pass with the resend check on:
       ``rand_traffic`` seeds 3 to 40 at three error rates, ``mix_bidir`` 2 to
       10, ``replay_storm`` 14 to 30 (97.6% to 101.0%),
       ``replay_storm_4beat`` 12 to 20, and nine loss and retrain tests at
       seeds 2 to 8.
     - ``dv/sweep.sh``. The job list of that sweep was not kept in the
       repository.
   * - Seed sweep on the present RTL
     - every run passes
     - 85 of 85 runs pass with each test's own checks, on the testbench with
       the shared register map: ``retrain_during_replay`` (resend-run check
       on), ``retrain``, ``one_side_retrain``, ``link_fail_partial``,
       ``full_resend_held``, ``full_resend_overtake``,
       ``resend_lost_in_run``, ``train_fail``, ``lost_flit`` and
       ``resend_corrupt`` at seeds 2 to 8, ``replay_storm`` 14 to 20 (98.7%
       to 101.0%, 0 lost, duplicated or reordered), ``rand_traffic`` 3 to 10
       with errors.
     - ``dv/sweep.sh build/tb dv/tests/sweep.list OUT`` after ``make sim``

``lost_flit``, ``resend_corrupt``, ``two_lost``, ``range_nak_wrap`` and
``loss_ab`` place their losses by construction. A seed moves only the link-up
time by a few cycles, and seeds 2 to 8 of the sweep gave the same figures.
``double_loss`` alternates between losses 20 and 60 flits apart.

Loss recovery
-------------

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - In-order release delay of one lost flit
     - at most 192 + 24 = 216 cycles
     - 210 cycles at the R port (208 on the wire)
     - ``make test TEST=lost_flit SEED=1``
   * - Two losses 20 and 60 flits apart
     - nothing lost, duplicated or reordered
     - Pass, release held 414 cycles, longest R gap 211 cycles
     - ``make test TEST=double_loss SEED=1``, ``SEED=2``
   * - Corrupted resend, recovery
     - at most 216 + ``NAK_HOLDOFF`` + 2 = 474 cycles
     - 466 cycles
     - ``make test TEST=resend_corrupt SEED=1``
   * - Ack loop
     - 192 cycles modeled
     - 191 cycles
     - ``make test TEST=rd_stream SEED=3``
   * - Ack loop at the replay unit, smallest usable ``REPLAY_TIMEOUT``
     - at most 31 + C = 205 cycles, C = 174 in the testbench
     - 204 cycles (block 30, channel 174). 205 starts no full resend, 200
       does.
     - ``make test TEST=replay_timeout_clean SEED=1``,
       ``TEST=replay_timeout_short``
   * - Release delay with a range NAK across the sequence wrap, and with
       losses from A to B
     - at most 216 cycles
     - 214 cycles, and 208 to 210 cycles
     - ``make test TEST=range_nak_wrap SEED=1``, ``TEST=loss_ab``
   * - Flits dropped ahead of a 128-deep reorder buffer, catch-up
     - range NAK within 216 cycles of the fill, lost flit within 474 cycles
     - 191 cycles, 466 cycles. 130 flits resent for 129 NAK'd, no resend
       repeated without a NAK that came after it.
     - ``make test TEST=drop_catch_up SEED=1 REORDER_DEPTH=128``
   * - A resend lost again inside a range resend
     - recovery within 216 + ``NAK_HOLDOFF`` + 2 = 474 cycles
     - 364 cycles from the lost resend to the flit's first R beat at the far
       port
     - ``make test TEST=resend_lost_in_run SEED=1``

Repeated resends
~~~~~~~~~~~~~~~~

``check_repeats`` lets a flit go again for a NAK that reached the sender at
least 191 cycles after the flit's last resend (both channel delays and the
far turn of 17 cycles). Stale NAKs arrived 189 cycles after the resend, so
the margin is one header period, and a longer far turn would let a wasted
resend pass unflagged. The check counts second sends only. A first resend of
a flit that the far side already holds is not counted.

In ``release_arrive`` (``REPLAY_TIMEOUT`` of 1) B resent flit 0 a second time
for a SINGLE NAK 0 that A sent before B's full resend reached it, and A
dropped the duplicate (CNT_NAK_RX 1, CNT_RESEND 3 for a two-flit full
resend). The interface specification does not say how long a flit sent only
by a full resend counts as recently resent, and the repeated-resend check on
the wire counts every repeat as a due full resend at that timeout. It costs
one flit slot, and no data is wrong.

Regression and coverage
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Regression
     - every test passes
     - 99 of 99 runs pass in ``.ci/run`` on the present RTL, on a clean
       clone with an empty HOME.
     - ``make test``
   * - RTL line and branch coverage
     - at least 90% each
     - 99.8% of lines (1,577 of 1,580), 97.9% of branches (1,470 of 1,501)
     - ``make test``, then ``make coverage``
   * - Cover points
     - every point hit
     - 114 of 115 hit, 1 excluded with its reason in ``dv/coverage.vlt``
       (``c_b_full``, unreachable)
     - ``make coverage``
   * - Response bound in simulation
     - within N = 2 x (31 + C) cycles in every top-level test
     - ``bry_link_resp_sva`` in every direction: longest wait for a response
       172 cycles against N = 2 x (31 + C) = 410 (``rand_traffic`` seed 5
       with errors), 624 against 1,436 in ``reset_quiet``, measured when the
       regression had 55 runs. The checker is bound in all 95 top-level runs
       of the present list, which pass.
     - ``make test``

The testbench has these limits:

- ``reg_map`` compares the testbench's register package and the Python
  model's table with ``sw/bry_regs.h``. The header gives no masks for the
  counter registers, so their widths are not compared, and the RTL's own
  offsets are checked only by the ``regs`` test in simulation.
- Eight top-level lines run on the simulator that ``MACROS=1`` builds, with
  the RAM wrappers on the tiles of synthesis and layout. Every other test
  runs on the wrappers' behavioral models only, which never build the bank
  select and read steering. The mutant draw reads the units' files only, so
  no drawn row lies in the wrappers under ``rtl/prim/``.
- In a bound checker, ``$past`` of a combinational net returned stale values
  with Verilator 5.052, so the checkers keep their own history in flops.
- A swap of BID between two outstanding writes with the same BRESP cannot
  be seen at the ports.
- Two rules of the channel model's wire checks are the testbench's own,
  because the interface specification leaves them open: a running resend
  may still send an entry up to 40 cycles after a header freed it, and a
  repeat of a flit that only a full resend sent is accepted whenever a full
  resend was due.
- ``check_runs`` fails a new DATA flit sent after a retrain before a full
  resend, and ``check_repeats`` takes every retrain as making a full resend
  due. When a full resend started less than ``NAK_HOLDOFF`` before the
  retrain, the interface specification drops the retrain's full resend, so
  both checks are stricter than the specification there. No test reaches
  that case.
- The end-of-run release check in the test's drain step compares the
  counts of ``bry_link_order_sva`` after the drain. Once the receiver alone
  has cleared, nothing of the sender's session is compared until the sender
  clears too.
- No full resend or wasted repeat came up in the error runs of
  ``rand_traffic`` and ``replay_storm``, so those paths of the wire checks
  were exercised only against a planted fault in a scratch copy of the
  testbench.

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Mutants
     - every row killed or waived, at most two waived
     - 31 rows: the 29 rows of ``dv/mutants/ci.list`` killed, M21 and M25
       waived
     - ``make mutants``
   * - Waived mutants
     - proved equivalent by eqy or mcy
     - M21: 121 of 121 partitions proved (k-induction, 115 at depth 2, 6 at
       depth 6), 282 s, after the split of ``bry_protect_rx`` into its
       stages. M25: 195 of 195 proved at depth 2, 138 s, after the split of
       ``bry_pack`` into its row decision and two bit slices. The control
       rows, which change a valid flag's reset value, are found not
       equivalent with a trace.
     - ``make formal PROOF=m21_eq``, ``PROOF=m25_eq``,
       ``PROOF=m21_control``, ``PROOF=m25_control``

The equivalence proofs of M21 and M25 are not part of CI, and the mutant
runner does not check that a cited proof passes. The registers around each
changed line are left unmatched, so eqy proves that the mutant refines the
unit from an undefined start of those registers. That is eqy's own rule, and
it is slightly weaker than the same power-up state for both.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 18 18 44 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Handshake proofs of ``bry_axi_sub``, ``bry_axi_mgr``
     - VALID holds until READY, and B comes only after WLAST
     - Pass: handshake and ordering properties unbounded (abc pdr, 103 s and
       76 s), RLAST bounded at depth 13 (400 s wall, 96 s of processor time)
       and WLAST at depth 20 (738 s wall, 187 s of processor time), three
       tasks at a time at load averages of 14 to 17, on the RTL after the
       splits of ``bry_protect_rx`` and ``bry_replay``
     - ``make formal PROOF=axi_sub_handshake``, ``make formal
       PROOF=axi_mgr_handshake``
   * - ``seq_order`` proof
     - each sequenced flit is delivered once and in order, at sequence width
       4 with 4-flit buffers
     - Pass: unbounded by k-induction (smtbmc bitwuzla, induction length 10)
       at reorder depths 4 (429 s) and 2 (197 s), bounded at depth 31 (abc
       bmc3, 1,028 s and 927 s wall, 315 s and 292 s of processor time).
       The covers reach a lost flit's release and the drop path. At load
       averages of 13 to 17 in the full ``make formal`` run on the RTL after
       the split of ``bry_replay``, whose entry map, free list and replay RAM
       the helper invariants read. Before the split, alone, ``bmc`` took
       499 s and ``bmc_drop`` 396 s at load averages of 14 to 20.
     - ``make formal PROOF=seq_order``
   * - ``credit_bound`` proof
     - no credit exceeds its buffer
     - Pass: credit transport of two ``bry_pack``, ``bry_replay`` and
       ``bry_reorder`` sides over the lossy channel unbounded by k-induction
       (85 s), assuming framing. Framing from ``bry_pack`` to ``bry_unpack``
       bounded at depth 14 (769 s wall, 227 s of processor time). The covers
       reach an empty pool and a returned credit in every channel (219 s,
       328 s), at load averages of 14 to 18, on the RTL after the splits.
     - ``make formal PROOF=credit_bound``
   * - ``resp_bound`` proof
     - while the channel is clean, a pending response reaches its AXI port
       within a stated bound, at a stated depth
     - Pass: one response leaves the near receive buffer at least every 33
       cycles (34 at ``s_axi``), bounded at depth 44 (721 s wall, 340 s of
       processor time). Credit returns within 13 cycles (111 s). Covers
       reached (150 s), at load averages of 12 to 17, on the RTL after the
       splits.
     - ``make formal PROOF=resp_bound``
   * - Proofs in CI
     - every proof of ``formal/ci.list`` passes within its limits
     - Pass in ``.ci/run`` on the present RTL, on a clean clone with an
       empty HOME beside the simulator builds, the mutants and the
       regression, in 1,616 s (1,047 s in an earlier run beside a layout
       run). In ``.ci/run`` held to two cores (``taskset -c 6,7``) on an
       earlier tree, pass in 2,828 s beside the mutants and the regression,
       longest task ``resp_bound`` bmc 305 s against 1,020 s,
       ``credit_bound`` frame 259 s against 1,020 s. CI runs both handshake
       proofs, ``credit_bound`` and ``resp_bound`` whole and ``seq_order``
       with its bounded tasks at depth 24.
     - ``make formal PROOF=formal/ci.list``

Time limits
~~~~~~~~~~~

Every proof task has a wall-clock limit of three times its largest measured
processor time, at least 300 s and at most 1,800 s, in its ``.sby`` file. The
limits were set from runs before the splits of ``bry_protect_rx`` and
``bry_replay``. In the full ``make formal`` run after the splits (three tasks
at a time on three cores shared with other builds, load averages of 11 to 19)
every task passed, but a task took 1.9 to 4.2 times its processor time, more
than three times in 12 of the 19 tasks. ``axi_sub_handshake`` ``rlast``,
``axi_mgr_handshake`` ``wlast`` and ``seq_order`` ``prove`` ended 20 s, 42 s
and 51 s short of their limits. In the run before the splits, ``seq_order``
``bmc`` and ``bmc_drop`` and ``credit_bound`` ``frame`` ended 16 s, 34 s and
33 s short of the limits later set from it. At a load average near 17 or above
a task can time out, and ``FORMAL_JOBS=1`` gives each task more of the
machine. The mutant equivalence proofs (``m21_eq``, ``m25_eq``) keep one eqy
limit of 1,800 s for the whole proof rather than a limit from their measured
time.

Harness limits
~~~~~~~~~~~~~~

``credit_bound`` and ``resp_bound`` pass on narrow harnesses, with limits.
The unbounded credit proof assumes framing from ``bry_pack`` to
``bry_unpack``, which is proved to depth 14 only (about three flits). The
receive buffers of the credit and response harnesses are counters that stand
in for ``bry_unpack``. The response bound is proved to depth 44, on a clean
channel, with requests from one side and one ID bit. A planted fault that
skips B in the credit rotation was not caught by the bound assertion within
41 steps, and the credit-return assertion caught it. The full-width
two-instance harness did not finish model preparation and was removed.
Beyond these limits the bound checkers ``bry_link_credit_sva`` and
``bry_link_resp_sva`` check every top-level test.

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Murphi models
     - pass, under 5 minutes each
     - Pass on the present tree, on two threads (``taskset -c 6,7``,
       ``THREADS=2``) at load averages of 5.8 to 6.9: ``link_loss`` 42 s,
       ``link_reset`` 7 s, ``link_window`` 179 s and ``pipe`` 89 s (62, 11,
       358 and 119 s of processor time). An earlier run on two threads at
       load averages of 13 to 17 failed: ``link_window`` was stopped at its
       limit of 300 s after 6,840,000 of its 9,857,197 states (227 s of
       processor time). In earlier runs all 4 passed: ``link_loss`` 33 s,
       ``link_reset`` 7 s, ``link_window`` 125 s, ``pipe`` 82 s (73, 13, 429
       and 131 s of processor time, 6 threads, load averages of 8.8 to 12.1,
       taken with the limits raised to 1,800 s for the measurement), and
       57 s, 9 s, 245 s and 110 s at load averages of 13 to 16.
     - ``make model``

``make model`` stops each model at 300 s of wall time, the five minutes within
which a model must run. Wall time grows with the load and falls with the
number of threads. The models do not read the RTL, so the splits into layout
parts do not change them, and every run explores the same states.
``link_window`` needs about 360 s of processor time, so on two threads it
passed in 179 s at a load average near 6 and was stopped at 300 s at a load
average near 15, when it got 227 s of the 600 s that two cores offer. It took
122 s on 8 threads on a quieter machine and 245 s at load averages of 13 to
16. In a run at lowered priority (nice 10) at a load average of about 17,
``link_window`` and ``pipe`` were stopped at 301 s and 300 s, so ``make
model`` can fail on a loaded machine.

CI run time
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 18 42 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - CI run time
     - aims at half an hour
     - 2,250 s (38 minutes) on eight cores with no other job, on a clean
       clone of the present RTL with an empty HOME, all seven steps passing,
       a miss
     - ``bash .ci/run``

``.ci/run`` aims at half an hour and takes longer. On a clean clone of the
present RTL with an empty HOME, on eight cores with no other job, it took
2,250 s (38 minutes). The three simulators (default, ``REORDER_DEPTH=128``
and ``MACROS=1``) took 1,368 s, then the regression 644 s, with the mutants
(2,239 s) and the proofs (1,616 s) beside them. The last two mutant rows to
end were M33 on the default simulator and M35 on the tiled one, 13 s
apart. An earlier run on the tree before the tiled simulator, beside two
layout runs, took 2,213 s.

Held to two cores (``taskset -c 6,7``) beside a layout run on the other six,
it passed in 4,299 s (72 minutes). The simulators took 1,132 s, then the
regression 3,140 s, with the mutants (3,142 s) and the proofs (2,828 s)
beside them. That run was on the tree before the Verible format and pin count
checks joined ``make lint`` and before the testbench audit's checks.

The two-core run needed two runner changes. No unit testbench has an outer
wall-clock limit, which had counted the wait of ``reorder_unit`` for pool
slots. Mutants build with one compile job on a pool of fewer than four
slots, where a two-job build held one slot while it waited for the other.
Each unit script now limits its own builds (30 minutes) and runs (15
minutes) from the time they hold a slot, and reports a stopped one as a
time-out, never a kill. That change came after the two-core run and is in
the six-core run.
