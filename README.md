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
- Selective replay with SINGLE and RANGE NAKs, a 128-flit replay buffer and a
  128-flit reorder buffer.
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
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make model` | Murphi models |
| `make formal PROOF=seq_order` | One SymbiYosys proof |
| `make synth` | ASAP7 synthesis and slow-corner timing |

## Results

Figures from the two-instance testbench, with the channel's one-way delay set
so that the measured ack loop is 191 cycles against the modeled 192.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| R data, 16-beat reads, one direction, 20,000 cycles | at least 104 B/cycle | 116.36 B/cycle | `make test TEST=rd_stream SEED=3` |
| R plus W data, 50/50 mix, each direction | at least 96 B/cycle | 114.16 B/cycle each way | `make test TEST=mix_bidir SEED=1` |
| `replay_storm`, share of the error-free figure | at least 97% | 90.7% (105.54 B/cycle), 0 lost, 0 duplicated, 0 reordered | `make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100` |
| Ack loop | 192 cycles modeled | 191 cycles | `make test TEST=rd_stream SEED=3` |
| Murphi models | pass, under 5 minutes each | 4 runs pass, 7 s to 122 s | `make model` |
| Synthesis, slow corner (WC), 3.125 ns | no negative slack | worst setup slack +212.0 ps (W staging macro enable in `bry_axi_sub`), TNS 0 | `make synth` |
| Cells and area after synthesis | none stated | 393,784 cells, 122,140 um^2 | `make synth` |
| Macros | every array over 4,096 bits | 4 fakeram7_256x256, 176 fakeregfile_128x64, 38 fakeregfile_64x64 | `make synth` |
| Handshake proofs of `bry_axi_sub`, `bry_axi_mgr` | pass | pass (unbounded, and RLAST/WLAST bounded at depth 13 and 20) | `make formal PROOF=axi_sub_handshake`, `make formal PROOF=axi_mgr_handshake` |

## Known issues

Each entry is a failing test, a missed target, a check that does not run or a
feature not yet built.

| Item | Status and reason |
|---|---|
| `replay_storm` target | 90.7% of the error-free figure against a target of 97% (`make test TEST=replay_storm SEED=11 FLIT_ERR=1000 BYTE_ERR=100`). No transaction is lost, duplicated or reordered. The test stays in the regression as a known failure. The cause has not been analysed yet. |
| Lost-flit release delay | The `lost_flit` test is not written, so the 192 + 24 cycle bound is not measured. |
| Error corner cases | Directed top-level tests for a NAK at sequence wrap, a corrupted resend, an ack carried only in a corrupted flit, the last DATA flit before idle lost, two consecutive lost flits, three bad flits below `RETRAIN_THRESH`, retraining during a selective resend, the `replay_storm` variant with 4-beat reads and the quiet time after reset (DR18) are not written. The Murphi models and the `reorder_unit` testbench cover some of these cases at unit or model level. |
| Two-instance proofs | `seq_order`, `credit_bound` and `resp_bound` (`make formal`) do not get past Yosys model preparation within the time tried, so they fail. The handshake proofs of `bry_axi_sub` and `bry_axi_mgr` pass. `make formal` is not yet part of CI. |
| Coverage | `make coverage` does not exist yet, so line, branch and cover-point figures are not measured. |
| Mutant M03 | Survives its test (`rand_traffic 5`). Killing it needs a full resend that a cumulative ack overtakes, with a check that every resent sequence number lies in a NAK'd or full-resend range. It is left out of `dv/mutants/ci.list` until that test exists, and `ALL=1 bash dv/mutants/run.sh` still runs it. |
| Mutants M21, M25 | Waived in `dv/mutants/known.list` as equivalent by reasoning (reset values that no output can observe). Neither was proved with eqy or mcy. |
| Synthesis limits | The synthesized netlist has 211 slew and 64 capacitance violations, because it is not buffered before placement. Hold timing at the fast corner has not been checked. |
| Layout | `make pnr` has not been run. |
| Verilator `$past` | In a bound checker, `$past` of a combinational net returned stale values with Verilator 5.052, so the checkers keep their own history in flops. |
