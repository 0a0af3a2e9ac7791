#!/usr/bin/env python3
# Path search test tables and keys

"""Write path_cases.txt, the table images of the path search tests.

Each image is drawn as buckets whose slots point to other buckets, and keys
are then picked so that each slot's key has exactly that pair of buckets.
Buckets and tags follow the hash rules of the interface specification and are
computed with zlib.crc32 through gen_hash_vectors.py. The shortest path of
every image is recomputed here by a breadth-first search and must match the
distance the image was drawn for.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_hash_vectors import hash_key, inline_key_bytes  # noqa: E402

SEED = 20261220

# Table number, mode, log2 buckets, seeds, bucket base and stash base
TABLES = [
    (0, "inline", 6, 0x0C0FFEE0, 0x5EC0DD00, 0x00800000, 0x00880000),
    (1, "inline", 6, 0x1234ABCD, 0x0BEEF123, 0x00810000, 0x00881000),
    (2, "inline", 6, 0x600DCAFE, 0x7A5E0F11, 0x00820000, 0x00882000),
    (3, "inline", 8, 0x51DE0001, 0x51DE0002, 0x00840000, 0x00883000),
    (4, "pointer", 7, 0x51DE0003, 0x51DE0004, 0x00850000, 0x00884000),
    (5, "pointer", 6, 0x0DDBA115, 0x0FACADE5, 0x00830000, 0x00885000),
]

SLOTS = {"inline": 4, "pointer": 8}
RECORD_BASE_LINE = 0x00A00000 >> 6
INDEX_KEYS = 240000
STRESS_LOAD = {3: 0.90, 4: 0.90}
STRESS_SPARE = {3: 0.17, 4: 0.17}

# Table 1 laid out again at 2,048 buckets for the read-index crowding image,
# whose buckets all share bits 6:0
CROWD = (1, "inline", 11, 0x3C0DE5E7, 0x7E11A2B9, 0x01000000, 0x00886000)
CROWD_SET = 0x2A
CROWD_KEYS = 160


def table(number):
    return next(t for t in TABLES if t[0] == number)


def hashes(number, key):
    _, mode, log2, seed1, seed2, _, _ = table(number)
    _, _, tag, primary, alternate, _ = hash_key(mode, log2, seed1, seed2, key)
    return primary, alternate, tag


def random_key(rng, mode):
    if mode == "inline":
        return inline_key_bytes(rng.getrandbits(64) or 1)
    return bytes(rng.randrange(256) for _ in range(rng.randint(4, 24)))


class Writer:
    def __init__(self):
        self.lines = []
        self.records = 0
        self.seen = set()

    def key(self, group, number, key, value, place=None):
        primary, alternate, tag = hashes(number, key)
        assert (number, key) not in self.seen, "key used twice"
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
        if place is not None:
            self.lines.append(f"place {number} {place[0]:08x} {place[1]}")


class KeyIndex:
    """Random keys of one table, grouped by their unordered bucket pair."""

    def __init__(self, rng, number, count):
        self.number = number
        self.by_pair = {}
        mode = table(number)[1]
        for _ in range(count):
            key = random_key(rng, mode)
            primary, alternate, _ = hashes(number, key)
            self.by_pair.setdefault(frozenset((primary, alternate)), []).append(key)

    def take(self, writer, first, second):
        keys = self.by_pair.get(frozenset((first, second)), [])
        while keys:
            key = keys.pop()
            if (self.number, key) not in writer.seen:
                return key
        raise RuntimeError(f"table {self.number}: no key left for buckets {first:x}, {second:x}")

    def any_key(self, rng, writer):
        pairs = list(self.by_pair)
        while True:
            pair = rng.choice(pairs)
            keys = self.by_pair[pair]
            if keys and (self.number, keys[-1]) not in writer.seen:
                return keys.pop()


def shortest(number, image, start):
    """Distances of every bucket reached from the start buckets, and the nearest free one."""
    slots = SLOTS[table(number)[1]]
    distance = {bucket: 0 for bucket in start}
    frontier = list(start)
    level = 0
    nearest = None
    while frontier and nearest is None:
        level += 1
        reached = []
        for bucket in frontier:
            for key in image.get(bucket, []):
                primary, alternate, _ = hashes(number, key)
                other = alternate if bucket == primary else primary
                if other not in distance:
                    distance[other] = level
                    reached.append(other)
        for bucket in reached:
            if len(image.get(bucket, [])) < slots:
                nearest = level
        frontier = reached
    return nearest, distance


def draw_image(rng, writer, index, number, shape, target_group, group, extra=None):
    """Resolve a shape of labelled buckets into keys and places.

    shape maps a label to the labels its slots point to; 'P' and 'A' are the
    buckets of the new key. Labels of other buckets get fresh random buckets.
    """
    log2 = table(number)[2]
    while True:
        target = index.any_key(rng, writer)
        primary, alternate, _ = hashes(number, target)
        labels = {"P": primary, "A": alternate}
        free = [b for b in range(1 << log2) if b not in (primary, alternate)]
        rng.shuffle(free)
        names = sorted({n for slots in shape.values() for n in slots} | set(shape))
        for name in names:
            if name not in labels:
                labels[name] = free.pop()
        try:
            chosen = {}
            taken = []
            for name, slots in shape.items():
                chosen[name] = []
                for other in slots:
                    key = index.take(writer, labels[name], labels[other])
                    writer.seen.add((number, key))
                    taken.append(key)
                    chosen[name].append(key)
            spares = []
            for first, second in extra or []:
                key = index.take(writer, labels[first], labels[second])
                writer.seen.add((number, key))
                taken.append(key)
                spares.append(key)
        except RuntimeError:
            continue
        for key in taken:
            writer.seen.discard((number, key))
        break
    image = {labels[name]: keys for name, keys in chosen.items()}
    for name, keys in chosen.items():
        for slot, key in enumerate(keys):
            writer.key(group, number, key, rng.getrandbits(64) or 1, (labels[name], slot))
    writer.key(target_group, number, target, rng.getrandbits(64) or 1)
    for key in spares:
        writer.key(group + "spare", number, key, rng.getrandbits(64) or 1)
    return image, (primary, alternate), labels


def chain_shape(kicks, slots, wide):
    """A chain P, C1 .. Ck whose last bucket has one free slot.

    Wide shapes hang full dead-end buckets on every bucket before the last, so
    that the search must read many buckets before it reaches the free one.
    """
    shape = {}
    chain = ["P"] + [f"C{i}" for i in range(1, kicks + 1)]
    for i, name in enumerate(chain[:-1]):
        forward = [chain[i + 1]]
        if wide:
            ends = [f"D{name}{j}" for j in range(slots - 1)]
            shape[name] = forward + ends
            for end in ends:
                shape[end] = [name] * slots
        else:
            back = "A" if name == "P" else chain[i - 1]
            shape[name] = forward + [back] * (slots - 1)
    if wide:
        ends = [f"DA{j}" for j in range(slots)]
        shape["A"] = ends
        for end in ends:
            shape[end] = ["A"] * slots
    else:
        shape["A"] = ["P"] * slots
    shape[chain[-1]] = [chain[-2]] * (slots - 1)
    return shape


def graph_shape():
    """Two parents of one bucket, a cycle, and a longer second route to room."""
    return {
        "P": ["X1", "X2", "A", "A"],
        "A": ["X3", "P", "P", "P"],
        "X1": ["Y", "Z", "P", "P"],
        "X2": ["Y", "X3", "P", "P"],
        "X3": ["X2", "W", "A", "A"],
        "Y": ["G", "X1", "X2", "X1"],
        "Z": ["X1", "X1", "X1", "X1"],
        "W": ["V", "X3", "X3", "X3"],
        "V": ["H", "W", "W", "W"],
        "G": ["Y", "Y", "Y"],
        "H": ["V", "V"],
    }


def shared_image(rng, writer, index, number, searches):
    """Several new keys whose full buckets all lead to the same few free slots."""
    log2 = table(number)[2]
    used = set()
    targets = []
    while len(targets) < searches:
        key = index.any_key(rng, writer)
        primary, alternate, _ = hashes(number, key)
        if primary in used or alternate in used:
            continue
        used |= {primary, alternate}
        writer.seen.add((number, key))
        targets.append((key, primary, alternate))
    rest = [b for b in range(1 << log2) if b not in used]
    rng.shuffle(rest)
    shared = [rest.pop() for _ in range(3)]
    room = [rest.pop() for _ in range(2)]
    image = {}
    image[shared[0]] = [(room[0]), (room[1]), (room[0]), (room[1])]
    image[shared[1]] = [(room[0]), (room[1]), (room[1]), (room[0])]
    image[shared[2]] = [(room[1]), (room[0]), (room[1]), (room[0])]
    image[room[0]] = [shared[0], shared[1]]
    image[room[1]] = [shared[2], shared[1]]
    for i, (_, primary, alternate) in enumerate(targets):
        image[primary] = [shared[i % 3], alternate, alternate, alternate]
        image[alternate] = [primary] * 4
    for key, _, _ in targets:
        writer.seen.discard((number, key))
    for bucket, others in image.items():
        for slot, other in enumerate(others):
            key = index.take(writer, bucket, other)
            writer.key("shared", number, key, rng.getrandbits(64) or 1, (bucket, slot))
    for key, _, _ in targets:
        writer.key("sharednew", number, key, rng.getrandbits(64) or 1)
    return [(p, a) for _, p, a in targets]


def stress_image(rng, writer, number):
    """Cuckoo placement to the stress load, then keys left out for inserts."""
    mode = table(number)[1]
    log2 = table(number)[2]
    slots = SLOTS[mode]
    buckets = [[] for _ in range(1 << log2)]
    target = int(STRESS_LOAD[number] * slots * (1 << log2))
    placed = 0
    while placed < target:
        item = random_key(rng, mode)
        if (number, item) in writer.seen:
            continue
        writer.seen.add((number, item))
        primary, alternate, _ = hashes(number, item)
        home = primary if len(buckets[primary]) <= len(buckets[alternate]) else alternate
        for _ in range(64):
            if len(buckets[home]) < slots:
                buckets[home].append(item)
                placed += 1
                break
            victim = rng.randrange(slots)
            buckets[home][victim], item = item, buckets[home][victim]
            p, a, _ = hashes(number, item)
            home = a if home == p else p
        else:
            writer.seen.discard((number, item))
    keys = []
    for bucket, held in enumerate(buckets):
        for slot, key in enumerate(held):
            keys.append((key, (bucket, slot)))
    for key, _ in keys:
        writer.seen.discard((number, key))
    spare = int(STRESS_SPARE[number] * slots * (1 << log2))
    while spare > 0:
        item = random_key(rng, mode)
        if (number, item) in writer.seen:
            continue
        writer.seen.add((number, item))
        keys.append((item, None))
        spare -= 1
    for key, _ in keys:
        writer.seen.discard((number, key))
    rng.shuffle(keys)
    for key, place in keys:
        writer.key("stress", number, key, rng.getrandbits(64) or 1, place)
    return placed, len(keys)


def victim_shape():
    """A chain of two kicks whose middle bucket holds three keys that can move on.

    The spare keys are of the pair (C1, C2), which a host write can put in a
    victim's slot without changing the path, and of the pair (C1, P), which
    breaks it and leaves the search no new route.
    """
    shape = {
        "P": ["C1", "DP0", "DP1", "DP2"],
        "A": ["DA0", "DA1", "DA2", "DA3"],
        "C1": ["C2", "C2", "C2", "P"],
        "C2": ["C1", "C1", "C1"],
    }
    for end in ("DP0", "DP1", "DP2"):
        shape[end] = ["P"] * 4
    for end in ("DA0", "DA1", "DA2", "DA3"):
        shape[end] = ["A"] * 4
    return shape


def crowd_hashes(key):
    _, mode, log2, seed1, seed2, _, _ = CROWD
    _, _, tag, primary, alternate, _ = hash_key(mode, log2, seed1, seed2, key)
    return primary, alternate


def crowd_image(rng, writer):
    """Sixteen buckets of one read-index set, all full but one slot.

    Keys are drawn until enough have both buckets in the set, and are placed by
    cuckoo moves. Two new keys are then picked: one whose search reaches nine or
    more buckets of the set up to the nearest room, and one that reaches at
    most eight.
    """
    number, mode, log2, _, _, _, _ = CROWD
    members = [CROWD_SET + 128 * i for i in range(1 << (log2 - 7))]
    pairs = []
    seen = set()
    while len(pairs) < CROWD_KEYS:
        key = random_key(rng, mode)
        if key in seen:
            continue
        seen.add(key)
        primary, alternate = crowd_hashes(key)
        if primary & 127 == CROWD_SET and alternate & 127 == CROWD_SET:
            pairs.append((key, primary, alternate))
    slots = SLOTS[mode]
    while True:
        rng.shuffle(pairs)
        buckets = {b: [] for b in members}
        placed = 0
        rest = []
        for item in pairs:
            if placed == len(members) * slots - 1:
                rest.append(item)
                continue
            key, primary, alternate = item
            home = primary if len(buckets[primary]) <= len(buckets[alternate]) else alternate
            for _ in range(64):
                if len(buckets[home]) < slots:
                    buckets[home].append(item)
                    placed += 1
                    break
                victim = rng.randrange(slots)
                buckets[home][victim], item = item, buckets[home][victim]
                home = item[2] if home == item[1] else item[1]
            else:
                rest.append(item)
        if placed != len(members) * slots - 1:
            continue
        image = {b: [k for k, _, _ in held] for b, held in buckets.items()}
        wide = None
        narrow = None
        for key, primary, alternate in rest:
            nearest, distance = crowd_shortest(image, (primary, alternate))
            if nearest is None:
                continue
            if wide is None and nearest >= 2 and len(distance) >= 9:
                wide = (key, nearest, len(distance))
            if narrow is None and len(distance) <= 8:
                narrow = (key, nearest, len(distance))
        if wide and narrow:
            break
    for bucket, held in buckets.items():
        for slot, (key, _, _) in enumerate(held):
            crowd_key(writer, "crowd", key, rng.getrandbits(64) or 1, (bucket, slot))
    crowd_key(writer, "crowdwide", wide[0], rng.getrandbits(64) or 1)
    crowd_key(writer, "crowdnarrow", narrow[0], rng.getrandbits(64) or 1)
    return wide[1:], narrow[1:]


def crowd_shortest(image, start):
    distance = {bucket: 0 for bucket in start}
    frontier = list(start)
    level = 0
    while frontier:
        level += 1
        reached = []
        for bucket in frontier:
            for key in image.get(bucket, []):
                primary, alternate = crowd_hashes(key)
                other = alternate if bucket == primary else primary
                if other not in distance:
                    distance[other] = level
                    reached.append(other)
        if any(len(image[b]) < SLOTS[CROWD[1]] for b in reached):
            return level, distance
        frontier = reached
    return None, distance


def crowd_key(writer, group, key, value, place=None):
    primary, alternate = crowd_hashes(key)
    _, _, tag, _, _, _ = hash_key(CROWD[1], CROWD[2], CROWD[3], CROWD[4], key)
    word = int.from_bytes(key, "little")
    writer.lines.append(
        f"key {group} {CROWD[0]} {len(key)} {word:016x} {value:016x} "
        f"{primary:08x} {alternate:08x} {tag:04x}"
    )
    if place is not None:
        writer.lines.append(f"place {CROWD[0]} {place[0]:08x} {place[1]}")


def check(number, image, start, kicks, label):
    nearest, distance = shortest(number, image, start)
    print(f"  {label}: shortest path {nearest} kicks, {len(distance) - 2} buckets reached")
    if nearest != kicks:
        raise SystemExit(f"{label}: drawn for {kicks} kicks, search finds {nearest}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument(
        "-o",
        "--output",
        default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "path_cases.txt"),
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

    print("indexing keys by bucket pair")
    index = {n: KeyIndex(rng, n, INDEX_KEYS) for n in (0, 1, 2, 5)}

    # Chains of 1 to 8 kicks with dead ends, one image each
    print("drawing chain images")
    for kicks in range(1, 9):
        shape = chain_shape(kicks, 4, True)
        last = f"C{kicks}"
        before = f"C{kicks - 1}" if kicks > 1 else "P"
        image, start, _ = draw_image(
            rng, writer, index[0], 0, shape, f"new{kicks}", f"chain{kicks}",
            extra=[(before, last)] * 4)
        check(0, image, start, kicks, f"inline chain of {kicks}")

    # A narrow chain on a pointer table
    image, start, _ = draw_image(
        rng, writer, index[5], 5, chain_shape(4, 8, False), "pnew4", "pchain4",
        extra=[("C3", "C4")] * 2)
    check(5, image, start, 4, "pointer chain of 4")

    print("drawing the search graph")
    image, start, _ = draw_image(rng, writer, index[1], 1, graph_shape(), "graphnew", "graph")
    check(1, image, start, 3, "graph")

    print("drawing the shared image")
    shared_image(rng, writer, index[2], 2, 8)

    print("drawing the stress images")
    for number in (3, 4):
        placed, total = stress_image(rng, writer, number)
        print(f"  table {number}: {placed} keys placed, {total} keys in all")

    print("drawing the victim image")
    image, start, _ = draw_image(
        rng, writer, index[0], 0, victim_shape(), "victimnew", "victim",
        extra=[("C1", "C2")] * 4 + [("C1", "P")] * 4)
    check(0, image, start, 2, "victim image")

    print("drawing the crowded read-index image")
    wide, narrow = crowd_image(rng, writer)
    print(f"  wide key: room at {wide[0]} kicks, {wide[1]} buckets of the set reached")
    print(f"  narrow key: room at {narrow[0]} kicks, {narrow[1]} buckets of the set reached")
    writer.lines.append(
        "layout crowd {} {} {} {:08x} {:08x} {:012x} {:012x}".format(
            CROWD[0], 0 if CROWD[1] == "inline" else 1, *CROWD[2:]))

    header = [
        "# Schooner-CHE path search test tables and keys",
        "# Generated by gen_path_cases.py; do not edit by hand.",
        "# table number mode log2 seed1 seed2 base stash",
        "# key group table len key value primary alternate tag",
        "# place table bucket slot (slot of the key on the line above)",
        "# layout group number mode log2 seed1 seed2 base stash (a table laid out",
        "#   again for the keys of one group)",
    ]
    with open(args.output, "w", encoding="ascii") as out:
        out.write("\n".join(header + writer.lines) + "\n")
    print(f"wrote {args.output}: {sum(1 for l in writer.lines if l.startswith('key'))} keys")


if __name__ == "__main__":
    main()
