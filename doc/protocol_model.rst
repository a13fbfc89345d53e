Protocol models
===============

The replay protocol and the replay and reorder pipelines are checked with two
Murphi models before the RTL of bry_replay and bry_reorder is written.
``model/bry_link.m`` describes the link protocol at message level: two
endpoints, lossy channels, ack, NAK and SACK, resend, replay timeout, the
link-state handshake, retrain and peer reset. ``model/bry_pipe.m`` describes one
direction cycle by cycle: the replay unit with its free list, sequence map,
one-port replay SRAM and write-holding register, a fixed-delay channel, and the
reorder unit with its 1R1W buffer and release engine. Both are checked with
Rumur.

Running the models
------------------

You run every check with ``make model``, which calls ``model/run.sh``. The script
needs ``rumur`` and a C compiler. For each run it generates the verifier in
``build/model/``, compiles it with ``cc -O2 -mcx16 -lpthread`` and runs it
within the run's own time limit. It then prints one PASS or FAIL line with the
wall time, the processor time of the verifier's threads together, the one-minute
load average and the limit. It exits non-zero unless every run completes with no
error. The verifier runs ``THREADS`` threads, by default one per core that the
script may use. The full log of a run is in ``build/model/<run>.log``, and a
failing run prints the error that stopped it.

The link model is checked in three runs, which differ only in the options at the
top of the file. The script sets them with ``sed`` on a copy in ``build/model/``.

.. list-table:: Runs and results (``make model``, 6 threads under ``taskset -c 0-5``)
   :header-rows: 1

   * - run
     - model and options
     - states
     - rules fired
     - wall time
     - processor time
     - load
     - limit
   * - link_loss
     - bry_link.m as written: loss, NAK, SACK, holdoff, timeout, retrain, unbounded traffic, drain check
     - 1,123,965
     - 7,729,498
     - 33 s
     - 73 s
     - 8.81
     - 300 s
   * - link_reset
     - bry_link.m with peer reset, at most 3 DATA flits per session, no rotation folding
     - 217,967
     - 1,751,464
     - 7 s
     - 13 s
     - 9.10
     - 300 s
   * - link_window
     - bry_link.m with 4 replay entries, no retrain, no drain check
     - 9,857,197
     - 58,029,400
     - 125 s
     - 429 s
     - 12.14
     - 300 s
   * - pipe
     - bry_pipe.m as written
     - 810,636
     - 3,950,736
     - 82 s
     - 131 s
     - 9.82
     - 300 s

The table gives one run of ``make model`` on the 8-core machine shared with
other builds and a layout run, taken with the limits raised to 1,800 s. The load
is the one-minute load average when the run ended. Generating and compiling add
about 20 s per run, which the limit does not include.

Time limits
~~~~~~~~~~~

A model must finish within five minutes, and a model that runs longer is cut
down. Every run therefore has a wall-clock limit of 300 s, the second argument
of its ``run`` line in ``model/run.sh``. The script fails a run before it
generates the verifier if the run has no limit or a limit above 300 s, and a
run stopped at its limit fails.

Wall time grows with the load, so ``make model`` can fail on a loaded machine.
``link_window`` took 122 s with 8 threads on a quieter machine, 125 s with 6
threads at a load average of 12 and 245 s at load averages of 13 to 16. In a
run on a heavily loaded machine ``link_window`` was stopped at 301 s and
``pipe`` at 300 s, while ``link_loss`` took 81 s and ``link_reset`` 24 s.

Every run must also hit each ``cover`` statement in its model. A cover that is
not hit fails the run, so a change that makes a case unreachable is noticed.

Link model
----------

Contents
~~~~~~~~

Each endpoint has a link state (FRESH, SYNC, RUN), a sender and a receiver.

The sender holds the next sequence number and a replay buffer of REPLAY_N
entries: a free list kept as a FIFO, a map from sequence number to entry with a
valid bit, and the payload token stored in each entry. A new DATA flit is sent
while an entry is free and the distance from the oldest held flit to the next
sequence is below HALF. A header from the peer frees every held flit before
nak_seq (or up to ack without a NAK), and for a SINGLE NAK the run nak_seq+1
through ack. The sender then starts a resend of nak_seq (SINGLE) or of every
held entry from nak_seq through ack (RANGE), unless a resend is running or the
holdoff for that nak_seq is running. A resend walks its range in order, skips
entries freed meanwhile, and has priority over new flits. The replay timeout is
a rule that may fire whenever flits are held, no resend runs and the full-resend
holdoff is clear, and it starts a full resend from the oldest held flit. The two
holdoffs end through rules that may fire at any time.

The receiver holds the release point, the expected sequence (lowest not
received), a reorder buffer of REORDER_N slots at sequence modulo REORDER_N, and
a known-end register: every sequence below it is known to have been sent. A flit
behind the expected sequence is a duplicate and is dropped. A flit
REORDER_N or more ahead of the release point is dropped and moves the known end.
The expected flit goes straight to the output when nothing waits for release,
otherwise it is stored, and the expected sequence moves past every stored flit.
Release is a separate rule, so the release point may lag the expected sequence
by up to REORDER_N. A NULL flit's next sequence moves the known end. The header
that the receiver reports is computed from this state as listed under decisions
below.

Each direction is a FIFO of CHAN_N flits. A rule drops the flit at the head of a
channel at any time, which stands for a corrupted or lost flit. A DATA flit
carries sequence, token and a full header (link_state, ack, nak_valid,
nak_mode, nak_seq). A NULL flit carries the header and, in RUN, the sender's
next sequence. A NULL flit goes only into an empty channel, because it fills an
idle slot.

The retrain rule empties both channels and starts a full resend at every
endpoint in RUN that holds flits and whose full-resend holdoff is clear. The
peer reset rule returns one endpoint to FRESH with empty tables, while its
channels keep whatever is in flight.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - value
     - RTL default
   * - sequence space
     - 8 (3 bits)
     - 1,024
   * - window limit (HALF)
     - 4
     - 256
   * - replay entries
     - 3 (4 in link_window)
     - 256
   * - reorder entries
     - 2
     - 256
   * - flits in flight per direction
     - 2
     - about 96
   * - payload token space
     - 16
     - none

The token is an index of the DATA flit within its session, kept modulo 16, so a
flit from the previous lap of the sequence space carries a different token from
the one expected. The reorder depth must divide the sequence space, and the
known end can be up to REORDER_N + HALF ahead of the release point, which must
stay below the sequence space. Those two rules leave 2 as the only reorder depth
at 8 sequence numbers.

Properties
~~~~~~~~~~

- Every token reaches the receiver's output exactly once and in order within a
  session (assertion at every delivery).
- A duplicate that matches a held or not yet released flit carries the same token.
- Held sequences stay within HALF of the next sequence, and every replay entry is
  either mapped or free, exactly once (assertions where entries move).
- While both endpoints are in RUN, the receiver's expected sequence lies between
  the sender's oldest held flit and its next sequence, and the tokens sent but
  not released equal the sequences sent but not released (invariant).
- No ack or NAK beyond the last sequence sent, no NAK for a sequence the sender
  does not hold, no NULL whose next sequence is behind the receiver's expected
  one, no DATA flit outside RUN (assertions, each a protocol error).
- From every reachable state, a state is reachable in which both endpoints are in
  RUN, both channels are empty, nothing is held and everything sent has been
  released (Rumur ``liveness``). The deadlock check (``stuck``) is on as well.

What it leaves out
~~~~~~~~~~~~~~~~~~

- DATA goes one way only (endpoint 0 to endpoint 1). Endpoint 1 returns NULL
  flits, whose headers carry the ack and NAK state. The option ``BOTH_DIRS``
  turns on the other direction, but that run does not finish in 5 minutes.
  Because the two directions share only the header, the one-way runs cover the
  protocol.
- Credits, payload contents, message packing and AXI are left out.
- Timers are abstract. The holdoffs and the replay timeout may end at any time,
  so the model covers every ordering of them and no timing bound. The replay
  timeout may fire with ack progress, which only adds duplicates.
- The link_loss run folds states that differ only by a rotation of the sequence
  space (all sequences by k, all tokens by a matching amount, and the tables
  indexed by sequence with them). Comparisons are modular, so rotated states
  behave alike. A reset restarts sequences at 0 and breaks this, which is why
  link_reset runs without folding and with at most 3 DATA flits per session.
- With 3 replay entries the window limit never binds, because a one-flit SACK
  run cannot free enough entries. The link_window run uses 4 entries and reaches
  that case, but it leaves out retrain and the drain check, which take longer
  than 5 minutes at that size.
- Reset of both endpoints at once, FAILED and retrain limits are not modeled.
  bry_lsm owns them.

Pipeline model
--------------

The pipeline model fixes the cycle timing that the RTL must build. One rule
fires per clock cycle. A flit slot is two cycles: cycle 0 carries row 0 (header
and slots 0-7) and cycle 1 carries row 1 (slots 8-14). The model has one
direction, and the ack and NAK state returns over a reverse path that carries
one header per flit slot.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - value
   * - sequence space, window limit
     - 8, 4
   * - replay entries, sequence map depth
     - 3, 4 (sequence modulo the window)
   * - reorder entries
     - 2
   * - forward channel delay
     - 2 cycles per row
   * - reverse header delay
     - 2 cycles
   * - payload token space
     - 16

Nondeterministic inputs each flit slot: a payload is ready or not, the flit is
lost or not, the reverse header is lost or not, the replay timeout fires or not,
and each holdoff ends or not.

Replay unit
~~~~~~~~~~~

.. list-table:: Replay unit, per cycle of a flit slot
   :header-rows: 1

   * - cycle
     - slot type
     - replay SRAM (one port)
     - tables
     - output
   * - 0
     - new DATA
     - write row 0 of the new entry
     - free walker frees one sequence
     - row 0 from the packer
   * - 0
     - resend
     - read row 1 of the entry, or take it from the write-holding register when
       that register holds this entry
     - free walker frees one sequence
     - row 0 from the SRAM read of cycle 1 of the previous slot
   * - 0
     - NULL
     - drain the write-holding register, if full
     - free walker frees one sequence
     - header with the next sequence
   * - 1
     - any
     - read row 0 of the next slot's entry if the next slot is a resend,
       else write row 1 of this slot's new entry, else drain the register
     - free walker frees one sequence; choose the next slot; for a new flit pop
       the free list and write the sequence map
     - row 1 (new: from the packer; resend: from the SRAM read of cycle 0)

The next slot is chosen in cycle 1 of the current slot, in priority order: the
next held entry of a running resend, a new DATA flit (payload ready, an entry
free and the distance from the free walker to the next sequence below HALF),
then a NULL flit. A resend reads row 0 in cycle 1 of the slot before its own,
so its rows leave in the same cycles as a new flit's rows, which come straight
from the packer.

Write-holding register rule. When a new DATA flit is followed directly by a
resend, row 1 of the new flit and row 0 of the resend meet in cycle 1. Row 1 is
then put in the write-holding register instead of the SRAM. The register is
written back in the next cycle in which the port is idle: cycle 0 of a NULL
slot, or cycle 1 when the current slot is not new and the next slot is not a
resend. A resend run keeps the port busy in every cycle, and the first slot after
it is new or NULL, so the register always drains before the next new flit
writes, and it never needs a second row. A resend read of row 1 of the entry
in the register takes the data from the register (the only bypass). If the
entry has been freed before the register drains, the write is harmless, and the
model drops it.

Freeing. Headers set two targets: the cumulative target (nak_seq, or ack+1
without a NAK) and, for a SINGLE NAK with a non-empty run, a SACK run
nak_seq+1 through ack, which replaces any unfinished run. A free walker frees
one sequence per cycle: it moves the walker position toward the cumulative
target, freeing each valid map entry it passes, and only then steps through the
SACK run. A freed entry is pushed on the free list in the same cycle. The window
is measured from the walker position, which equals the oldest held flit once
the walker has caught up and is behind it otherwise, so the lag only delays new
flits. The sequence map is indexed by sequence modulo the window, because held
sequences never span more than the window.

Resend. A header with a NAK starts a resend in the cycle it arrives, unless a
resend is running or the NAK holdoff is running for the same nak_seq, and sets
the holdoff. The resend starts at the next slot choice. At each choice the resend
takes the first valid map entry from its position (or from the walker position,
if that is further) through its end, and ends when there is none. The replay
timeout starts a full resend from the walker position at a slot choice.

Reorder unit
~~~~~~~~~~~~

The arriving row 0 of a good flit is checked in the cycle it arrives, against
the release point and expected sequence at the start of that cycle:

.. list-table:: Reorder unit, per arriving flit
   :header-rows: 1

   * - cycle
     - check result
     - reorder buffer (1R1W)
     - state update at the end of the cycle
   * - 0 (row 0)
     - expected, nothing waits for release, release engine idle
     - none (cut-through: row 0 to unpack now)
     - release point and expected sequence move past it, then past stored flits
   * - 0 (row 0)
     - within REORDER_N of the release point, slot free
     - write row 0 at sequence modulo depth, set the valid bit
     - expected sequence moves past stored flits (find first clear valid bit);
       known end moves if the flit was not the expected one
   * - 0 (row 0)
     - REORDER_N or more ahead
     - none, flit dropped
     - known end moves to the flit's sequence + 1
   * - 0 (row 0)
     - behind the expected sequence, or slot already valid
     - none, duplicate dropped
     - none
   * - 0 (row 0)
     - NULL flit
     - none
     - known end moves to the NULL's next sequence
   * - 1 (row 1)
     - as decided for row 0
     - write row 1 when stored
     - cut-through: row 1 to unpack

The release engine starts in any cycle in which it is idle or sending its last
row, and the release point differs from the expected sequence at the start of the
cycle. It reads row 0 at the release point in the start cycle, clears the valid
bit and moves the release point; it sends row 0 and reads row 1 in the next
cycle, and sends row 1 in the cycle after. That is one flit every two cycles.
A flit stored in cycle c can start release in c+1 at the earliest, so row 1 is
always read after it is written. A slot cleared at release start can be written
by a new arrival from the next cycle on, which writes row 0 after the row 0 read
and row 1 after the row 1 read.

Ack and NAK timing. The header state is computed from the reorder state after
the row 0 check of the cycle and is sampled once per flit slot, in cycle 0, into
the reverse path. The replay unit acts on it when it arrives, in the cycle's
free-walker and resend updates, and the next slot choice sees the result.

Stalls and bypasses
~~~~~~~~~~~~~~~~~~~

These are all the stalls and bypasses in the pipelines:

- New flits wait only for the window and a free entry, and for slots taken by a
  resend (priority).
- A new flit's row 1 waits in the write-holding register when a resend read
  takes the port in the same cycle.
- A resend read of row 1 bypasses the SRAM from the write-holding register.
- An expected flit cuts through only when nothing waits for release and the
  release engine is idle, otherwise it is stored.
- The reorder window is judged against the release point at the start of the
  cycle, so a release that starts in the same cycle does not admit a further
  flit until the next cycle.

Properties
~~~~~~~~~~

- Rows reach unpack in order (row 0 then row 1 of consecutive tokens), exactly
  once, and at most one row per cycle.
- Row 1 of every flit carries the token of its row 0, on the wire and into the
  reorder buffer.
- The replay SRAM sees at most one access per cycle, the write-holding register
  never needs a second row, and no new row is written while a row is held.
- No read of a free replay entry or of an unwritten or released reorder row (the
  model undefines those rows, and Rumur stops on a read of an undefined value).
- Every replay entry is mapped or free, exactly once; map entries are valid only
  inside the window; no entry is freed twice; the map slot is free when a new
  flit takes it.
- The same protocol errors as in the link model.
- From every state, a state is reachable in which everything sent has been
  delivered, freed and released (Rumur ``liveness``).

What it leaves out
~~~~~~~~~~~~~~~~~~

The pipeline model has one direction, always in RUN. It has no link-state
handshake, retrain or peer reset, which the link model covers. Payload rows are
reduced to a token per row. Header fields other than ack and NAK are left out.
Timers are abstract as in the link model. The window limit never binds at these
sizes (3 entries and a round trip of about three flit slots); the link_window run
covers it. The run folds rotations of the sequence space as link_loss does.

Decisions
---------

The specification left these points open. The models fix them as follows, and
the checks pass with them.

.. list-table::
   :header-rows: 1

   * - topic
     - rule
   * - quiet time after reset
     - After a block reset an endpoint discards every received flit for at
       least one round trip. Without it, the handshake can join a new session
       to a stale one (case 1 below).
   * - flit that moves the handshake
     - A flit is processed in the state it moves the receiver to. A RUN DATA
       flit that takes SYNC to RUN is accepted as DATA.
   * - header fields outside RUN
     - ack, NAK and the NULL next sequence are used only from RUN headers
       received in RUN; in FRESH and SYNC they carry nothing.
   * - NAK while a resend runs
     - It frees entries as usual, and its resend request is dropped, whether
       nak_seq is inside the running range or not. The repeated NAK acts after
       the resend ends.
   * - NAK holdoff
     - One register with the last nak_seq acted on and one timer. A NAK for
       another nak_seq is acted on at once.
   * - full resend
     - The replay timeout and a retrain start a full resend only when the
       full-resend holdoff is clear. A retrain replaces a running resend. The
       timeout does not fire while a resend runs.
   * - resend of freed entries
     - A resend skips entries freed after it started and sequences behind the
       free walker.
   * - SINGLE and RANGE
     - SINGLE when nak_seq+1 is stored (ack = end of the stored run), or when
       the known end is nak_seq+1 (ack = nak_seq). RANGE otherwise, with ack =
       the sequence before the first stored or known-sent flit after nak_seq.
   * - known end
     - Set from stored out-of-order flits, from flits dropped beyond the
       reorder window, and from a NULL's next sequence. Cleared when the
       expected sequence reaches it.
   * - duplicates
     - A flit behind the expected sequence, or for a slot already valid, is
       dropped without a write.
   * - sender checks
     - An ack or NAK beyond the last sequence sent, a NAK outside the window,
       and a NAK for an unheld sequence are protocol errors. None occurs in a
       correct run.
   * - window reference
     - The free walker position (oldest held flit once freeing has caught up).
   * - sequence map
     - Indexed by sequence modulo the window (256 entries at the defaults).
   * - freeing rate
     - One sequence per cycle, cumulative target first, then the SACK run; a
       new SACK run replaces an unfinished one.

Counterexamples
---------------

Each case below was found while the models were written, with the rule shown
under "faulty rule". Each is run by a directed test of the two-instance
testbench, listed after the table, that expects the behavior in the
"expected" column.

.. list-table::
   :header-rows: 1

   * - case
     - scenario
     - expected
     - seen with the faulty rule
     - faulty rule
   * - 1
     - During bring-up, A enters RUN and sends DATA 0 while B is still in SYNC
       with a SYNC NULL in flight; A is reset and restarts within a round trip.
       The mirror case (B reset while A in SYNC with B's DATA 0 in flight)
       needs the same test.
     - The stale DATA 0 and SYNC NULL reach nobody's new session. B sees A's
       FRESH and clears, and both sides start the new session at sequence 0.
     - B takes DATA 0 into RUN, A takes B's old SYNC into SYNC and B's RUN into
       RUN. A receives ack 0 for a flit it never sent (protocol error), and B
       would drop A's new sequence 0 as a duplicate.
     - handshake table without the quiet time after reset
   * - 2
     - Sequences 1 and 2 lost, 3 arrives beyond the reorder window (gap of two).
     - RANGE NAK 1 through 3, resend of 1, 2 and 3, no entry freed early.
     - The NAK reads as "have 2 and 3"; the sender frees them, and the later NAK
       for 2 is a protocol error (link failure).
     - receiver always sends SINGLE with ack = last known sequence
   * - 3
     - Sequence 0 lost, 1 arrives (SINGLE NAK 0, ack 1).
     - 1 freed, 0 kept and resent.
     - 0 freed with the run; nothing left to resend, and sequence 0 is never
       delivered.
     - SINGLE frees nak_seq through ack
   * - 4
     - A reaches RUN on B's SYNC before it sends a SYNC flit of its own (or
       its SYNC flits are lost), so the first flit B sees after A's FRESH is a
       RUN DATA flit with sequence 0.
     - The receiver enters RUN on it, accepts sequence 0, and the link comes up.
     - The receiver stays in SYNC while the peer runs; the handshake never
       completes (or the DATA is taken outside RUN).
     - SYNC moves to RUN only on SYNC
   * - 5
     - A new flit is followed directly by a replay timeout whose full resend
       includes that flit in the next slot.
     - The resent flit's row 1 comes from the write-holding register.
     - Row 1 is read from the SRAM before the held row is written (stale row).
     - no bypass from the write-holding register
   * - 6
     - A new flit followed directly by a resend slot.
     - Row 1 waits in the write-holding register and drains at the next idle
       port cycle.
     - Row 1 write and row 0 read in one cycle on the one-port SRAM.
     - no write-holding register
   * - 7
     - A gap fills and the release of a held flit is still on the output when
       the next expected flit arrives with nothing else held.
     - The arriving flit is stored and released after the held one.
     - Cut-through and release send two rows to unpack in one cycle.
     - cut-through without checking the release engine

The tests of cases 1 and 4 to 7 make their scenario happen by construction
and fail unless a check shows that it happened. Every test checks the expected
behavior at the ports: each transaction completes once with the model's data,
and the error counters show no protocol error, retrain or link failure. You
run one with ``make test TEST=name``, and the checks of each test are listed
under Tests in Verification.

.. list-table::
   :header-rows: 1

   * - case
     - test
     - how the scenario is made
   * - 1
     - ``bring_up_reset_a``
     - The channel from A is 600 cycles long and the one from B 300, so A
       reaches RUN first. A sends DATA 0 with a read as soon as it is up and is
       reset and enabled again before the flit reaches B. SYNC flits that B
       sent in the old session must reach A while it aligns inside its quiet
       time.
   * - 1, mirror
     - ``bring_up_reset_b``
     - The same with A and B exchanged.
   * - 1, related
     - ``reset_quiet``
     - The instance in SYNC (B) is reset instead, and A's DATA 0 reaches it
       inside its quiet time (DR18 of the design review).
   * - 2
     - ``drop_catch_up``, ``two_lost``
     - ``drop_catch_up`` runs at a reorder depth of 128 below the send window,
       so flits beyond the reorder buffer are dropped. It fails unless they
       are NAK'd as one range from the first dropped flit and resent without
       a protocol error. ``two_lost`` loses two consecutive flits inside the
       window and expects one RANGE NAK for both.
   * - 3
     - ``lost_flit``
     - One flit is lost in a stream, so the flits behind it arrive and the far
       side reports it in a SINGLE NAK with their run as the ack. The test
       fails unless the lost flit is delivered again within 216 cycles. It
       does not check the NAK mode.
   * - 4
     - ``run_on_data``
     - B is enabled first. The channel drops A's SYNC flits and A's RUN NULL
       flits before its first DATA flit, so B sees A's FRESH flits and then
       DATA 0 in RUN.
   * - 5
     - ``hold_bypass``
     - B's ``REPLAY_TIMEOUT`` is 1, so a full resend follows the second new flit
       of a burst into an idle link. The channel spoils that new flit, whose
       only good copy is then the resend with row 1 from the write-holding
       register.
   * - 6
     - ``hold_drain``
     - One flit is lost in a stream, and the channel spoils the new flit sent
       directly before its resend. That flit's row 1 waits in the register,
       drains, and is read from the SRAM when the flit is resent.
   * - 7
     - ``release_arrive``
     - B's ``REPLAY_TIMEOUT`` is 1 and its first flit is spoiled. The full
       resend fills the gap at A, its copy of the second flit is a duplicate,
       and the next new flit arrives while the read of the held second flit
       lands.

The following variants were also run and passed, so they are not correctness
faults. A NAK may restart a running resend, which is safe but gives the resend
storm of the design review. Without the replay timeout and without retrain the
drain property still holds (123,972 states), because NAKs repeat in every header
and NULL flits announce the next sequence, so the timeout is a backstop for the
cases the model does not hold, such as a silent peer. A flit dropped beyond the
reorder window need not be remembered, because a later NULL announces it again,
but remembering it lets the RANGE NAK go one header earlier.
