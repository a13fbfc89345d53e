#!/usr/bin/env python3
"""Flit CRC and Reed-Solomon reference for the bry_protect testbench.

Every file holds one entry per line and is read with $readmemh. A flit is
512 hex digits with flit byte 255 first, so that $readmemh places flit byte i
at bits 8i+7 to 8i, as on the wire interface.

  tx_flits.hex   encoded flits, the expected transmit wire bytes
  rx_flits.hex   received flits, possibly corrupted
  rx_expect.hex  the flit the receiver must deliver when it is good
  rx_meta.hex    one byte per received flit: bit 0 bad, bits 2:1 bytes
                 corrected, bit 3 half 1 is not sent, bit 4 an idle cycle
                 comes before the flit, bit 5 the bytes of half 1 are
                 driven with valid low
  counts.hex     number of transmit flits, then of received flits
"""

import argparse
import pathlib
import random
import zlib

import galois
import numpy as np
import reedsolo

FLIT_BYTES = 256
HALF_BYTES = 128
HEADER_BYTES = 6
MSG_BYTES = 246
CRC_OFFSET = 246
PARITY_OFFSET = 250
CODEWORDS = 3
LANES = 8

GF = galois.GF(2**8, irreducible_poly=0x11D)
ALPHA = GF(2)
RS_REEDSOLO = reedsolo.RSCodec(2, fcr=0, prim=0x11D, generator=2, c_exp=8)
RS_GALOIS = galois.ReedSolomon(255, 253, field=GF, alpha=ALPHA, c=0)

META_BAD = 1 << 0
META_COUNT_SHIFT = 1
META_DROP_HALF1 = 1 << 3
META_IDLE_BEFORE = 1 << 4
META_HALF1_INVALID = 1 << 5


def codeword_indices(c):
    return list(range(c, FLIT_BYTES, CODEWORDS))


def encode(message):
    """Return the 256-byte flit for 246 message bytes."""
    assert len(message) == MSG_BYTES
    flit = bytearray(message) + zlib.crc32(message).to_bytes(4, "little") + bytes(6)
    for c in range(CODEWORDS):
        indices = codeword_indices(c)
        data = bytes(flit[i] for i in indices[:-2])
        codeword = RS_REEDSOLO.encode(data)
        cross = RS_GALOIS.encode(GF(list(data)))
        assert bytes(codeword[-2:]) == bytes(int(v) for v in cross[-2:]), "parity mismatch"
        for i, value in zip(indices[-2:], codeword[-2:]):
            flit[i] = value
    return bytes(flit)


def syndromes(codeword):
    r = GF(list(codeword))
    powers = ALPHA ** np.arange(len(codeword) - 1, -1, -1)
    return int(np.sum(r)), int(np.sum(r * powers))


def decode_codeword(codeword):
    """Apply the single-byte rule of the flit format to one codeword.

    Returns (status, corrected) with status "clean", "fixed" or "fail".
    reedsolo decodes the same codeword as a cross-check.
    """
    s0, s1 = syndromes(codeword)
    if s0 == 0 and s1 == 0:
        status, corrected = "clean", bytes(codeword)
    elif s0 == 0 or s1 == 0:
        status, corrected = "fail", None
    else:
        position = (int(GF(s1).log()) - int(GF(s0).log())) % 255
        if position >= len(codeword):
            status, corrected = "fail", None
        else:
            fixed = bytearray(codeword)
            fixed[len(codeword) - 1 - position] ^= s0
            status, corrected = "fixed", bytes(fixed)
    try:
        _, full, _ = RS_REEDSOLO.decode(bytes(codeword))
        reference = bytes(full)
    except reedsolo.ReedSolomonError:
        reference = None
    assert reference == corrected, "reedsolo disagrees with the single-byte rule"
    return status, corrected


def receive(flit):
    """Return (good, corrected flit or None, bytes corrected) for a received flit."""
    fixed = bytearray(flit)
    count = 0
    for c in range(CODEWORDS):
        indices = codeword_indices(c)
        status, corrected = decode_codeword(bytes(flit[i] for i in indices))
        if status == "fail":
            return False, None, 0
        if status == "fixed":
            count += 1
            for i, value in zip(indices, corrected):
                fixed[i] = value
    crc = int.from_bytes(fixed[CRC_OFFSET:PARITY_OFFSET], "little")
    if zlib.crc32(bytes(fixed[:MSG_BYTES])) != crc:
        return False, None, 0
    return True, bytes(fixed), count


def random_message(rng, kind="random"):
    if kind == "zero":
        payload = bytes(MSG_BYTES - HEADER_BYTES)
    elif kind == "ones":
        payload = bytes([0xFF] * (MSG_BYTES - HEADER_BYTES))
    else:
        payload = rng.randbytes(MSG_BYTES - HEADER_BYTES)
    return rng.randbytes(HEADER_BYTES) + payload


def corrupt(flit, errors):
    received = bytearray(flit)
    for index, value in errors.items():
        received[index] ^= value
    return bytes(received)


def nonzero(rng):
    return rng.randrange(1, 256)


def error_pair(rng, c, first, second, target):
    """Two errors at codeword c indices first and second that give S1/S0 = alpha^target."""
    indices = codeword_indices(c)
    length = len(indices)
    a, b = ALPHA**(length - 1 - first), ALPHA**(length - 1 - second)
    while True:
        value = GF(nonzero(rng))
        error_a = value * (ALPHA**target + b) / (a + b)
        error_b = value + error_a
        if error_a != 0 and error_b != 0:
            return {indices[first]: int(error_a), indices[second]: int(error_b)}


def outside_pair(rng, c):
    """Two errors in codeword c whose syndromes point past its first byte."""
    length = len(codeword_indices(c))
    first, second = rng.sample(range(length), 2)
    return error_pair(rng, c, first, second, rng.randrange(length, 255))


class CaseList:

    def __init__(self, rng):
        self.rng = rng
        self.cases = []
        self.groups = {}

    def add(self, group, flit, errors=None, drop_half1=False, idle_before=False,
            half1_invalid=False):
        received = corrupt(flit, errors or {})
        good, corrected, count = receive(received)
        if drop_half1:
            good, corrected, count = False, None, 0
        if good:
            assert corrected[:PARITY_OFFSET] == flit[:PARITY_OFFSET], group
        meta = (0 if good else META_BAD) | (count << META_COUNT_SHIFT)
        meta |= META_DROP_HALF1 if drop_half1 else 0
        meta |= META_IDLE_BEFORE if idle_before else 0
        meta |= META_HALF1_INVALID if half1_invalid else 0
        self.cases.append((received, flit, meta, good))
        self.groups.setdefault(group, [0, 0])[0 if good else 1] += 1
        return good


def build_rx_cases(rng):
    cases = CaseList(rng)

    def fresh(kind="random"):
        return encode(random_message(rng, kind))

    # Clean flits
    for kind in ("zero", "ones"):
        cases.add("clean", fresh(kind))
    for _ in range(30):
        cases.add("clean", fresh())

    # One error at every byte position
    for index in range(FLIT_BYTES):
        assert cases.add("single", fresh(), {index: nonzero(rng)})

    # Three-byte burst on one lane
    for start in range(FLIT_BYTES - 2 * LANES):
        burst = {start + LANES * n: nonzero(rng) for n in range(3)}
        assert cases.add("burst", fresh(), burst)

    # One error in each codeword
    for _ in range(40):
        errors = {rng.choice(codeword_indices(c)): nonzero(rng) for c in range(CODEWORDS)}
        assert cases.add("three", fresh(), errors)

    # Two errors in one codeword
    for c in range(CODEWORDS):
        for _ in range(20):
            first, second = rng.sample(codeword_indices(c), 2)
            errors = {first: nonzero(rng), second: nonzero(rng)}
            assert not cases.add("double", fresh(), errors)

    # Equal errors in one codeword leave S0 zero
    for c in range(CODEWORDS):
        for _ in range(4):
            first, second = rng.sample(codeword_indices(c), 2)
            value = nonzero(rng)
            assert not cases.add("s0_zero", fresh(), {first: value, second: value})

    # Syndromes that point outside the shortened codeword
    for c in range(CODEWORDS):
        for _ in range(4):
            assert not cases.add("outside", fresh(), outside_pair(rng, c))

    # Errors only in parity bytes, which the CRC cannot see
    for c in range(CODEWORDS):
        indices = codeword_indices(c)
        length = len(indices)
        degree1, degree0 = indices[-2], indices[-1]
        value = nonzero(rng)
        assert not cases.add("parity", fresh(), {degree1: value, degree0: value})
        assert not cases.add("parity", fresh(), {degree1: value, degree0: int(GF(value) * ALPHA)})
        assert not cases.add("parity", fresh(), error_pair(rng, c, length - 2, length - 1, length))
        for _ in range(3):
            target = rng.randrange(length, 255)
            assert not cases.add("parity", fresh(),
                                 error_pair(rng, c, length - 2, length - 1, target))

    # Valid codewords with a wrong CRC
    for c in range(CODEWORDS):
        for _ in range(10):
            flit = bytearray(fresh())
            indices = codeword_indices(c)
            flit[rng.choice(indices[:-2])] ^= nonzero(rng)
            codeword = RS_REEDSOLO.encode(bytes(flit[i] for i in indices[:-2]))
            for i, value in zip(indices[-2:], codeword[-2:]):
                flit[i] = value
            errors = {}
            if rng.random() < 0.5:
                errors[rng.choice(codeword_indices((c + 1) % CODEWORDS))] = nonzero(rng)
            assert not cases.add("crc_only", bytes(flit), errors)

    # Half 0 without half 1
    for _ in range(12):
        errors = {rng.randrange(FLIT_BYTES): nonzero(rng)} if rng.random() < 0.5 else {}
        assert not cases.add("no_half1", fresh(), errors, drop_half1=True)

    # Half 1 bytes of a clean flit with valid low, after a good flit
    for _ in range(8):
        assert cases.add("no_half1", fresh())
        assert not cases.add("no_half1", fresh(), drop_half1=True, half1_invalid=True)

    # Random mix, with idle cycles between some flits
    for _ in range(300):
        errors = {}
        for c in range(CODEWORDS):
            roll = rng.random()
            if roll < 0.3:
                errors[rng.choice(codeword_indices(c))] = nonzero(rng)
            elif roll < 0.35:
                for index in rng.sample(codeword_indices(c), 2):
                    errors[index] = nonzero(rng)
        cases.add("mix", fresh(), errors, drop_half1=rng.random() < 0.03,
                  idle_before=rng.random() < 0.15)

    return cases


def build_tx_flits(rng, count):
    flits = [encode(random_message(rng, kind)) for kind in ("zero", "ones")]
    flits += [encode(random_message(rng)) for _ in range(count - len(flits))]
    return flits


def flit_hex(flit):
    return flit[::-1].hex()


def write_lines(path, lines):
    path.write_text("".join(line + "\n" for line in lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tx-flits", type=int, default=400)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    args.outdir.mkdir(parents=True, exist_ok=True)

    # Write transmit flits
    tx_flits = build_tx_flits(rng, args.tx_flits)
    write_lines(args.outdir / "tx_flits.hex", [flit_hex(f) for f in tx_flits])
    print(f"bry_fec: {len(tx_flits)} transmit flits")

    # Write received flits and their verdicts
    cases = build_rx_cases(rng)
    write_lines(args.outdir / "rx_flits.hex", [flit_hex(c[0]) for c in cases.cases])
    write_lines(args.outdir / "rx_expect.hex", [flit_hex(c[1]) for c in cases.cases])
    write_lines(args.outdir / "rx_meta.hex", [f"{c[2]:02x}" for c in cases.cases])
    write_lines(args.outdir / "counts.hex", [f"{len(tx_flits):04x}", f"{len(cases.cases):04x}"])
    for group, (good, bad) in cases.groups.items():
        print(f"bry_fec: {group:9s} {good:4d} good {bad:4d} bad")
    print(f"bry_fec: {len(cases.cases)} received flits in {args.outdir}")


if __name__ == "__main__":
    main()
