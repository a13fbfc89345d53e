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
| `doc/` | Interface specification, design review, verification notes |

## Running

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys,
rumur and OpenROAD-flow-scripts for ASAP7. Python packages (reedsolo, galois)
are installed into `build/venv` by the Makefile.

| Command | What it does |
|---|---|
| `make test` | Every unit and top-level test of `dv/tests/regress.list` |
| `make test TEST=rd_stream SEED=3` | One test |
| `make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100` | One test with channel errors |
| `make test ... DEPTH=128` | The same with other replay and reorder depths, in a simulator of its own |
| `make coverage` | Line, branch and cover-point figures from the data that `make test` left |
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make model` | Murphi models |
| `make formal PROOF=seq_order` | One SymbiYosys proof |
| `make synth` | ASAP7 synthesis, setup timing at the slow corner and hold timing at the fast corner |
| `make gls` | Gate-level simulation of the synthesized netlist in Icarus, outside CI |
| `make pnr UNIT=bry_lsm` | Layout of one unit through the OpenROAD flow, outside CI |

## Results

Figures from the two-instance testbench, with the channel's one-way delay set
so that the measured ack loop is 191 cycles against the modeled 192. Unless a
row says otherwise, the replay and reorder depths are the default 256.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| R data, 16-beat reads, one direction, 20,000 cycles | at least 104 B/cycle | 116.36 B/cycle | `make test TEST=rd_stream SEED=3` |
| R plus W data, 50/50 mix, each direction | at least 96 B/cycle | 114.59 B/cycle each way | `make test TEST=mix_bidir SEED=1` |
| `replay_storm`, share of the error-free figure | at least 97%, 0 lost, duplicated or reordered | 100.4% (116.87 B/cycle), 0, 0, 0 | `make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100` |
| `replay_storm`, further seeds | at least 97% | 99.9% at seed 12, 99.9% at seed 13, 0 lost, duplicated or reordered | `make test TEST=replay_storm SEED=12 FLIT_ERR=1000 BYTE_ERR=100`, `SEED=13` |
| `replay_storm` at depths of 128 | at least 97% | 96.2% at seed 11 (a miss), 98.2% at seed 12, 99.0% at seed 13, 0 lost, duplicated or reordered | `make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100 DEPTH=128`, seeds 12 and 13 |
| `replay_storm` with 4-beat reads | stated limit, no target | 93.4% (108.66 against 116.36 B/cycle) | `make test TEST=replay_storm_4beat SEED=11 FLIT_ERR=1000 BYTE_ERR=100` |
| In-order release delay of one lost flit | at most 192 + 24 = 216 cycles | 210 cycles at the R port (208 on the wire) | `make test TEST=lost_flit SEED=1` |
| Two losses 20 and 60 flits apart | nothing lost, duplicated or reordered | pass, release held 414 cycles, longest R gap 211 cycles | `make test TEST=double_loss SEED=1`, `SEED=2` |
| Corrupted resend, recovery | at most 216 + `NAK_HOLDOFF` + 2 = 474 cycles | 466 cycles | `make test TEST=resend_corrupt SEED=1` |
| Ack loop | 192 cycles modeled | 191 cycles | `make test TEST=rd_stream SEED=3` |
| Regression | every test passes | 44 runs pass, `replay_timeout_clean` fails as listed below | `make test` |
| RTL line and branch coverage | at least 90% each | 99.7% of lines (1,496 of 1,500), 97.4% of branches (1,322 of 1,357) | `make test`, then `make coverage` |
| Cover points | every point hit | 86 of 103 hit, see the known issues | `make coverage` |
| Mutants | every row killed or waived, at most two waived | 30 rows: the 26 rows of `dv/mutants/ci.list` killed, M03 and M27 survive, M21 and M25 waived | `make mutants` |
| Murphi models | pass, under 5 minutes each | 4 runs pass, 7 s to 122 s | `make model` |
| Synthesis, slow corner (WC), 3.125 ns | no negative slack | worst setup slack +223.0 ps (W staging macro enable in `bry_axi_sub`), TNS 0. `bry_unpack` +1,319.5 ps, `bry_reorder` +1,110.9 ps | `make synth` |
| Hold at the fast corner (BC), before buffering | checked | -30.0 ps, TNS -65,280 ps, only on paths from `m_axi_rdata` and `s_axi_wdata` into staging macro write pins, repaired by hold buffering in layout. Every other unit +1.8 ps or more | `make synth` |
| Cells and area after synthesis | none stated | 571,647 cells, 163,981 um^2 | `make synth` |
| Macros | every array over 4,096 bits | 8 fakeram7_256x256, 206 fakeregfile_128x64, 34 fakeregfile_64x64 | `make synth` |
| Handshake proofs of `bry_axi_sub`, `bry_axi_mgr` | pass | pass: handshake and ordering properties unbounded (abc pdr, 150 s and 84 s), RLAST bounded at depth 13 (470 s) and WLAST at depth 20 (895 s on a loaded machine) | `make formal PROOF=axi_sub_handshake`, `make formal PROOF=axi_mgr_handshake` |
| `seq_order` proof | exactly-once, in-order delivery, unbounded or two wraps deep | pass: unbounded by k-induction (smtbmc yices, induction length 10) at reorder depths 4 (1,640 s) and 2 (490 s), bounded at depth 31, covers reach a lost flit's release and the drop path | `make formal PROOF=seq_order` |
| Gate-level bring-up and reads | pass | pass: both instances reach `LINK_UP`, 64 of 64 R beats match (netlist of the RTL before the whole-flit receive path) | `make synth`, then `make gls` |
| Layout of `bry_lsm` at 320 MHz | routed, no DRC, no negative slack at WC and BC | routed, 0 DRC, setup WNS +1,133.5 ps at WC, hold +2.2 ps at BC, hold -3.9 ps at WC | `make pnr UNIT=bry_lsm` |

The depths were chosen by measurement. At 128 flits for both buffers
`replay_storm` missed 97% at one of three seeds, so both default to 256. The
send window, min(2 x 256, 1,024 / 4) = 256, then equals the reorder depth, and
no flit is ever dropped for being too far ahead.

## Known issues

Each entry is a failing test, a missed target, a check that does not pass or
a feature not yet complete.

| Item | Status and reason |
|---|---|
| `replay_timeout_clean` | Fails and is listed as known in the regression. The test sets `REPLAY_TIMEOUT` to 200 on a clean link whose ack loop is 191 cycles on the wire. The sender's replay unit sees an ack later than the wire does, by the latency of its own instance, so the timer runs out after a pause in traffic and a full resend starts. The resent flits advance no ack, so the timeout then repeats every 408 cycles. Nothing is lost. The specification does not yet state the smallest usable `REPLAY_TIMEOUT`, so it is open whether the test or the register description is to change. The reset value is 1,024. |
| `seq_order` run time | The proof passes, but its task at reorder depth 4 took 1,640 s on a loaded machine against the ten minutes allowed, and the task at depth 2 has been run with sby alone, not yet inside one `make formal` run. The bounded tasks take close to their 600 s limit under load. `make formal` is not part of CI. |
| `credit_bound`, `resp_bound` proofs | Fail. The link harness has to run `bry_pack` and `bry_unpack` at full width, because their message layout fixes the slot at 128 bits, and sby's model preparation does not finish. The bound checkers `bry_link_credit_sva` and `bry_link_order_sva` check credits against far occupancy and delivery order in every top-level test. There is no concurrent checker for the response bound. `make formal` is not part of CI. |
| Missed cover points | `make coverage` fails on 17 points with no hits, so it is not part of CI. Unreachable at the default sizes: `bry_reorder_sva.c_drop_ahead` and `c_buffer_full`, because the send window equals the reorder depth (they are hit in `reorder_unit`, which is not counted). Not reached by any test yet: `c_range_nak_across_wrap`, `bry_replay_cov.c_resend_catch_up`, the three credit pools AW, B and W at zero, the five receive queues and buffers full, a reserved message tag, and the LSM transitions ALIGN to DISABLED, a retrain on a drop of `phy_train_done` and a training timeout (two points for one event). |
| Mutant M27 | Survives `one_side_retrain` since the resend changes of this release. It picks the second scan candidate of a resend even when the first is still held, so a held flit is skipped and later repaired by a NAK, and no test checks that a full resend sends every held flit. It is out of `dv/mutants/ci.list` until such a check exists. |
| Mutant M03 | Survives every test, including `resend_order`, which checks on the wire that every resent sequence lies in a NAK'd or full-resend range. By reasoning it is equivalent: the scan result it lets through is used only while a resend runs or a full resend fires, and both already enable the scan. It has not been proved with eqy or mcy, and the two waivers allowed are taken by M21 and M25, so it stays out of `dv/mutants/ci.list`. |
| Mutants M21, M25 | Waived in `dv/mutants/known.list` as equivalent by reasoning (reset values that no output can observe). Neither was proved with eqy or mcy. |
| Gate-level reset check | `make gls` fails its check that every control output is known after reset. 21 outputs of each instance stay X until their first transfer: `s_axi_bresp`, `s_axi_rresp`, `s_axi_rlast`, the `m_axi` AW and AR fields other than address and ID (`len`, `size`, `burst`, `lock`, `cache`, `prot`, `qos`, `region`), `m_axi_wstrb` and `m_axi_wlast`. They come from payload registers and a RAM read that are not reset, and each is qualified by its VALID, which is known. The gate-level run used the netlist of the RTL before the whole-flit receive path and took about 40 minutes. |
| Layout | Only `bry_lsm` has been laid out, and it misses hold at the slow corner by 3.9 ps on a port path (`tx_in_bytes` to `phy_tx_data`), where the port's 20 ps minimum delay meets clock skew. The other units are not laid out. Before the whole-flit receive path their synthesized sizes ranged from 14,000 cells (`bry_reorder`) to 89,000 (`bry_protect`). |
| Synthesis limits | The netlist is not buffered before placement, so it has 421 slew and 96 capacitance violations, and hold at the fast corner is negative (-30 ps) on paths from input ports into macro write pins, which layout repairs. `make synth` took 62 minutes on a loaded machine. |
| Unpack rule check | If a peer broke the one-header-per-channel-per-row rule, `bry_unpack` would merge the two slots. Only the bound checker detects this, and the design does not count it as a protocol error. |
| Loss tests | Every loss test loses flits in the B to A direction only. |
| DR18 | The quiet time after reset is covered by the Murphi link model only. No directed test exists. |
| CI time | `.ci/run` takes longer than the half hour aimed at, mostly in the mutant builds. |
| Verilator `$past` | In a bound checker, `$past` of a combinational net returned stale values with Verilator 5.052, so the checkers keep their own history in flops. |
