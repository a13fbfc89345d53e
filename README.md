# Berehynia-LL

Berehynia-LL is a flit link layer that carries AXI4 (1,024-bit data, 48-bit
address, 8-bit ID) between two accelerator packages over eight SerDes lanes.
It runs at 320 MHz and moves 128 bytes per cycle in 256-byte flits protected
by three interleaved Reed-Solomon codes and a CRC-32, with selective replay and
per-channel credits. The ports, registers and wire format are specified in
[doc/interface.rst](doc/interface.rst).

```
   local AXI manager                         local memory, DMA targets
          | s_axi                                      ^ m_axi
          v                                            |
   +-------------+   R, B from the far side     +-------------+
   | bry_axi_sub |<-------------+               | bry_axi_mgr |<---- AW, W, AR
   +-------------+              |               +-------------+          |
          | AW, W, AR staging   |                  R, B staging |         |
          v                     |                               v         |
   +----------------------------------------------------------+   +------------+
   |                        bry_pack                          |   | bry_unpack |
   +----------------------------------------------------------+   +------------+
          | payload rows                                                ^
          v                                                             |
   +-------------+     ack, NAK, credits, link state         +-------------+
   | bry_replay  |<------------------------------------------| bry_reorder |
   +-------------+                                           +-------------+
          | header and rows                                             ^ good flits
          v                                                             |
   +-----------------------------------------------------------------------+
   |          bry_protect: CRC-32 and RS encode | RS correct and CRC check  |
   +-----------------------------------------------------------------------+
          | wire halves, 128 B per cycle                                ^
          v                                                             |
   +-----------------------------------------------------------------------+
   |  bry_lsm: striping, alignment, training, handshake, APB registers     |
   +-----------------------------------------------------------------------+
          | 8 x 128-bit lane words                                      ^
          v                                                             |
                                  PHY
```

## Features

- AXI4 subordinate and manager ports with 64 outstanding reads and 64
  outstanding writes, per-ID order kept end to end, illegal bursts completed
  locally with SLVERR.
- One 256-byte flit every two cycles: a 6-byte header, fifteen 16-byte slots,
  CRC-32 and three RS(86/85/85) codewords that each correct one byte.
- Lane striping that turns a three-byte burst on one lane into three
  correctable errors.
- Selective replay with SINGLE and RANGE NAKs, a 256-flit replay buffer and a
  256-flit reorder buffer that releases held flits at a whole flit per cycle.
- Per-channel credits for R, W, AW, AR and B, responses packed ahead of
  requests.
- Link training, retraining, a link-state handshake that detects a peer
  reset, and SLVERR completion of every outstanding transaction when the
  link fails.
- APB registers with error counters. A C header for software is in
  `sw/bry_regs.h`.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, with the file list `rtl/bry.f` |
| `dv/` | Testbench, bound assertion checkers, unit testbenches, Python reference model |
| `model/` | Murphi models of the link protocol and of the replay and reorder pipelines |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | Register header |
| `doc/` | Interface specification, design review, protocol models, verification, proofs, measured results, implementation |

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys,
rumur and OpenROAD-flow-scripts for ASAP7. Python packages (reedsolo, galois)
are installed into `build/venv` by the Makefile.

| Command | What it does |
|---|---|
| `bash .ci/run` | The CI run: lint, elaboration, regression, coverage, mutants and the CI proofs side by side in one job pool |
| `make test` | Every unit and top-level test of `dv/tests/regress.list` |
| `make test TEST=rd_stream SEED=3` | One test |
| `make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100` | One test with channel errors |
| `make test ... DEPTH=128` | The same with other replay and reorder depths, in a simulator of its own |
| `make test ... REORDER_DEPTH=128` | The same with another reorder depth alone |
| `make test ... MACROS=1` | The same with the RAM wrappers on the fakeram7 and fakeregfile tiles of synthesis and layout, with the tiles' simulation models, in a simulator of its own |
| `make coverage` | Line, branch and cover-point figures from the data that `make test` left |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds, the Verible format of every RTL file, and the port pin counts of `syn/config.mk` against the flat-port wrappers |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net, then `make parts` |
| `make parts` | Yosys check that every cell of `bry_top` lies in a layout part that `BRY_LAYOUT_PARTS` in `syn/config.mk` lists |
| `make model` | Murphi models |
| `make formal PROOF=seq_order` | One SymbiYosys proof; without `PROOF`, all five |
| `make formal PROOF=formal/ci.list` | The proofs that CI runs |
| `make mutants` | The mutant rows of `dv/mutants/ci.list`, each on a copy of the RTL |
| `make synth` | ASAP7 synthesis, setup timing at the slow corner and hold timing at the fast corner |
| `make gls` | Gate-level simulation of the synthesized netlist in Icarus, outside CI (about 11 GB of memory) |
| `make pnr` | Layout of all 28 layout units of `BRY_LAYOUT_PARTS` in `syn/config.mk`, one after another through the OpenROAD flow, outside CI. It goes on past a unit that fails, prints one result line per unit, and fails unless every unit closes. One unit runs at a time, in up to 19 GB of memory. The 17 units that close took 10 h 34 min together in the flow's logs, so the whole run takes most of a day |
| `make pnr UNIT=bry_lsm` | Layout of one unit; `UNIT="bry_lsm bry_axi_mgr"` lays out the units it names in turn |
| `dv/sweep.sh build/tb LIST OUT` | Seed sweep of top-level tests from a job list such as `dv/tests/sweep.list`, two at a time, with one result line per run |
| `dv/sweep.sh build/tb_d128 dv/tests/sweep_depth128.list OUT` | `replay_storm` at seeds 1 to 30 on the simulator that `make sim DEPTH=128` builds, because the sweep cannot set the depths itself |

## Results

Figures from the two-instance testbench, with the channel's one-way delay set
so that the measured ack loop is 191 cycles against the modeled 192. Unless a
row says otherwise, the replay and reorder depths are the default 256. Every
figure, with its conditions and the runs behind it, is in
[Measured results](doc/results.rst) and, for synthesis and layout,
[Implementation](doc/implementation.rst).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Error-free R data, 16-beat reads, one direction, 20,000 cycles | at least 104 B/cycle | 116.36 B/cycle | `make test TEST=rd_stream SEED=3` |
| R plus W data, 50/50 mix, each direction | at least 96 B/cycle | 114.59 B/cycle each way | `make test TEST=mix_bidir SEED=1` |
| `replay_storm`, share of the error-free figure | at least 97%, 0 lost, duplicated or reordered | 99.8% (116.18 B/cycle), 0, 0, 0 | `make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100` |
| `replay_storm`, further seeds | at least 97%, 0 lost, duplicated or reordered | 99.9% at seeds 12 and 13, 0, 0, 0 | `make test TEST=replay_storm SEED=12 FLIT_ERR=1000 BYTE_ERR=100`, `SEED=13` |
| `replay_storm` at depths of 128 | at least 97%, 0 lost, duplicated or reordered | 95.28% at worst (seed 14, a miss), 95.28% to 99.48% over seeds 1 to 30 with 12 below 97%, 0, 0, 0 | `dv/sweep.sh build/tb_d128 dv/tests/sweep_depth128.list OUT` after `make sim DEPTH=128` |
| In-order release delay of one lost flit | at most 192 + 24 = 216 cycles | 210 cycles | `make test TEST=lost_flit SEED=1` |
| Corrupted resend, recovery | at most 216 + `NAK_HOLDOFF` + 2 = 474 cycles | 466 cycles | `make test TEST=resend_corrupt SEED=1` |
| Ack loop | 192 cycles modeled | 191 cycles | `make test TEST=rd_stream SEED=3` |
| Regression | every test passes | 99 of 99 runs pass in the CI run of the present RTL, 8 of them on the tiled RAM wrappers | `make test` |
| RTL line and branch coverage | at least 90% each | 99.8% of lines, 97.9% of branches | `make test`, then `make coverage` |
| Cover points | every point hit | 114 of 115 hit, 1 excluded | `make coverage` |
| Mutants | every row killed or waived, at most two waived | 29 killed, M21 and M25 waived | `make mutants` |
| Proofs | the four properties of the requirements | every proof passes, some tasks bounded (2,316 s for all five at full depth) | `make formal` |
| Proofs in CI | every proof of `formal/ci.list` passes within its limits | pass in 1,616 s in the CI run of the present RTL | `make formal PROOF=formal/ci.list` |
| Murphi models | pass, under 5 minutes each | 4 runs pass in 7 s to 179 s on two threads; `link_window` was stopped at its 300 s limit in one earlier run at a load average near 15 | `make model` |
| CI run time | aims at half an hour | 2,250 s (38 minutes) on a quiet machine, a miss | `bash .ci/run` |
| Synthesis, slow corner (WC), 3.125 ns | no negative slack | worst setup slack +563.8 ps, TNS 0 | `make synth` |
| Macros | every array over 4,096 bits in a macro | 8 fakeram7_256x256, 206 fakeregfile_128x64, 34 fakeregfile_64x64 | `make synth` |
| Gate-level bring-up, reads and control outputs from X | pass, every control output known | pass on the netlist before the splits of `bry_protect_rx`, `bry_replay`, `bry_pack` and `bry_unpack_place`, not yet run on the present netlist | `make synth`, then `make gls` |
| Layout at 320 MHz | routed, no DRC, no negative slack, slew or capacitance violation at WC and BC, ports timed from the `clk` port | 17 of the 28 layout units pass, so `make pnr` fails | `make pnr` |
| Logic outside the layout units | none | none | `make parts` |

## Release status

This is not version 1.0. A release needs every cell of `bry_top` in one of
the 28 layout units of `BRY_LAYOUT_PARTS` in `syn/config.mk` (`make parts`,
which passes) and every one of those units to close at 320 MHz under `make
pnr`, with the block's ports timed from the `clk` port
([Port timing](doc/implementation.rst#port-timing)). The block has 565,393
cells after synthesis, so it is laid out unit by unit, never whole and never
at reduced sizes: `make pnr` lays out all 28 units one after another and
fails unless each closes. 17 of the 28 close so far: `bry_lsm`,
`bry_axi_sub_axq`, `bry_axi_sub_wtab`, `bry_axi_sub_rtab`,
`bry_axi_sub_ctrl`, `bry_pack_select`, `bry_unpack_bq`, `bry_unpack_credit`,
`bry_replay_ctrl`, `bry_protect_rx_syndrome`, `bry_protect_rx_check`,
`bry_replay_free`, `bry_replay_valid`, `bry_replay_entry`,
`bry_replay_send`, `bry_unpack_place_control` and `bry_pack_slice1`. No data
corruption or hang is known, and every feature is built and tested at the top
level.

## Known issues

Each entry is a failing test, a missed target, a check that does not pass or
a feature not yet complete. The linked section describes it in full.

| Item | Reason | Section |
|---|---|---|
| Layout | `make pnr` fails: 11 of 28 layout units not closed. 5 closed when their ports were timed from a register and were not laid out again. `bry_protect_tx`, `bry_reorder` and `bry_unpack_rbuf` pass global routing with 0 overflow and their detailed routing was not run (the best routed `bry_protect_tx` had 3 slew violations, 330.2 ps against 320 ps, before its 25% slew margin). `bry_unpack_place_data` passed global routing and its detailed routing was killed for memory beside other runs. `bry_unpack_wbuf` and `bry_pack_slice0` have not been laid out | [Open layout work](doc/implementation.rst#open-layout-work) |
| Port hold buffers | Inputs timed from the `clk` port need the clock tree's insertion delay in hold buffers: 11,988 in `bry_lsm`, nearly as many as its own cells, on a die of 18% utilization | [Port timing](doc/implementation.rst#port-timing) |
| Paths between parts | Each part assumes a fifth of the period at its pins. The resend scan path of `bry_replay` leaves `bry_replay_ctrl` 1,344 ps after the clock, so only the synthesis of the whole unit times it (+367.3 ps at WC) | [Parts](doc/implementation.rst#parts) |
| Part check | `make parts` matches a part by its module, so a part covers every instance of that module, even with other parameters | [Parts](doc/implementation.rst#parts) |
| `bry_axi_sub_ctrl` equivalence | The eqy proof of the move into the part proved 275 of 276 partitions, and the unchanged W staging RAM array ran out of memory | [Parts](doc/implementation.rst#parts) |
| Layout settings | Pin counts are typed into `syn/config.mk`, and the `bry_reorder` power grid drops some vias and has no IR drop analysis | [Open layout work](doc/implementation.rst#open-layout-work) |
| Hold and slew after synthesis | The netlist is not buffered before placement, so hold at BC is -30.0 ps and the slew and capacitance violations are left to layout | [Synthesis](doc/implementation.rst#synthesis) |
| Gate-level simulation | `make gls` has not been run on the netlist of the present RTL, after the splits into layout parts | [Gate-level simulation](doc/implementation.rst#gate-level-simulation) |
| Buffer sizes | 256-flit replay and reorder buffers and 512-beat R and W buffers from 8 KiB macros, against 128 flits and 256 beats in 32 KiB macros, because the smaller sizes missed 97% | [Buffer sizes](doc/implementation.rst#buffer-sizes) |
| `replay_storm` at depths of 128 | 95.28% at worst over 30 seeds and below 97% at 12 of them, because the sender runs out of replay entries. With a reorder depth of 128 alone, below 97% at 3 of 7 seeds, because flits beyond the reorder buffer are dropped and resent | [Buffer depths of 128](doc/results.rst#buffer-depths-of-128) |
| CI time | The half-hour aim is missed, because the mutant step alone takes 2,239 s on eight cores beside the other steps | [CI run time](doc/results.rst#ci-run-time) |
| Proof time limits | At a load average near 17 a task took up to 4.2 times its processor time against the 3 times that its limit allows, so a task can time out | [Time limits](doc/results.rst#time-limits) |
| Murphi model time limit | `make model` stopped `link_window` at its 300 s limit on two threads at a load average near 15 (179 s at a load near 6), so it can stop a model on a loaded machine | [Protocol models](doc/results.rst#protocol-models) |
| `credit_bound`, `resp_bound` proofs | Proved on narrow harnesses, framing to depth 14 only and the response bound to depth 44 | [Harness limits](doc/results.rst#harness-limits) |
| Mutants M21, M25 | Their equivalence proofs are not run in CI, and eqy starts the unmatched registers undefined | [Mutants](doc/results.rst#mutants) |
| Register map check | Counter widths are not compared, because the header gives no masks for them | [Regression and coverage](doc/results.rst#regression-and-coverage) |
| RAM tiles in simulation | Eight top-level lines of the regression run on the tiled RAM wrappers of synthesis and layout, and the other tests on behavioral models only. The mutant draw reads the units' files and not the wrappers under `rtl/prim/` | [Running the tests](doc/verification.rst#running-the-tests) |
| Top-level test gaps | Counter saturation, an event in the cycle of its clearing write, B ahead of R in packing, and two timeouts at 0 have no top-level check | [Verification](doc/verification.rst) |
| Testbench weaknesses | A BID swap between writes with equal BRESP is not seen at the ports, two wire-check rules are the testbench's own where the specification is silent, and two take every retrain as starting a full resend, which the specification drops within `NAK_HOLDOFF` of an earlier one | [Regression and coverage](doc/results.rst#regression-and-coverage) |
| Verilator `$past` | Stale values of combinational nets, so the checkers keep their own history in flops | [Regression and coverage](doc/results.rst#regression-and-coverage) |
| Repeated resend check | Stale NAKs fall one header period inside its 191-cycle window, so a longer far turn would let a wasted resend pass | [Repeated resends](doc/results.rst#repeated-resends) |
| Repeated resend for a stale NAK | One flit slot is wasted in `release_arrive`, because the specification does not say how long a full resend counts as recent | [Repeated resends](doc/results.rst#repeated-resends) |
| `replay_storm` measurement noise | Above 100% at 9 of 17 seeds, because the 20,000-cycle window is short | [Throughput](doc/results.rst#throughput) |
| Seed dependence of the loss tests | Losses are placed by construction, so a seed moves only the link-up time | [Seed sweeps](doc/results.rst#seed-sweeps) |
