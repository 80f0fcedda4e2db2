#!/usr/bin/env python3
# Route churn trace generator
#
# Each line of the trace is one route command, in hexadecimal and decimal
# fields that $fscanf reads with "%h %d %d %h %d %d %d %d %d":
#
#   opcode vrf family prefix length ecmp target cover_length no_change
#
# Opcode 01 is a route add, and ecmp and target give the new target.
# Opcode 02 is a route delete, and ecmp, target and cover_length give the
# longest installed route that covers the deleted one. Both are 0 when only
# the VRF default or nothing covers it. no_change is 1 for a delete whose
# route is hidden under longer routes, so that the completion reports no
# change, and 0 otherwise. The prefix has 8 hex digits for IPv4 and 32 for
# IPv6.

import argparse
import bisect
import os
import sys
import time

import numpy as np

from routes import (ADDRESS_BITS, ADDRESS_BYTES, Reference, read_routes, rng_from_name, say,
                    split_hex, write_routes)

CHURN_LENGTHS = {0: (16, 24), 1: (32, 48)}
BLOCK_LENGTH = {0: 16, 1: 32}
SLOT_LENGTH = {0: 24, 1: 48}
NEW_SHARE = 0.4
REPLACE_SHARE = 0.2
NEIGHBOUR_TARGET = 0.7
NEIGHBOUR_SPREAD = 8

HEADER = "# opcode vrf family prefix length ecmp target cover_length no_change\n"


class Churn:
    def __init__(self, table, rng):
        self.rng = rng
        self.reference = Reference(table)
        self.starts = {}
        self.candidates = []
        self.position = {}
        self.targets = {}
        for family in (0, 1):
            routes = table[family]
            prefixes = [int(text, 16) for text in split_hex(routes["prefix"])]
            low, high = CHURN_LENGTHS[family]
            for vrf, length, prefix, ecmp, target in zip(
                    routes["vrf"].tolist(), routes["length"].tolist(), prefixes,
                    routes["ecmp"].tolist(), routes["target"].tolist()):
                self.targets.setdefault((family, vrf), set()).add((ecmp, target))
                if length == 0:
                    continue
                self.starts.setdefault((family, vrf), []).append((prefix, length))
                if low <= length <= high:
                    self.track((family, vrf, length, prefix))
        for entries in self.starts.values():
            entries.sort()
        self.targets = {key: sorted(value) for key, value in self.targets.items()}

    def track(self, route):
        self.position[route] = len(self.candidates)
        self.candidates.append(route)

    def untrack(self, route):
        index = self.position.pop(route)
        last = self.candidates.pop()
        if index < len(self.candidates):
            self.candidates[index] = last
            self.position[last] = index

    def hidden(self, family, vrf, length, prefix):
        # Sum the top-level longer routes inside the range to see if they fill it
        size = 1 << (ADDRESS_BITS[family] - length)
        entries = self.starts[(family, vrf)]
        first = bisect.bisect_left(entries, (prefix, length + 1))
        last = bisect.bisect_left(entries, (prefix + size, 0))
        covered = 0
        end = prefix
        for start, inner in entries[first:last]:
            if start >= end:
                span = 1 << (ADDRESS_BITS[family] - inner)
                covered += span
                end = start + span
        return covered == size

    def pick_target(self, family, vrf, avoid=None):
        choices = self.targets[(family, vrf)]
        if avoid is not None and len(choices) > 1:
            choices = [choice for choice in choices if choice != avoid]
        return choices[int(self.rng.integers(0, len(choices)))]

    def new_prefix(self, anchor):
        family, vrf, length, prefix = anchor
        bits = ADDRESS_BITS[family]
        low, high = CHURN_LENGTHS[family]
        if self.rng.random() >= 0.5:
            length = int(self.rng.integers(low, high + 1))
        slot_shift = bits - SLOT_LENGTH[family]
        block_shift = bits - BLOCK_LENGTH[family]
        slot_count = 1 << (SLOT_LENGTH[family] - BLOCK_LENGTH[family])
        block = prefix >> block_shift
        slot = ((prefix >> slot_shift) + int(self.rng.integers(-NEIGHBOUR_SPREAD, NEIGHBOUR_SPREAD + 1))) % slot_count
        address = (block << block_shift) | (slot << slot_shift)
        return length, (address >> (bits - length)) << (bits - length)

    def add(self, family, vrf, length, prefix, ecmp, target):
        key = (family, vrf, length, prefix)
        if self.reference.target(family, vrf, length, prefix) is None:
            bisect.insort(self.starts[(family, vrf)], (prefix, length))
            self.track(key)
        self.reference.add(family, vrf, length, prefix, ecmp, target)

    def delete(self, route):
        family, vrf, length, prefix = route
        cover_length, ecmp, target = self.reference.longest(family, vrf, prefix, below=length)
        no_change = self.hidden(family, vrf, length, prefix)
        self.reference.delete(family, vrf, length, prefix)
        entries = self.starts[(family, vrf)]
        del entries[bisect.bisect_left(entries, (prefix, length))]
        self.untrack(route)
        return ecmp, target, cover_length, no_change

    def step(self):
        anchor = self.candidates[int(self.rng.integers(0, len(self.candidates)))]
        family, vrf, length, prefix = anchor
        choice = self.rng.random()
        if choice < NEW_SHARE:
            length, prefix = self.new_prefix(anchor)
            current = self.reference.target(family, vrf, length, prefix)
            if self.rng.random() < NEIGHBOUR_TARGET:
                ecmp, target = self.reference.target(*anchor)
            else:
                ecmp, target = self.pick_target(family, vrf)
            self.add(family, vrf, length, prefix, ecmp, target)
            kind = "add" if current is None else "replace"
            return kind, (1, family, vrf, prefix, length, ecmp, target, 0, 0)
        if choice < NEW_SHARE + REPLACE_SHARE:
            ecmp, target = self.pick_target(family, vrf, self.reference.target(family, vrf, length, prefix))
            self.add(family, vrf, length, prefix, ecmp, target)
            return "replace", (1, family, vrf, prefix, length, ecmp, target, 0, 0)
        ecmp, target, cover_length, no_change = self.delete(anchor)
        kind = "hidden delete" if no_change else "delete"
        return kind, (2, family, vrf, prefix, length, ecmp, target, cover_length, int(no_change))

    def table(self):
        rows = {0: [], 1: []}
        for key, (ecmp, target) in self.reference.routes.items():
            vrf = key & 0x3FF
            family = key >> 10 & 1
            length = key >> 11 & 0xFF
            rows[family].append((vrf, length, key >> 19, ecmp, target))
        for (family, vrf), (ecmp, target) in self.reference.defaults.items():
            rows[family].append((vrf, 0, 0, ecmp, target))
        table = {}
        for family in (0, 1):
            vrf, length, prefix, ecmp, target = (list(column) for column in zip(*rows[family]))
            width = ADDRESS_BYTES[family]
            raw = b"".join(value.to_bytes(width, "big") for value in prefix)
            table[family] = {
                "vrf": np.array(vrf, np.int64), "length": np.array(length, np.int64),
                "prefix": np.frombuffer(raw, np.uint8).reshape(-1, width).copy(),
                "ecmp": np.array(ecmp, np.int64), "target": np.array(target, np.int64),
            }
        return table


def format_command(fields):
    opcode, family, vrf, prefix, length, ecmp, target, cover_length, no_change = fields
    digits = 2 * ADDRESS_BYTES[family]
    return (f"{opcode:02x} {vrf} {family} {prefix:0{digits}x} {length} {ecmp} {target} "
            f"{cover_length} {no_change}\n")


def main():
    parser = argparse.ArgumentParser(description="Generate a route churn trace over a loaded table.")
    parser.add_argument("--routes", required=True, help="route list of the loaded table")
    parser.add_argument("--seed", required=True, help="seed name, for example churn_a")
    parser.add_argument("--count", type=int, default=10000, help="number of route commands")
    parser.add_argument("--out", required=True, help="command list file to write")
    parser.add_argument("--final", help="write the route list after the trace to this file")
    args = parser.parse_args()

    started = time.time()
    say(f"reading {args.routes}")
    try:
        table = read_routes(args.routes)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    churn = Churn(table, rng_from_name(args.seed))
    if not churn.candidates:
        print("error: the table has no route in the churn length range", file=sys.stderr)
        return 1
    say(f"loaded {len(churn.candidates)} routes in the churn range ({time.time() - started:.1f} s)")

    kinds = {}
    lines = [f"# churn {args.seed} over {os.path.basename(args.routes)}\n", HEADER]
    for number in range(args.count):
        kind, fields = churn.step()
        kinds[kind] = kinds.get(kind, 0) + 1
        lines.append(format_command(fields))
        if (number + 1) % 10000 == 0:
            say(f"  {number + 1} commands")
    with open(args.out, "w") as out:
        out.writelines(lines)
    say(f"wrote {args.out}: " + ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())))

    if args.final:
        write_routes(args.final, churn.table(), f"table after churn {args.seed}")
        say(f"wrote {args.final}")
    say(f"done in {time.time() - started:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
