#!/usr/bin/env python3
# Lookup key stream generator

import argparse
import os
import sys
import time

import numpy as np

from routes import (ADDRESS_BITS, FAMILY_NAME, VRF_COUNT, Reference, read_routes, rng_from_name,
                    say, split_hex)

HIT_SHARE = 0.70
DEFAULT_SHARE = 0.15
IPV4_SHARE = 0.6
VRF_SPREAD = 0.5
EDGE_SHARE = 0.1
RETRIES = 8
PROTOCOLS = [6, 17, 1, 47, 50, 58]

KEY_HEADER = "# 400-bit lookup key, 100 hex digits\n"
EXPECT_HEADER = "# status length ecmp target default\n"


class KeySource:
    def __init__(self, table, rng):
        self.rng = rng
        self.reference = Reference(table)
        self.family = {}
        for family in (0, 1):
            routes = table[family]
            routed = routes["length"] > 0
            vrf = routes["vrf"][routed]
            length = routes["length"][routed]
            prefixes = [int(text, 16) for text in split_hex(routes["prefix"][routed])]
            by_length = {int(value): np.nonzero(length == value)[0] for value in np.unique(length)}
            order = np.argsort(vrf, kind="stable")
            vrfs, first, count = np.unique(vrf[order], return_index=True, return_counts=True)
            defaults = sorted(v for (f, v) in self.reference.defaults if f == family)
            self.family[family] = {
                "vrf": vrf, "length": length, "prefix": prefixes, "by_length": by_length,
                "order": order, "vrfs": vrfs, "first": first, "count": count,
                "defaults": defaults,
                "no_default": sorted(set(range(VRF_COUNT)) - set(defaults)),
            }

    def pick(self, choices):
        return choices[int(self.rng.integers(0, len(choices)))]

    def random_address(self, family):
        return int.from_bytes(self.rng.bytes(16), "big") >> (128 - ADDRESS_BITS[family])

    def hit(self, family):
        routes = self.family[family]
        if self.rng.random() < VRF_SPREAD:
            slot = int(self.rng.integers(0, routes["vrfs"].size))
            index = routes["order"][routes["first"][slot] + int(self.rng.integers(0, routes["count"][slot]))]
        else:
            index = self.pick(routes["by_length"][self.pick(list(routes["by_length"]))])
        bits = ADDRESS_BITS[family]
        length = int(routes["length"][index])
        host_bits = bits - length
        host = self.random_address(family) & ((1 << host_bits) - 1)
        edge = self.rng.random()
        if edge < EDGE_SHARE:
            host = 0
        elif edge < 2 * EDGE_SHARE:
            host = (1 << host_bits) - 1
        return int(routes["vrf"][index]), routes["prefix"][index] | host

    def uncovered(self, family, vrfs):
        for _ in range(RETRIES):
            vrf = self.pick(vrfs)
            address = self.random_address(family)
            if self.reference.longest(family, vrf, address)[0] == 0:
                break
        return vrf, address

    def key(self):
        family = 0 if self.rng.random() < IPV4_SHARE else 1
        if not self.family[family]["prefix"]:
            family ^= 1
        choice = self.rng.random()
        if choice < HIT_SHARE and self.family[family]["prefix"]:
            vrf, address = self.hit(family)
        elif choice < HIT_SHARE + DEFAULT_SHARE and self.family[family]["defaults"]:
            vrf, address = self.uncovered(family, self.family[family]["defaults"])
        else:
            vrf, address = self.uncovered(family, self.family[family]["no_default"])

        rng = self.rng
        source = self.random_address(family)
        fields = [
            (address, 0), (source, 128), (vrf, 256), (family, 266),
            (int(rng.integers(0, 65536)), 267), (int(rng.integers(0, 65536)), 283),
            (self.pick(PROTOCOLS), 299), (int(rng.integers(0, 64)), 307),
            (int(rng.integers(0, 8)), 313), (int(rng.integers(64, 9001)), 316),
        ]
        value = 0
        for field, shift in fields:
            value |= field << shift
        return value, self.reference.lookup(family, vrf, address), family


def main():
    parser = argparse.ArgumentParser(description="Generate lookup keys for a route list.")
    parser.add_argument("--routes", required=True, help="route list file")
    parser.add_argument("--seed", required=True, help="seed name, for example keys_a")
    parser.add_argument("--count", type=int, default=200000, help="number of keys")
    parser.add_argument("--out", required=True, help="key file to write")
    parser.add_argument("--expect", help="write the expected route result of each key to this file")
    args = parser.parse_args()

    started = time.time()
    say(f"reading {args.routes}")
    try:
        table = read_routes(args.routes)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    source = KeySource(table, rng_from_name(args.seed))

    key_lines = [f"# keys {args.seed} over {os.path.basename(args.routes)}\n", KEY_HEADER]
    expect_lines = [f"# expected results of keys {args.seed}\n", EXPECT_HEADER]
    tally = {}
    vrfs = set()
    for number in range(args.count):
        value, result, family = source.key()
        key_lines.append(f"{value:0100x}\n")
        expect_lines.append(" ".join(str(field) for field in result) + "\n")
        status, length, _, _, default = result
        kind = "miss" if status == 0 else "default" if default else f"/{length}"
        tally[(family, kind)] = tally.get((family, kind), 0) + 1
        vrfs.add((family, value >> 256 & 0x3FF))
        if (number + 1) % 50000 == 0:
            say(f"  {number + 1} keys")

    with open(args.out, "w") as out:
        out.writelines(key_lines)
    say(f"wrote {args.out}")
    if args.expect:
        with open(args.expect, "w") as out:
            out.writelines(expect_lines)
        say(f"wrote {args.expect}")

    for family in (0, 1):
        kinds = {kind: count for (f, kind), count in tally.items() if f == family}
        lengths = sorted(int(kind[1:]) for kind in kinds if kind.startswith("/"))
        hits = sum(count for kind, count in kinds.items() if kind.startswith("/"))
        say(f"{FAMILY_NAME[family]}: {hits} route hits at {len(lengths)} lengths "
            f"(/{lengths[0] if lengths else '-'} to /{lengths[-1] if lengths else '-'}), "
            f"{kinds.get('default', 0)} default hits, {kinds.get('miss', 0)} misses, "
            f"{sum(1 for f, _ in vrfs if f == family)} VRFs")
    say(f"done in {time.time() - started:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
