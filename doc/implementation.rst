Implementation
==============

The block is implemented in ASAP7 with a single 320 MHz clock (3.125 ns),
which the AXI, APB and PHY ports share. Timing is checked at the slow corner
(WC) for setup and at the fast corner (BC) for hold. You synthesize and time
the whole design with ``make synth``, simulate its netlist with ``make gls``
and lay out one unit at a time with ``make pnr UNIT=name``. None of these
runs in CI.

Synthesis
---------

``make synth`` synthesizes the full-size design through the OpenROAD flow and
times it with OpenSTA.

.. list-table::
   :header-rows: 1
   :widths: 18 14 50 18

   * - Figure
     - Target
     - Measured
     - Make target
   * - Synthesis, slow corner (WC), 3.125 ns
     - no negative slack
     - Worst setup slack +563.8 ps (the resend scan result
       ``scan_found2_q`` of ``bry_replay``, from its cumulative ack
       register), TNS 0. Per unit: ``bry_replay`` +563.8 ps, ``bry_axi_sub``
       +641.1 ps (W staging macro enable), ``bry_axi_mgr`` +659.4 ps,
       ``bry_reorder`` +1,119.9 ps, ``bry_pack`` +1,257.0 ps, ports
       +1,300.9 ps, ``bry_unpack`` +1,318.4 ps, ``bry_lsm`` +1,998.4 ps,
       ``bry_protect`` +2,154.9 ps. 18 min 48 s wall clock on two cores,
       peak 2.3 GB resident.
     - ``make synth``
   * - Hold at the fast corner (BC), before buffering
     - checked
     - -30.0 ps, TNS -65,280 ps, only on paths from ``m_axi_rdata``,
       ``s_axi_wdata`` and ``s_axi_wstrb`` into staging macro write pins
       (2,176 endpoints: 1,024 in the R staging of ``bry_axi_mgr``, 1,152 in
       the W staging of ``bry_axi_sub``), left to the hold repair of layout.
       Every other path +1.70 ps or more (``bry_reorder`` bank write data),
       the other units +21.1 ps or more. 402 slew and 94 capacitance
       violations before buffering.
     - ``make synth``. The endpoint count and the other paths are from
       ``syn/hold_endpoints.tcl``, run by hand in OpenSTA on the same
       netlist at BC.
   * - Cells and area after synthesis
     - none stated
     - 565,393 cells, 164,461.1 um^2
     - ``make synth``
   * - Macros
     - every array over 4,096 bits in a macro
     - 8 fakeram7_256x256, 206 fakeregfile_128x64, 34 fakeregfile_64x64
     - ``make synth``
   * - Synthesis of ``bry_replay`` alone at WC and BC, present RTL
     - no negative setup slack, hold checked
     - The synthesis step of the ``bry_replay`` layout flow, timed with
       ``syn/sta.tcl``: 66,994 cells (68,842 before its split into parts),
       setup +367.3 ps at WC (TNS 0, on the resend scan into
       ``scan_found2_q`` of ``bry_replay_ctrl``), hold -5.7 ps at BC before
       buffering (TNS -3,983.9 ps), the worst on input ports into replay RAM
       write pins, the class left to the hold repair of layout.
     - The synthesis step of ``make pnr UNIT=bry_replay``, then
       ``syn/sta.tcl`` run by hand at WC and BC
   * - Synthesis of the ``bry_replay`` layout parts
     - at most 40,000 cells each
     - ``bry_replay_valid`` 14,743 cells, 66 port pins, setup +497.6 ps at
       WC, hold +36.3 ps at BC. ``bry_replay_entry`` 24,313, 98 pins,
       +1,469.2 ps, +51.1 ps. ``bry_replay_free`` 11,263, 22 pins,
       +1,972.8 ps, +21.1 ps. ``bry_replay_send`` 13,183 with 8 macros,
       2,101 pins, +1,571.2 ps, hold -5.7 ps at BC (TNS -2,043.8 ps, input
       ports into RAM write pins). ``bry_replay_ctrl`` 3,409, 374 pins,
       +1,156.2 ps, +12.1 ps.
     - The synthesis step of ``make pnr UNIT=bry_replay_valid`` (and
       ``_entry``, ``_free``, ``_send``, ``_ctrl``), then ``syn/sta.tcl`` run
       by hand at WC and BC

The netlist is not buffered before placement. It therefore has 402 slew and
94 capacitance violations, and hold at the fast corner is negative (-30 ps)
on paths from input ports into macro write pins. Both are left to layout,
where each unit's run repairs them (see `Layout results`_). ``make synth``
took 18 min 48 s on two cores beside a layout run and a CI run, on the RTL
after the splits of ``bry_pack`` and ``bry_unpack_place``.

Buffer sizes
------------

The requirements size the replay and reorder buffers at 128 flits and the R
and W buffers at 256 beats, each a 32 KiB SRAM macro. The block departs from
all three, and the depths were chosen by measurement.

The replay and reorder depths default to 256 flits. At 128 flits for both
buffers ``replay_storm`` missed its 97% target at 12 of 30 seeds, with 95.28%
at worst (seed 14) and 99.48% at best, so both default to 256. The send
window, min(2 x 256, 1,024 / 4) = 256, then equals the reorder depth, and no
flit is ever dropped for being too far ahead. The depths are parameters and
128 flits remains legal. The figures at 128 and the seed sweep that measured
them are listed in Measured results (Buffer depths of 128).

The R and W receive buffers hold 512 beats each, twice the 256 of the
round-trip sizing. With 256 beats of R credit the pool ran dry during every
replay hold and ``replay_storm`` could not reach 97% (DR11 of the Design
review).

Each buffer is built from several ASAP7 macros behind the RAM wrapper, not
from one 32 KiB SRAM. The largest macro in the flow's ASAP7 platform that the
RAM wrapper maps to holds 8 KiB. The macro counts are in the table under
Synthesis.

Gate-level simulation
---------------------

``make gls`` runs the netlist that ``make synth`` left in Icarus, starting
from X. It needs about 11 GB of memory.

The figures below were taken on a netlist of the RTL before its send-window
function, its Verible reformatting and the splits of ``bry_protect_rx``,
``bry_replay``, ``bry_pack`` and ``bry_unpack_place`` into submodules. ``make
gls`` has not been run on the netlist of the present RTL. The RTLIL that
``syn/elab.ys`` elaborates was compared by hand across the first two changes
and differed only in source-position attributes. Each split was proved
equivalent to the unit before it with eqy, through the unit's flat-port
wrapper.

.. list-table::
   :header-rows: 1
   :widths: 18 14 50 18

   * - Figure
     - Target
     - Measured
     - Make target
   * - Gate-level bring-up and reads
     - pass
     - Pass. Both instances reach ``LINK_UP`` after about 1,080 cycles, and
       64 of 64 R beats match 123 cycles after the reads start. 12 min 55 s
       (278 s to compile, 496 s to simulate), peak 11.1 GB.
     - ``make synth``, then ``make gls``
   * - Gate-level control outputs after reset, from X
     - every control output known
     - Pass. 36 control outputs of each instance are known in the 8 cycles
       after reset (the READY and VALID outputs, the AXI response and
       request control fields, ``apb_pready``, ``apb_pslverr``,
       ``phy_train_req``, ``phy_tx_valid``, ``phy_tx_sos``).
     - ``make gls``

Layout
------

Layout runs one unit at a time through a flat-port wrapper in ``syn/``, from
the one ``syn/config.mk`` and ``syn/bry_top.sdc``. You name the unit or part
as ``UNIT`` (``make pnr UNIT=bry_lsm``). A layout closes when every net is
routed with no router DRC violation and no negative setup or hold slack, slew
or capacitance violation at WC and BC.

A unit of 30,000 to 50,000 cells needs one to two and a half hours and 11 to
19 GB on the machine of these runs, so run at most one layout at a time.

Port timing
~~~~~~~~~~~

The PHY, AXI and APB ports and ``rst_n`` are timed from the edge at the
``clk`` port, with no source latency. The PHY launches and captures its lane
words at the source of this clock, and the logic on the far side of the AXI
and APB ports is assumed to do the same. After clock tree synthesis the
capturing registers see the edge later by the tree's insertion delay, so
every input needs that delay as hold buffers. The budgets below apply to
every port of the block and are the figures you must meet when you
integrate it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Budget
     - Value
     - Meaning
   * - Input delay, maximum
     - 625 ps
     - The latest arrival at an input after the ``clk`` edge, a fifth of the
       period, checked at WC
   * - Input delay, minimum
     - 20 ps
     - The earliest change at an input after the ``clk`` edge, checked at
       WC and BC
   * - Output delay, maximum
     - 625 ps
     - The setup time that the far side needs before its next edge
   * - Output delay, minimum
     - 20 ps
     - The hold time that the far side needs after its edge

``syn/config.mk`` names the block's ports by pattern (``BRY_BOUNDARY_PORTS``).
In a unit's layout, every other pin joins two layout parts of the block, and
its delays are timed from the clock pin of the register whose name sorts
first in that part, because the register on the far side of the pin sits on
the same clock tree. The flow's log of the synthesis step names that
register (``sdc: part pins timed from``). A part whose clock tree is split,
such as ``bry_unpack_rbuf``, moves these pins by the latency of the tree
that holds the register. The final timing of ``make pnr`` reads
``syn/bry_top.sdc`` itself, not the copy that the flow writes.

The hold buffers of the ports are inserted after clock tree synthesis by
``syn/hold_repair.tcl``, which lifts the flow's cap on inserted buffers
from a fifth to four fifths of the cell count. Timed this way, the clock
tree database of ``bry_lsm`` that had been laid out with its ports timed from
a register showed a worst hold slack of -89.2 ps at BC (TNS -91,463 ps) and
-146.5 ps at WC (TNS -140,580 ps) on 2,123 endpoints behind the PHY and APB
inputs, against +10.0 ps under the constraints it was built with. Its clock
insertion delay was 115 to 139 ps at BC and 184 to 216 ps at WC. These
figures come from OpenSTA in OpenROAD, run by hand on the clock tree step's
database with placement parasitics.

Parts
~~~~~

Units of up to about 40,000 synthesized cells are laid out whole, and
``bry_lsm``, ``bry_reorder`` and ``bry_axi_mgr`` are among them. Every unit
that the table below does not name is laid out whole. The units in the table
are laid out in the parts that it lists, each named as the ``UNIT``. The 28
layout units of a release are listed as ``BRY_LAYOUT_PARTS`` in
``syn/config.mk``, and ``make parts``, which ``make elab`` runs, fails while
any cell of ``bry_top`` lies outside them. It matches a part by its module,
so a part covers every instance of that module, including one with other
parameters.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Unit
     - Cells after synthesis
     - Parts laid out
   * - ``bry_protect``
     - 89,367
     - ``bry_protect_tx`` (31,766), ``bry_protect_rx_syndrome`` (16,086),
       ``bry_protect_rx_correct`` (17,133), ``bry_protect_rx_check`` (23,587)
   * - ``bry_unpack``
     - 229,211
     - ``bry_unpack_parse`` (33,900), ``bry_unpack_place_control`` (4,390),
       ``bry_unpack_place_data`` (22,977, laid out once for both slices),
       ``bry_unpack_rbuf`` (35,627), ``bry_unpack_wbuf`` (39,620),
       ``bry_unpack_axq`` (31,656), ``bry_unpack_bq`` (4,166),
       ``bry_unpack_credit`` (223)
   * - ``bry_replay``
     - 66,994
     - ``bry_replay_entry`` (24,313), ``bry_replay_valid`` (14,743),
       ``bry_replay_send`` (13,183 with 8 fakeram7_256x256),
       ``bry_replay_free`` (11,263), ``bry_replay_ctrl`` (3,409)
   * - ``bry_axi_sub``
     - 55,387
     - ``bry_axi_sub_wstage`` (13,641), ``bry_axi_sub_wtab`` (13,163),
       ``bry_axi_sub_rtab`` (21,400), ``bry_axi_sub_axq`` (2,511),
       ``bry_axi_sub_ctrl`` (365)
   * - ``bry_pack``
     - 58,644
     - ``bry_pack_slice0`` (27,927), ``bry_pack_slice1`` (25,073),
       ``bry_pack_select`` (5,302)

The AW and AR queues of ``bry_unpack`` are the same module with the same
parameters, so the one layout ``bry_unpack_axq`` stands for both. The
freed-entry counters that return credit are in ``bry_unpack_credit``.
The AW and AR staging FIFOs of ``bry_axi_sub`` are likewise laid out once as
``bry_axi_sub_axq``. Its wrapper repeats the staging depth of 4, because that
value is local to ``bry_axi_sub``. The burst legality checks, the ready and
local completion logic and the illegal-burst pulse of ``bry_axi_sub`` are in
``bry_axi_sub_ctrl``. Its equivalence with the unit before the move was
checked with eqy through the flat-port wrapper of ``bry_axi_sub``, which
proved 275 of 276 partitions. The last one, the array of the W staging RAM,
whose source did not change, ran out of memory, so that proof is incomplete.
Each part was synthesized alone and taken through pin placement, with every
pin placed.

``bry_pack`` is laid out as its row decision and two datapath slices.
``bry_pack_select`` finds the staged runs, counts and checks credit, chooses
the messages of each row, and holds the slot sources of the second stage, the
registered headers and the flit handshake with ``bry_replay``. Each
``bry_pack_slice`` holds half of the bits of every slot (bits 63:0 in
``bry_pack_slice0``, bits 127:64 in ``bry_pack_slice1``) with its own
staging heads, held beat, row assembly, both flit buffers and the output
multiplexer. The slices share no data, and only the slot sources (56 bits)
and seven control bits go to both. The row decision places the headers in
their slot positions, and a slice receives only the header bits that can be
set in its range (64 per slot in the lower slice, 24 in the upper), because
the hierarchical synthesis does not carry constants across a part boundary.
In the synthesis step of ``make pnr UNIT=bry_pack`` the split unit has
58,644 cells of 8,196 um2, against 64,382 cells of 8,025 um2 before the
split, so it has fewer but larger cells and 2.1% more area. The part counts in the
table come from ``make pnr UNIT=bry_pack_select`` (and ``_slice0``,
``_slice1``). The parts have 1,043, 2,176 and 1,856 port pins, so each die
is sized from the utilization.

An earlier split into the row decision, two bit slices of row assembly and
a part for the flit buffers had the same 7,459 flops, but the unit grew to
74,471 cells (9,068 um2). Its slices received each header as a full 64-bit
slice of the slot, so they could not fold the bits that are always zero,
and each built a header multiplexer for every bit. Built that way, the
upper slice of the present split has 30,750 cells (4,110 um2) instead of
25,073 (3,726 um2). Flit buffers in a module of their own next to row
assembly cost much less, 1,358 more cells in the lower slice (29,285 against
27,927) and no more area. Both figures come from the same synthesis step on
a copy of the RTL changed that way.

``bry_replay`` is laid out at its default depth of 256 flits in five parts.
``bry_replay_ctrl`` holds the sequencing, the ACK and NAK tracking, the SACK
walk, the resend choice, the holdoff and timeout timers, the registered scan
results, the slot state, the transmit header and the event outputs.
``bry_replay_valid`` holds the valid bit of each sequence and the resend
scan over them, ``bry_replay_entry`` the replay entry of each sequence,
``bry_replay_free`` the free list, and
``bry_replay_send`` the SRAM port, the write holding register and the
transmit rows. The replay SRAM stays an instance of ``bry_replay``, because
the ``seq_order`` proof reads it by that path, so the wrapper of
``bry_replay_send`` connects its own copy as ``bry_replay`` does, and the
part is laid out with its 8 macros. ``bry_replay`` itself contains only the
five parts, the SRAM and the nets between them. Some outputs of the parts
(the sequence, header check and resend state of ``bry_replay_ctrl``, the
entry map, the free list state and the holding register) are read only by
the bound checkers and the proofs, which find them by name in
``bry_replay``. The layout wrappers leave them open, and lint waives each of
them by name in ``rtl/bry_lint.vlt``. The resend scan path starts at the
cumulative ack register in ``bry_replay_ctrl``, runs through the scan of
``bry_replay_valid`` and ends at ``scan_found2_q`` back in
``bry_replay_ctrl``. Each part times its own stretch against a fifth of the
period at its pins, but after synthesis the stretch in ``bry_replay_ctrl``
alone reaches its ``scan_index`` pin 1,344 ps after the clock at WC. The
part layouts therefore do not bound this path, and only the synthesis of the
whole unit times it (+367.3 ps at WC). At
128 flits the unit would still have 54,845 cells, because the send window,
and so the entry map and the scan, stay at 256.
``bry_protect_rx`` (56,871 cells) is laid out as its three pipeline
stages: flit assembly and syndromes (``bry_protect_rx_syndrome``), error
location and correction (``bry_protect_rx_correct``), and the CRC check with
the output rows (``bry_protect_rx_check``). Each stage registers its outputs,
and no logic of ``bry_protect_rx`` lies outside them. Most of the stages'
own logic is flops (about 8,200) and the multiplexers that hold them,
because ASAP7 has no enable flop.

Settings
~~~~~~~~

Port pins are placed two tracks apart, except on ``bry_lsm`` and
``bry_unpack_bq``, which closed with one track. A die is sized from the
utilization (30%) unless that leaves fewer than 1.5 two-track places per pin.
``bry_axi_mgr`` (4,832 pins, 174 um), ``bry_unpack_parse`` (3,872, 140 um),
``bry_unpack_place_control`` (1,758, 64 um), ``bry_unpack_place_data``
(2,638, 95 um), ``bry_protect_rx_syndrome`` (3,078, 111 um) and
``bry_protect_rx_correct`` (4,056, 147 um) get a square die sized from their
pins instead, 0.036 um of side per pin. The whole ``bry_unpack_place``
(6,698, 242 um) keeps its entry, though it is laid out in its parts.
``bry_replay_valid`` alone repairs setup to a 50 ps margin, because its path
from ``free_index`` through the resend scan lost 10 ps between the estimate
after global routing and the extracted parasitics.

The 62 register-file tiles of ``bry_reorder`` are placed by
``syn/column_macros.tcl`` as columns in facing pairs. Each pair shares a
12 um routing channel sized from the tiles' 210 pins per edge, on a 254.4 um
by 178 um die with the port pins on the top and bottom edges. The script also
places the tiles of ``bry_unpack_rbuf``. It reads the instance pattern, the
channel width and the tile count of each unit from that unit's settings in
``syn/config.mk``, where the arithmetic of both floorplans is given.

Placement and global routing repair slew and capacitance with a 10% margin.
Every unit not yet closed was taken through pin placement with these
settings (and ``bry_axi_mgr`` and ``bry_reorder`` through global placement),
with every pin placed at least two tracks from the next. ``bry_unpack_axq``
is the first unit laid out with them. A one-pass global route after
placement, run by hand in OpenROAD and not part of ``make pnr``, showed 14
overflowed routing resources on ``bry_axi_mgr`` (3,678 with the earlier
floorplan) and 257 on ``bry_reorder`` (39,837).

Layout results
~~~~~~~~~~~~~~

Every row targets a routed layout at 320 MHz with no DRC violation, no
negative slack and no slew or capacitance violation at WC and BC, with the
port timing above. Each part was laid out from the present RTL with the
present settings, and every figure comes from the run that its make target
names.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Unit
     - Measured
     - Make target
   * - ``bry_lsm``
     - Pass on a die of 93 um (18% utilization, placement density 0.35):
       routed (26,264 nets), 0 DRC, setup WNS +1,031.7 ps at WC (TNS 0) and
       +1,470.0 ps at BC, hold +9.4 ps at WC and +10.2 ps at BC (TNS 0),
       25,423 cells with 11,988 hold buffers (11,975 after the clock tree
       and 13 after global routing), 0 slew and capacitance violations, 41
       min in the flow's logs, peak 7.9 GB. 1,082 inputs and 1,061 outputs
       are timed from the ``clk`` port. The first attempt, at 30% utilization
       and density 0.55, stopped in global routing with 25,500 overflowed
       resources after 9,276 hold buffers.
     - ``make pnr UNIT=bry_lsm``
   * - ``bry_axi_sub_axq``
     - Pass: routed (2,990 nets), 0 DRC, setup WNS +1,776.6 ps at WC (TNS 0)
       and +1,867.1 ps at BC, hold +37.1 ps at WC and +18.0 ps at BC (TNS
       0), 3,271 cells with 480 hold buffers, 0 slew and capacitance
       violations, 10 min, peak 1.9 GB. 86 inputs are timed from the ``clk``
       port.
     - ``make pnr UNIT=bry_axi_sub_axq``
   * - ``bry_axi_sub_wtab``
     - Pass: routed (12,826 nets), 0 DRC, setup WNS +356.7 ps at WC (TNS 0)
       and +1,410.1 ps at BC, hold +44.1 ps at WC and +28.5 ps at BC (TNS
       0), 13,871 cells with 64 hold buffers, 0 slew and capacitance
       violations, 38 min, peak 5.2 GB. 12 inputs and 12 outputs are timed
       from the ``clk`` port.
     - ``make pnr UNIT=bry_axi_sub_wtab``
   * - ``bry_axi_sub_rtab``
     - Pass: routed (22,787 nets), 0 DRC, setup WNS +511.4 ps at WC (TNS 0)
       and +1,405.2 ps at BC, hold +56.0 ps at WC and +28.1 ps at BC (TNS
       0), 23,442 cells with 267 hold buffers, 0 slew and capacitance
       violations, 42 min in the flow's logs, peak 9.8 GB. 18 inputs and
       1,036 outputs are timed from the ``clk`` port. Detailed routing was
       killed once for memory beside other jobs and run again from the
       saved global route.
     - ``make pnr UNIT=bry_axi_sub_rtab``
   * - ``bry_axi_sub_ctrl``
     - Pass: routed (474 nets), 0 DRC, setup WNS +1,369.1 ps at WC (TNS 0)
       and +1,634.5 ps at BC, hold +33.0 ps at WC and +25.2 ps at BC (TNS
       0), 501 cells, 0 slew and capacitance violations, 1 min, peak 1.1 GB.
       53 inputs and 2 outputs are timed from the ``clk`` port.
     - ``make pnr UNIT=bry_axi_sub_ctrl``
   * - ``bry_pack_select``
     - Pass, with the credit counters: routed (6,385 nets), 0 DRC, setup WNS
       +226.9 ps at WC (TNS 0) and +1,078.0 ps at BC, hold +16.0 ps at WC
       and +13.7 ps at BC (TNS 0), 6,562 cells with 290 hold buffers, 0 slew
       and capacitance violations, 13 min, peak 2.8 GB.
     - ``make pnr UNIT=bry_pack_select``
   * - ``bry_unpack_credit``
     - Pass: routed (296 nets), 0 DRC, setup WNS +2,213.4 ps at WC (TNS 0)
       and +2,365.9 ps at BC, hold +47.4 ps at WC and +34.1 ps at BC (TNS
       0), 368 cells, 0 slew and capacitance violations, 1 min, peak 1.2 GB.
     - ``make pnr UNIT=bry_unpack_credit``
   * - ``bry_replay_ctrl``
     - Pass: routed (3,655 nets), 0 DRC, setup WNS +1,047.1 ps at WC (TNS 0)
       and +1,518.2 ps at BC, hold +14.6 ps at WC and +17.1 ps at BC (TNS
       0), 3,785 cells with 4 hold buffers, 0 slew and capacitance
       violations, 10 min, peak 1.9 GB.
     - ``make pnr UNIT=bry_replay_ctrl``
   * - ``bry_unpack_bq``
     - Pass: routed (3,979 nets), 0 DRC, setup WNS +1,859.1 ps at WC (TNS 0)
       and +1,880.2 ps at BC, hold +50.2 ps at WC and +32.1 ps at BC (TNS
       0), 4,395 cells with 2 hold buffers, 0 slew and capacitance
       violations, 9 min, peak 2.1 GB.
     - ``make pnr UNIT=bry_unpack_bq``

Layouts with the earlier port timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below timed every port of a part from the clock pin of one of its
registers, including ``rst_n`` and the pins that carry the block's PHY, AXI
and APB ports, so the hold of those ports was never checked. They count
toward no release, and each of these parts is to be laid out again. Their
figures remain a guide to what each part needs. Every row targets a routed
layout at 320 MHz with no DRC violation and no negative slack at WC and BC.
The later rows also target no slew or capacitance violation.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Unit
     - Measured
     - Make target
   * - ``bry_unpack_axq``
     - Pass (pins two tracks apart, 30%
       utilization, 10% slew and capacitance margin): routed (29,925 nets),
       0 DRC after 5 detailed-routing iterations (7,337 violations after the
       first), setup WNS +1,370.7 ps at WC (TNS 0) and +1,779.1 ps at BC,
       hold +63.9 ps at WC and +39.6 ps at BC (TNS 0), 31,835 cells, 0 slew
       and capacitance violations at WC and BC, 37 min, peak 11.5 GB.
     - ``make pnr UNIT=bry_unpack_axq``
   * - ``bry_unpack_parse``
     - Pass (die sized from its 3,872 port pins,
       140 um square, pins two tracks apart, 10% slew and capacitance
       margin): routed (38,240 nets), 0 DRC after 8 detailed-routing
       iterations (9,021 violations after the first, 974 after the second),
       setup WNS +1,088.8 ps at WC (TNS 0) and +1,967.6 ps at BC, hold
       +39.1 ps at WC and +17.2 ps at BC (TNS 0), 38,992 cells, 0 slew and
       capacitance violations at WC and BC, 1 h 01 min, peak 15.0 GB in the
       flow's logs (15.8 GB resident by ``time -v``). An earlier run with the
       same settings was stopped for time in detailed routing.
     - ``make pnr UNIT=bry_unpack_parse``
   * - ``bry_axi_mgr``
     - Pass on the third attempt, the first on a die sized from its 4,832
       port pins (174 um square, pins two tracks apart, 10% slew and
       capacitance margin): routed (46,199 nets), 0 DRC after 5
       detailed-routing iterations (8,815 violations after the first, 911
       after the second), setup WNS +1,341.0 ps at WC (TNS 0) and +1,736.2 ps
       at BC, hold +33.5 ps at WC and +14.8 ps at BC (TNS 0), 49,406 cells
       with 4,187 hold buffers, 16 macros, 0 slew and capacitance violations
       at WC and BC, 1 h 12 min, peak 17.8 GB in the flow's logs (18.7 GB
       resident by ``time -v``), beside a two-core CI run. The two earlier
       attempts, with pins one track apart on a die sized from 30%
       utilization, did not finish detailed routing (6,800 violations 40%
       into the second pass at 16.5 GB when stopped for time).
     - ``make pnr UNIT=bry_axi_mgr``
   * - ``bry_axi_sub_wstage``
     - Pass (30% utilization, pins two tracks
       apart, 10% slew and capacitance margin): routed (19,660 nets), 0 DRC
       after 5 detailed-routing iterations (5,213 violations after the
       first), setup WNS +1,338.3 ps at WC (TNS 0) and +1,766.4 ps at BC,
       hold +51.1 ps at WC and +14.2 ps at BC (TNS 0), 23,386 cells with
       2,114 hold buffers, 18 macros, 0 slew and capacitance violations at
       WC and BC, 1 h 02 min in the flow's logs (1 h 03 min 28 s wall
       clock), peak 11.5 GB (12.0 GB resident).
     - ``make pnr UNIT=bry_axi_sub_wstage``
   * - ``bry_protect_rx_syndrome``
     - Pass on its 111 um pin-sized die (pins two tracks apart, 10% slew and
       capacitance margin): routed (20,365 nets), 0 DRC after 5
       detailed-routing iterations (3,602 violations after the first), setup
       WNS +2,107.1 ps at WC (TNS 0) and +2,421.1 ps at BC, hold +4.1 ps at
       WC and +10.5 ps at BC (TNS 0), 21,120 cells with 385 hold buffers, no
       macro, 0 slew and capacitance violations at WC and BC, 29 min in the
       flow's logs (30 min 32 s wall clock), peak 9.1 GB (9.6 GB resident),
       for 10 minutes of it beside another layout run.
     - ``make pnr UNIT=bry_protect_rx_syndrome``
   * - ``bry_protect_rx_correct``
     - Pass on its 147 um pin-sized die (pins two tracks apart, 10% slew and
       capacitance margin): routed (22,425 nets), 0 DRC after 5
       detailed-routing iterations (6,893 violations after the first), setup
       WNS +1,466.5 ps at WC (TNS 0) and +1,996.4 ps at BC, hold +41.7 ps at
       WC and +25.0 ps at BC (TNS 0), 22,883 cells with 114 hold buffers, no
       macro, 0 slew and capacitance violations at WC and BC, 35 min in the
       flow's logs, peak 14.6 GB (15.3 GB resident). The run was stopped once
       early in detailed routing, because beside another layout the two
       needed more memory than the machine has, and detailed routing was then
       run again from the saved global route (16 min and 27 min 5 s wall
       clock).
     - ``make pnr UNIT=bry_protect_rx_correct``
   * - ``bry_replay_free``
     - Pass (30% utilization, pins two tracks
       apart, 10% slew and capacitance margin): routed (10,623 nets), 0 DRC
       after 5 detailed-routing iterations (2,698 violations after the
       first), setup WNS +1,294.5 ps at WC (TNS 0) and +1,896.4 ps at BC,
       hold +38.2 ps at WC and +25.6 ps at BC (TNS 0), 11,519 cells with no
       hold buffer, no macro, 0 slew and capacitance violations at WC and
       BC, 15 min in the flow's logs (16 min 26 s wall clock), peak 5.6 GB
       (5.9 GB resident).
     - ``make pnr UNIT=bry_replay_free``
   * - ``bry_replay_valid``
     - First attempt (30% utilization, pins two
       tracks apart, 10% slew and capacitance margin, no setup margin):
       routed (13,951 nets), 0 DRC after 7 detailed-routing iterations (8,621
       violations after the first), but setup WNS -6.3 ps at WC (TNS -14.3
       ps on three bits of ``second``) and +950.8 ps at BC, hold +94.8 ps at
       WC and +57.0 ps at BC (TNS 0), 14,724 cells with no hold buffer, no
       macro, 0 slew and capacitance violations at WC and BC, 24 min in the
       flow's logs (25 min 43 s wall clock), peak 6.2 GB (6.6 GB resident).
       The failing path runs from the ``free_index`` port through the valid
       bit it clears and the resend scan to the ``second`` port, with 625
       ps of port budget at each end. The flow estimated +4.1 ps on it after
       global routing, so its repair saw no violation.

       Second attempt, the same with setup repaired to a 50 ps margin: pass.
       Routed (13,951 nets), 0 DRC after 5 detailed-routing iterations (8,855
       violations after the first), setup WNS +0.6 ps at WC (TNS 0) and
       +944.7 ps at BC, hold +95.9 ps at WC and +57.9 ps at BC (TNS 0),
       14,724 cells, no macro, 0 slew and capacitance violations at WC and
       BC, 30 min in the flow's logs (31 min 47 s wall clock), peak 6.5 GB
       (6.8 GB resident). The repair brought the flow's estimate after global
       routing to +53.2 ps, and the extracted parasitics took 52.6 ps of it,
       so the margin left at WC is thin.
     - ``make pnr UNIT=bry_replay_valid``
   * - ``bry_replay_send``
     - Not finished in its first attempt (30% utilization, automatic macro
       placement, pins two tracks apart, 10% slew and capacitance margin).
       Placement, the clock tree and global routing passed, and detailed
       routing was killed for memory at 70% of its first iteration, with
       3,125 violations, 17.9 GB in the router and 19.0 GB resident, after
       35 min 52 s. Routability-driven placement ended with a routing
       overflow estimate of 422, and the hold repair inserted 5,130 buffers
       at the clock tree step (1,089 endpoints, worst -65.5 ps, on the write
       holding register beside the eight fakeram7_256x256 macros) and 1,229
       after global routing, so the 13,201 cells of synthesis grew by half.
       The second attempt needs a floorplan of its own for the macros, like
       that of ``bry_unpack_rbuf``.
     - ``make pnr UNIT=bry_replay_send``
   * - ``bry_protect_rx_check``
     - First attempt (30% utilization, pins two
       tracks apart, 10% slew and capacitance margin): routed (29,131 nets),
       0 DRC after 5 detailed-routing iterations (6,471 violations after the
       first), setup WNS +1,380.7 ps at WC (TNS 0) and +1,988.6 ps at BC,
       hold +36.4 ps at WC and +23.7 ps at BC (TNS 0), 28,871 cells, no
       macro, 0 capacitance violations, but 4 slew violations at WC on input
       pins inside the CRC of the corrected flit (worst 324.4 ps against 320
       ps), so it fails. 44 min in the flow's logs (46 min 25 s wall clock),
       peak 12.2 GB (12.8 GB resident). The 10% margin applies to the
       repairs at placement and after global routing, and the extracted
       parasitics after detailed routing raised these four slews past the
       limit, as on ``bry_protect_tx``.
     - ``make pnr UNIT=bry_protect_rx_check``
   * - ``bry_unpack_rbuf``
     - Not finished in its first attempt (30% utilization, pins two tracks
       apart, 10% slew and capacitance margin), stopped for time after 1 h
       11 min beside a CI run and a regression run. Placement and clock tree
       passed, and the hold repair inserted 7,161 hold buffers (47,086 cells
       before, 54,247 after). Routability-driven placement ended with a
       routing overflow estimate of 660, and global routing was at its 15th
       of 30 extra iterations to remove overflow when stopped. The second
       attempt is prepared and not yet run: its 68 tiles are placed as
       column pairs facing 15.92 um channels on a 317.76 um by 178 um die
       (``syn/column_macros.tcl``), because the automatic placement
       had set the two halves of a RAM column 86 um apart on average, so
       their shared write data nets crossed other tiles. Taken through the
       clock tree step alone, routability-driven placement ended with an
       overflow estimate of 0.26, the hold repair inserted 5,890 buffers,
       and setup was +1,262.7 ps and hold +10.0 ps (TNS 0). One global
       routing pass without congestion iterations, run by hand after the
       clock tree, left 550 overflowed resources (38,311 on the first
       floorplan before hold repair). The hold buffers come from clock skew
       between the tile and register trees (157.6 ps for hold), which a
       floorplan does not change.
     - ``make pnr UNIT=bry_unpack_rbuf``
   * - ``bry_protect_tx``
     - Not closed in two attempts. Second attempt, pins one track apart,
       30% utilization: routed (36,799 nets), 0 DRC after 8 detailed-routing
       iterations (8,413 violations after the first), setup WNS +1,905.4 ps
       at WC (TNS 0) and +2,419.4 ps at BC, hold +10.3 ps at WC and +10.8 ps
       at BC (TNS 0), 38,194 cells, 0 capacitance violations, but 3 slew
       violations at WC (CRC pins of the row 1 checker, 330.2 ps against
       320 ps), 2 h 20 min, peak 16.7 GB (detailed routing, 5 threads, beside
       the CI and synthesis runs). The flow now repairs slew and capacitance
       with a 10% margin, which this run did not have. The first attempt was
       stopped for time 40% into the first detailed-routing pass.
     - ``make pnr UNIT=bry_protect_tx``
   * - ``bry_reorder``
     - Not routed in two attempts. Second attempt, 6 um macro halo, 30%
       utilization: placement and clock tree passed (59,336 instances after
       1,727 hold buffers, setup slack +279.2 ps and hold +10.0 ps after the
       clock tree, TNS 0). Global routing still had overflow, horizontal
       congestion next to the row banks, after 30 extra iterations (about
       three hours). The router then dropped the clock net's non-default
       rule and began a second round of 30, in which the run was stopped for
       time. First attempt, 2 um halo and 40% utilization: stopped in clock
       tree synthesis, when detailed placement could not legalize 6,329 hold
       buffers.
     - ``make pnr UNIT=bry_reorder``

Open layout work
~~~~~~~~~~~~~~~~

Of the 28 layout units, nine pass with the present port timing:
``bry_lsm``, ``bry_axi_sub_axq``, ``bry_axi_sub_wtab``, ``bry_axi_sub_rtab``,
``bry_axi_sub_ctrl``, ``bry_pack_select``, ``bry_unpack_bq``,
``bry_unpack_credit`` and ``bry_replay_ctrl``. The
``bry_lsm`` layout closed on its second attempt, on a larger die. The other
units stand as follows:

- ``bry_axi_mgr``, ``bry_unpack_axq``,
  ``bry_unpack_parse``, ``bry_axi_sub_wstage``,
  ``bry_protect_rx_syndrome``, ``bry_protect_rx_correct``,
  ``bry_replay_free`` and ``bry_replay_valid`` closed with the earlier port
  timing and are to be laid out again. ``bry_axi_mgr`` and
  ``bry_axi_sub_wstage`` carry AXI ports, so they will need hold buffers on
  those inputs as ``bry_lsm`` did.
- ``bry_protect_tx`` did not close in two attempts. Its best run routed with
  0 DRC and no negative slack at WC and BC, but had 3 slew violations at WC
  on CRC pins (330.2 ps against 320 ps), and it ran before the 10% slew
  margin was set.
- ``bry_reorder`` did not route in two attempts. Its best run passed the
  clock tree with setup +279.2 ps and hold +10.0 ps, TNS 0, and global
  routing left horizontal congestion beside the row banks. It now has its
  tiles placed as columns facing routing channels, taken through global
  placement only, so its two further attempts are still to run.
- The first attempt at ``bry_unpack_rbuf`` was stopped for time in global
  routing with overflow, after 7,161 hold buffers. Its second attempt, on a
  column floorplan like that of ``bry_reorder``, is still to run. On that
  floorplan the grid step removes the M2 to M5 vias at three straps (472
  PDN-0195 warnings), and the supply check finds both nets connected to
  every tile and row.
- The first attempt at ``bry_replay_send`` ran out of memory in detailed
  routing, after hold repair had added 6,359 buffers beside its eight
  macros. It needs a macro floorplan before its second attempt.
- The first attempt at ``bry_protect_rx_check`` routed with 0 DRC and no
  negative slack, but left 4 slew violations at WC in its CRC (worst 324.4
  ps against 320 ps).
- ``bry_replay_entry``, ``bry_unpack_wbuf``, the two parts of
  ``bry_unpack_place`` and the two bit slices of ``bry_pack`` have not been
  laid out.

The settings leave these open points:

- The port pin counts of the pin-sized dies are typed into
  ``syn/config.mk``. ``make lint`` elaborates every flat-port wrapper and
  fails when a listed count or its die side differs from the wrapper. It
  does not apply the utilization rule to the units that are not listed,
  because their area is known only after synthesis. ``syn/check_pins.py
  --synth-stat FILE`` applies it from the synthesis report of a ``make pnr``
  run. The rule's figures are written again in that script, and the wrappers
  themselves are not linted.
- On the ``bry_reorder`` floorplan the grid step removes the vias to M2 where
  three VDD straps overlap the start of the channel rows by 0.012 um (708
  PDN-0195 warnings). It places no via where two VSS straps overlap the ends
  of tile pins by 0.02 um (352 PDN-0110). OpenROAD's ``check_power_grid
  -floorplanning`` finds VDD and VSS connected to every tile and every row,
  and the flow of this unit now stops at the grid step if either net is not
  connected. In five of the eight channels the rows are fed by one strap of
  each net, so a cell can be 5.35 um from its VDD strap against 2.7 um in
  the open rows. IR drop has not been analyzed.
- On ``bry_axi_sub_rtab`` the top and right edges are 85% and 81% full of
  pin places, though the die has 2.05 places per pin overall.
- On ``bry_axi_sub_wstage`` the power grid step removed the M2 to M5 vias of
  one VSS strap at 115 rows (PDN-0195), and the grid's connectivity there
  was not checked.
