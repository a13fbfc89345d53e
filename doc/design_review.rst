Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported only faults they could show. Each fault below is fixed in the
interface specification unless the fix column says otherwise. The
last column names the test, model or run that covers the case, or says that
none does yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A selective acknowledgment cannot describe a gap of two flits. With 5
       and 6 lost and 7 to 20 received, NAK 5 with ack 20 reads as "6 to 20
       received", so 6 is freed and can never be resent.
     - high
     - Two NAK modes. SINGLE reports one missing flit and the run after it.
       RANGE reports a missing run and frees nothing. Map entries have a
       valid bit, and a NAK for an unheld sequence is a protocol error.
     - Murphi link model (``make model``), ``reorder_unit`` (its ``range``
       test, with two and three consecutive losses). ``two_lost``: two
       consecutive flits are lost, one RANGE NAK names both, and each is
       delivered within 216 cycles.
   * - DR2
     - A corrupted resend turns into a resend storm. The receiver drops
       flits 128 or more ahead, the repeated go-back NAK restarts a full
       resend with every header, and delivery falls to about one flit per
       round trip.
     - high
     - A resend is acted on at most once per ``NAK_HOLDOFF`` for one
       ``nak_seq``. A running resend is never restarted by a NAK inside its
       remaining range. Dropped flits are repaired by one RANGE NAK.
     - Murphi link model. ``resend_corrupt``: a lost flit whose first
       resend is spoiled too is delivered within 216 + ``NAK_HOLDOFF`` + 2
       cycles, below ``REPLAY_TIMEOUT``. ``drop_catch_up`` runs the failing
       case itself with a 128-deep reorder buffer. A flit and its first
       resend are spoiled, the receiver drops the flits a reorder depth
       ahead, one RANGE NAK must reach the sender within 216 cycles of the
       fill, and ``check_repeats`` fails a resend repeated without a later
       NAK. ``resend_lost_in_run``: a resend spoiled inside a running range
       resend is repaired by a SINGLE NAK within 474 cycles.
   * - DR3
     - Four beats of staging with whole-burst messages miss 104 B per cycle
       and deadlock when the far memory interleaves two IDs.
     - high
     - R and W staging of at least 8 beats. A message carries the staged
       run of the head burst, up to four beats, and the packer never waits.
     - ``rd_stream``, ``id_interleave``
   * - DR4
     - With headers limited per wire half, AW headers in slots 7 and 8 reach
       the unpacker in one cycle and one AW is lost.
     - high
     - Inside the block a flit moves as slot-aligned rows, and the
       one-header-per-tag rule applies to those rows.
     - ``pack_unit`` (dense single-slot messages). The bound checker
       ``bry_unpack_sva`` in every top-level test, which fails a queue or
       buffer bank written twice in one cycle.
   * - DR5
     - The manager port held WVALID until AWREADY. A subordinate that waits
       for WVALID before AWREADY deadlocks every later write.
     - high
     - WVALID rises once the burst's AW is presented and its beats are
       buffered.
     - ``rand_traffic``, in which the memory on instance A's ``m_axi`` holds
       AWREADY low until WVALID is high.
   * - DR6
     - The W buffer does not fit one macro with strobes inline, and R needs
       11 sideband bits per beat.
     - medium
     - Separate W strobe and R sideband arrays behind the RAM wrapper.
     - ``wstrb_zero_256``: a 256-beat write with every strobe zero leaves
       memory unchanged. The macro count of ``make synth`` in the README
       results.
   * - DR7
     - Silence from the peer ends nothing. A peer held in reset sends no bad
       flits, so no retrain is counted and reads hang.
     - high
     - ``SILENCE_TIMEOUT`` in UP and ``ALIGN_TIMEOUT`` count retrains. The
       link layer never relies on the PHY to report that the peer has gone.
     - ``peer_reset``: one instance is reset and left disabled, and every
       request of the other completes exactly once as it fails.
       ``peer_reset_a_never`` and ``peer_reset_b_never``: the same with
       traffic both ways, then new requests complete with SLVERR until
       software clears ``TRAIN_EN`` and a new session runs.
       ``peer_reset_a_late`` and ``peer_reset_b_late``: the reset instance
       comes back after the other has started to retrain and before it
       fails. ``link_fail`` and ``link_fail_partial``: the retrain limit is
       exceeded with traffic outstanding.
   * - DR8
     - Staged messages cross a reset into the new session. Stale R beats
       complete a new read with the same ID, and an AR completed with SLVERR
       is still sent.
     - high
     - The clear drops every staging buffer and any partly packed message
       in one cycle. The manager issues nothing new until every transaction
       issued before the clear has completed.
     - ``held_ready_reset``: no request of the old session reaches the far
       ``m_axi``, and same-ID reads in the new session get new data.
       ``peer_reset_a`` and ``peer_reset_b``: R staging of the far
       ``m_axi`` full behind R credits at zero when the peer resets, then
       same-ID reads and writes both ways in the new session.
   * - DR9
     - The clear removed a transfer while its VALID was high, so BID or
       BRESP changed under BVALID.
     - high
     - Presented transfers sit in output registers outside the clear and
       complete unchanged.
     - The bound checker ``bry_axi_port_sva`` in every test, with
       ``held_ready_reset``, which checks that the R beat and B response
       held at ``s_axi`` are unchanged after the peer reset, and
       ``train_en_fall``. These tests showed that a response queued behind
       the presented one also passed the clear unchanged. Such a response is
       now turned into SLVERR, so only the presented transfer completes as
       it was. The ``peer_reset_a`` and ``peer_reset_b`` tests and their
       variants run the same checker through a peer reset with traffic both
       ways.
   * - DR10
     - A run of consecutive losses was repaired one flit per round trip.
     - medium
     - A RANGE NAK repairs the whole missing run in one round trip.
     - Murphi link model, ``reorder_unit`` (range test). ``bad_burst3``:
       three bad flits in a row, one fewer than ``RETRAIN_THRESH``, start no
       retrain, are counted, and each lost flit is delivered within 216
       cycles. ``two_lost``: two consecutive losses repaired by one RANGE
       NAK.
   * - DR11
     - With 256-beat R credits, ``replay_storm`` cannot reach 97% of the
       error-free rate because the pool runs dry during each hold.
     - medium
     - ``replay_storm`` runs ``rd_stream`` traffic. R and W buffers grow to
       512 beats, credit counters to 10 bits and the flit type to 1 bit.
     - ``replay_storm`` at seed 11, see the README results.
   * - DR12
     - The standing backlog lengthens the AXI round trip to about 660
       cycles, so 64 outstanding reads cap 4-beat bursts under errors.
     - medium
     - None. 64 outstanding is part of the specification. The figure is measured and
       stated as a limit.
     - ``replay_storm_4beat``: 4-beat reads at the error rates of
       ``replay_storm``, reported as a stated limit, not a target.
   * - DR13
     - A formal harness of replay, reorder and credits alone cannot prove the
       AXI properties, and production timers make the response bound
       hundreds of cycles deep.
     - medium
     - The harness holds sub, mgr, pack, replay, reorder and unpack of two
       instances with data outside any property cut and timers scaled down.
       Handshake properties are proved per unit. That harness did not finish
       model preparation and was removed, so the link properties are proved
       on narrower harnesses, as described in Formal verification.
     - ``make formal``. ``axi_sub_handshake`` and ``axi_mgr_handshake``
       prove the handshake properties per unit. ``seq_order`` proves
       delivery on two ``bry_replay`` and ``bry_reorder`` pairs. The
       ``credit_bound`` and ``resp_bound`` proofs hold two ``bry_pack``,
       ``bry_replay`` and ``bry_reorder`` sides, with the limits listed in
       the known issues of the README.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR14
     - Software clears ``TRAIN_EN`` on a running link with reads
       outstanding. Nothing clears the link, so those reads never complete,
       and a later read with the same ID either overtakes them or waits
       forever.
     - high
     - A fall of ``TRAIN_EN`` outside DISABLED is a link failure. The link
       clears, outstanding transactions complete with SLVERR, and the state
       machine enters DISABLED.
     - ``train_en_fall`` (seeds 1 and 2): ``TRAIN_EN`` is cleared with reads
       and writes outstanding. Every part-delivered read ends in SLVERR beats,
       reads and writes complete with SLVERR, same-ID requests complete at
       once while the instance is DISABLED, and a new session runs.
       ``align_train_en_fall`` clears ``TRAIN_EN`` in ALIGN, once before the
       first ``LINK_UP`` and once during a retrain with traffic outstanding.
   * - DR15
     - Two packages enabled at different times both reach FAILED, because
       the first one counts its lonely training timeouts as unrecovered
       retrains. Bring-up firmware then polls ``LINK_UP`` forever.
     - high
     - Until the first ``LINK_UP`` after ``TRAIN_EN`` rises, training
       repeats without counting towards ``RETRAIN_LIMIT``, and requests get
       SLVERR at once.
     - ``late_partner``: the instances are enabled 20,000 cycles apart.
       Requests complete at once before the first ``LINK_UP``, the first
       instance repeats training alone without ``LINK_UP`` or FAILED, and
       both come up with no retrain counted.
   * - DR16
     - Only one end retrains. It waits in ALIGN for a start-of-stream that
       the other end, still in UP, never sends again. The ends chase each
       other into FAILED.
     - high
     - The transmitter marks the first half of every 64th flit with
       start-of-stream, and the receiver aligns on any marked half.
       ``ALIGN_TIMEOUT`` is well above the period plus the flight time.
     - ``one_side_retrain``: bad flits in one direction only. The receiving
       instance alone retrains once and realigns on the running stream, and
       both instances end with ``LINK_UP``. ``full_resend_retrain`` runs the
       same case with ``check_runs`` on.
   * - DR17
     - An R beat held on ``s_axi`` across a peer reset is popped after the
       new session starts, and its credit is returned to a peer that never
       consumed it. The peer's credit arithmetic then stops R for good or
       overruns the buffer.
     - high
     - A credit is returned when its entry leaves the receive buffer. A
       transfer held at a port across a clear left the buffer before the
       clear, so it returns nothing in the new session.
     - ``held_ready_reset``: READY held low on both ports through a reset of
       the peer, then same-ID traffic in the new session. A credit returned
       for a held transfer fails the bound checker ``bry_link_credit_sva``,
       because the sender's credits in use then fall below the far buffer's
       occupancy.
   * - DR18
     - Found by the link model. The peer reaches RUN and sends DATA 0 while
       this instance is in SYNC, then this instance is reset and is back in
       SYNC before the flit arrives. The stale flit moves it to RUN, the
       peer later gets an ack for a flit it never sent, and the new
       sequence 0 is dropped as a duplicate.
     - high
     - After a reset of the block, the receive side ignores the PHY for
       1,024 cycles, well over a round trip.
     - Murphi link model, ``link_reset`` run (``make model``), and
       ``reset_quiet``: DATA 0 of the old session reaches the reset instance
       inside its quiet time and is ignored.


Review of the receive-path change
---------------------------------

``replay_storm`` measured 90.7% of the error-free rate against a target of
97%. The receive path was changed to release held flits at a whole flit per
cycle, and the change was reviewed once more in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR19
     - Release at one flit every two cycles equals the arrival rate of a
       saturated link, so the flits held behind a lost flit never drain.
       They keep about 196 beats of R credit, and the next hold runs the
       sender out of credit.
     - high (target)
     - Held flits leave the reorder buffer at a whole flit per cycle.
       ``bry_unpack`` takes a whole flit per cycle into two-bank R and W
       buffers and two-bank AW, AR and B queues.
     - ``replay_storm`` at seed 11 in the regression and at seeds 12 and 13
       run alone (see the README results), ``lost_flit``, ``reorder_unit``
       (its ``backlog`` test)
   * - DR20
     - Two AR headers in one flit (slots 3 and 11) reach a whole-flit
       unpacker in one cycle, and a one-port queue loses one. Banking R and
       W by a beat's position in its burst puts two one-beat messages in one
       bank.
     - high
     - AW, AR and B queues of two 32-entry banks, and R and W buffers of two
       256-beat banks, each alternating by the buffer's own write index.
     - ``rand_traffic`` (seeds 1, 2 and 5) and ``mix_bidir``, with the
       bound assertion that no bank takes two writes in one cycle and cover
       points for two pushes of each channel in one cycle
   * - DR21
     - The only held flit s-1 is read while the first half of s is written.
       In the next cycle nothing is held, s passes straight through, and
       s-1 and s reach the unpacker together, or s overtakes.
     - high
     - A flit passes straight through only when nothing is held and no
       release read is in flight as its first half arrives. Otherwise both
       halves go through the buffer.
     - ``reorder_unit`` (its ``fillbehind`` test), and the assertions of
       ``bry_reorder_sva`` in every test, of one flit a cycle with
       consecutive sequence numbers
   * - DR22
     - Receive rules written for 128 make a 256-deep buffer behave as a
       128-deep one, and a dropped range NAK'd only when release reaches it
       adds a hold while release lags receipt.
     - medium
     - Store, drop and NAK rules are stated in terms of ``ReorderDepth``. A
       dropped range is NAK'd as soon as it holds the lowest missing
       sequence.
     - ``reorder_unit`` (its ``far`` test at depth 256 with a flit 200
       ahead, and its ``lagnak`` test), ``double_loss`` (seeds 1 and 2), and
       ``drop_catch_up``,
       which drops flits ahead of a 128-deep reorder buffer at the top level
   * - DR23
     - In a double loss the 128-entry replay buffer, not the window, stops
       the sender, because the SINGLE NAK frees only the flits between the
       two gaps. The earlier estimate left replay entries out.
     - medium (budget)
     - The depths were settled by measurement, both together. At 128,
       ``replay_storm`` missed 97% at one of three seeds, so both depths
       are 256.
     - ``replay_storm`` at depths 128 and 256, three seeds each (see the
       README)
   * - DR24
     - At sequence width 4 a fixed window of 256 never limits the sender. It
       wraps onto a held flit, and exactly-once delivery fails in the proof
       for a rule the product does not have.
     - medium
     - The window is min(2 x ``ReplayDepth``, a quarter of the sequence
       space). A proof task with a reorder depth below the window reaches
       the drop path.
     - ``make formal PROOF=seq_order``. Its tasks ``prove_drop`` and
       ``bmc_drop`` prove delivery at a reorder depth of 2, below the window
       of 4, and ``cover_drop`` reaches the drop path.
