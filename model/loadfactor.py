#!/usr/bin/env python3
"""Load-factor check of the bucket hash rule."""

import argparse
import multiprocessing
import random
import sys
import time
import zlib

SEED1 = 0x12345678
SEED2 = 0x9E3779B9
SLOTS = 4
KICK_LIMIT = 8
BUDGET = 256
LOADS = (0.90, 0.93)
STASH_LIMIT = 1.0 / 1000


def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a = ((a << 1) ^ (0x1B if a & 0x80 else 0)) & 0xFF
        b >>= 1
    return product


def gf_inverse(a):
    if a == 0:
        return 0
    # Raise to the power 254, the inverse in GF(2^8)
    result = 1
    power = a
    exponent = 254
    while exponent:
        if exponent & 1:
            result = gf_mul(result, power)
        power = gf_mul(power, power)
        exponent >>= 1
    return result


def rotl8(value, count):
    return ((value << count) | (value >> (8 - count))) & 0xFF


def build_sbox():
    sbox = bytearray(256)
    for value in range(256):
        inverse = gf_inverse(value)
        sbox[value] = (inverse ^ rotl8(inverse, 1) ^ rotl8(inverse, 2)
                       ^ rotl8(inverse, 3) ^ rotl8(inverse, 4) ^ 0x63)
    return bytes(sbox)


SBOX = build_sbox()


class HashRule:
    """Primary bucket, inline alternate and tag of a key."""

    def __init__(self, substitute, log2_buckets):
        self.substitute = substitute
        self.mask = (1 << log2_buckets) - 1

    def hashes(self, key_bytes):
        h1 = zlib.crc32(key_bytes, SEED1)
        if self.substitute:
            h2 = zlib.crc32(key_bytes.translate(SBOX), SEED2)
        else:
            h2 = zlib.crc32(key_bytes, SEED2)
        return h1, h2

    def buckets(self, key_bytes):
        h1, h2 = self.hashes(key_bytes)
        primary = h1 & self.mask
        alternate = h2 & self.mask
        if alternate == primary:
            alternate = primary ^ 1
        return primary, alternate

    def tag(self, key_bytes):
        h2 = self.hashes(key_bytes)[1]
        return (h2 >> 16) ^ (h2 & 0xFFFF)

    def pointer_alternate(self, bucket, tag):
        offset = zlib.crc32(tag.to_bytes(2, "little"), 0) & self.mask
        if offset == 0:
            offset = 1
        return bucket ^ offset


class InlineTable:
    """Inline table with breadth-first displacement."""

    def __init__(self, log2_buckets):
        self.buckets = 1 << log2_buckets
        self.keys = [0] * (self.buckets * SLOTS)
        self.other = [0] * (self.buckets * SLOTS)

    def free_slot(self, bucket):
        base = bucket * SLOTS
        for slot in range(SLOTS):
            if self.keys[base + slot] == 0:
                return base + slot
        return -1

    def place(self, key, primary, alternate):
        for bucket, other in ((primary, alternate), (alternate, primary)):
            index = self.free_slot(bucket)
            if index >= 0:
                self.keys[index] = key
                self.other[index] = other
                return 0

        # Search from both full roots, which the pair read already fetched
        nodes = [(primary, None, 0), (alternate, None, 0)]
        visited = {primary, alternate}
        reads = 2
        head = 0
        while head < len(nodes):
            bucket, _, depth = nodes[head]
            parent = head
            head += 1
            if depth == KICK_LIMIT:
                continue
            base = bucket * SLOTS
            for slot in range(SLOTS):
                child = self.other[base + slot]
                if child in visited:
                    continue
                if reads == BUDGET:
                    return -1
                reads += 1
                visited.add(child)
                nodes.append((child, (parent, base + slot), depth + 1))
                index = self.free_slot(child)
                if index >= 0:
                    self.execute(nodes, index, key, primary, alternate)
                    return depth + 1
        return -1

    def execute(self, nodes, free_index, key, primary, alternate):
        # Move victims backward from the free end
        node = len(nodes) - 1
        while nodes[node][1] is not None:
            parent, victim_index = nodes[node][1]
            self.keys[free_index] = self.keys[victim_index]
            self.other[free_index] = nodes[parent][0]
            free_index = victim_index
            node = parent

        # Put the new key in the root slot
        root = nodes[node][0]
        self.keys[free_index] = key
        self.other[free_index] = alternate if root == primary else primary


def key_stream(kind, count, seed):
    if kind == "sequential":
        for key in range(1, count + 1):
            yield key
        return
    generator = random.Random(seed)
    seen = set()
    while len(seen) < count:
        key = generator.getrandbits(64)
        if key == 0 or key in seen:
            continue
        seen.add(key)
        yield key


def run_case(case):
    log2_buckets, kind, substitute = case
    rule = HashRule(substitute, log2_buckets)
    table = InlineTable(log2_buckets)
    capacity = table.buckets * SLOTS
    targets = [int(capacity * load) for load in LOADS]
    stashed = 0
    kicked = 0
    longest = 0
    results = {}
    started = time.time()
    for count, key in enumerate(key_stream(kind, targets[-1], log2_buckets),
                                start=1):
        primary, alternate = rule.buckets(key.to_bytes(8, "little"))
        kicks = table.place(key, primary, alternate)
        if kicks < 0:
            stashed += 1
        elif kicks > 0:
            kicked += 1
            longest = max(longest, kicks)
        for load, target in zip(LOADS, targets):
            if count == target:
                results[load] = (count, stashed, kicked, longest)
    return case, results, time.time() - started


def self_checks():
    checks = []

    # Check the S-box against published entries
    checks.append(("S-box entries 00, 01, 53, FF",
                   (SBOX[0x00], SBOX[0x01], SBOX[0x53], SBOX[0xFF])
                   == (0x63, 0x7C, 0xED, 0x16)))
    checks.append(("S-box is a permutation", len(set(SBOX)) == 256))

    # Show the offset that makes two raw seeds pair buckets
    rule = HashRule(False, 16)
    offsets = set()
    for key in range(1, 1000):
        h1, h2 = rule.hashes(key.to_bytes(8, "little"))
        offsets.add(h1 ^ h2)
    checks.append(("two raw seeds give one h1^h2 for 8-byte keys",
                   len(offsets) == 1))
    rule = HashRule(True, 16)
    generator = random.Random(1)
    offsets = set()
    for _ in range(1000):
        key = generator.getrandbits(64)
        h1, h2 = rule.hashes(key.to_bytes(8, "little"))
        offsets.add(h1 ^ h2)
    checks.append(("substituted key spreads h1^h2 over random keys",
                   len(offsets) > 990))

    # Check that the pointer alternate is an involution
    rule = HashRule(True, 10)
    involution = all(
        rule.pointer_alternate(rule.pointer_alternate(bucket, tag), tag)
        == bucket and rule.pointer_alternate(bucket, tag) != bucket
        for bucket in range(0, 1024, 37) for tag in range(0, 65536, 251))
    checks.append(("pointer alternate is an involution", involution))
    return checks


def print_vectors(count):
    rule = HashRule(True, 16)
    print("key                 primary  alternate  tag    (log2 buckets 16,"
          f" seeds {SEED1:08x} {SEED2:08x})")
    generator = random.Random(7)
    for key in [1, 2, 0xFFFFFFFFFFFFFFFF] + [
            generator.getrandbits(64) for _ in range(count)]:
        key_bytes = key.to_bytes(8, "little")
        primary, alternate = rule.buckets(key_bytes)
        print(f"{key:016x}    {primary:5d}    {alternate:5d}    "
              f"{rule.tag(key_bytes):04x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", default="14,15,16",
                        help="log2 bucket counts, comma separated")
    parser.add_argument("--jobs", type=int, default=0,
                        help="worker processes (default: one per CPU)")
    parser.add_argument("--vectors", type=int, default=0,
                        help="print this many hash vectors and stop")
    args = parser.parse_args()

    if args.vectors:
        print_vectors(args.vectors)
        return 0

    passed = 0
    failed = 0
    for name, result in self_checks():
        print(f"check  {name}: {'ok' if result else 'FAILED'}", flush=True)
        passed += result
        failed += not result

    sizes = [int(size) for size in args.sizes.split(",")]
    cases = [(size, kind, substitute) for size in sizes
             for kind in ("random", "sequential")
             for substitute in (True, False)]
    rows = []
    jobs = args.jobs or min(len(cases), multiprocessing.cpu_count())
    print(f"running {len(cases)} fills on {jobs} processes", flush=True)
    with multiprocessing.Pool(jobs) as pool:
        for case, results, seconds in pool.imap_unordered(run_case, cases):
            size, kind, substitute = case
            rule = "s-box" if substitute else "two-seed"
            print(f"done   2^{size} {kind} {rule} in {seconds:.0f} s",
                  flush=True)
            rows.append((case, results))

    print()
    print(f"{'buckets':>8} {'keys':>10} {'rule':>8} {'load':>5} "
          f"{'inserts':>8} {'kicked':>8} {'longest':>7} {'stashed':>8} "
          f"{'stash/ins':>10}")
    for case, results in sorted(rows, key=lambda row: (row[0][0], row[0][1],
                                                       not row[0][2])):
        size, kind, substitute = case
        rule = "s-box" if substitute else "two-seed"
        for load in LOADS:
            count, stashed, kicked, longest = results[load]
            fraction = stashed / count
            print(f"{'2^' + str(size):>8} {kind:>10} {rule:>8} "
                  f"{load:5.2f} {count:8d} {kicked:8d} {longest:7d} {stashed:8d} "
                  f"{fraction:10.2e}")
            if substitute and load == LOADS[-1]:
                ok = fraction < STASH_LIMIT
                passed += ok
                failed += not ok
                if not ok:
                    print(f"FAILED 2^{size} {kind}: stash fraction "
                          f"{fraction:.2e} at {load:.2f} load")

    print()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
