#!/usr/bin/env python3
# Card memory placement check

"""Check every key of the test tables in a card memory dump against the model.

Each key must sit exactly once, with its tag, in one of its two buckets or in
the stash, and hold the value or record pointer of the final model. A key
that the testbench knows to be in the stash must be in its stash entry, and a
pointer table's four unused stash lines must stay zero. A table
marked unrepaired (dumped after a reset, before it was enabled again) may also
hold an identical second copy in the key's own bucket pair.
"""

import argparse
import os
import sys

sys.path.insert(
    0,
    os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases"),
)
from gen_hash_vectors import hash_key  # noqa: E402

STASH_LINES = {0: 8, 1: 4}
STASH_SPACE = 8
SLOTS = {0: 4, 1: 8}


def read_dump(path):
    lines = {}
    with open(path, encoding="ascii") as dump:
        for text in dump:
            fields = text.split()
            if len(fields) != 2:
                continue
            lines[int(fields[0], 16)] = int(fields[1], 16).to_bytes(64, "little")
    return lines


def read_setup(path):
    tables = {}
    with open(path, encoding="ascii") as setup:
        for text in setup:
            fields = text.split()
            if not fields or fields[0] != "table":
                continue
            tables[int(fields[1])] = {
                "mode": int(fields[2]),
                "log2": int(fields[3]),
                "seed1": int(fields[4], 16),
                "seed2": int(fields[5], 16),
                "base": int(fields[6], 16),
                "stash": int(fields[7], 16),
                "repaired": fields[8] == "1" if len(fields) > 8 else True,
            }
    return tables


def key_bytes(length, word):
    return int(word, 16).to_bytes(64, "little")[:length]


def read_model(path):
    """Return {(table, key): (kind, set of allowed values)}."""
    model = {}
    with open(path, encoding="ascii") as source:
        for text in source:
            fields = text.split()
            if len(fields) < 5 or fields[0] not in ("present", "maybe"):
                continue
            entry = (int(fields[1]), key_bytes(int(fields[2]), fields[3]))
            values = {int(v, 16) for v in fields[4:]}
            model[entry] = (fields[0], values)
    return model


def read_stash(path):
    """Return {table: [(entry, key)]} of the stash entries the testbench expects."""
    stash = {}
    with open(path, encoding="ascii") as source:
        for text in source:
            fields = text.split()
            if len(fields) != 5 or fields[0] != "stash":
                continue
            entry = int(fields[2])
            stash.setdefault(int(fields[1]), []).append(
                (entry, key_bytes(int(fields[3]), fields[4])))
    return stash


def slots_of(table, memory, number):
    """Yield (where, bucket, slot, key, value, stored tag) of every full slot."""
    mode = table["mode"]
    base_line = table["base"] >> 6
    stash_line = table["stash"] >> 6
    places = [("bucket", b, base_line + b) for b in range(1 << table["log2"])]
    places += [("stash", s, stash_line + s) for s in range(STASH_LINES[mode])]
    for where, index, line in places:
        data = memory.get(line, bytes(64))
        for slot in range(SLOTS[mode]):
            if mode == 0:
                raw = data[16 * slot:16 * slot + 16]
                key = raw[:8]
                if key == bytes(8):
                    if raw != bytes(16):
                        yield where, index, slot, None, raw.hex(), None
                    continue
                yield where, index, slot, key, int.from_bytes(raw[8:], "little"), None
            else:
                word = int.from_bytes(data[8 * slot:8 * slot + 8], "little")
                pointer = word & ((1 << 48) - 1)
                if pointer == 0:
                    continue
                length = (word & 0x3F) + 1
                record = memory.get(pointer >> 6, bytes(64))
                yield where, index, slot, record[:length], pointer, word >> 48


def check_table(number, table, memory, model, stash=()):
    failures = []
    mode_name = "inline" if table["mode"] == 0 else "pointer"
    found = {}

    # Collect and place every full slot
    for where, index, slot, key, value, stored_tag in slots_of(table, memory, number):
        if key is None:
            failures.append(f"{where} {index:x} slot {slot}: key zero with value {value}")
            continue
        _, _, tag, primary, alternate, _ = hash_key(
            mode_name, table["log2"], table["seed1"], table["seed2"], key)
        if where == "bucket" and index not in (primary, alternate):
            failures.append(
                f"key {key.hex()} in bucket {index:x}, its buckets are "
                f"{primary:x} and {alternate:x}")
        if stored_tag is not None and stored_tag != tag:
            failures.append(f"key {key.hex()} stored with tag {stored_tag:04x}, expected {tag:04x}")
        found.setdefault(key, []).append((where, index, slot, value))

    # Stash entries the testbench knows, and the unused lines of a pointer stash
    for entry, key in stash:
        line, slot = divmod(entry, SLOTS[table["mode"]])
        if not any(where == "stash" and index == line and place == slot
                   for where, index, place, _ in found.get(key, [])):
            failures.append(f"key {key.hex()} not in stash entry {entry}")
    for line in range(STASH_LINES[table["mode"]], STASH_SPACE):
        if memory.get((table["stash"] >> 6) + line, bytes(64)) != bytes(64):
            failures.append(f"unused stash line {line} written")

    # Compare with the model
    for (model_table, key), (kind, values) in model.items():
        if model_table != number:
            continue
        copies = found.pop(key, [])
        if not copies:
            if kind == "present":
                failures.append(f"key {key.hex()} missing")
            continue
        for where, index, slot, value in copies:
            if value not in values:
                allowed = ", ".join(f"{v:x}" for v in sorted(values))
                failures.append(
                    f"key {key.hex()} at {where} {index:x} slot {slot} holds {value:x}, "
                    f"expected {allowed}")
        if len(copies) == 2 and not table["repaired"]:
            first, second = copies
            if first[0] != "bucket" or second[0] != "bucket" or first[3] != second[3]:
                failures.append(f"key {key.hex()} has two different copies {copies}")
        elif len(copies) > 1:
            failures.append(f"key {key.hex()} held {len(copies)} times: {copies}")

    # Keys that no command placed
    for key, copies in found.items():
        failures.append(f"key {key.hex()} not in the model, found at {copies}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="card memory dump")
    parser.add_argument("setup", help="table setup written by the testbench")
    parser.add_argument("model", help="final model written by the testbench")
    args = parser.parse_args()

    print(f"reading {args.dump}")
    memory = read_dump(args.dump)
    tables = read_setup(args.setup)
    model = read_model(args.model)
    stash = read_stash(args.model)
    print(f"  {len(memory)} lines, {len(tables)} tables, {len(model)} model keys")

    passed = 0
    failed = 0
    for number in sorted(tables):
        failures = check_table(number, tables[number], memory, model, stash.get(number, ()))
        keys = sum(1 for t, _ in model if t == number)
        if failures:
            failed += 1
            print(f"table {number}: FAIL, {len(failures)} problems")
            for text in failures[:20]:
                print(f"  {text}")
        else:
            passed += 1
            print(f"table {number}: ok, {keys} model keys")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
