#!/usr/bin/env python3
# Route lists and reference lookup

import argparse
import hashlib
import sys

import numpy as np

ADDRESS_BITS = {0: 32, 1: 128}
ADDRESS_BYTES = {0: 4, 1: 16}
FAMILY_NAME = {0: "IPv4", 1: "IPv6"}
VRF_COUNT = 1024
NEXT_HOP_COUNT = 65536
GROUP_COUNT = 4096

ROUTE_HEADER = "# vrf family prefix length ecmp target\n"


def seed_from_name(name):
    digest = hashlib.sha256(name.encode()).digest()
    return int.from_bytes(digest[:8], "little")


def rng_from_name(name):
    return np.random.default_rng(seed_from_name(name))


def say(text):
    print(text, flush=True)


def empty_family(family):
    return {
        "vrf": np.zeros(0, np.int64),
        "length": np.zeros(0, np.int64),
        "prefix": np.zeros((0, ADDRESS_BYTES[family]), np.uint8),
        "ecmp": np.zeros(0, np.int64),
        "target": np.zeros(0, np.int64),
    }


def mask_prefixes(prefix, length):
    width = prefix.shape[1]
    bit = np.arange(width)[None, :] * 8
    keep = np.clip(length[:, None] - bit, 0, 8)
    byte_mask = (0xFF00 >> keep).astype(np.uint8)
    return prefix & byte_mask


def sort_family(routes):
    prefix = routes["prefix"]
    keys = [routes["length"]]
    keys += [prefix[:, i] for i in range(prefix.shape[1] - 1, -1, -1)]
    keys.append(routes["vrf"])
    order = np.lexsort(keys)
    return {name: column[order] for name, column in routes.items()}


def write_routes(path, table, comment=""):
    with open(path, "w") as out:
        if comment:
            out.write(f"# {comment}\n")
        out.write(ROUTE_HEADER)
        for family in (0, 1):
            routes = sort_family(table[family])
            digits = 2 * ADDRESS_BYTES[family]
            text = routes["prefix"].tobytes().hex()
            lines = [
                f"{v} {family} {text[i * digits:(i + 1) * digits]} {p} {e} {t}\n"
                for i, (v, p, e, t) in enumerate(zip(
                    routes["vrf"].tolist(), routes["length"].tolist(),
                    routes["ecmp"].tolist(), routes["target"].tolist()))
            ]
            out.writelines(lines)


def read_routes(path):
    rows = {0: [], 1: []}
    with open(path) as source:
        for line in source:
            if not line.strip() or line[0] == "#":
                continue
            fields = line.split()
            if len(fields) != 6:
                raise ValueError(f"{path}: bad route line: {line.strip()}")
            rows[int(fields[1])].append(fields)

    table = {}
    for family in (0, 1):
        if not rows[family]:
            table[family] = empty_family(family)
            continue
        vrf, _, prefix, length, ecmp, target = zip(*rows[family])
        digits = 2 * ADDRESS_BYTES[family]
        bad = [p for p in prefix if len(p) != digits]
        if bad:
            raise ValueError(f"{path}: prefix {bad[0]} is not {digits} hex digits")
        raw = np.frombuffer(bytes.fromhex("".join(prefix)), np.uint8)
        table[family] = {
            "vrf": np.array(vrf, np.int64),
            "length": np.array(length, np.int64),
            "prefix": raw.reshape(-1, ADDRESS_BYTES[family]).copy(),
            "ecmp": np.array(ecmp, np.int64),
            "target": np.array(target, np.int64),
        }
    check_table(table, path)
    return table


def check_table(table, name):
    for family, routes in table.items():
        length = routes["length"]
        if length.size == 0:
            continue
        if length.min() < 0 or length.max() > ADDRESS_BITS[family]:
            raise ValueError(f"{name}: {FAMILY_NAME[family]} length out of range")
        if routes["vrf"].min() < 0 or routes["vrf"].max() >= VRF_COUNT:
            raise ValueError(f"{name}: VRF out of range")
        limit = np.where(routes["ecmp"] == 1, GROUP_COUNT, NEXT_HOP_COUNT)
        if np.any(routes["target"] >= limit) or np.any(routes["target"] < 0):
            raise ValueError(f"{name}: target out of range")
        if np.any(mask_prefixes(routes["prefix"], length) != routes["prefix"]):
            raise ValueError(f"{name}: prefix bits set beyond the length")
        key = np.concatenate([routes["vrf"][:, None], length[:, None],
                              routes["prefix"].astype(np.int64)], axis=1)
        if np.unique(key, axis=0).shape[0] != key.shape[0]:
            raise ValueError(f"{name}: {FAMILY_NAME[family]} route listed twice")


def split_hex(prefix):
    digits = 2 * prefix.shape[1]
    text = prefix.tobytes().hex()
    return [text[i:i + digits] for i in range(0, len(text), digits)]


def route_key(family, vrf, length, prefix):
    return (((prefix << 8) | length) << 11) | (family << 10) | vrf


class Reference:
    """Plain longest-prefix match over a route list."""

    def __init__(self, table):
        self.routes = {}
        self.defaults = {}
        self.lengths = {}
        for family in (0, 1):
            routes = table[family]
            prefixes = [int(h, 16) for h in split_hex(routes["prefix"])]
            for vrf, length, prefix, ecmp, target in zip(
                    routes["vrf"].tolist(), routes["length"].tolist(), prefixes,
                    routes["ecmp"].tolist(), routes["target"].tolist()):
                self.add(family, vrf, length, prefix, ecmp, target)

    def add(self, family, vrf, length, prefix, ecmp, target):
        if length == 0:
            self.defaults[(family, vrf)] = (ecmp, target)
            return
        key = route_key(family, vrf, length, prefix)
        if key not in self.routes:
            self.lengths.setdefault((family, vrf), {})
            counts = self.lengths[(family, vrf)]
            counts[length] = counts.get(length, 0) + 1
        self.routes[key] = (ecmp, target)

    def delete(self, family, vrf, length, prefix):
        if length == 0:
            return self.defaults.pop((family, vrf), None) is not None
        key = route_key(family, vrf, length, prefix)
        if self.routes.pop(key, None) is None:
            return False
        counts = self.lengths[(family, vrf)]
        counts[length] -= 1
        if counts[length] == 0:
            del counts[length]
        return True

    def target(self, family, vrf, length, prefix):
        return self.routes.get(route_key(family, vrf, length, prefix))

    def longest(self, family, vrf, address, below=None):
        """Return (length, ecmp, target) of the longest match, length 0 if none."""
        bits = ADDRESS_BITS[family]
        counts = self.lengths.get((family, vrf), {})
        for length in sorted(counts, reverse=True):
            if below is not None and length >= below:
                continue
            prefix = (address >> (bits - length)) << (bits - length)
            found = self.routes.get(route_key(family, vrf, length, prefix))
            if found is not None:
                return (length, found[0], found[1])
        return (0, 0, 0)

    def lookup(self, family, vrf, address):
        """Return (status, length, ecmp, target, default) as the result port shows it."""
        length, ecmp, target = self.longest(family, vrf, address)
        if length > 0:
            return (1, length, ecmp, target, 0)
        default = self.defaults.get((family, vrf))
        if default is not None:
            return (1, 0, default[0], default[1], 1)
        return (0, 0, 0, 0, 0)


def specific_share(table, reference, family):
    routes = table[family]
    prefixes = [int(text, 16) for text in split_hex(routes["prefix"])]
    covered = 0
    count = 0
    for vrf, length, prefix in zip(routes["vrf"].tolist(), routes["length"].tolist(), prefixes):
        if length > 0:
            count += 1
            covered += reference.longest(family, vrf, prefix, below=length)[0] > 0
    return covered / max(count, 1)


def describe(table, specifics=False):
    reference = Reference(table) if specifics else None
    for family in (0, 1):
        routes = table[family]
        length = routes["length"]
        defaults = int(np.sum(length == 0))
        count = length.size - defaults
        say(f"{FAMILY_NAME[family]}: {count} routes, {defaults} VRF defaults")
        if count == 0:
            continue
        routed = length[length > 0]
        say(f"  mean length {routed.mean():.2f}, ECMP targets "
            f"{100.0 * routes['ecmp'][length > 0].mean():.1f}%")
        histogram = np.bincount(routed, minlength=ADDRESS_BITS[family] + 1)
        for value in np.nonzero(histogram)[0]:
            say(f"  /{value:<3d} {histogram[value]:8d}  "
                f"{100.0 * histogram[value] / count:6.2f}%")
        per_vrf = np.sort(np.bincount(routes["vrf"][length > 0],
                                      minlength=VRF_COUNT))[::-1]
        say(f"  VRFs with routes {int(np.sum(per_vrf > 0))}, largest "
            f"{per_vrf[:4].tolist()}, top 8 hold "
            f"{100.0 * per_vrf[:8].sum() / count:.1f}%")
        if reference is not None:
            say(f"  more-specifics of another route {100.0 * specific_share(table, reference, family):.1f}%")


def main():
    parser = argparse.ArgumentParser(description="Print the statistics of a route list.")
    parser.add_argument("routes", help="route list file")
    args = parser.parse_args()
    try:
        table = read_routes(args.routes)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    describe(table, specifics=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
