#!/usr/bin/env python3
# Hash bucket-path vectors

"""Write hash_bucket_vectors.txt, the expected bucket-path answers of sch_hash.

Each row is one bucket line with its bucket index and the other bucket and tag
of every slot, by the rules of the interface specification, section "Hash
rules". Only the standard library is used, and the AES S-box is built in code.
"""

import argparse
import os
import random
import sys
import zlib

SEED = 20261221
INLINE_SLOTS = 4
POINTER_SLOTS = 8


def build_sbox():
    sbox = [0] * 256
    p = 1
    q = 1

    # Walk GF(2^8) with generator 3 and its inverse
    while True:
        p = p ^ ((p << 1) & 0xFF) ^ (0x1B if p & 0x80 else 0)
        q ^= q << 1
        q ^= q << 2
        q ^= q << 4
        q &= 0xFF
        if q & 0x80:
            q ^= 0x09

        # Apply the affine map
        affine = q
        for shift in (1, 2, 3, 4):
            affine ^= ((q << shift) | (q >> (8 - shift))) & 0xFF
        sbox[p] = affine ^ 0x63
        if p == 1:
            break

    sbox[0] = 0x63
    return sbox


def invert(table):
    inverse = [0] * len(table)
    for index, value in enumerate(table):
        inverse[value] = index
    return inverse


SBOX = build_sbox()
SBOX_INVERSE = invert(SBOX)


def substitute(data):
    return bytes(SBOX[b] for b in data)


def unsubstitute(data):
    return bytes(SBOX_INVERSE[b] for b in data)


def inline_hash(log2_buckets, seed1, seed2, value):
    mask = (1 << log2_buckets) - 1
    key = value.to_bytes(8, "little")
    h1 = zlib.crc32(key, seed1)
    h2 = zlib.crc32(substitute(key), seed2)
    tag = (h2 >> 16) ^ (h2 & 0xFFFF)
    primary = h1 & mask
    alternate = h2 & mask
    if alternate == primary:
        alternate = primary ^ 1
    return primary, alternate, tag


def tag_offset(tag, log2_buckets):
    mask = (1 << log2_buckets) - 1
    return (zlib.crc32(tag.to_bytes(2, "little"), 0) & mask) or 1


def solve_crc(seed, mask, target, rng):
    """Return 8 bytes whose crc32 from seed, masked, equals target.

    The CRC of a fixed-length message is affine in its bits, so the masked CRC
    is reached by Gaussian elimination over the 64 message bits.
    """
    base = zlib.crc32(bytes(8), seed)
    columns = []
    for bit in range(64):
        unit = (1 << bit).to_bytes(8, "little")
        columns.append(((zlib.crc32(unit, seed) ^ base) & mask, 1 << bit))

    # Reduce the columns to one pivot per output bit
    pivots = {}
    for column, combo in columns:
        for pivot_bit, (pivot_column, pivot_combo) in pivots.items():
            if column >> pivot_bit & 1:
                column ^= pivot_column
                combo ^= pivot_combo
        if column:
            low = (column & -column).bit_length() - 1
            for pivot_bit in list(pivots):
                pivot_column, pivot_combo = pivots[pivot_bit]
                if pivot_column >> low & 1:
                    pivots[pivot_bit] = (pivot_column ^ column, pivot_combo ^ combo)
            pivots[low] = (column, combo)

    # Start from a random message and cancel the difference
    value = rng.getrandbits(64)
    difference = ((zlib.crc32(value.to_bytes(8, "little"), seed) ^ target) & mask)
    for pivot_bit, (pivot_column, pivot_combo) in pivots.items():
        if difference >> pivot_bit & 1:
            difference ^= pivot_column
            value ^= pivot_combo
    if difference:
        sys.exit("CRC solve failed")
    return value.to_bytes(8, "little")


def key_in_bucket(log2_buckets, seed1, seed2, bucket, as_primary, rng):
    """Return a nonzero inline key whose primary (or alternate) is bucket."""
    mask = (1 << log2_buckets) - 1
    while True:
        if as_primary:
            key = solve_crc(seed1, mask, bucket, rng)
        else:
            key = unsubstitute(solve_crc(seed2, mask, bucket, rng))
        value = int.from_bytes(key, "little")
        if value == 0:
            continue
        primary, alternate, _ = inline_hash(log2_buckets, seed1, seed2, value)
        if bucket in (primary, alternate):
            return value


def colliding_key(log2_buckets, seed1, seed2, rng):
    """Return a key whose inline alternate was replaced by primary XOR 1."""
    mask = (1 << log2_buckets) - 1
    while True:
        value = rng.getrandbits(64) or 1
        key = value.to_bytes(8, "little")
        if zlib.crc32(key, seed1) & mask == zlib.crc32(substitute(key), seed2) & mask:
            return value


def inline_row(rng, log2_buckets, kind):
    seed1 = rng.getrandbits(32)
    seed2 = rng.getrandbits(32)
    mask = (1 << log2_buckets) - 1
    bucket = rng.getrandbits(log2_buckets)
    values = []

    if kind == "collide":
        anchor = colliding_key(log2_buckets, seed1, seed2, rng)
        primary, alternate, _ = inline_hash(log2_buckets, seed1, seed2, anchor)
        bucket = rng.choice((primary, alternate))
        values.append(anchor)

    # Fill the slots with keys of this bucket, empty slots and strays
    while len(values) < INLINE_SLOTS:
        choice = rng.random()
        if choice < 0.15:
            values.append(0)
        elif kind == "stray" and choice < 0.6:
            values.append(rng.getrandbits(64) or 1)
        else:
            values.append(key_in_bucket(log2_buckets, seed1, seed2, bucket,
                                        rng.random() < 0.5, rng))
    rng.shuffle(values)

    line = 0
    others = [0] * POINTER_SLOTS
    tags = [0] * POINTER_SLOTS
    check = 0
    for slot, value in enumerate(values):
        line |= value << (128 * slot)
        line |= rng.getrandbits(64) << (128 * slot + 64)
        if value == 0:
            continue
        primary, alternate, tag = inline_hash(log2_buckets, seed1, seed2, value)
        others[slot] = alternate if bucket == primary else primary
        tags[slot] = tag
        check |= 1 << slot
    assert bucket <= mask
    return ("inline", log2_buckets, seed1, seed2, bucket, check, line, others, tags)


def pointer_row(rng, log2_buckets, kind):
    seed1 = rng.getrandbits(32)
    seed2 = rng.getrandbits(32)
    bucket = rng.getrandbits(log2_buckets)
    line = 0
    others = [0] * POINTER_SLOTS
    tags = [0] * POINTER_SLOTS
    check = 0
    for slot in range(POINTER_SLOTS):
        if rng.random() < 0.15:
            continue
        record = rng.getrandbits(42) or 1
        length = rng.randrange(64)
        tag = rng.getrandbits(16)

        # Pick tags whose offset masks to zero
        if kind == "zero_m":
            mask = (1 << log2_buckets) - 1
            while zlib.crc32(tag.to_bytes(2, "little"), 0) & mask:
                tag = rng.getrandbits(16)
        word = length | (record << 6) | (tag << 48)
        line |= word << (64 * slot)
        others[slot] = bucket ^ tag_offset(tag, log2_buckets)
        tags[slot] = tag
        check |= 1 << slot
    return ("pointer", log2_buckets, seed1, seed2, bucket, check, line, others, tags)


def build_rows():
    rng = random.Random(SEED)
    rows = []
    for log2_buckets in range(4, 31):
        for _ in range(4):
            rows.append(inline_row(rng, log2_buckets, "resident"))
            rows.append(pointer_row(rng, log2_buckets, "resident"))
    for log2_buckets in (4, 5, 6, 7, 8):
        for _ in range(4):
            rows.append(inline_row(rng, log2_buckets, "collide"))
    for log2_buckets in (4, 5, 6):
        for _ in range(3):
            rows.append(pointer_row(rng, log2_buckets, "zero_m"))
    for log2_buckets in (4, 10, 20, 30):
        for _ in range(3):
            rows.append(inline_row(rng, log2_buckets, "stray"))
    return rows


def format_row(r):
    mode, log2_buckets, seed1, seed2, bucket, check, line, others, tags = r
    return (
        f"{mode:<7} {log2_buckets:2d} {seed1:08x} {seed2:08x} {bucket:08x} "
        f"{check:02x} {line:0128x} "
        + " ".join(f"{o:08x}" for o in others) + " "
        + " ".join(f"{t:04x}" for t in tags)
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument(
        "-o",
        "--output",
        default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                             "hash_bucket_vectors.txt"),
    )
    args = parser.parse_args()

    print("building bucket vectors")
    rows = build_rows()

    # Check the inline keys against the worked example of the specification
    if inline_hash(20, 0, 0, 1) != (0x8DFF7, 0x858B5, 0xD5AD):
        sys.exit("inline hash disagrees with the specification example")

    with open(args.output, "w", encoding="ascii") as out:
        out.write("# Schooner-CHE hash bucket-path vectors\n")
        out.write("# Generated by gen_hash_bucket_vectors.py; do not edit by hand.\n")
        out.write("# line is the 512-bit bucket line as one hex number, byte 0\n")
        out.write("# last. check has a bit for every non-empty slot, whose other\n")
        out.write("# bucket and tag are given for slots 0 to 7. Numbers are hex\n")
        out.write("# except log2.\n")
        out.write("# mode log2 seed1 seed2 bucket check line other0..7 tag0..7\n")
        for r in rows:
            out.write(format_row(r) + "\n")

    print(f"wrote {len(rows)} vectors to {args.output}")


if __name__ == "__main__":
    main()
