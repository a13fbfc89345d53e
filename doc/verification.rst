Verification
============

The block is verified by a two-instance SystemVerilog testbench built on
task-library bus-functional models, with test cases above them, in the
pattern of "Functional Verification of an Eight-Channel Multi-Protocol Serial
Communication Controller" (section 2.1). Expected values come from the
Python transaction model ``dv/model/bry_model.py``, which is written from
``interface.rst`` alone, and from ``dv/model/bry_fec.py`` for the FEC and CRC,
which uses ``zlib.crc32``, ``reedsolo`` and ``galois``. Three units have
testbenches of their own: ``bry_pack``, ``bry_protect`` and ``bry_reorder``.

Every test starts from random initial state (Verilator ``-x-initial unique``
and ``+verilator+rand+reset+2``), runs with assertions on, and fails on a
cycle watchdog if it hangs. Bound checkers in ``dv/sva`` check every handshake,
FIFO and invariant of each unit, and ``bry_axi_port_sva`` checks the AXI rules
at both ports of both instances.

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
       backpressure
   * - AXI memory
     - ``dv/tb/bry_axi_mem_bfm.sv``
     - Subordinate memory on ``m_axi`` with the FIXED, INCR and WRAP address
       equations of the AXI bus overview (burst addressing), random
       backpressure, random R interleaving across IDs and a mode that holds
       AWREADY low until WVALID
   * - APB
     - ``dv/tb/bry_apb_bfm.sv``
     - ``apb_write``, ``apb_read`` and ``apb_poll``
   * - PHY channel
     - ``dv/tb/bry_phy_channel.sv``
     - One-way delay of 87 cycles, so that the measured ack loop is 191
       cycles against the modeled 192, training handshake, byte errors,
       three-byte lane bursts, spoiled and dropped flits, and a flit decoder
       that measures the ack loop

Tests
-----

``make test`` runs every line of ``dv/tests/regress.list``. ``make test
TEST=name SEED=n`` runs one test.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``pack_unit``
     - Every message format, one header per tag and row, credits, W after its
       AW, RESP_WEIGHT, slot rate for saturated R, dense single-slot and mixed
       traffic, clear in mid-traffic
   * - ``protect_unit``
     - Exact encode against the model, correction at every byte position,
       lane bursts, double errors, CRC-only errors, reset in mid-traffic
   * - ``reorder_unit``
     - Gaps, RANGE and SINGLE NAKs, wrap, duplicates, flits beyond the window,
       tail loss through NULL flits, full rate, clear and reset, at three sizes
   * - ``bring_up``
     - The firmware sequence on both instances
   * - ``regs``
     - Reset values, access types, unmapped addresses, counter clearing, link
       failure counting
   * - ``illegal_burst``
     - Local SLVERR completion of every illegal burst kind, per-ID order
   * - ``wrap_4k``
     - 16-beat WRAP bursts at a 4 KB boundary
   * - ``wstrb_zero_256``
     - A 256-beat write with every strobe zero leaves memory unchanged
   * - ``id_interleave``
     - 48 IDs with R beats interleaved by the far memory
   * - ``rand_traffic``
     - Random bursts of every type, size and length, backpressure on every
       channel, AWREADY held until WVALID, with and without channel errors
   * - ``rd_stream``
     - Sustained R rate of 16-beat reads, target 104 B per cycle
   * - ``mix_bidir``
     - 50/50 reads and writes both ways, target 96 B per cycle each way
   * - ``peer_reset``
     - One instance reset in mid-traffic and left disabled. Every request of
       the other completes exactly once.
   * - ``replay_storm``
     - ``rd_stream`` traffic with 1 spoiled flit in 1,000 and 1 corrected
       byte error in 100, against 97% of the error-free figure
   * - ``train_en_fall``
     - ``TRAIN_EN`` cleared with reads and writes outstanding, SLVERR in per-ID
       order, then a new session
   * - ``late_partner``
     - Instances enabled 20,000 cycles apart reach ``LINK_UP`` with no
       counted retrain
   * - ``one_side_retrain``
     - Only one instance retrains and realigns on the running stream
   * - ``link_fail``
     - Retrain limit exceeded with traffic outstanding, FAILED held until
       software clears ``TRAIN_EN``, then a new session
   * - ``held_ready_reset``
     - READY held low on both ports across a peer reset, then same-ID
       traffic in the new session
   * - ``first_cycle``
     - An APB access and AXI requests in the first cycle after each reset

Cases still to be written
-------------------------

These cases come from the design review and the protocol models. Each is to
become a directed test. Until then it is covered only where the table in
``design_review.rst`` says so.

* A reset of one instance while the other has sent DATA 0 in RUN and it is
  in SYNC (DR18).
* Two consecutive lost flits, a lost resend, a NAK at sequence wrap, an ack
  carried only in a corrupted flit, the last DATA flit before idle lost,
  three consecutive bad flits below ``RETRAIN_THRESH``, retraining during a
  selective resend, and the lost-flit release delay.
* The protocol model's pipeline cases: a new flit followed directly by a
  replay-timeout full resend and by a resend slot, and a gap that fills while
  a release is still on the output.
