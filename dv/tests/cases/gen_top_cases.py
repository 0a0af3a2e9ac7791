#!/usr/bin/env python3
# Top-level test tables and keys

"""Write top_cases.txt, the tables, keys and table image of the top-level tests.

Buckets and tags follow the hash rules of the interface specification and are
computed with zlib.crc32 through gen_hash_vectors.py.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_hash_vectors import hash_key, inline_key_bytes, tag_hash  # noqa: E402

SEED = 20261222

# Table number, mode, log2 buckets, seeds, bucket base and stash base
TABLES = [
    (0, "inline", 6, 0x11111111, 0x22222222, 0x00100000, 0x00110000),
    (1, "pointer", 6, 0x33333333, 0x44444444, 0x00200000, 0x00210000),
    (2, "inline", 4, 0x00000000, 0x00000000, 0x00120000, 0x00130000),
    (3, "pointer", 4, 0x00000000, 0x00000000, 0x00220000, 0x00230000),
    (4, "inline", 11, 0x5EED0001, 0x5EED0002, 0x01000000, 0x01100000),
    (5, "inline", 5, 0x0BADCAFE, 0x00C0FFEE, 0x00140000, 0x00150000),
]

RECORD_BASE_LINE = 0x00300000 >> 6
OPS_KEYS = 96
HOST_KEYS = 48
RESET_KEYS = 64
PERF_LOAD = 0.90


def table(number):
    return next(t for t in TABLES if t[0] == number)


def hashes(number, key):
    _, mode, log2, seed1, seed2, _, _ = table(number)
    _, _, tag, primary, alternate, _ = hash_key(mode, log2, seed1, seed2, key)
    return primary, alternate, tag


def random_key(rng, mode):
    if mode == "inline":
        return inline_key_bytes(rng.getrandbits(64) or 1)
    return bytes(rng.randrange(256) for _ in range(rng.randint(1, 64)))


class Writer:
    def __init__(self):
        self.lines = []
        self.records = 0
        self.seen = set()

    def key(self, group, number, key, value):
        primary, alternate, tag = hashes(number, key)
        self.seen.add((number, key))
        if table(number)[1] == "pointer":
            line = RECORD_BASE_LINE + self.records
            self.records += 1
            value = (line << 6) | (len(key) - 1)
        word = int.from_bytes(key, "little")
        self.lines.append(
            f"key {group} {number} {len(key)} {word:0{2 * len(key)}x} {value:016x} "
            f"{primary:08x} {alternate:08x} {tag:04x}"
        )

    def fresh(self, rng, number):
        mode = table(number)[1]
        while True:
            key = random_key(rng, mode)
            if (number, key) not in self.seen:
                return key


def capacity_safe(rng, writer, number, count, slots, group):
    """Keys whose buckets can never fill, so no path search and no move."""
    candidates = {}
    placed = 0
    while placed < count:
        key = writer.fresh(rng, number)
        primary, alternate, _ = hashes(number, key)
        if candidates.get(primary, 0) >= slots or candidates.get(alternate, 0) >= slots:
            continue
        candidates[primary] = candidates.get(primary, 0) + 1
        candidates[alternate] = candidates.get(alternate, 0) + 1
        writer.key(group, number, key, rng.getrandbits(64) or 1)
        placed += 1


def displacement(rng, writer, number):
    """A key whose two buckets are full of keys that can each move in one step."""
    while True:
        target = writer.fresh(rng, number)
        primary, alternate, _ = hashes(number, target)
        fillers = {primary: [], alternate: []}
        used = {primary, alternate}
        for _ in range(20000):
            key = writer.fresh(rng, number)
            p, a, _ = hashes(number, key)
            for home, other in ((p, a), (a, p)):
                if home in fillers and len(fillers[home]) < 4 and other not in used:
                    fillers[home].append((key, home, other))
                    used.add(other)
                    break
            if all(len(f) == 4 for f in fillers.values()):
                break
        if all(len(f) == 4 for f in fillers.values()):
            break
    for home, keys in fillers.items():
        for slot, (key, _, _) in enumerate(keys):
            value = rng.getrandbits(64) or 1
            writer.key("place", number, key, value)
            writer.lines.append(f"place {number} {home:08x} {slot}")
    writer.key("displace", number, target, rng.getrandbits(64) or 1)


def hash_corners(rng, writer):
    # Inline keys whose alternate was remapped to primary XOR 1
    _, _, log2, seed1, seed2, _, _ = table(2)
    mask = (1 << log2) - 1
    found = 0
    while found < 6:
        key = writer.fresh(rng, 2)
        _, _, _, primary, _, _ = hash_key("inline", log2, seed1, seed2, key)
        h2_bucket = hash_key("inline", log2, seed1, seed2, key)[1] & mask
        if h2_bucket == primary:
            writer.key("corner", 2, key, rng.getrandbits(64) or 1)
            found += 1

    # Pointer keys whose tag hash masks to zero
    _, _, log2, seed1, seed2, _, _ = table(3)
    mask = (1 << log2) - 1
    found = 0
    while found < 6:
        key = writer.fresh(rng, 3)
        tag = hash_key("pointer", log2, seed1, seed2, key)[2]
        if tag_hash(tag, mask) == 0:
            writer.key("corner", 3, key, 0)
            found += 1


def perf_image(rng, writer, number):
    """Place keys by cuckoo insertion to the target load, for the backdoor."""
    log2 = table(number)[2]
    buckets = [[] for _ in range(1 << log2)]
    target = int(PERF_LOAD * 4 * (1 << log2))
    while sum(len(b) for b in buckets) < target:
        item = writer.fresh(rng, number)
        writer.seen.add((number, item))
        primary, alternate, _ = hashes(number, item)
        home = primary if len(buckets[primary]) <= len(buckets[alternate]) else alternate

        # Kick a random victim until a bucket has room, else drop the last one
        for _ in range(64):
            if len(buckets[home]) < 4:
                buckets[home].append(item)
                break
            victim_index = rng.randrange(4)
            buckets[home][victim_index], item = item, buckets[home][victim_index]
            p, a, _ = hashes(number, item)
            home = a if home == p else p
    for bucket, keys in enumerate(buckets):
        for slot, key in enumerate(keys):
            value = rng.getrandbits(64) or 1
            writer.key("perf", number, key, value)
            writer.lines.append(f"place {number} {bucket:08x} {slot}")
    return sum(len(b) for b in buckets)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument(
        "-o",
        "--output",
        default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "top_cases.txt"),
    )
    args = parser.parse_args()
    rng = random.Random(SEED)
    writer = Writer()

    print("writing table setup")
    for number, mode, log2, seed1, seed2, base, stash in TABLES:
        writer.lines.append(
            f"table {number} {0 if mode == 'inline' else 1} {log2} {seed1:08x} "
            f"{seed2:08x} {base:012x} {stash:012x}"
        )

    # Keys of the operation tests, inline and pointer
    print("choosing operation keys")
    for number in (0, 1):
        for _ in range(OPS_KEYS):
            key = writer.fresh(rng, number)
            writer.key("ops", number, key, rng.getrandbits(64) or 1)

    # Keys that never move, for host traffic on the same lines
    print("choosing host-safe keys")
    capacity_safe(rng, writer, 5, HOST_KEYS, 4, "host")

    # Keys of the reset test, on a table small enough to displace
    print("choosing reset keys")
    for _ in range(RESET_KEYS):
        key = writer.fresh(rng, 0)
        writer.key("reset", 0, key, rng.getrandbits(64) or 1)

    print("building the one-step displacement case")
    displacement(rng, writer, 2)

    print("finding hash corner keys")
    hash_corners(rng, writer)

    print("placing the lookup-rate image")
    count = perf_image(rng, writer, 4)
    print(f"  {count} keys in {1 << table(4)[2]} buckets")

    with open(args.output, "w", encoding="ascii") as out:
        out.write("# Schooner-CHE top-level test tables and keys\n")
        out.write("# Generated by gen_top_cases.py; do not edit by hand.\n")
        out.write("# table number mode log2 seed1 seed2 base stash\n")
        out.write("# key group table len key value primary alternate tag\n")
        out.write("#   key is the key bytes as a little-endian number, value is\n")
        out.write("#   the inline value or the record pointer of a pointer key\n")
        out.write("# place table bucket slot (slot of the key on the line above)\n")
        for line in writer.lines:
            out.write(line + "\n")
    print(f"wrote {len(writer.lines)} lines to {args.output}")


if __name__ == "__main__":
    main()
