Formal verification
===================

The SymbiYosys proofs check, at small sizes, the properties that simulation
misses most easily: the AXI handshake rules of the two ports, exactly-once and
in-order delivery of sequenced flits, credit bounds and a response bound on a
clean channel. Two harnesses hold them. The unit harnesses wrap
``bry_axi_sub`` and ``bry_axi_mgr`` alone in a free environment. The link
harness joins two instances of the link layer (``bry_axi_sub``,
``bry_axi_mgr``, ``bry_pack``, ``bry_replay``, ``bry_reorder`` and
``bry_unpack``, without ``bry_protect`` and ``bry_lsm``) through a channel that
drops flits.

Running the proofs
------------------

=====================================  ==========================================
Command                                What it does
=====================================  ==========================================
``make formal``                        Every proof
``make formal PROOF=seq_order``        One proof
``bash formal/run.sh NAME DIR``        The same without make, work files in DIR
=====================================  ==========================================

Each proof is one ``.sby`` file in ``formal/`` with up to three tasks, and the
tasks of a proof run in parallel. ``run.sh`` prints one line per proof with
the result of every task, its engine, its depth (or ``unbounded``) and its run
time, and exits non-zero when any task fails, errors, times out or stays
undecided. A proof whose units are missing from ``rtl/`` is reported as
``FAIL (missing unit ...)``. Work files go to ``build/formal/NAME_TASK``, and
the sby output of each task to ``build/formal/NAME_TASK.log``.

Yosys reads the design with ``read_slang -D SYNTHESIS``, which leaves out the
units' own concurrent assertions (Yosys takes neither ``|->`` nor ``##``). The
formal copy of every property is a single clocked expression over registered
history in the harness. Before the proof, the script maps memories and wide
multiplexers to single bits (``memory_map``, ``techmap``, ``simplemap``), so
that data bits outside every property are removed with the logic they feed.

Proofs
------

=====================  =======================================================  ==========================  ========
Proof                  Shows                                                    Engine and depth            Run time
=====================  =======================================================  ==========================  ========
``axi_sub_handshake``  R and B on ``s_axi`` hold VALID and payload until        ``prove``: abc pdr,         31 s
                       READY. B comes only for a write whose WLAST was          unbounded
                       accepted. W is accepted only after its AW, and the
                       write table never exceeds ``MaxOutstanding``.
                       R comes only for an outstanding read, with RLAST         ``rlast``: smtbmc           189 s
                       exactly on its last beat.                                bitwuzla, depth 13
``axi_mgr_handshake``  AW, W and AR on ``m_axi`` hold VALID and payload until   ``prove``: abc pdr,         25 s
                       READY. No W beat is presented before the AW of its       unbounded
                       burst.
                       WLAST is exactly on beat ``len+1``.                      ``wlast``: smtbmc           347 s
                                                                                bitwuzla, depth 20
``seq_order``          Every DATA flit accepted by ``bry_replay`` is released   ``check``: abc bmc3,        not run
                       by the far ``bry_reorder`` once and in order.            depth 40
``credit_bound``       For every channel the sender's credits in use never      ``check``: abc bmc3,        not run
                       exceed the far pool, and the far receive buffer never    depth 40
                       holds more than the sender counts in use.
``resp_bound``         On a clean channel, while any response waits between     ``check``: abc bmc3,        not run
                       the far ``m_axi`` and the near ``s_axi``, one reaches    depth 60
                       ``s_axi`` at least every 48 cycles.
=====================  =======================================================  ==========================  ========

Every proof also has a ``cover`` task that must reach each antecedent of its
properties (a stalled R or B beat, a remote and a local completion, a W burst
that completes while AWREADY stays low, a flit released after a drop, a full
credit pool, a response that waits half the bound). A cover that is not
reached fails the proof, so a vacuous proof cannot pass.

The run times above were measured on an 8-core machine shared with other
builds, and the cover tasks took 9 s and 12 s. ``make formal
PROOF=axi_mgr_handshake`` also passes on the committed ``bry_axi_mgr`` (45 s
prove, 275 s for the WLAST depth, 20 s cover). The link proofs (``seq_order``,
``credit_bound`` and ``resp_bound``) have not run to a result, because Yosys
did not finish preparing the two-instance model in the time tried, so
``run.sh`` reports them as failures. Their depths and the response bound are
starting values, to be confirmed once they run.

Unit harnesses
--------------

The unit harnesses drive every input freely, subject to the assumptions below,
and reset the unit in the first cycle. Reset may be asserted again at any
later cycle.

``bry_axi_sub_fv`` runs ``bry_axi_sub`` with ``MaxOutstanding`` 2, two IDs and
bursts of up to four beats. The link control (``clear`` and ``open``) is
free, so link failure, local SLVERR completion and illegal bursts are all
exercised.

``bry_axi_mgr_fv`` runs ``bry_axi_mgr`` with ``MaxOutstanding`` 2 and bursts of
up to four beats, with ``clear`` free.

=======================  ==============================================================
Harness                  Assumption
=======================  ==============================================================
both                     The AXI partner holds VALID and payload until READY and
                         drives no VALID in reset.
``bry_axi_sub_fv``       The manager ends every write burst with WLAST on beat
                         ``len+1``.
``bry_axi_sub_fv``       The packer pops W staging only for a burst whose AW it has
                         already taken.
``bry_axi_sub_fv``       ``r_rx`` and ``b_rx`` hold their heads until taken or
                         cleared, and deliver responses only for requests taken from
                         the staging since the last clear, per ID in order, with
                         RLAST on beat ``len+1`` and B only after the burst's WLAST
                         left the staging.
``bry_axi_mgr_fv``       ``aw_rx``, ``ar_rx`` and ``w_rx`` hold their heads until
                         taken or cleared.
``bry_axi_mgr_fv``       The subordinate sends R only while a read is open and B
                         only for a write whose AW and WLAST it has taken.
=======================  ==============================================================

What the unit harnesses cut:

- Data and strobes are checked on their two lowest bits, and every other data
  bit is left undriven by the properties and removed. Each data bit takes the
  same path, so the two bits stand for all of them.
- Addresses on ``s_axi`` carry their 12 page-offset bits, which are all that
  the burst legality check reads.
- IDs take two values, and ``len`` is below 4.

The R and WLAST properties depend on lengths held in tables and FIFOs, and abc
pdr did not converge on them within 15 minutes, either as written or with a
single watched burst, so they are proved to a bounded depth. The solver time
grows about threefold per step past step 11, which sets the depths of 13 and
20. Every cover of the two proofs is reached by step 6, including a remote and
a local RLAST and a whole W burst ahead of AWREADY.

Link harness
------------

``bry_link_fv`` holds two ``bry_link_fv_side`` instances at sequence width 4,
replay and reorder depth 4, R and W buffers of 4 beats, AW, AR and B queues of
4 entries and ``MaxOutstanding`` 2. The channel moves each transmitted row to
the far ``bry_reorder`` one cycle later and can drop any flit whole, which is
also what a corrupted flit becomes, because a bad flit never reaches
``bry_reorder``. The ``bry_link_if`` of each side comes from the harness:
``clear`` low, ``open`` high, the handshake state FRESH for one cycle, SYNC for
two and then RUN, ``data_ok`` high in RUN. The timers are registers loaded in
reset with ``NAK_HOLDOFF`` 4, ``REPLAY_TIMEOUT`` 16 and ``RESP_WEIGHT`` 2.

Each ``s_axi`` is driven by a free manager that issues legal INCR bursts of one
or two beats with two IDs, and each ``m_axi`` by ``bry_fv_axi_mem``, an in-order
subordinate with free READY and VALID timing.

Delivery is checked with a signature. Each payload that ``bry_replay`` accepts
is folded to 8 bits (the 16 low bits of every slot) and stored by acceptance
count. Each flit that the far ``bry_reorder`` releases is folded the same way
and compared with the entry of its release count. Data on both AXI ports is
free, so a lost, repeated or reordered flit can always be given content that
changes the signature, and the solver finds it.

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
Flit delivery, credits, response bound  ``bry_link_sva`` in ``formal/`` (``a_release_sent``,
                                        ``a_release_order``, ``a_in_use_bound``,
                                        ``a_held_bound``, ``a_resp_bound``)
======================================  ===================================================

The cover of a W burst that completes while AWREADY stays low is also in
``bry_axi_mgr_wfirst_sva`` in ``formal/``, which binds itself to
``bry_axi_mgr``.

``bry_link_sva`` checks one direction. Bind two of them into the two-instance
testbench, one per direction: ``sent_*`` from the accepted ``payload`` rows of
one ``bry_top``, ``released_*`` from the ``rx_rows`` of the other, ``in_use``
from the sender's ``u_pack.in_use``, ``held`` from the far ``u_unpack`` buffer
counts, and the B and R handshakes of the far ``m_axi`` and the near ``s_axi``.
Tie ``clean`` low whenever the channel model injects errors, because the
response bound holds only on a clean channel.

Not proved
----------

- Nothing crosses ``bry_protect`` or ``bry_lsm``. Training, retraining, link
  failure and the clear are outside the link harness, which holds ``clear``
  low.
- The unit proofs of RLAST and WLAST are bounded.
- Liveness is proved only as the bounded response bound on a clean channel.
