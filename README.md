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

| Figure | Target | Measured | Make target |
|---|---|---|---|
| R data, 16-beat reads, one direction | at least 104 B/cycle | not yet measured | `make test TEST=rd_stream SEED=3` |
| R plus W data, 50/50 mix, each direction | at least 96 B/cycle | not yet measured | `make test TEST=mix_bidir` |

## Known issues

See the list at the end of this file.
