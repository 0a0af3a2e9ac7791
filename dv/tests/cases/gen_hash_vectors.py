#!/usr/bin/env python3
# Hash vector generator

"""Write hash_vectors.txt, the expected buckets and tags of the hash rules.

The rules are those of the interface specification, section "Hash rules".
Only the standard library is used, and the AES S-box is built in code.
"""

import argparse
import os
import random
import sys
import zlib

SEED = 20261220
RANDOM_ROWS = 400


def build_sbox():
    sbox = [0] * 256
    p = 1
    q = 1

    # Walk the multiplicative group of GF(2^8) with generator 3
    while True:
        p = p ^ ((p << 1) & 0xFF) ^ (0x1B if p & 0x80 else 0)
        q ^= q << 1
        q ^= q << 2
        q ^= q << 4
        q &= 0xFF
        if q & 0x80:
            q ^= 0x09

        # Apply the affine map to the inverse q of p
        affine = q
        for shift in (1, 2, 3, 4):
            affine ^= ((q << shift) | (q >> (8 - shift))) & 0xFF
        sbox[p] = affine ^ 0x63
        if p == 1:
            break

    sbox[0] = 0x63
    return sbox


SBOX = build_sbox()


def substitute(key):
    return bytes(SBOX[b] for b in key)


def inline_key_bytes(value):
    return value.to_bytes(8, "little")


def tag_hash(tag, mask):
    return zlib.crc32(tag.to_bytes(2, "little"), 0) & mask


def hash_key(mode, log2_buckets, seed1, seed2, key):
    mask = (1 << log2_buckets) - 1
    h1 = zlib.crc32(key, seed1)
    h2 = zlib.crc32(substitute(key), seed2)
    tag = (h2 >> 16) ^ (h2 & 0xFFFF)
    primary = h1 & mask

    # Tag hash, used by pointer tables only
    m = tag_hash(tag, mask) or 1

    if mode == "inline":
        alternate = h2 & mask
        if alternate == primary:
            alternate = primary ^ 1
    else:
        alternate = primary ^ m
    return h1, h2, tag, primary, alternate, m


def row(mode, log2_buckets, seed1, seed2, key):
    h1, h2, tag, primary, alternate, m = hash_key(
        mode, log2_buckets, seed1, seed2, key
    )
    return {
        "mode": mode,
        "log2": log2_buckets,
        "seed1": seed1,
        "seed2": seed2,
        "key": key,
        "h1": h1,
        "h2": h2,
        "tag": tag,
        "primary": primary,
        "alternate": alternate,
        "m": m,
    }


def format_row(r):
    return (
        f"{r['mode']:<7} {r['log2']:2d} {r['seed1']:08x} {r['seed2']:08x} "
        f"{len(r['key']):2d} {r['key'].hex()} {r['h1']:08x} {r['h2']:08x} "
        f"{r['tag']:04x} {r['primary']:08x} {r['alternate']:08x} {r['m']:08x}"
    )


def check_sbox():
    # Spot values from FIPS-197 Figure 7
    expected = {0x00: 0x63, 0x01: 0x7C, 0x53: 0xED, 0xFF: 0x16, 0x10: 0xCA}
    for index, value in expected.items():
        if SBOX[index] != value:
            sys.exit(f"S-box check failed at {index:02x}")
    if sorted(SBOX) != list(range(256)):
        sys.exit("S-box is not a permutation")


def find_inline_collision(log2_buckets, seed1, seed2, start):
    mask = (1 << log2_buckets) - 1
    value = start
    while True:
        key = inline_key_bytes(value)
        h1 = zlib.crc32(key, seed1)
        h2 = zlib.crc32(substitute(key), seed2)
        if h1 & mask == h2 & mask:
            return key
        value += 1


def find_pointer_zero_m(log2_buckets, seed1, seed2, rng):
    mask = (1 << log2_buckets) - 1
    while True:
        key = bytes(rng.randrange(256) for _ in range(rng.randint(1, 64)))
        tag = hash_key("pointer", log2_buckets, seed1, seed2, key)[2]
        if tag_hash(tag, mask) == 0:
            return key


def build_rows():
    rng = random.Random(SEED)
    examples = []

    # Worked examples of the specification
    examples.append(row("inline", 20, 0x00000000, 0x00000000,
                        inline_key_bytes(0x0000000000000001)))
    examples.append(row("inline", 20, 0x12345678, 0x9ABCDEF0,
                        inline_key_bytes(0x0123456789ABCDEF)))
    examples.append(row("inline", 4, 0x00000000, 0x00000000,
                        find_inline_collision(4, 0, 0, 1)))
    examples.append(row("pointer", 16, 0xFFFFFFFF, 0x5A5A5A5A,
                        b"schooner"))
    examples.append(row("pointer", 30, 0x00000001, 0x00000002,
                        bytes(range(64))))
    examples.append(row("pointer", 4, 0x00000000, 0x00000000,
                        find_pointer_zero_m(4, 0, 0, rng)))

    rows = list(examples)

    # More alternates equal to their primaries
    for log2_buckets in (4, 5, 6, 8):
        seed1 = rng.getrandbits(32)
        seed2 = rng.getrandbits(32)
        start = rng.getrandbits(63) | 1
        key = find_inline_collision(log2_buckets, seed1, seed2, start)
        rows.append(row("inline", log2_buckets, seed1, seed2, key))

    # Every pointer key length
    for length in range(1, 65):
        key = bytes(rng.randrange(256) for _ in range(length))
        rows.append(row("pointer", rng.randint(4, 30), rng.getrandbits(32),
                        rng.getrandbits(32), key))

    # Random rows of both modes and every size
    for index in range(RANDOM_ROWS):
        log2_buckets = 4 + index % 27
        seed1 = rng.getrandbits(32)
        seed2 = rng.getrandbits(32)
        if index % 2 == 0:
            value = 0
            while value == 0:
                value = rng.getrandbits(64)
            rows.append(row("inline", log2_buckets, seed1, seed2,
                            inline_key_bytes(value)))
        else:
            length = rng.randint(1, 64)
            key = bytes(rng.randrange(256) for _ in range(length))
            rows.append(row("pointer", log2_buckets, seed1, seed2, key))

    return examples, rows


def check_rows(rows):
    for r in rows:
        mask = (1 << r["log2"]) - 1
        if r["alternate"] == r["primary"]:
            sys.exit(f"alternate equals primary: {format_row(r)}")
        if r["mode"] == "pointer":
            again = r["alternate"] ^ r["m"]
            if again != r["primary"] or r["alternate"] > mask:
                sys.exit(f"pointer alternate is not an involution: {format_row(r)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument(
        "-o",
        "--output",
        default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                             "hash_vectors.txt"),
    )
    args = parser.parse_args()

    print("checking the AES S-box")
    check_sbox()

    print("building vectors")
    examples, rows = build_rows()
    check_rows(rows)

    # Print the worked examples
    print("worked examples:")
    for r in examples:
        print(f"  mode {r['mode']}, log2_buckets {r['log2']}, "
              f"seed1 0x{r['seed1']:08x}, seed2 0x{r['seed2']:08x}")
        print(f"    key ({len(r['key'])} bytes) {r['key'].hex()}")
        print(f"    S(key) {substitute(r['key']).hex()}")
        print(f"    h1 0x{r['h1']:08x}  h2 0x{r['h2']:08x}  tag 0x{r['tag']:04x}  "
              f"m 0x{r['m']:x}")
        print(f"    primary 0x{r['primary']:x}  alternate 0x{r['alternate']:x}")

    # Write the vector file
    with open(args.output, "w", encoding="ascii") as out:
        out.write("# Schooner-CHE hash vectors\n")
        out.write("# Generated by gen_hash_vectors.py; do not edit by hand.\n")
        out.write("# Key bytes are in memory order (byte 0 first). An inline key\n")
        out.write("# is the 64-bit key stored little-endian. Numbers are hex\n")
        out.write("# except log2 and len. m is the tag hash, used by pointer\n")
        out.write("# tables only.\n")
        out.write("# mode log2 seed1 seed2 len key h1 h2 tag primary alternate m\n")
        for r in rows:
            out.write(format_row(r) + "\n")

    print(f"wrote {len(rows)} vectors to {args.output}")


if __name__ == "__main__":
    main()
