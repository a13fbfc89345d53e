Verification
============

The block is tested by a two-instance SystemVerilog testbench built on
task-library bus-functional models, with test cases above them, in the
pattern of "Functional Verification of an Eight-Channel Multi-Protocol Serial
Communication Controller" (section 2.1). Expected values come from the
Python transaction model ``dv/model/bry_model.py``, which is written from the
Berehynia-LL interface specification alone, and from ``dv/model/bry_fec.py``
for the FEC and CRC, which uses ``zlib.crc32``, ``reedsolo`` and ``galois``.
Three units have testbenches of their own: ``bry_pack``, ``bry_protect`` and
``bry_reorder``.

Every test starts from random initial state (Verilator ``-x-initial unique``
and ``+verilator+rand+reset+2``), runs with assertions on, and fails on a
cycle watchdog if it hangs. The bound checkers listed below run in every
top-level test.

Running the tests
-----------------

You run the regression with ``make test``. It runs every line of
``dv/tests/regress.list``, ``REGRESS_JOBS`` tests at a time, which defaults
to ``JOBS`` and so to the number of cores. A line gives the test, its kind (unit, top or check), its seed and
the channel error rates ``FLIT_ERR`` and ``BYTE_ERR``. You run one test with
``make test TEST=name SEED=n`` and add ``FLIT_ERR`` and ``BYTE_ERR`` for channel
errors. ``DEPTH=n`` sets the replay and reorder depths of both instances, and
``REORDER_DEPTH=n`` the reorder depth alone, each in a simulator of its own.
``MACROS=1`` builds the RAM wrappers as synthesis and layout build them, on
fakeram7 and fakeregfile tiles, with the tiles' simulation models from
``dv/macro/``, also in a simulator of its own. The default simulator keeps
every array in a behavioral model, so it never builds the wrappers' bank
select and read steering. A line of the list that ends in ``DEPTH=n``,
``REORDER_DEPTH=n`` or ``MACROS=1`` runs on that simulator, and ``make test``
builds every simulator that the list names. ``drop_catch_up`` runs with
``REORDER_DEPTH=128``, because it needs a reorder buffer smaller than the send
window. Eight lines run with ``MACROS=1``: ``rand_traffic`` seed 5 and
``replay_storm`` seed 11 with channel errors, ``double_loss``,
``resend_corrupt``, ``retrain_during_replay``, ``full_resend_retrain``,
``rd_stream`` and ``mix_bidir``. Their resends and full resends read the
replay RAM, whose 512 rows lie in two banks of fakeram7_256x256 tiles. The
reorder buffer, the AXI staging buffers and the larger queues sit on
fakeregfile tiles of the two-port wrapper in that build. The other top-level
tests run on the behavioral models only. A line that ends in ``FLIT_DUMP=n``
dumps the first ``n`` flits of each direction, and the model checks their
CRC and RS parity and the channel's errors against the FEC and CRC
reference. ``rand_traffic`` seed 3 with channel errors runs that way.

A test passes only on its ``PASS`` line. The verdict counts every failed
assertion, including those that a raised error limit lets the run go past,
every BFM error and every wire check error of the channel model, leaving out
only the ones that a test provokes on purpose with a forged header. The run
scripts also fail a test whose log holds an assertion or ``%Error`` line. Its log is
``build/logs/name_seed.log``, and the files that the model writes for it are
in ``build/tb/cases/name.seed``.
The BFMs and the test library fail a test on any line of these files that
they cannot parse, and when the requests or memory lines they loaded differ
from the counts that the model wrote in ``counts.txt``.
The runner prints the ``MEASURE`` lines of each test, which give a figure with
its target or bound, and the ``STATS`` lines of the statistics monitor.

A line marked ``known`` is a failing test that is listed in the known issues
of the README. It runs and its result is printed, but its failure does not fail
``make test``. There is no such line at present.

The unit testbench scripts limit the wall time of each of their own builds
(30 minutes) and simulation runs (15 minutes). The limit starts once the build
or run holds its slot in the job pool, so a wait for a slot does not count. A
script that stops a build or run at its limit fails the test and exits with
status 124, unless another run failed. The mutant runner reports such a row as
a time-out and not as a kill, and runs the unit scripts with no limit of its
own around them. Run alone with ``bash dv/unit/NAME/run.sh`` under ``taskset -c
0-5`` at load averages of 8 to 9, the whole of ``pack_unit`` took 10 s,
``protect_unit`` 31 s and ``reorder_unit`` 113 s (``UNIT_JOBS=3``), so no build
or run came near its limit.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Model
     - File
     - Behavior
   * - AXI manager
     - ``dv/tb/bry_axi_mgr_bfm.sv``
     - Drives ``s_axi`` from the model's stimulus files, checks every R beat
       and B response against the expected files, with random READY
       backpressure. Once a test has started a link failure, a response may
       complete with SLVERR instead, and such an R beat must carry zero
       data. A cover point of each instance counts these completions.
   * - AXI memory
     - ``dv/tb/bry_axi_mem_bfm.sv``
     - Subordinate memory on ``m_axi`` with the FIXED, INCR and WRAP address
       equations of the AXI bus overview (section 3.3, burst addressing), random
       backpressure, random R interleaving across IDs and a mode that holds
       AWREADY low until WVALID. It checks every AR and AW, and the strobes,
       data under the strobes and WLAST of every W beat, against the
       model's far-side files. When the link layer of its own instance
       clears, the beats still owed to bursts issued before the clear must
       carry no strobes, except a beat already presented in the clear
       cycle. Every other beat is checked against the model, so a
       zero-strobe beat is taken only where the model or a clear calls
       for one.
   * - APB
     - ``dv/tb/bry_apb_bfm.sv``
     - ``apb_write``, ``apb_read`` and ``apb_poll``
   * - PHY channel
     - ``dv/tb/bry_phy_channel.sv``
     - One-way delay of 87 cycles, so that the ack loop measured by
       ``make test TEST=rd_stream SEED=3`` is 191 cycles against the
       modeled 192, training handshake, random byte
       errors, three-byte lane bursts, spoiled and dropped flits, and a flit
       decoder that measures the ack loop and records each lost flit until
       it is delivered again

The channel model also has hooks that place a loss where a directed
test needs it, and checks that watch the resends on the wire.

.. list-table::
   :header-rows: 1

   * - Hook or check
     - Behavior
   * - ``lose_seq``
     - Spoils or drops the next transmission of one DATA sequence number
   * - ``lose_resend``
     - Spoils or drops the next resends of one sequence number
   * - ``lose_type``
     - Spoils or drops the next flits of one type
   * - ``spoil_run``
     - Spoils a run of consecutive flits, starting with one DATA sequence
       number
   * - ``tail_loss``
     - Spoils the last DATA flit once eight NULL flits follow it
   * - ``spoil_ack``
     - Spoils the flit whose header first acknowledges a given sequence
       number
   * - ``spoil_before_resend``
     - Spoils the new DATA flit sent directly before the next resend. That
       flit has passed the ingress by then, so it is spoiled in the delay
       line.
   * - ``skip_sync``
     - Drops every SYNC flit, and every RUN NULL flit up to the first DATA
       flit
   * - ``check_order``
     - Fails a resent flit that lies neither in a NAK'd range nor in the
       range held when a full resend began, a new flit beyond the send
       window, and a NULL flit whose next sequence is not the next DATA flit
   * - ``check_runs``
     - Follows each resend run on the wire. Fails a run whose first flit no
       NAK named when no replay timeout or retrain was due, a full resend
       that does not start at the oldest held flit, a NAK run that does not
       walk its whole range from its first held flit, a run that goes
       backwards or passes over a held flit that no header has freed, a run
       that stops early without a free that explains it, a full resend that
       stops with unfreed held flits left (checked 64 cycles later, so that
       a retrain can cancel it), and a new DATA flit sent after a retrain
       before the full resend. Headers that a retraining receiver cannot
       take free nothing.
   * - ``check_skip``
     - Fails a resend of a flit that was freed after the resend started.
       A margin of 40 cycles covers the pipelines of the two instances.
   * - ``check_timeout``
     - Fails a full resend that begins sooner than ``REPLAY_TIMEOUT`` after
       the last ack progress, less the same margin
   * - ``check_repeats``
     - Fails a flit that is resent again, unless a NAK naming it reached the
       sender at least the channel round trip plus the far instance's turn of
       17 cycles after its last resend, or a full resend was due (a retrain
       since that resend, or no ack progress for ``REPLAY_TIMEOUT`` less the
       margin). An earlier NAK was sent before the resend arrived, so acting
       on it wastes a flit slot.

Two rules of these checks are the testbench's own, because the interface
specification does not fix them (Resend rules). A running resend must skip
an entry within 40 cycles of the header that freed it, which ``check_skip``
and ``check_runs`` allow for the pipelines of both instances. The
specification does not say how long a flit that only a full resend sent
stays in the run of recently resent flits, so ``check_repeats`` accepts a
repeat whenever a full resend was due. Every wire check is on in the loss
tests, in ``rand_traffic`` and in ``replay_storm``.

The register offsets, fields, STATUS values and reset values are defined
once for the testbench, in the package ``bry_regs_pkg``
(``dv/tb/bry_regs_pkg.sv``). The tests and the gate-level bench use its
names and keep no copies of their own. The names are those of
``sw/bry_regs.h`` without the ``BRY_`` prefix, and ``TRAIN_EN`` and
``LINK_UP`` name the masks of those bits, as in the firmware bring-up
sequence. The ``regs`` test walks the register table of the transaction
model instead, which gives every register's offset, access type, reset value
and implemented bits. It fails on a line of that table that it cannot
parse and when the registers and unmapped addresses it loaded differ from
the counts that the model wrote.

The regression line ``reg_map`` is of kind check and runs
``dv/check_reg_map.py`` without a simulator. It reads the header's
``#define`` lines and the package's parameters and fails on a name that is
in one and not the other, on a differing value and on any line that it
cannot parse. It also compares the model's register table with the header's
offsets, reset values and field masks. The header gives no masks for the
counters, so their implemented bits are not compared. You run it alone with
``make test TEST=reg_map``.

Bound checkers
--------------

The checkers in ``dv/sva`` are bound into the RTL and into the testbench
top. The RTL modules contain no assertions.

.. list-table::
   :header-rows: 1

   * - Checker
     - Checks
   * - ``bry_axi_port_sva``
     - AXI rules at both ports of both instances: VALID and payload held
       until READY, quiet ports in reset, B only after the WLAST of a write
       with its ID
   * - ``bry_axi_sub_sva`` and ``bry_axi_mgr_sva``
     - Per-ID order, RLAST on the last beat, responses only for outstanding
       transactions, W only after its AW, and nothing new from the manager
       port until the work issued before a clear has completed
   * - ``bry_axi_sub_order_sva``, ``bry_axi_sub_rtab_sva``,
       ``bry_axi_sub_wtab_sva``, ``bry_axi_sub_wstage_sva``,
       ``bry_axi_sub_owed_sva`` and ``bry_axi_mgr_bounds_sva``
     - Invariants of the outstanding tables, W order and staging, and the
       bounds of the manager port's internal lists
   * - ``bry_pack_sva``
     - One header per tag per row, credits within their pools, pops only
       of staged entries
   * - ``bry_replay_sva``
     - Held entries within the window, map entries within the held span,
       one access per cycle on the replay SRAM and its write-holding
       register, and resends only of entries held through the read
   * - ``bry_protect_sva`` and ``bry_protect_rx_sva``
     - Row and half order, fixed latency, corrected bytes counted only in
       good flits, and receive rows spaced so that row 1 never meets the
       next check
   * - ``bry_reorder_sva``
     - Held flits between the release point and the known-sent end, at most
       one released flit per cycle with consecutive sequence numbers, no
       bank written twice in a cycle, and a header that never names a
       released flit as missing
   * - ``bry_unpack_sva``
     - The slot stream against a reference parse, every beat and request of
       a flit written and nothing else, no queue or buffer bank written
       twice in one cycle, and room for every push
   * - ``bry_lsm_sva``
     - Link control, handshake state, start-of-stream marking, APB and
       counters that move only up unless written
   * - ``bry_fifo_sva``, ``bry_fifo_2w_sva`` and ``bry_skid_sva``
     - FIFO occupancy bounds, pushes only into room, the second write port
       of a two-bank FIFO used only with the first, and skid buffer output
       held until taken
   * - ``bry_link_order_sva``
     - Across the two instances, each flit taken by the sending replay unit
       is released once, in order and with its payload by the receiving
       reorder unit, in both directions. The checker counts the flits still
       owed, and every test ends with a drain step that waits up to 8,192
       cycles for them and then fails the test if any remain. A run that the
       watchdog stops fails without this step. A flit is not
       owed when the receiver alone cleared after it was sent (a link failure
       or peer reset, which drops it) or when the sender cleared and the
       receiver has not yet. At the end of the run the checker prints the
       count and sequence numbers of the flits between send and release,
       and it gives no verdict of its own.
   * - ``bry_link_credit_sva``
     - Across the two instances, the credits in use on each channel never
       exceed the far buffer's pool and are never fewer than its occupancy
   * - ``bry_link_resp_sva``
     - Across the two instances, in each direction, an R beat or B response
       owed by the far ``m_axi`` reaches the near ``s_axi`` within
       2 x (31 + C) cycles, where C is the channel round trip. The check is
       held off around clears, resets and replays, and it prints the longest
       wait.
   * - ``bry_link_stats``
     - Prints one ``STATS`` line per instance at the end of a run: the
       longest hold of in-order release, the peak reorder occupancy, flits
       dropped ahead of the buffer, RANGE and SINGLE NAKs, the peak replay
       entries in use, full resends, and the NULL flits in RUN split by the
       reason that stopped a new flit. It also measures the ack loop at the
       replay unit, split into the transmit and receive latency of each
       instance and the far instance's turn, the longest replay timer count
       and the closest spacing of two full resends.

The cover points are in the files ``bry_*_cov.sv`` of ``bry_axi_sub``,
``bry_pack``, ``bry_replay``, ``bry_protect`` and ``bry_lsm``, in the
cover statements of several checkers and in the AXI manager BFM. The SLVERR
points of ``bry_axi_sub_cov`` are also hit by illegal bursts and by the far
memory's error regions, so link failure completions are counted by the
BFM's points ``c_failed_read`` and ``c_failed_write``. ``bry_replay_cov``,
``bry_reorder_sva`` and ``bry_lsm_cov`` also count the internal steps that
the tests of the protocol model cases look for: the write-holding register
loaded, drained and read by a resend, a resend row 1 read from the SRAM, an
expected flit that arrives behind a landing release read, and a move from SYNC
to RUN on a RUN header.

Tests
-----

The unit tests run on the unit testbenches. Every other test runs on the
two-instance testbench.

.. list-table:: Unit, traffic and throughput tests
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Seeds
     - Checks
   * - ``pack_unit``
     - 1
     - Every message format, one header per tag and row, credits, W after its
       AW, RESP_WEIGHT, slot rate for saturated R, dense single-slot and mixed
       traffic, clear in mid-traffic
   * - ``protect_unit``
     - 1
     - Exact encode against the model, correction at every byte position,
       lane bursts, double errors, CRC-only errors, reset in mid-traffic
   * - ``reorder_unit``
     - 1
     - Gaps, RANGE and SINGLE NAKs, wrap, duplicates, flits beyond the window,
       tail loss through NULL flits, a gap filled with the next flit one
       cycle behind the release, a flit 200 ahead at depth 256, a dropped
       range NAK'd while release lags, a backlog drained at a flit per
       cycle, full rate, clear and reset, at three sizes
   * - ``bring_up``
     - 1
     - The firmware sequence on both instances
   * - ``regs``
     - 1
     - Reset values, access types, unmapped addresses, counter clearing, link
       failure counting
   * - ``reg_map``
     - 1
     - Register map of the testbench package and the model against
       ``sw/bry_regs.h``, with no simulation
   * - ``illegal_burst``
     - 1
     - Local SLVERR completion of every illegal burst kind, per-ID order
   * - ``wrap_4k``
     - 1
     - 16-beat WRAP bursts at a 4 KB boundary
   * - ``wstrb_zero_256``
     - 1
     - A 256-beat write with every strobe zero leaves memory unchanged
   * - ``id_interleave``
     - 1
     - 48 IDs with R beats interleaved by the far memory
   * - ``rand_traffic``
     - 1, 2, 3, 5
     - Random bursts of every type, size and length, backpressure on every
       channel, AWREADY held until WVALID. Seeds 3 and 5 run with
       ``FLIT_ERR`` 200 and ``BYTE_ERR`` 20, and seed 3 also dumps its first
       3,000 flits for the FEC and CRC reference. Every wire check of the
       channel model is on.
   * - ``rd_stream``
     - 3
     - Sustained R rate of 16-beat reads, target 104 B per cycle
   * - ``mix_bidir``
     - 1
     - 50/50 reads and writes both ways, target 96 B per cycle each way
   * - ``replay_storm``
     - 11
     - ``rd_stream`` traffic with ``FLIT_ERR`` 1000 and ``BYTE_ERR`` 100 (1
       spoiled flit in 1,000 and 1 corrected byte error in 100), target 97%
       of ``rd_stream`` at the same seed without errors, with no
       transaction lost, duplicated or reordered. Every wire check of the
       channel model is on, so a resend that no NAK, replay timeout or
       retrain called for fails the test even when the receiver drops it
       as a duplicate.
   * - ``replay_storm_4beat``
     - 11
     - 4-beat reads at the error rates of ``replay_storm``, compared with the
       same traffic without errors, with ``check_order`` and
       ``check_repeats`` on. Its error counters are checked as in
       ``replay_storm``. The figure is reported as a stated limit, not a
       target.

A test with channel errors (``rand_traffic`` seeds 3 and 5,
``wire_format`` seed 5, ``replay_storm``, ``replay_storm_4beat`` and the
loss tests below) reads
``CNT_BAD_FLIT`` and ``CNT_CORRECTED`` of each side and compares them with the
bad and correctable flits that its channel delivered while the receiver was
aligned. ``ERR_CNT`` must equal the bad flits plus the retrains that the test
causes and the model's illegal bursts. ``CNT_RETRAIN`` must equal those
retrains, and ``CNT_PROTO_ERR``, ``CNT_LINK_FAIL`` and ``CNT_PEER_RESET`` must
read zero. No expected count is read from the block.

Each loss test below checks its traffic and both memory images against the
model, and every lost flit must be delivered again. ``CNT_BAD_FLIT``,
``CNT_CORRECTED`` and ``ERR_CNT`` of each side must equal the bad and
correctable flits that its channel delivered while the receiver was aligned,
every spoiled flit must be among them, and no protocol error, retrain, link
failure or peer reset may be counted. The wire checks ``check_order``,
``check_skip``, ``check_timeout`` and ``check_repeats`` are on. The target for
one lost flit is the modeled round trip of 192 cycles plus 24, which is 216
cycles.

.. list-table:: Loss tests
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Seeds
     - Checks
   * - ``lost_flit``
     - 1
     - One DATA flit dropped in a stream of 16-beat reads. The delay of its
       first R beat against a run of the same seed without the loss must
       stay within 216 cycles.
   * - ``double_loss``
     - 1, 2
     - Two DATA flits dropped within one round trip, 20 flits apart at seed 1
       and 60 apart at seed 2. Both are delivered again, and the hold and
       the longest R gap are reported.
   * - ``two_lost``
     - 1
     - Two consecutive lost flits, repaired by one RANGE NAK that names both,
       each delivered within 216 cycles
   * - ``bad_burst3``
     - 1
     - Three consecutive bad flits, one fewer than ``RETRAIN_THRESH``. The
       link stays up, no retrain is counted, the three bad flits are counted,
       and each lost flit is delivered within 216 cycles.
   * - ``nak_wrap``
     - 1
     - A lost flit at sequence 1023 and one at sequence 0 of the next wrap,
       each delivered within 216 cycles
   * - ``resend_corrupt``
     - 1
     - A lost flit whose first resend is spoiled as well, delivered within
       216 + ``NAK_HOLDOFF`` + 2 cycles (474 at the reset value), which is
       below ``REPLAY_TIMEOUT``
   * - ``ack_corrupt``
     - 1
     - The only flit that carries a given ack is spoiled. The next header's
       ack covers the flit within the shortest ack loop plus one flit period,
       and nothing is resent.
   * - ``tail_loss``
     - 1
     - The last DATA flit before idle is lost in each direction and is
       repaired by a NAK through the NULL flits' next sequence, within 216
       cycles and with no full resend
   * - ``resend_order``
     - 1
     - Flits towards the sender are spoiled until its replay timeout (300
       cycles) starts a full resend, so that cumulative acks overtake the
       resend. Every resent sequence must lie in a NAK'd range or in the full
       resend's range, and the test fails unless an ack overtakes the resend.
   * - ``resend_skip``
     - 1
     - As ``resend_order``, with ``check_skip`` on, so the resend must skip
       flits acknowledged after it started
   * - ``replay_timeout_clean``
     - 1
     - ``REPLAY_TIMEOUT`` set to the smallest usable value of the interface
       specification for the testbench channel, 31 + 174 = 205 cycles, on a
       clean link. No full resend starts and nothing is resent, and the
       measured ack loop at the replay unit stays below the setting.
   * - ``replay_timeout_short``
     - 1
     - ``REPLAY_TIMEOUT`` of 200 cycles, below the ack loop, on a clean link.
       Full resends start, nothing is lost, duplicated or reordered, and the
       link stays up with no retrain. ``check_timeout`` is off, because the
       timer runs out while acks are still in the receive pipeline.
   * - ``range_nak_wrap``
     - 1
     - The flits 1022 to 1 are dropped, so that one RANGE NAK crosses the
       sequence wrap. Each is delivered within 216 cycles.
   * - ``loss_ab``
     - 1
     - Flits lost in the A to B direction: one spoiled and two consecutive
       ones dropped, each delivered within 216 cycles
   * - ``drop_catch_up``
     - 1
     - Runs with a reorder depth of 128 below the send window of 256. A
       flit and its first resend are spoiled, so the receiver drops flits a
       reorder depth ahead and NAKs them as a range when the gap fills. The
       range NAK must reach the sender within 216 cycles of the fill, and the
       spoiled flit is delivered within 474 cycles. ``check_repeats`` fails
       the test if the sender acts again on the NAKs that were on their way
       while it resent the range.
   * - ``resend_lost_in_run``
     - 1
     - Four flits are dropped, and the resend of the third, which lies inside
       the range resend, is spoiled. A RANGE NAK for the four and a SINGLE
       NAK for the third must reach the sender. The third flit's first R beat
       must reach A within 216 + ``NAK_HOLDOFF`` + 2 cycles (474 at the reset
       value) of the spoiled resend, and the other three flits must be resent
       within 216 cycles of their loss.
   * - ``full_resend_held``
     - 1
     - Flits towards B are dropped until B's replay timeout (300 cycles)
       starts a full resend, with ``check_runs`` on, so the full resend must
       send every held and unfreed flit from the oldest
   * - ``full_resend_overtake``
     - 1
     - As ``full_resend_held`` with a timeout of 600 cycles, so the first ack
       covers every flit the running full resend still has to send. The test
       fails unless that ack stops the resend short of its end.
   * - ``full_resend_retrain``
     - 1
     - ``one_side_retrain`` with ``check_runs`` on
   * - ``hold_bypass``
     - 1
     - B's ``REPLAY_TIMEOUT`` is 1 while A's first read goes into an idle
       link, so a full resend follows the burst's second new flit directly.
       ``spoil_before_resend`` spoils that flit. The test fails unless B
       counted a full resend, the flit's row 1 went into the write-holding
       register, the flit was resent with row 1 from the register before the
       register drained, and that resend was the copy that reached A. The
       timer is then set back and 32 more reads run, with ``check_runs`` on
       and ``check_timeout`` off while the timer is 1.
   * - ``hold_drain``
     - 1
     - One flit is spoiled in a stream, and ``spoil_before_resend`` spoils
       the new flit sent directly before its resend. The test fails unless
       that flit's row 1 went into the register, drained, and was read from
       the SRAM when the flit was resent, never from the register. Both flits
       are delivered within 216 cycles.
   * - ``release_arrive``
     - 1
     - As ``hold_bypass``, with B's first flit spoiled instead. The full resend
       fills the gap at A. The test fails unless A's reorder unit saw an
       expected flit arrive with nothing held while a release read landed,
       which it must store and release after the held flit. Flit 0 is
       delivered within 216 cycles.

.. list-table:: Link state, failure and reset tests
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Seeds
     - Checks
   * - ``retrain``
     - 1
     - Bad flits in a row both ways in mid-traffic. One fewer than
       ``RETRAIN_THRESH`` starts no training. ``RETRAIN_THRESH`` of them
       give one retrain per side and at least one full resend per side, and
       every transaction completes once.
   * - ``retrain_during_replay``
     - 1
     - A run of 32 flits is dropped in one direction, and the sender retrains
       while its resend of the NAK'd flits runs. With ``check_runs`` on, the
       retrain ends the NAK resend and the full resend goes out before any
       new flit. Every transaction completes once, and only that side counts
       a retrain.
   * - ``one_side_retrain``
     - 1
     - Only one instance retrains and realigns on the running stream
   * - ``late_partner``
     - 1
     - Instances enabled 20,000 cycles apart reach ``LINK_UP`` with no
       counted retrain
   * - ``train_en_fall``
     - 1, 2
     - ``TRAIN_EN`` cleared with reads and writes outstanding, SLVERR in per-ID
       order, then a new session
   * - ``link_fail``
     - 1
     - Retrain limit exceeded with traffic outstanding, FAILED held until
       software clears ``TRAIN_EN``, then a new session
   * - ``link_fail_partial``
     - 1
     - Retrain limit exceeded with reads part-delivered and writes
       part-accepted on both sides. The far memories build that state at any
       seed: they hold WREADY low inside a burst until each side's W channel
       stalls, and stop R until each side has a read part-delivered, before
       the channel is cut. Their remaining beats and responses
       complete with SLVERR, SLVERR beats carry zero data, new requests get
       SLVERR at once, then a new session.
   * - ``peer_reset``
     - 1
     - One instance reset in mid-traffic and left disabled. Every request of
       the other completes once, and the other reaches FAILED.
   * - ``peer_reset_a``, ``peer_reset_b``
     - 1
     - The named instance alone is reset in mid-traffic and enabled again at
       once. The other side's outstanding work completes with SLVERR, the
       handshake brings the link back with ``CNT_PEER_RESET`` at 1 and no
       retrain, and same-ID traffic runs both ways.
   * - ``peer_reset_a_late``, ``peer_reset_b_late``
     - 1
     - As above, with the reset instance enabled again after the other has
       counted a retrain and before it fails. The other side counts at most
       ``RETRAIN_LIMIT`` retrains.
   * - ``peer_reset_a_never``, ``peer_reset_b_never``
     - 1
     - The reset instance is never enabled again. The other side's silence
       timeout starts retrains until the retrain limit is exceeded. It
       reaches FAILED and completes everything with SLVERR, and new
       requests get SLVERR until software clears ``TRAIN_EN`` and the link
       is trained again.
   * - ``held_ready_reset``
     - 1
     - READY held low on both ports across a peer reset, then same-ID
       traffic in the new session
   * - ``first_cycle``
     - 1
     - An APB access and AXI requests in the first cycle after each reset
   * - ``train_done_drop``
     - 1
     - The PHY of A drops ``phy_train_done`` in mid-traffic and holds training
       past one ``TRAIN_TIMEOUT``. A counts two retrains and B none, and every
       transaction completes once.
   * - ``train_fail``
     - 1
     - The PHY of A drops ``phy_train_done`` and never trains again. A stays
       in TRAIN through three training timeouts and fails from there with
       four retrains and one link failure counted, then both sides train
       again once software clears and sets ``TRAIN_EN``.
   * - ``align_train_en_fall``
     - 1
     - ``TRAIN_EN`` cleared while A aligns, once before the first
       ``LINK_UP`` and once during a retrain with traffic outstanding, which
       completes with SLVERR, then a new session
   * - ``queue_full``
     - 1
     - The far memory holds old write responses across a clear, so that the
       far AW, AR, W and R queues and buffers fill and the sender's AW, W and
       B credit pools reach zero. Every transfer then completes against the
       model.
   * - ``reset_quiet``
     - 1
     - A sends DATA 0 while B is in SYNC, and B is reset so that the flit
       arrives inside B's quiet time. Neither side leaves FRESH within 1,024
       cycles of its reset, nothing of the old session reaches ``m_axi``, and
       the new session runs (DR18).
   * - ``bring_up_reset_a``, ``bring_up_reset_b``
     - 1
     - One-way delays of 600 cycles from the named instance and 300 to it, so
       that it reaches RUN first. It sends DATA 0 with a read while the other
       instance is in SYNC (checked in STATUS), and is reset and enabled again
       before DATA 0 arrives. The test fails unless a SYNC flit that the other
       instance sent before its clear reaches the reset one while it aligns
       inside its quiet time. The reset instance stays FRESH for 1,024 cycles,
       the other counts one peer reset, neither side counts a protocol error,
       retrain or link failure, neither ``m_axi`` presents a request between
       the clear and the new session, and the new session runs with no flit
       resent.
   * - ``run_on_data``
     - 1
     - B is enabled 1,124 cycles before A, and ``skip_sync`` drops A's SYNC
       flits and its RUN NULL flits before DATA 0. A starts its traffic when
       it is up. The test fails unless A's SYNC flits were dropped, B saw
       A's FRESH flits, the next flit B saw was DATA 0 in RUN while B was in
       SYNC, and B moved from SYNC to RUN on a RUN header. Both come up, A
       resends nothing, and neither side counts a protocol error, retrain,
       link failure, peer reset or resend.
   * - ``proto_rsvd_tag``
     - 1
     - A flit with reserved tags is forced onto A's packer output. B drops
       it whole, counts one protocol error and fails the link, every
       outstanding transaction at B completes with SLVERR, and a new session
       runs after ``TRAIN_EN`` is set again.
   * - ``proto_tag_twice``
     - 1
     - As ``proto_rsvd_tag``, with two AR headers in one row
   * - ``proto_aw_twice``, ``proto_b_twice``
     - 1
     - As ``proto_tag_twice``, with two AW headers or two B responses in one
       row. No injected B response (IDs 0xB0 to 0xBF) reaches B's ``s_axi``.
   * - ``proto_row1_twice``
     - 1
     - As ``proto_tag_twice``, with the two AR headers in row 1 (slots 9 and
       14)
   * - ``proto_next_flit``
     - 1
     - A good flit with AR, AW and AR headers follows the malformed flit in the
       next flit slot. B releases it before the clear and drops it too.
   * - ``proto_bad_ack``, ``proto_bad_nak``, ``proto_nak_unheld``
     - 1
     - The PHY channel model rewrites the ack or NAK field of one header from A
       to B and reseals its CRC and RS parity, while reads flow both ways. The
       ack runs 128 past anything B has sent, the NAK names a sequence B never
       sent, or a flit that A has already acknowledged. B clears within 15
       cycles of the header, reaches FAILED, counts one protocol error and one
       link failure, completes its open transactions with SLVERR, and a new
       session runs after the link is trained again.

.. list-table:: Port, register and flit format tests
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Seeds
     - Checks
   * - ``axi_attributes``
     - 1
     - Random bursts both ways with random ``lock``, ``cache``, ``prot``,
       ``qos`` and ``region``. The far memories answer each R beat with the
       low two bits of its data and each B with the low two bits of its ID,
       so one burst mixes OKAY, EXOKAY, SLVERR and DECERR. Every response is
       compared with the model, and the test fails unless EXOKAY reached
       both ``s_axi`` ports and an exclusive request reached an ``m_axi``
       port.
   * - ``outstanding_64``
     - 1
     - 80 one-beat reads and 80 one-beat writes from each side while both
       far memories hold R and B. Each ``s_axi`` must take exactly 64 reads
       and 64 writes, and each far ``m_axi`` must issue all 64 of each, at
       3,000 and 6,000 cycles. The responses are then released and checked
       against the model.
   * - ``incr_4k_edge``
     - 1
     - INCR bursts with unaligned starts next to a 4 KB boundary. Seven end
       inside the page by the rule of Burst legality, which aligns the start
       to the size first, although the unaligned start plus the burst's
       bytes passes the boundary. Seven more have one beat more and are
       illegal. Legal ones are written and read back, illegal ones complete
       with SLVERR, and ``CNT_ILLEGAL_BURST`` must equal the model's count.
   * - ``local_after_remote``
     - 1
     - For each of 8 IDs a remote read and write are followed by an illegal
       read and write with the same ID, while the far memories answer after
       400 to 500 cycles. The local SLVERR must come after the remote
       response. The test fails unless illegal reads and writes were taken
       while a burst with their ID was outstanding.
   * - ``err_cnt_same_cycle``
     - 1
     - 1,500 illegal one-beat reads and 1,500 illegal one-beat writes from A
       back to back, while one flit in 3 towards A is spoiled and
       ``RETRAIN_THRESH`` is 255. ``ERR_CNT`` must equal the bad flits that
       the channel delivered plus the model's illegal bursts, so events of
       one cycle must each count. The log gives the cycles in which an
       illegal AR and AW were taken together and an estimate of the bad
       flits that met an illegal burst.
   * - ``reset_fields``
     - 1
     - ``rand_traffic`` stimulus from random initial state. In every cycle
       with its VALID low, BID, BRESP, RID, RRESP and RLAST of each
       ``s_axi`` and the AW and AR fields, WSTRB and WLAST of each ``m_axi``
       must read 0 after reset and hold their last presented value
       otherwise. A second reset follows the traffic.
   * - ``retrain_recover``
     - 1
     - B's ``RETRAIN_LIMIT`` is 1 and ``RECOVER_FLITS`` 200. Three retrains
       of B in mid-traffic, each followed by 2,000 cycles of good flits,
       leave the link up with ``CNT_RETRAIN`` at 3 and no link failure.
       Two more with no recovery between them fail the link, with
       ``CNT_RETRAIN`` at 5 and ``CNT_LINK_FAIL`` at 1.
   * - ``apb_clear``
     - 1
     - A clears ``TRAIN_EN`` on a running link and reads its settings back
       at once. The test fails unless an access met the clear, and every read
       must return the value written, with no error and no wait state.
       ``EVER_UP`` must read 0 from the new ``TRAIN_EN`` rise until
       ``LINK_UP``, and B counts one peer reset.
   * - ``wire_format``
     - 1, 5
     - ``rand_traffic`` stimulus, on a clean channel at seed 1 and with
       ``FLIT_ERR`` 200 and ``BYTE_ERR`` 20 at seed 5. Every flit on
       ``phy_tx_data`` of both instances is decoded as the Flit format and
       Messages sections give it. The header may not carry ``link_state``
       3 or ``credit_ch`` above 4, ``credit_ch`` must advance by one per
       flit in RUN, ``nak_mode`` and ``nak_seq`` must be zero without
       ``nak_valid``, NULL flits must carry zero slots and DATA flits only
       go in RUN. The slot stream of new DATA flits is parsed, and every
       AR, AW, W beat, R beat and B response in it is compared with the
       model, with zero bits, PAD slots, the message ``last`` flags and one
       header of each tag per row checked. Resent flits are skipped, and
       every expected item must have been seen by the end.
   * - ``zero_settings``
     - 1
     - B's ``RETRAIN_THRESH`` and ``RECOVER_FLITS`` are 0 and its
       ``RETRAIN_LIMIT`` 1. Each of three single spoiled flits towards B
       must start one retrain, and 200 cycles of good flits after each
       ``LINK_UP`` must recover it, so the link stays up with
       ``CNT_RETRAIN`` at 3 and the error counters equal to the channel's
       counts.

.. list-table:: Packing and timer settings tests
   :header-rows: 1
   :widths: 20 12 68

   * - Test
     - Seeds
     - Checks
   * - ``resp_weight``
     - 1
     - B reads 16-beat bursts from A's memory while A issues one-beat
       reads, so A sends R messages and AR requests at once. ``RESP_WEIGHT``
       is set to 2, 0 and 15 in turn, and after 300 cycles to settle, the
       slot stream on A's transmit pins is decoded for 2,000 cycles and the
       response messages between two requests are counted. A response that
       starts in the row of the earlier request is left out, because the AR
       tag is taken there and the count restarts. The count must equal
       ``RESP_WEIGHT``, and 1 for 0. A pair is checked only when the R and AR
       staging of A were seen full (RVALID high and RREADY low on ``m_axi``,
       ARVALID high and ARREADY low on ``s_axi``) from 64 cycles before the
       earlier request, because the specification gives no latency from a
       port to the packer. Each value must have at least 8 checked pairs.
   * - ``credit_gate``
     - 1
     - B's ``s_axi`` holds RREADY low while B reads 16-beat bursts from A.
       A's R credits in use are bounded from the wire, as the R beats that A
       has sent less the R ``credit_cnt`` that B had sent one channel delay
       earlier, and must never exceed 512. When A stops sending R, between
       509 and 512 must be in use, so A stopped with fewer credits than a
       4-beat message needs. B then takes 40 single beats while A's R
       staging is full, and every R message that A sends must carry 4 beats.
       The traffic is then released and checked against the model.
   * - ``nak_holdoff``
     - 1
     - A DATA flit from B and its first resend are spoiled, once with B's
       ``NAK_HOLDOFF`` at 600 and once at 100, below the ack loop. On B's
       transmit pins, two resends of the flit must be at least
       ``NAK_HOLDOFF`` - 1 cycles apart, and the resend that the repeated NAK
       calls for must follow within ``NAK_HOLDOFF`` + 6 (a flit slot for the
       flit to leave the run, a header period and a flit slot). At 600 the
       flit is resent exactly twice. At 100 it is resent three or four times,
       because NAKs still on their way act again once the flit has left the
       run, so ``check_repeats`` is off for that part. The flit is delivered
       within 216 + ``NAK_HOLDOFF`` + 2 cycles.
   * - ``train_timeout``
     - 1
     - The PHY of A drops ``phy_train_done`` and holds training with
       ``TRAIN_TIMEOUT`` at 1,200, and 500 is written 100 cycles after
       ``phy_train_req`` rose. ``CNT_RETRAIN`` must count the first timeout
       1,200 and the second 500 cycles later, each within 16 cycles. With
       ``TRAIN_TIMEOUT`` at 1, 0 and 2 the drop then fails A through three
       timeouts, with ``CNT_RETRAIN`` at 4 and ``CNT_LINK_FAIL`` at 1, and the
       time from the rise of ``phy_train_req`` to its fall must be the same
       for 0 and 1 and three cycles longer for 2.
   * - ``silence_timeout``
     - 1
     - With A's ``SILENCE_TIMEOUT`` at 1,000 the B to A channel drops every
       flit, and 300 is written 50 cycles after the last lane word reached
       A. ``phy_train_req`` must rise 1,000 to 1,032 cycles after that lane
       word, and the link must recover with one retrain. On a running link a
       good flit arrives every second cycle, so a setting of 1 must start a
       retrain, and 0 must give the same retrains and the same FAILED state
       within 2,000 cycles.

These behaviors of the interface specification have no check at the top
level:

- A counter saturating at 0xFFFFFFFF, which needs 2^32 events.
- An event lost in the cycle of the write that clears its counter, which
  needs exact timing at the APB port.
- Responses in the order B ahead of R, and the turn order of AW, AR and W,
  in packing. ``resp_weight`` checks R against AR only.
- ``ALIGN_TIMEOUT`` and ``REPLAY_TIMEOUT`` at 0, and a new timeout value
  taking effect at the next timer load for any timer but ``TRAIN_TIMEOUT``
  and ``SILENCE_TIMEOUT``.
- ``credit_gate`` checks the R channel only, and the settings tests run at
  one seed.

Coverage
--------

``make test`` builds the simulator with ``--coverage-line`` and
``--coverage-user``, so every top-level test leaves a ``coverage.dat`` file
in its case folder. ``make coverage`` (``dv/coverage.sh``) merges the files of
the top-level tests of the regression list with ``verilator_coverage``. It
fails if a file is missing or older than its simulator. The data of a
simulator with other depths or with the RAM tiles is merged after its module
names are matched to those of the default build, and a point is counted by its
instance path, so the tiled wrapper lines count only from the ``MACROS=1``
runs.
``dv/coverage_report.py`` then counts the lines and branches of the RTL under
``rtl/`` only, and every cover point. The target fails below 90% line or
branch coverage, and on any cover point with no hits.

Exclusions go in ``dv/coverage.vlt``, one a line, each with its reason. The
only one is the cover point ``bry_unpack_sva.c_b_full``: at most 64 writes
can be outstanding and the subordinate port holds one response while BREADY
is low, so the B queue of 64 entries never holds more than 63. The unit
testbenches are built without coverage and are not counted.

The figures of the last regression and coverage runs, and the known issues,
are kept in the README.
