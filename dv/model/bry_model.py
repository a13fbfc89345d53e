#!/usr/bin/env python3
"""Berehynia-LL transaction-level model."""

import argparse
import os
import random
import sys

LINE_BYTES = 128
PAGE_BYTES = 4096
MASK64 = (1 << 64) - 1
FULL_STRB = (1 << LINE_BYTES) - 1

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
FIXED, INCR, WRAP, RESERVED = 0, 1, 2, 3

# Memory behind each instance's m_axi
SALT = {"a": 10, "b": 11}
OTHER = {"a": "b", "b": "a"}

# Far memory answers by address region (bits 47:44)
REGION_SLVERR = 0xE
REGION_DECERR = 0xD

# Register map: offset, name, access, reset, implemented bits
REGISTERS = [
    (0x000, "CTRL", "RW", 0x0, 0x1),
    (0x004, "STATUS", "RO", 0x0, 0xFF),
    (0x010, "RETRAIN_THRESH", "RW", 4, 0xFF),
    (0x014, "RETRAIN_LIMIT", "RW", 3, 0xFF),
    (0x018, "RECOVER_FLITS", "RW", 64, 0xFFFF),
    (0x01C, "TRAIN_TIMEOUT", "RW", 32768, 0xFFFFF),
    (0x020, "ALIGN_TIMEOUT", "RW", 2048, 0xFFFF),
    (0x024, "SILENCE_TIMEOUT", "RW", 4096, 0xFFFF),
    (0x028, "REPLAY_TIMEOUT", "RW", 1024, 0xFFFF),
    (0x02C, "NAK_HOLDOFF", "RW", 256, 0xFFF),
    (0x030, "RESP_WEIGHT", "RW", 4, 0xF),
    (0x040, "ERR_CNT", "RC", 0, 0xFFFFFFFF),
    (0x044, "CNT_CORRECTED", "RC", 0, 0xFFFFFFFF),
    (0x048, "CNT_BAD_FLIT", "RC", 0, 0xFFFFFFFF),
    (0x04C, "CNT_NAK_TX", "RC", 0, 0xFFFFFFFF),
    (0x050, "CNT_NAK_RX", "RC", 0, 0xFFFFFFFF),
    (0x054, "CNT_RESEND", "RC", 0, 0xFFFFFFFF),
    (0x058, "CNT_FULL_RESEND", "RC", 0, 0xFFFFFFFF),
    (0x05C, "CNT_RETRAIN", "RC", 0, 0xFFFFFFFF),
    (0x060, "CNT_LINK_FAIL", "RC", 0, 0xFFFFFFFF),
    (0x064, "CNT_PEER_RESET", "RC", 0, 0xFFFFFFFF),
    (0x068, "CNT_PROTO_ERR", "RC", 0, 0xFFFFFFFF),
    (0x06C, "CNT_ILLEGAL_BURST", "RC", 0, 0xFFFFFFFF),
]
UNMAPPED = [0x008, 0x00C, 0x034, 0x038, 0x03C, 0x070, 0x074, 0x100, 0x800, 0xFFC]


def init_word(salt, seed, word):
    """Initial content of the 8-byte word at byte address 8*word."""
    value = (word * 0x9E3779B97F4A7C15 + seed * 0xD1B54A32D192ED03
             + salt * 0x94D049BB133111EB) & MASK64
    value ^= value >> 29
    value = (value * 0xBF58476D1CE4E5B9) & MASK64
    value ^= value >> 32
    return value


class Memory:
    """Byte memory of 128-byte lines, filled from init_word until written."""

    def __init__(self, salt, seed):
        self.salt = salt
        self.seed = seed
        self.lines = {}

    def initial_line(self, line):
        data = 0
        for k in range(16):
            data |= init_word(self.salt, self.seed, line * 16 + k) << (64 * k)
        return data

    def read_line(self, line):
        if line in self.lines:
            return self.lines[line]
        return self.initial_line(line)

    def write_line(self, line, data, strb):
        mask = 0
        for byte in range(LINE_BYTES):
            if (strb >> byte) & 1:
                mask |= 0xFF << (8 * byte)
        old = self.read_line(line)
        self.lines[line] = (old & ~mask) | (data & mask)


def beat_addresses(addr, length, size, burst):
    """Address of every beat, from the burst address equations."""
    number_bytes = 1 << size
    burst_length = length + 1
    aligned = (addr // number_bytes) * number_bytes
    if burst == FIXED:
        return [addr] * burst_length
    addresses = [addr]
    if burst == WRAP:
        span = number_bytes * burst_length
        boundary = (addr // span) * span
        for n in range(2, burst_length + 1):
            offset = (aligned - boundary + (n - 1) * number_bytes) % span
            addresses.append(boundary + offset)
        return addresses
    for n in range(2, burst_length + 1):
        addresses.append(aligned + (n - 1) * number_bytes)
    return addresses


def byte_lanes(address, size):
    """Strobe of the byte lanes that a beat at this address may write."""
    number_bytes = 1 << size
    aligned = (address // number_bytes) * number_bytes
    lower = address % LINE_BYTES
    upper = aligned + number_bytes - 1 - (address // LINE_BYTES) * LINE_BYTES
    strb = 0
    for lane in range(lower, upper + 1):
        strb |= 1 << lane
    return strb


def is_legal(addr, length, size, burst):
    """Burst legality of the subordinate port."""
    if burst == RESERVED:
        return False
    if burst == WRAP:
        return length in (1, 3, 7, 15) and addr % (1 << size) == 0
    if burst == INCR:
        aligned = (addr >> size) << size
        last = aligned + (length + 1) * (1 << size) - 1
        return (addr >> 12) == (last >> 12)
    return length <= 15


def region_resp(addr):
    region = (addr >> 44) & 0xF
    if region == REGION_SLVERR:
        return SLVERR
    if region == REGION_DECERR:
        return DECERR
    return OKAY


def lines_of(addresses):
    return {address // LINE_BYTES for address in addresses}


class Side:
    """Stimulus and expectations of one instance's s_axi."""

    def __init__(self, name, model):
        self.name = name
        self.model = model
        self.stim = []
        self.expect = []
        self.far = []
        self.far_beats = []
        self.tag = 0
        self.illegal = 0
        self.far_reads = 0
        self.far_writes = 0

    @property
    def far_memory(self):
        return self.model.memory[OTHER[self.name]]

    def _request_fields(self, rng):
        if rng is None:
            return (0, 0, 0, 0, 0)
        lock = rng.randrange(2) if self.model.lock_random else 0
        return (lock, rng.randrange(16), rng.randrange(8), rng.randrange(16),
                rng.randrange(16))

    def read(self, ident, addr, length, size, burst, rng=None):
        phase = self.model.phase
        tag = self.tag
        self.tag += 1
        fields = self._request_fields(rng)
        self.stim.append(("R", tag, ident, addr, length, size, burst, phase)
                         + fields)
        beats = []
        if is_legal(addr, length, size, burst):
            addresses = beat_addresses(addr, length, size, burst)
            self.model.claim_read(self.name, lines_of(addresses))
            for address in addresses:
                data = self.far_memory.read_line(address // LINE_BYTES)
                beats.append((self.model.read_resp(addr, data), data))
            self.far.append(("AR", ident, addr, length, size, burst) + fields)
            self.far_beats.append(None)
            self.far_reads += 1
        else:
            beats = [(SLVERR, 0)] * (length + 1)
            self.illegal += 1
        self.expect.append(("RX", tag, beats))
        return tag

    def write(self, ident, addr, length, size, burst, beats, rng=None):
        """Write a burst; beats is a list of (strb, data)."""
        assert len(beats) == length + 1
        phase = self.model.phase
        tag = self.tag
        self.tag += 1
        fields = self._request_fields(rng)
        self.stim.append(("W", tag, ident, addr, length, size, burst, phase)
                         + fields + (beats,))
        if is_legal(addr, length, size, burst):
            addresses = beat_addresses(addr, length, size, burst)
            self.model.claim_write(self.name, lines_of(addresses))
            for address, (strb, data) in zip(addresses, beats):
                self.model.pending_writes.append(
                    (OTHER[self.name], address // LINE_BYTES, data, strb))
            self.expect.append(("BX", tag, self.model.write_resp(addr, ident)))
            self.far.append(("AW", ident, addr, length, size, burst) + fields)
            self.far_beats.append(beats)
            self.far_writes += 1
            first = min(addresses) // LINE_BYTES
            last = max(addresses) // LINE_BYTES
            self.model.guard_lines[OTHER[self.name]].update(
                set(range(first - 1, last + 2)))
        else:
            self.expect.append(("BX", tag, SLVERR))
            self.illegal += 1
        return tag


    def read_refused(self, ident, addr, length, size, burst):
        """A read that the closed link completes at once with zero data."""
        tag = self.tag
        self.tag += 1
        self.stim.append(("R", tag, ident, addr, length, size, burst,
                          self.model.phase, 0, 0, 0, 0, 0))
        self.expect.append(("RX", tag, [(SLVERR, 0)] * (length + 1)))
        return tag

    def write_refused(self, ident, addr, length, size, burst, beats):
        """A write whose beats the closed link discards before BRESP SLVERR."""
        assert len(beats) == length + 1
        tag = self.tag
        self.tag += 1
        self.stim.append(("W", tag, ident, addr, length, size, burst,
                          self.model.phase, 0, 0, 0, 0, 0, beats))
        self.expect.append(("BX", tag, SLVERR))
        return tag


class Model:

    def __init__(self, seed):
        self.seed = seed
        self.phase = 0
        self.memory = {side: Memory(SALT[side], seed) for side in "ab"}
        self.sides = {side: Side(side, self) for side in "ab"}
        self.pending_writes = []
        self.read_lines = {"a": set(), "b": set()}
        self.written_lines = {"a": set(), "b": set()}
        self.guard_lines = {"a": set(), "b": set()}
        self.touched = {"a": set(), "b": set()}
        self.registers = False
        self.session_far = {"a": 0, "b": 0}
        self.lock_random = False
        self.forced_resp = False

    # With forced responses the far m_axi answers each R beat with the low two
    # bits of its data and each B with the low two bits of its ID, so that one
    # burst mixes OKAY, EXOKAY, SLVERR and DECERR.
    def read_resp(self, addr, data):
        if self.forced_resp:
            return data & 3
        return region_resp(addr)

    def write_resp(self, addr, ident):
        if self.forced_resp:
            return ident & 3
        return region_resp(addr)

    # Requests before a link failure reach the far side only in part, so the
    # memory image covers the new session alone and the far requests of the
    # new session get a file of their own.
    def new_session(self):
        self.barrier()
        for name, side in self.sides.items():
            self.session_far[name] = len(side.far)
        self.touched = {"a": set(), "b": set()}
        self.guard_lines = {"a": set(), "b": set()}

    # Reads and writes in one phase must not share a line because their
    # order at the far memory is free.
    def claim_read(self, side, lines):
        memory = OTHER[side]
        if lines & self.written_lines[memory]:
            raise ValueError("read meets a write in one phase")
        self.read_lines[memory] |= lines

    def claim_write(self, side, lines):
        memory = OTHER[side]
        if lines & (self.written_lines[memory] | self.read_lines[memory]):
            raise ValueError("write meets another access in one phase")
        self.written_lines[memory] |= lines
        self.touched[memory] |= lines

    def conflict(self, side, lines, write):
        memory = OTHER[side]
        busy = set(self.written_lines[memory])
        if write:
            busy |= self.read_lines[memory]
        return bool(lines & busy)

    def barrier(self):
        for memory, line, data, strb in self.pending_writes:
            self.memory[memory].write_line(line, data, strb)
        self.pending_writes = []
        self.read_lines = {"a": set(), "b": set()}
        self.written_lines = {"a": set(), "b": set()}
        self.phase += 1

    def write_case(self, folder, test):
        self.barrier()
        os.makedirs(folder, exist_ok=True)
        image_lines = {}
        for name, side in self.sides.items():
            with open(os.path.join(folder, f"stim_{name}.txt"), "w") as out:
                for entry in side.stim:
                    head = entry[:13]
                    out.write("%s %d %x %x %d %d %d %d %d %x %x %x %x\n" % head)
                    if entry[0] == "W":
                        for strb, data in entry[13]:
                            out.write("D %032x %0256x\n" % (strb, data))
            with open(os.path.join(folder, f"exp_{name}.txt"), "w") as out:
                for entry in side.expect:
                    if entry[0] == "RX":
                        out.write("RX %d %d\n" % (entry[1], len(entry[2])))
                        for resp, data in entry[2]:
                            out.write("E %d %0256x\n" % (resp, data))
                    else:
                        out.write("BX %d %d\n" % (entry[1], entry[2]))
            # Requests that reach the far m_axi, in order per channel
            with open(os.path.join(folder, f"far_{OTHER[name]}.txt"), "w") as out:
                for entry in side.far:
                    out.write("%s %x %x %d %d %d %x %x %x %x %x\n" % entry)
            with open(os.path.join(folder, f"far_{OTHER[name]}_new.txt"),
                      "w") as out:
                for entry in side.far[self.session_far[name]:]:
                    out.write("%s %x %x %d %d %d %x %x %x %x %x\n" % entry)
            # W beats that reach the far m_axi, in AW order, as the s_axi
            # manager sent them
            for suffix, first in (("", 0), ("_new", self.session_far[name])):
                with open(os.path.join(folder,
                                       f"farw_{OTHER[name]}{suffix}.txt"),
                          "w") as out:
                    for beats in side.far_beats[first:]:
                        if beats is None:
                            continue
                        out.write("AW %d\n" % len(beats))
                        for strb, data in beats:
                            out.write("D %032x %0256x\n" % (strb, data))
            memory = self.memory[name]
            image_lines[name] = 0
            with open(os.path.join(folder, f"mem_{name}.txt"), "w") as out:
                for line in sorted(self.touched[name] | self.guard_lines[name]):
                    if line < 0:
                        continue
                    out.write("M %x %0256x\n" % (line, memory.read_line(line)))
                    image_lines[name] += 1
        with open(os.path.join(folder, "counts.txt"), "w") as out:
            for name, side in self.sides.items():
                out.write("illegal_%s %d\n" % (name, side.illegal))
                out.write("far_ar_%s %d\n" % (OTHER[name], side.far_reads))
                out.write("far_aw_%s %d\n" % (OTHER[name], side.far_writes))
                out.write("reads_%s %d\n" % (name, sum(
                    1 for entry in side.stim if entry[0] == "R")))
                out.write("writes_%s %d\n" % (name, sum(
                    1 for entry in side.stim if entry[0] == "W")))
                out.write("lines_%s %d\n" % (name, image_lines[name]))
            out.write("registers %d\n" % len(REGISTERS))
            out.write("unmapped %d\n" % len(UNMAPPED))
        with open(os.path.join(folder, "regs.txt"), "w") as out:
            for offset, name, access, reset, mask in REGISTERS:
                out.write("REG %x %s %s %x %x\n" % (offset, name, access, reset,
                                                   mask))
            for offset in UNMAPPED:
                out.write("NONE %x\n" % offset)
        with open(os.path.join(folder, "case.txt"), "w") as out:
            out.write("test %s\nseed %d\n" % (test, self.seed))


# Test stimulus


def full_beats(rng, count):
    return [(FULL_STRB, rng.getrandbits(1024)) for _ in range(count)]


def random_strobes(rng, lanes):
    choice = rng.randrange(8)
    if choice == 0:
        return 0
    if choice < 5:
        return lanes
    return lanes & rng.getrandbits(LINE_BYTES)


def lane_beats(rng, addr, length, size, burst, zero=False):
    beats = []
    for address in beat_addresses(addr, length, size, burst):
        lanes = byte_lanes(address, size)
        strb = 0 if zero else random_strobes(rng, lanes)
        beats.append((strb, rng.getrandbits(1024)))
    return beats


def gen_rd_stream(model, rng):
    side = model.sides["a"]
    base = 0x0000_1000_0000
    for index in range(2000):
        side.read(index % 16, base + index * 2048, 15, 7, INCR)


def gen_mix_bidir(model, rng):
    for name in "ab":
        side = model.sides[name]
        read_base = 0x0000_1000_0000
        write_base = 0x0000_2000_0000
        reads = writes = 0
        for index in range(2000):
            if (rng.random() < 0.5 and reads < 1000) or writes >= 1000:
                side.read(reads % 16, read_base + reads * 2048, 15, 7, INCR)
                reads += 1
            else:
                side.write(writes % 16, write_base + writes * 2048, 15, 7, INCR,
                           full_beats(rng, 16))
                writes += 1


def gen_wrap_4k(model, rng):
    for name in "ab":
        side = model.sides[name]
        page = 0x0000_3000_0000 + (0x10000 if name == "b" else 0)
        cases = [
            (page + 0xF80, 15, 7),
            (page + 0x1000 + 0x800, 15, 7),
            (page + 0x2000 + 0xFC0, 15, 6),
            (page + 0x3000 + 0xF00, 7, 7),
            (page + 0x4000 + 0xFF0, 15, 4),
            (page + 0x5000 + 0xC00, 15, 7),
        ]
        for ident, (addr, length, size) in enumerate(cases):
            side.write(ident, addr, length, size, WRAP,
                       lane_beats(rng, addr, length, size, WRAP))
    model.barrier()
    for name in "ab":
        side = model.sides[name]
        page = 0x0000_3000_0000 + (0x10000 if name == "b" else 0)
        for index in range(6):
            start = page + index * 0x1000
            side.read(index, start, 31, 7, INCR)
        side.read(7, page + 0xF80, 15, 7, WRAP)
        side.read(8, page + 0x2000 + 0xFC0, 15, 6, WRAP)
        side.read(9, page + 0x4000 + 0xFF0, 15, 4, WRAP)
        side.read(10, page + 0x6000, 0, 7, INCR)


def gen_wstrb_zero_256(model, rng):
    for name in "ab":
        side = model.sides[name]
        page = 0x0000_4000_0000 + (0x100000 if name == "b" else 0)
        # A 256-beat INCR burst inside one 4 KB page needs 16-byte beats.
        side.write(3, page, 255, 4, INCR, lane_beats(rng, page, 255, 4, INCR,
                                                     zero=True))
    model.barrier()
    for name in "ab":
        side = model.sides[name]
        page = 0x0000_4000_0000 + (0x100000 if name == "b" else 0)
        side.read(3, page, 255, 4, INCR)
        side.read(4, page, 15, 7, INCR)
        side.read(4, page + 0x800, 15, 7, INCR)


def gen_id_interleave(model, rng):
    for name in "ab":
        side = model.sides[name]
        base = 0x0000_5000_0000
        for index in range(400):
            length = rng.randrange(16)
            side.read(rng.randrange(48), base + index * 2048, length, 7, INCR)


def random_burst(rng, side, model, write):
    """Draw a legal burst that does not meet another access of its phase."""
    for _ in range(200):
        burst = rng.choice([FIXED, INCR, INCR, WRAP])
        size = rng.randrange(8)
        if burst == WRAP:
            length = rng.choice([1, 3, 7, 15])
        elif burst == FIXED:
            length = rng.randrange(16)
        else:
            length = rng.choice([0, 1, 3, 7, 15, rng.randrange(256)])
        region = rng.choice([0x0, 0x0, 0x0, 0x0, 0x0, 0x7, REGION_SLVERR,
                             REGION_DECERR])
        page = (0x6000 + rng.randrange(64)) << 12
        if burst == WRAP:
            addr = page + rng.randrange(PAGE_BYTES >> size) * (1 << size)
        elif burst == INCR:
            span = (length + 1) << size
            if span > PAGE_BYTES:
                continue
            addr = page + rng.randrange(PAGE_BYTES - span + 1)
        else:
            addr = page + rng.randrange(PAGE_BYTES - (1 << size) + 1)
        region_addr = (region << 44) | (addr & ((1 << 44) - 1))
        if not is_legal(region_addr, length, size, burst):
            continue
        lines = lines_of(beat_addresses(region_addr, length, size, burst))
        if model.conflict(side.name, lines, write):
            continue
        return region_addr, length, size, burst
    return None


def illegal_burst(rng):
    kind = rng.randrange(5)
    page = 0x0000_7000_0000 + (rng.randrange(16) << 12)
    if kind == 0:
        return page + 0xF00, 3, 7, INCR
    if kind == 1:
        return page, rng.choice([2, 5, 6, 12]), 7, WRAP
    if kind == 2:
        return page + 0x40, 3, 7, WRAP
    if kind == 3:
        return page, rng.randrange(16, 256), 2, FIXED
    return page, rng.randrange(16), 7, RESERVED


def gen_rand_traffic(model, rng):
    for phase in range(4):
        for name in "ab":
            side = model.sides[name]
            for _ in range(60):
                write = rng.random() < 0.5
                ident = rng.randrange(8)
                if rng.random() < 0.04:
                    addr, length, size, burst = illegal_burst(rng)
                else:
                    drawn = random_burst(rng, side, model, write)
                    if drawn is None:
                        continue
                    addr, length, size, burst = drawn
                if write:
                    beats = lane_beats(rng, addr, length, size, burst)
                    side.write(ident, addr, length, size, burst, beats, rng)
                else:
                    side.read(ident, addr, length, size, burst, rng)
        model.barrier()


def gen_illegal_burst(model, rng):
    for name in "ab":
        side = model.sides[name]
        page = 0x0000_7000_0000
        plan = [
            (0, page + 0xF80, 1, 7, INCR),
            (1, page + 0x1000 + 0xE00, 15, 6, INCR),
            (2, page + 0x2000, 2, 7, WRAP),
            (3, page + 0x3000, 5, 7, WRAP),
            (4, page + 0x4000 + 0x40, 3, 7, WRAP),
            (5, page + 0x5000 + 0x2, 7, 2, WRAP),
            (6, page + 0x6000, 3, 7, RESERVED),
            (7, page + 0x7000, 16, 3, FIXED),
        ]
        for ident, addr, length, size, burst in plan:
            side.read(ident, addr, length, size, burst)
            side.write(ident, addr, length, size, burst,
                       lane_beats(rng, addr, length, size, burst))
        # Legal bursts with the same IDs keep their order behind them
        side.read(0, page + 0x8000, 3, 7, INCR)
        side.write(2, page + 0x9000, 3, 7, INCR, full_beats(rng, 4))
        side.read(5, page + 0xA000, 0, 7, INCR)


def gen_peer_reset(model, rng):
    side = model.sides["a"]
    read_base = 0x0000_1000_0000
    write_base = 0x0000_2000_0000
    for index in range(400):
        if index % 4 == 3:
            side.write(index % 8, write_base + index * 2048, 15, 7, INCR,
                       full_beats(rng, 16))
        else:
            side.read(index % 16, read_base + index * 2048, 15, 7, INCR)


# Link failure, retraining and reset cases


def old_session(model, rng, name, count, read_base, write_base):
    """Reads of random length with IDs 0 to 7, and a write in every four."""
    side = model.sides[name]
    for index in range(count):
        length = rng.randrange(16)
        if index % 4 == 3:
            side.write(index % 4, write_base + index * 2048, length, 7, INCR,
                       full_beats(rng, length + 1))
        else:
            side.read(rng.randrange(8), read_base + index * 2048, length, 7,
                      INCR)


def refused_pair(model, rng, name, ident, base):
    side = model.sides[name]
    side.read_refused(ident, base, 15, 7, INCR)
    side.write_refused(ident, base + 0x800, 3, 7, INCR, full_beats(rng, 4))


def fresh_session(model, rng, names, count, write_base, read_base, idents=8):
    """Writes and reads with the IDs of the old session, then reads back."""
    written = {name: [] for name in names}
    for name in names:
        side = model.sides[name]
        for index in range(count):
            ident = index % idents
            addr = read_base + index * 2048
            if index % 3 == 2:
                addr = write_base + index * 2048
                length = rng.randrange(16)
                side.write(ident, addr, length, 7, INCR,
                           lane_beats(rng, addr, length, 7, INCR))
                written[name].append((ident, addr, length))
            else:
                side.read(ident, addr, rng.randrange(16), 7, INCR)
    model.barrier()
    for name in names:
        side = model.sides[name]
        for ident, addr, length in written[name]:
            side.read(ident, addr, length, 7, INCR)


def gen_train_en_fall(model, rng):
    old_session(model, rng, "a", 160, 0x0000_1000_0000, 0x0000_2000_0000)
    model.barrier()
    refused_pair(model, rng, "a", 3, 0x0000_1800_0000)
    model.new_session()
    fresh_session(model, rng, "ab", 120, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_late_partner(model, rng):
    for ident in range(4):
        refused_pair(model, rng, "a", ident, 0x0000_1800_0000 + ident * 0x1000)
    model.barrier()
    fresh_session(model, rng, "ab", 120, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_one_side_retrain(model, rng):
    fresh_session(model, rng, "ab", 600, 0x0000_3000_0000, 0x0000_4000_0000,
                  16)


def gen_link_fail(model, rng):
    for name in "ab":
        old_session(model, rng, name, 160, 0x0000_1000_0000,
                    0x0000_2000_0000)
    model.barrier()
    for name in "ab":
        refused_pair(model, rng, name, 3, 0x0000_1800_0000)
    model.new_session()
    fresh_session(model, rng, "ab", 120, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_held_ready_reset(model, rng):
    old_session(model, rng, "a", 200, 0x0000_1000_0000, 0x0000_2000_0000)
    model.new_session()
    fresh_session(model, rng, "ab", 300, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_first_cycle(model, rng):
    plan = [("ab", 0x0000_3000_0000), ("a", 0x0000_3100_0000),
            ("b", 0x0000_3200_0000)]
    for step, (names, base) in enumerate(plan):
        for name in names:
            refused_pair(model, rng, name, step, 0x0000_1800_0000)
        model.barrier()
        fresh_session(model, rng, "ab", 24, base, base + 0x80_0000)
        model.barrier()



# Retrain and reset cases


def gen_retrain(model, rng):
    fresh_session(model, rng, "ab", 600, 0x0000_3000_0000, 0x0000_4000_0000,
                  16)


def gen_retrain_during_replay(model, rng):
    fresh_session(model, rng, "ab", 800, 0x0000_3000_0000, 0x0000_4000_0000,
                  16)


def reset_old_session(model, rng, name, count, read_base, write_base):
    """16-beat reads with IDs 0 to 7, and a write of random length in four."""
    side = model.sides[name]
    for index in range(count):
        if index % 4 == 3:
            length = rng.randrange(16)
            side.write(index % 8, write_base + index * 2048, length, 7, INCR,
                       full_beats(rng, length + 1))
        else:
            side.read(rng.randrange(8), read_base + index * 2048, 15, 7, INCR)


def peer_reset_case(model, rng, reset_side, never):
    """Traffic both ways, a reset of one side, then a new session.

    The side that stays up sees its requests refused while it is FAILED when
    the reset side is never enabled again.
    """
    for name in "ab":
        reset_old_session(model, rng, name, 240, 0x0000_1000_0000,
                          0x0000_2000_0000)
    model.barrier()
    if never:
        refused_pair(model, rng, OTHER[reset_side], 3, 0x0000_1800_0000)
    model.new_session()
    fresh_session(model, rng, "ab", 160, 0x0000_3000_0000, 0x0000_4000_0000)


def partial_old_session(model, rng, name, count, read_base, write_base):
    """Reads of 4 to 16 beats and 11-beat writes, one for one.

    The test stalls the far memories so that a W burst and an R burst are
    cut part-way when the link dies; the traffic only has to keep both
    channels busy.
    """
    side = model.sides[name]
    for index in range(count):
        if index % 2 == 1:
            side.write(index % 8, write_base + index * 2048, 10, 7, INCR,
                       full_beats(rng, 11))
        else:
            side.read(rng.randrange(8), read_base + index * 2048,
                      rng.randrange(3, 16), 7, INCR)


def gen_link_fail_partial(model, rng):
    for name in "ab":
        partial_old_session(model, rng, name, 400, 0x0000_1000_0000,
                            0x0000_2000_0000)
    model.barrier()
    for name in "ab":
        refused_pair(model, rng, name, 3, 0x0000_1800_0000)
    model.new_session()
    fresh_session(model, rng, "ab", 120, 0x0000_3000_0000, 0x0000_4000_0000)


def reset_generators():
    cases = {
        "retrain": gen_retrain,
        "retrain_during_replay": gen_retrain_during_replay,
        "link_fail_partial": gen_link_fail_partial,
    }
    for side in "ab":
        for variant, never in (("", False), ("_late", False),
                               ("_never", True)):
            cases["peer_reset_" + side + variant] = (
                lambda model, rng, side=side, never=never:
                peer_reset_case(model, rng, side, never))
    return cases

# Link state and queue depth cases


def gen_align_train_en_fall(model, rng):
    refused_pair(model, rng, "a", 5, 0x0000_1900_0000)
    model.barrier()
    gen_train_en_fall(model, rng)


def gen_queue_full(model, rng):
    """Writes whose responses the far memory holds, then enough 16-beat
    reads and writes to fill every far queue and buffer."""
    side = model.sides["a"]
    for index in range(8):
        side.write(index % 4, 0x0000_2000_0000 + index * 2048, 3, 7, INCR,
                   full_beats(rng, 4))
    model.new_session()
    for index in range(80):
        side.write(index % 8, 0x0000_3000_0000 + index * 2048, 15, 7, INCR,
                   full_beats(rng, 16))
        side.read(index % 8, 0x0000_4000_0000 + index * 2048, 15, 7, INCR)


def gen_reset_quiet(model, rng):
    model.sides["a"].read(1, 0x0000_1000_0000, 15, 7, INCR)
    model.new_session()
    fresh_session(model, rng, "ab", 24, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_proto_error(model, rng):
    """Requests both ways, B's refused while B is FAILED, then a new session."""
    for name in "ab":
        old_session(model, rng, name, 24, 0x0000_1000_0000,
                    0x0000_2000_0000)
    model.barrier()
    refused_pair(model, rng, "b", 3, 0x0000_1800_0000)
    model.new_session()
    fresh_session(model, rng, "ab", 120, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_none(model, rng):
    pass


# Loss recovery cases: reads from A at the rd_stream rate, so B sends a
# saturated stream of R flits


def stream_reads(model, count, length):
    side = model.sides["a"]
    base = 0x0000_1000_0000
    for index in range(count):
        side.read(index % 16, base + index * 2048, length, 7, INCR)


def gen_loss_stream(model, rng):
    stream_reads(model, 400, 15)


def gen_double_loss(model, rng):
    stream_reads(model, 500, 15)


def gen_nak_wrap(model, rng):
    stream_reads(model, 340, 15)


def gen_replay_storm_4beat(model, rng):
    stream_reads(model, 7000, 3)


def gen_tail_loss(model, rng):
    stream_reads(model, 8, 15)


def gen_range_nak_wrap(model, rng):
    stream_reads(model, 160, 15)


def gen_loss_ab(model, rng):
    side = model.sides["b"]
    base = 0x0000_1000_0000
    for index in range(200):
        side.read(index % 16, base + index * 2048, 15, 7, INCR)


def gen_drop_catch_up(model, rng):
    stream_reads(model, 160, 15)


def gen_hold_burst(model, rng):
    """One 16-beat read into an idle link, then a stream of reads."""
    side = model.sides["a"]
    side.read(0, 0x0000_1000_0000, 15, 7, INCR)
    model.barrier()
    for index in range(32):
        side.read(index % 16, 0x0000_1100_0000 + index * 2048, 15, 7, INCR)


# Bring-up cases


def gen_run_on_data(model, rng):
    fresh_session(model, rng, "ab", 60, 0x0000_3000_0000, 0x0000_4000_0000)


def gen_bring_up_reset(model, rng, reset_side):
    """A read in DATA 0 of the reset side's old session, then a new session."""
    model.sides[reset_side].read(1, 0x0000_1000_0000, 15, 7, INCR)
    model.new_session()
    fresh_session(model, rng, "ab", 24, 0x0000_3000_0000, 0x0000_4000_0000)


# Audit cases


def gen_axi_attributes(model, rng):
    """Random bursts with random lock and attributes, under forced responses."""
    model.lock_random = True
    model.forced_resp = True
    for _ in range(3):
        for name in "ab":
            side = model.sides[name]
            for _ in range(60):
                write = rng.random() < 0.5
                drawn = random_burst(rng, side, model, write)
                if drawn is None:
                    continue
                addr, length, size, burst = drawn
                ident = rng.randrange(16)
                if write:
                    side.write(ident, addr, length, size, burst,
                               lane_beats(rng, addr, length, size, burst), rng)
                else:
                    side.read(ident, addr, length, size, burst, rng)
        model.barrier()


def gen_outstanding(model, rng):
    """More one-beat reads and writes than may be outstanding, both ways."""
    for name in "ab":
        side = model.sides[name]
        for index in range(80):
            side.read(index % 16, 0x0000_1000_0000 + index * 2048, 0, 7, INCR)
            side.write(index % 16, 0x0000_2000_0000 + index * 2048, 0, 7, INCR,
                       full_beats(rng, 1))


# INCR bursts whose start is not aligned to the beat size, near a 4 KB
# boundary: offset in the page, len, size. The first group ends inside the
# page by the specification's rule, which takes the start aligned to the size,
# though the unaligned start plus the burst's bytes passes the boundary. The
# second group has one beat more and crosses.
EDGE_LEGAL = [(0xFC1, 0, 7), (0xF41, 1, 7), (0xFF3, 3, 2), (0xFFE, 0, 3),
              (0xF00, 255, 0), (0xF87, 7, 4), (0xC05, 7, 7)]
EDGE_ILLEGAL = [(0xFC1, 1, 7), (0xF41, 2, 7), (0xFF3, 4, 2), (0xFFE, 1, 3),
                (0xF01, 255, 0), (0xF87, 8, 4), (0xC05, 8, 7)]


def gen_incr_4k_edge(model, rng):
    for name in "ab":
        side = model.sides[name]
        base = 0x0000_6000_0000 + (0x100000 if name == "b" else 0)
        for index, (offset, length, size) in enumerate(EDGE_LEGAL):
            addr = base + index * 0x2000 + offset
            side.write(index, addr, length, size, INCR,
                       lane_beats(rng, addr, length, size, INCR))
        for index, (offset, length, size) in enumerate(EDGE_ILLEGAL):
            addr = base + index * 0x2000 + 0x1000 + offset
            side.read(index, addr, length, size, INCR)
            side.write(index, addr, length, size, INCR,
                       lane_beats(rng, addr, length, size, INCR))
    model.barrier()
    for name in "ab":
        side = model.sides[name]
        base = 0x0000_6000_0000 + (0x100000 if name == "b" else 0)
        for index, (offset, length, size) in enumerate(EDGE_LEGAL):
            side.read(index, base + index * 0x2000 + offset, length, size,
                      INCR)


def gen_local_after_remote(model, rng):
    """Each ID has a remote read and write outstanding when an illegal burst
    with the same ID arrives, so the local SLVERR must wait behind it."""
    for name in "ab":
        side = model.sides[name]
        base = 0x0000_5000_0000
        for ident in range(8):
            addr = base + ident * 0x4000
            side.read(ident, addr, 15, 7, INCR)
            side.read(ident, addr + 0x1000, 2, 7, WRAP)
            side.write(ident, addr + 0x2000, 3, 7, INCR, full_beats(rng, 4))
            side.write(ident, addr + 0x3000, 3, 7, RESERVED, full_beats(rng, 4))


def gen_err_cnt_same_cycle(model, rng):
    """One-beat illegal reads and writes from A, back to back."""
    side = model.sides["a"]
    page = 0x0000_7000_0000
    for index in range(1500):
        side.read(index % 256, page + index * 128, 0, 7, RESERVED)
        side.write(index % 256, page + index * 128, 0, 7, RESERVED,
                   full_beats(rng, 1))


def gen_resp_weight(model, rng):
    """16-beat reads from B and one-beat reads from A, so that A sends R
    messages and AR requests at once."""
    for index in range(600):
        model.sides["b"].read(index % 16, 0x0000_1000_0000 + index * 2048, 15,
                              7, INCR)
    for index in range(700):
        model.sides["a"].read(16 + index % 16, 0x0000_2000_0000 + index * 128,
                              0, 7, INCR)


GENERATORS = {
    "rd_stream": gen_rd_stream,
    "replay_storm": gen_rd_stream,
    "mix_bidir": gen_mix_bidir,
    "wrap_4k": gen_wrap_4k,
    "wstrb_zero_256": gen_wstrb_zero_256,
    "id_interleave": gen_id_interleave,
    "rand_traffic": gen_rand_traffic,
    "peer_reset": gen_peer_reset,
    "bring_up": gen_none,
    "illegal_burst": gen_illegal_burst,
    "regs": gen_none,
    "train_en_fall": gen_train_en_fall,
    "late_partner": gen_late_partner,
    "one_side_retrain": gen_one_side_retrain,
    "link_fail": gen_link_fail,
    "held_ready_reset": gen_held_ready_reset,
    "first_cycle": gen_first_cycle,
    "lost_flit": gen_loss_stream,
    "double_loss": gen_double_loss,
    "replay_storm_4beat": gen_replay_storm_4beat,
    "nak_wrap": gen_nak_wrap,
    "resend_corrupt": gen_loss_stream,
    "ack_corrupt": gen_loss_stream,
    "tail_loss": gen_tail_loss,
    "two_lost": gen_loss_stream,
    "bad_burst3": gen_loss_stream,
    "resend_order": gen_loss_stream,
    "resend_skip": gen_loss_stream,
    "replay_timeout_clean": gen_loss_stream,
    "replay_timeout_short": gen_loss_stream,
    "full_resend_held": gen_loss_stream,
    "full_resend_overtake": gen_loss_stream,
    "full_resend_retrain": gen_one_side_retrain,
    "resend_lost_in_run": gen_loss_stream,
    "proto_rsvd_tag": gen_proto_error,
    "proto_tag_twice": gen_proto_error,
    "proto_aw_twice": gen_proto_error,
    "proto_b_twice": gen_proto_error,
    "proto_row1_twice": gen_proto_error,
    "proto_next_flit": gen_proto_error,
    "proto_bad_ack": gen_proto_error,
    "proto_bad_nak": gen_proto_error,
    "proto_nak_unheld": gen_proto_error,
    "range_nak_wrap": gen_range_nak_wrap,
    "loss_ab": gen_loss_ab,
    "drop_catch_up": gen_drop_catch_up,
    "hold_bypass": gen_hold_burst,
    "hold_drain": gen_loss_stream,
    "release_arrive": gen_hold_burst,
    "run_on_data": gen_run_on_data,
    "bring_up_reset_a": lambda model, rng: gen_bring_up_reset(model, rng, "a"),
    "bring_up_reset_b": lambda model, rng: gen_bring_up_reset(model, rng, "b"),
}
GENERATORS.update({
    "train_done_drop": gen_retrain,
    "train_fail": gen_none,
    "align_train_en_fall": gen_align_train_en_fall,
    "queue_full": gen_queue_full,
    "reset_quiet": gen_reset_quiet,
})
GENERATORS.update(reset_generators())
GENERATORS.update({
    "axi_attributes": gen_axi_attributes,
    "outstanding_64": gen_outstanding,
    "incr_4k_edge": gen_incr_4k_edge,
    "local_after_remote": gen_local_after_remote,
    "err_cnt_same_cycle": gen_err_cnt_same_cycle,
    "reset_fields": gen_rand_traffic,
    "retrain_recover": gen_one_side_retrain,
    "apb_clear": gen_none,
    "wire_format": gen_rand_traffic,
    "zero_settings": gen_none,
})
GENERATORS.update({
    "resp_weight": gen_resp_weight,
    "credit_gate": gen_loss_ab,
    "nak_holdoff": gen_loss_stream,
    "train_timeout": gen_none,
    "silence_timeout": gen_none,
})


def check_flits(path):
    """Check dumped flits with the FEC and CRC reference."""
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import bry_fec  # pylint: disable=import-outside-toplevel
    checked = failures = 0
    with open(path) as dump:
        for number, line in enumerate(dump):
            _, kind, sent, wire = line.split()
            sent = bytes.fromhex(sent)
            wire = bytes.fromhex(wire)
            good, _, _ = bry_fec.receive(sent)
            problem = None
            if not good:
                problem = "flit as sent fails FEC or CRC"
            elif kind in ("0", "1"):
                good, fixed, _ = bry_fec.receive(wire)
                if not good or fixed != sent:
                    problem = "correctable flit not corrected"
            else:
                good, _, _ = bry_fec.receive(wire)
                if good:
                    problem = "spoiled flit still good"
            checked += 1
            if problem:
                failures += 1
                if failures <= 10:
                    print("flit %d: %s" % (number, problem))
    print("flits: %s checked %d, failures %d" % (path, checked, failures))
    return 1 if failures or not checked else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    parser.add_argument("--check-flits")
    args = parser.parse_args()
    if args.check_flits:
        return check_flits(args.check_flits)
    if not args.test or not args.out:
        parser.error("--test and --out are required")
    if args.test not in GENERATORS:
        print("unknown test %s" % args.test, file=sys.stderr)
        return 2
    model = Model(args.seed)
    rng = random.Random(args.seed * 7919 + sum(map(ord, args.test)))
    GENERATORS[args.test](model, rng)
    model.write_case(args.out, args.test)
    for name, side in model.sides.items():
        print("model: %s %s reads %d writes %d illegal %d" % (
            args.test, name,
            sum(1 for entry in side.stim if entry[0] == "R"),
            sum(1 for entry in side.stim if entry[0] == "W"), side.illegal))
    return 0


if __name__ == "__main__":
    sys.exit(main())
