Implementation
==============

The block is implemented in ASAP7 with a single 320 MHz clock (3.125 ns),
which the AXI, APB and PHY ports share. Timing is checked at the slow corner
(WC) for setup and at the fast corner (BC) for hold. You synthesize and time
the whole design with ``make synth``, simulate its netlist with ``make gls``
and lay out every layout unit, one at a time, with ``make pnr``. None of
these runs in CI.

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

The block is laid out unit by unit, because it has 565,393 cells after
synthesis, far past the 40,000 cells that a whole layout may have. Each unit
goes through a flat-port wrapper in ``syn/``, from the one ``syn/config.mk``
and ``syn/bry_top.sdc``. A layout closes when every net is routed with no
router DRC violation and no negative setup or hold slack, slew or
capacitance violation at WC and BC.

``make pnr`` lays out the 28 layout units of ``BRY_LAYOUT_PARTS`` one after
another, in the folder ``build/pnr``, and times each routed netlist with
OpenSTA at both corners. A unit whose flow stops does not stop the run. At
the end ``syn/pnr_report.py`` prints one result line per unit, and the
command fails if any unit misses or has no complete layout. ``make pnr
UNIT=bry_lsm`` lays out one unit, and ``UNIT`` may name several units, to
share the units between machines. A second run in the same folder goes on
from the last step of the flow that finished, so a run stopped for time or
memory resumes there. A changed RTL file starts the flow again from
synthesis, but a changed setting in ``syn/config.mk`` does not, so remove a
unit's folders under ``build/pnr`` after changing its settings.

A unit of 30,000 to 50,000 cells needs one to two and a half hours and 11 to
19 GB on the machine of these runs, so ``make pnr`` runs one unit at a time.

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

The eight fakeram7_256x256 tiles of ``bry_replay_send`` are placed by the
same script as two pairs of columns in two levels, on a 214.08 um by
211.6 um die with the port pins on the top and bottom edges. The two banks of
a RAM column share their write data and meet at one read multiplexer, so
they face each other across a 28.54 um channel, sized by the same rule from
the 523 signal pins on each tile's edge. The automatic macro placement of
the first attempt had given a 281 um die at 30% utilization. A pattern of two
groups (half and column) and ``BRY_COLUMN_LEVELS`` tell the script of a RAM
of one bank and of the levels in a pair. In all three column floorplans the
levels stand 0.384 um (8 M4 tracks) apart (``BRY_COLUMN_GAP``). Stacked with
no gap, the lowest read data pin of each upper fakeram7_256x256 tile, 0.048
um above its outline, kept one M4 spacing violation against the tile below
in detailed routing of ``bry_replay_send``.

Placement and global routing repair slew and capacitance with a 10% margin,
and slew with a 25% margin in ``bry_protect_tx`` and
``bry_protect_rx_check``, whose CRC of the whole flit drives high-fanout
nets whose extracted parasitics after detailed routing exceed the estimate
from global routing.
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
names. The rows from ``bry_protect_rx_check`` on were laid out two to three
at a time on eight cores, four threads each, so their times are longer than
a run alone would take.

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
   * - ``bry_protect_rx_check``
     - Pass on its second attempt (30% utilization, slew repaired with a 25%
       margin): routed (29,204 nets), 0 DRC, setup WNS +1,441.6 ps at WC (TNS
       0) and +1,988.6 ps at BC, hold +37.7 ps at WC and +20.2 ps at BC (TNS
       0), 28,951 cells, no macro, 0 slew and capacitance violations at WC
       and BC, 1 h 25 min in the flow's logs, peak 12.0 GB. The first
       attempt, with the 10% margin, left 4 slew violations at WC inside the
       CRC of the corrected flit (worst 324.4 ps against 320 ps).
     - ``make pnr UNIT=bry_protect_rx_check``
   * - ``bry_protect_rx_syndrome``
     - Pass on its 111 um pin-sized die: routed (20,380 nets), 0 DRC, setup
       WNS +2,106.5 ps at WC (TNS 0) and +2,411.7 ps at BC, hold +4.4 ps at
       WC and +10.7 ps at BC (TNS 0), 21,135 cells, no macro, 0 slew and
       capacitance violations at WC and BC, 50 min in the flow's logs, peak
       9.2 GB.
     - ``make pnr UNIT=bry_protect_rx_syndrome``
   * - ``bry_replay_entry``
     - Pass (30% utilization), its first layout: routed (21,846 nets), 0 DRC,
       setup WNS +658.7 ps at WC (TNS 0) and +1,206.8 ps at BC, hold +87.2 ps
       at WC and +47.6 ps at BC (TNS 0), 23,154 cells, no macro, 0 slew and
       capacitance violations at WC and BC, 1 h 08 min in the flow's logs,
       peak 8.3 GB.
     - ``make pnr UNIT=bry_replay_entry``
   * - ``bry_replay_free``
     - Pass (30% utilization): routed (10,632 nets), 0 DRC, setup WNS
       +1,291.0 ps at WC (TNS 0) and +1,893.7 ps at BC, hold +63.5 ps at WC
       and +38.4 ps at BC (TNS 0), 11,528 cells, no macro, 0 slew and
       capacitance violations at WC and BC, 30 min in the flow's logs, peak
       6.2 GB.
     - ``make pnr UNIT=bry_replay_free``
   * - ``bry_replay_valid``
     - Pass (30% utilization, setup repaired to a 50 ps margin): routed
       (13,952 nets), 0 DRC, setup WNS +20.0 ps at WC (TNS 0) and +967.8 ps
       at BC, hold +56.4 ps at WC and +24.2 ps at BC (TNS 0), 14,725 cells,
       no macro, 0 slew and capacitance violations at WC and BC, 52 min in
       the flow's logs, peak 7.9 GB. The margin left at WC is thin.
     - ``make pnr UNIT=bry_replay_valid``
   * - ``bry_unpack_place_control``
     - Pass on its 64 um pin-sized die, its first layout: routed (7,506
       nets), 0 DRC, setup WNS +1,588.4 ps at WC (TNS 0) and +2,063.4 ps at
       BC, hold +80.3 ps at WC and +34.9 ps at BC (TNS 0), 6,846 cells, no
       macro, 0 slew and capacitance violations at WC and BC, 23 min in the
       flow's logs, peak 5.9 GB.
     - ``make pnr UNIT=bry_unpack_place_control``
   * - ``bry_replay_send``
     - Pass on its second attempt, on the column floorplan of its eight
       fakeram7_256x256 tiles (214.08 um by 211.6 um, levels 0.384 um apart):
       routed (24,923 nets), 0 DRC, setup WNS +866.3 ps at WC (TNS 0) and
       +1,309.1 ps at BC, hold +63.4 ps at WC and +36.7 ps at BC (TNS 0),
       27,765 cells with 6,217 hold buffers from the clock tree step, 8
       macros, 0 slew and capacitance violations at WC and BC, 1 h 06 min in
       the flow's logs, peak 11.7 GB. Detailed routing took 46 min. The
       first attempt, on the automatic macro placement, was killed for
       memory in detailed routing at 19.0 GB. On the column floorplan with no
       gap between levels, a run was stopped at the 53rd detailed-routing
       iteration with 4 M4 spacing violations left, each between the lowest
       read data pin of an upper tile and the tile below it.
     - ``make pnr UNIT=bry_replay_send``
   * - ``bry_pack_slice1``
     - Pass (30% utilization), its first layout: routed (27,391 nets), 0
       DRC, setup WNS +1,110.1 ps at WC (TNS 0) and +1,465.0 ps at BC, hold
       +7.3 ps at WC and +8.4 ps at BC (TNS 0), 27,888 cells, no macro, 0
       slew and capacitance violations at WC and BC, 1 h 35 min in the
       flow's logs, peak 11.1 GB.
     - ``make pnr UNIT=bry_pack_slice1``

Layouts not closed
~~~~~~~~~~~~~~~~~~

These units have no closed layout with the present port timing and
settings. Each row gives the best figure so far.

.. list-table::
   :header-rows: 1
   :widths: 16 64 20

   * - Unit
     - Measured
     - Make target
   * - ``bry_protect_tx``
     - No routed layout with the present settings. The third attempt, with slew
       repaired to a 25% margin as on ``bry_protect_rx_check``, passed
       placement, the clock tree (1,820 hold buffers) and global routing with
       0 overflow (37,855 nets), with setup +2,005.9 ps, hold +14.8 ps and no
       slew violation in the estimate of that step, 39,284 instances, 26 min
       in the flow's logs. Its detailed routing, which needed 16.7 GB in the
       second attempt, was not run, for time and memory. The second
       attempt, before any slew margin, with pins one track apart and ports
       timed from a register: routed (36,799 nets), 0 DRC after 8
       detailed-routing iterations, setup WNS +1,905.4 ps at WC (TNS 0) and
       +2,419.4 ps at BC, hold +10.3 ps at WC and +10.8 ps at BC (TNS 0),
       38,194 cells, 0 capacitance violations, but 3 slew violations at WC
       (CRC pins of the row 1 checker, 330.2 ps against 320 ps), 2 h 20 min,
       peak 16.7 GB. The first attempt was stopped for time 40% into the
       first detailed-routing pass.
     - ``make pnr UNIT=bry_protect_tx``
   * - ``bry_unpack_place_data``
     - Not finished in its first attempt (95 um pin-sized die). Placement,
       the clock tree and global routing passed with 0 overflow (24,792
       nets, 25,090 instances, setup +530.4 ps and hold +33.4 ps at that
       step). Detailed routing was killed by the kernel for memory (signal 9)
       in its third iteration, with 1,094 violations left after the second,
       after 48 min at 9.4 GB, beside another layout run and a CI run. It
       was not run again, for time.
     - ``make pnr UNIT=bry_unpack_place_data``
   * - ``bry_reorder``
     - Not routed in three attempts. The third attempt, on the column
       floorplan of its 62 tiles with the levels 0.384 um apart, passed
       placement, the clock tree (2,550 hold buffers) and global routing with
       0 overflow (42,077 nets, 452,274 um of wire, 260 more hold buffers),
       with setup +603.9 ps and hold +10.0 ps at that step and 48,694
       instances, 26 min in the flow's logs to the end of global routing,
       peak 1.5 GB. Its detailed routing was not run, for time. The second attempt, on the
       automatic macro placement with a 6 um halo, still had overflow after
       30 extra global-routing iterations (about three hours). The first, with
       a 2 um halo, stopped in clock tree synthesis when detailed placement
       could not legalize 6,329 hold buffers.
     - ``make pnr UNIT=bry_reorder``
   * - ``bry_unpack_rbuf``
     - Not routed in two attempts. The second attempt, on the column
       floorplan of its 68 tiles with the levels 0.384 um apart, passed
       placement, the clock tree (3,140 hold buffers) and global routing with
       0 overflow (50,856 nets, 521,369 um of wire), with setup +1,170.9 ps
       and hold +19.1 ps at that step and 56,972 instances, 39 min in the
       flow's logs to the end of global routing, peak 1.7 GB. Its detailed
       routing was not run, for time. The first attempt, on the automatic macro placement, was stopped
       for time after 1 h 11 min, at the 15th of 30 extra global-routing
       iterations to remove overflow, after 7,161 hold buffers.
     - ``make pnr UNIT=bry_unpack_rbuf``

Layouts with the earlier port timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below timed every port of a part from the clock pin of one of its
registers, including ``rst_n`` and the pins that carry the block's PHY, AXI
and APB ports, so the hold of those ports was never checked. They count
toward no release, and each of these parts is to be laid out again. None of
them was laid out again after the port timing changed. Their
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

Open layout work
~~~~~~~~~~~~~~~~

Of the 28 layout units, 17 pass with the present port timing and settings:
``bry_lsm``, ``bry_axi_sub_axq``, ``bry_axi_sub_wtab``, ``bry_axi_sub_rtab``,
``bry_axi_sub_ctrl``, ``bry_pack_select``, ``bry_unpack_bq``,
``bry_unpack_credit``, ``bry_replay_ctrl``, ``bry_protect_rx_syndrome``,
``bry_protect_rx_check``, ``bry_replay_free``, ``bry_replay_valid``,
``bry_replay_entry``, ``bry_replay_send``, ``bry_unpack_place_control`` and
``bry_pack_slice1``. So ``make pnr`` fails. The other units stand as follows:

- ``bry_axi_mgr``, ``bry_unpack_axq``, ``bry_unpack_parse``,
  ``bry_axi_sub_wstage`` and ``bry_protect_rx_correct`` closed with the
  earlier port timing and were not laid out again. ``bry_axi_mgr`` and
  ``bry_axi_sub_wstage`` carry AXI ports, so they will need hold buffers on
  those inputs as ``bry_lsm`` did.
- ``bry_protect_tx``, ``bry_reorder`` and ``bry_unpack_rbuf`` passed global
  routing with 0 overflow on their present settings, and their detailed
  routing was not run, for time (`Layouts not closed`_).
- ``bry_unpack_place_data`` passed global routing, and its detailed
  routing was killed for memory beside other runs and not run again.
- ``bry_unpack_wbuf`` and ``bry_pack_slice0`` have not been laid out.

On the column floorplans the grid step removes the M2 to M5 vias at some
straps (714 PDN-0195 warnings on ``bry_reorder`` and 481 on
``bry_unpack_rbuf``, none on ``bry_replay_send``), and the supply check
finds both nets connected to every tile and row of all three.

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
  three VDD straps overlap the start of the channel rows by 0.012 um (714
  PDN-0195 warnings with the levels 0.384 um apart). It places no via where two VSS straps overlap the ends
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
