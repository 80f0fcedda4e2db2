#!/usr/bin/env python3
# Table image self-check

import argparse
import os
import sys
import time

from encode import (CHILD, DENSE_HEAD_LSB, DENSE_ORDER_LSB, DENSE_TAIL_LSB, Image, LEVELS, NODE_FORMAT_BIT,
                    ORDER_BITS, RUN_BASE_BITS, SPARSE_LAST_LSB, SPARSE_RUNS, SPARSE_START_LSB, encode_table,
                    write_image)
from routes import ADDRESS_BITS, VRF_COUNT, Reference, read_routes, rng_from_name, say, split_hex

BUILD = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "build", "gen")
NODE_INDEX_MASK = (1 << 18) - 1
RUN_MASK = (1 << 26) - 1
BASE_MASK = (1 << RUN_BASE_BITS) - 1
BITMAP_MASK = (1 << 256) - 1


def is_sparse(word):
    return word >> NODE_FORMAT_BIT & 1


# Block sizes of a run array, worked out apart from the encoder
def head_words(runs):
    size = 1
    while size * 2 <= runs:
        size *= 2
    return size


def tail_words(runs):
    rest = runs - head_words(runs)
    size = 1
    while size < rest:
        size *= 2
    return size if rest else 0


def run_address(word, index):
    order = word >> DENSE_ORDER_LSB & ((1 << ORDER_BITS) - 1)
    if index < 1 << order:
        return (word >> DENSE_HEAD_LSB & BASE_MASK) + index
    return (word >> DENSE_TAIL_LSB & BASE_MASK) + index - (1 << order)


def dense_blocks(level, word):
    # Head and tail blocks of a dense node word, as (level, base, words)
    runs = bin(word & BITMAP_MASK).count("1")
    blocks = [(level, word >> DENSE_HEAD_LSB & BASE_MASK, head_words(runs))]
    if tail_words(runs):
        blocks.append((level, word >> DENSE_TAIL_LSB & BASE_MASK, tail_words(runs)))
    return blocks


class ImageFile:
    def __init__(self, path):
        self.roots = {}
        self.nodes = {}
        self.runs = {}
        self.next_hops = {}
        with open(path) as source:
            for number, line in enumerate(source, 1):
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                values = [int(field, 16) for field in fields[1:]]
                if fields[0] == "R":
                    self.roots[(values[0], values[1])] = (values[2], values[3])
                elif fields[0] == "N":
                    self.nodes[(values[0], values[1])] = values[2]
                elif fields[0] == "U":
                    self.runs[(values[0], values[1])] = values[2]
                elif fields[0] == "H":
                    self.next_hops[values[0]] = values[1]
                else:
                    raise ValueError(f"{path}:{number}: unknown record {fields[0]}")

    def node_faults(self):
        faults = []
        words = [(0, key, word) for key, (word, extension) in self.roots.items() if extension >> 18 & 1]
        words += [(level, index, word) for (level, index), word in self.nodes.items()]
        for level, index, word in words:
            if is_sparse(word):
                if word >> (SPARSE_LAST_LSB + 3) & ((1 << (NODE_FORMAT_BIT - SPARSE_LAST_LSB - 3)) - 1):
                    faults.append(f"level {level} node {index}: sparse bits {NODE_FORMAT_BIT - 1}:"
                                  f"{SPARSE_LAST_LSB + 3} set")
                last = word >> SPARSE_LAST_LSB & 7
                starts = [0] + [word >> (SPARSE_START_LSB + 8 * (slot - 1)) & 0xFF for slot in range(1, last + 1)]
                if starts != sorted(set(starts)):
                    faults.append(f"level {level} node {index}: sparse starts not increasing")
                continue
            bitmap = word & BITMAP_MASK
            runs = bin(bitmap).count("1")
            order = word >> DENSE_ORDER_LSB & ((1 << ORDER_BITS) - 1)
            if not bitmap & 1:
                faults.append(f"level {level} node {index}: bitmap bit 0 clear")
            if runs <= SPARSE_RUNS:
                faults.append(f"level {level} node {index}: dense node of {runs} runs")
                continue
            if 1 << order != head_words(runs):
                faults.append(f"level {level} node {index}: head order {order} for {runs} runs")
            if not tail_words(runs) and word >> DENSE_TAIL_LSB & BASE_MASK:
                faults.append(f"level {level} node {index}: tail base set without a tail block")
            for _, base, size in dense_blocks(level, word):
                if base % size:
                    faults.append(f"level {level} node {index}: run block {base:x} not aligned to {size}")
        return faults

    def select(self, level, word, key_byte):
        if is_sparse(word):
            last = word >> SPARSE_LAST_LSB & 7
            chosen = 0
            for slot in range(1, last + 1):
                if word >> (SPARSE_START_LSB + 8 * (slot - 1)) & 0xFF <= key_byte:
                    chosen = slot
            return word >> (26 * chosen) & RUN_MASK
        index = bin(word & BITMAP_MASK & ((2 << key_byte) - 1)).count("1") - 1
        return self.runs[(level, run_address(word, index))]

    def lookup(self, family, vrf, address):
        node_word, extension = self.roots.get((family, vrf), (0, 0))
        leaf = 0
        if extension >> 18 & 1:
            bits = ADDRESS_BITS[family]
            level = 0
            word = node_word
            while True:
                key_byte = address >> (bits - 8 * (level + 1)) & 0xFF
                run = self.select(level, word, key_byte)
                if not run & CHILD:
                    leaf = run
                    break
                if level == LEVELS[family] - 1:
                    break
                level += 1
                word = self.nodes[(level, run & NODE_INDEX_MASK)]

        length = leaf >> 17 & 0xFF
        if length:
            return (1, length, leaf >> 16 & 1, leaf & 0xFFFF, 0)
        if extension >> 17 & 1:
            return (1, 0, extension >> 16 & 1, extension & 0xFFFF, 1)
        return (0, 0, 0, 0, 0)


def alloc_faults(image, alloc_path):
    # Compare an allocation file with the dense nodes and node records of the image
    counts = {}
    blocks = set()
    with open(alloc_path) as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "C":
                counts[int(fields[1])] = int(fields[2])
            elif fields[0] == "B":
                blocks.add(tuple(int(field) for field in fields[1:4]))

    faults = []
    used = {}
    for level in range(1, LEVELS[1]):
        indexes = sorted(index for node_level, index in image.nodes if node_level == level)
        if indexes != list(range(counts.get(level, 0))):
            faults.append(f"level {level}: node records are not indexes 0 to {counts.get(level, 0) - 1}")
    words = [(0, word) for word, extension in image.roots.values() if extension >> 18 & 1]
    words += [(level, word) for (level, _), word in image.nodes.items()]
    dense = set()
    for level, word in words:
        if not is_sparse(word):
            dense.update(dense_blocks(level, word))
    if dense != blocks:
        faults.append(f"{len(blocks - dense)} run blocks without a dense node, "
                      f"{len(dense - blocks)} dense nodes without a run block")
    for level, base, size in sorted(blocks):
        if base % size or used.get(level, 0) > base:
            faults.append(f"level {level}: run block {base}+{size} overlaps or is not aligned")
        used[level] = base + size
    return faults


def expectations(routes_path):
    # Read "# expect nodes <level> <count>" and "# expect dense <level> <count>"
    found = []
    with open(routes_path) as source:
        for line in source:
            fields = line.split()
            if len(fields) == 5 and fields[:2] == ["#", "expect"]:
                found.append((fields[2], int(fields[3]), int(fields[4])))
    return found


def structure_faults(image, expected):
    faults = []
    for kind, level, count in expected:
        if level == 0:
            words = [word for word, extension in image.roots.values() if extension >> 18 & 1]
        else:
            words = [word for (node_level, _), word in image.nodes.items() if node_level == level]
        if kind == "dense":
            words = [word for word in words if not is_sparse(word)]
        if len(words) != count:
            faults.append(f"level {level}: {len(words)} {kind} nodes, expected {count}")
    return faults


def sample_keys(rng, table, count):
    routed = []
    for family in (0, 1):
        routes = table[family]
        prefixes = [int(text, 16) for text in split_hex(routes["prefix"])]
        routed += [(family, vrf, length, prefix) for vrf, length, prefix in
                   zip(routes["vrf"].tolist(), routes["length"].tolist(), prefixes)]

    keys = []
    for _ in range(count):
        family = int(rng.integers(0, 2))
        bits = ADDRESS_BITS[family]
        address = int.from_bytes(rng.bytes(16), "big") >> (128 - bits)
        choice = rng.random()
        if routed and choice < 0.6:
            family, vrf, length, prefix = routed[int(rng.integers(0, len(routed)))]
            bits = ADDRESS_BITS[family]
            host = int.from_bytes(rng.bytes(16), "big") >> (128 - bits + length) if length < bits else 0
            edge = rng.random()
            if edge < 0.1:
                host = 0
            elif edge < 0.2 and length < bits:
                host = (1 << (bits - length)) - 1
            address = prefix | host
        elif routed and choice < 0.8:
            vrf = routed[int(rng.integers(0, len(routed)))][1]
        else:
            vrf = int(rng.integers(0, VRF_COUNT))
        keys.append((family, vrf, address))
    return keys


def check(routes_path, image_path, count, seed, alloc_path=None):
    started = time.time()
    table = read_routes(routes_path)
    if image_path is None:
        image_path = os.path.normpath(os.path.join(BUILD, os.path.splitext(os.path.basename(routes_path))[0] + ".image"))
        os.makedirs(BUILD, exist_ok=True)
        image = Image()
        encode_table(table, image, started)
        write_image(image_path, table, image, routes_path, "next_hop_data_a")
        say(f"wrote {image_path}")

    image = ImageFile(image_path)
    reference = Reference(table)
    failed = 0
    faults = image.node_faults() + structure_faults(image, expectations(routes_path))
    if alloc_path:
        faults += alloc_faults(image, alloc_path)
    for fault in faults:
        failed += 1
        say(f"  FAIL {fault}")

    rng = rng_from_name(seed)
    keys = sample_keys(rng, table, count)
    passed = 0
    for family, vrf, address in keys:
        expected = reference.lookup(family, vrf, address)
        try:
            got = image.lookup(family, vrf, address)
        except KeyError as error:
            got = f"missing record {error}"
        if got == expected:
            passed += 1
            continue
        failed += 1
        if failed <= 10:
            say(f"  FAIL family {family} vrf {vrf} address {address:x}: image {got}, reference {expected}")

    direct = {target for family in (0, 1) for target, ecmp in
              zip(table[family]["target"].tolist(), table[family]["ecmp"].tolist()) if not ecmp}
    missing = direct - set(image.next_hops)
    if missing:
        failed += 1
        say(f"  FAIL {len(missing)} next hops have no H record")
    say(f"{routes_path}: {passed} passed, {failed} failed ({time.time() - started:.1f} s)")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description="Compare lookups over a table image with the route list.")
    parser.add_argument("routes", nargs="+", help="route list files")
    parser.add_argument("--image", help="image of a single route list, encoded when left out")
    parser.add_argument("--alloc", help="allocation file of the image, compared with its dense nodes")
    parser.add_argument("--count", type=int, default=20000, help="lookups per table")
    parser.add_argument("--seed", default="image_check_a", help="seed name of the lookup keys")
    args = parser.parse_args()
    if args.image and len(args.routes) != 1:
        print("error: --image takes one route list", file=sys.stderr)
        return 1
    if args.alloc and not args.image:
        print("error: --alloc needs --image", file=sys.stderr)
        return 1

    total_passed = 0
    total_failed = 0
    for routes_path in args.routes:
        try:
            passed, failed = check(routes_path, args.image, args.count, args.seed, args.alloc)
        except (OSError, ValueError) as error:
            say(f"{routes_path}: FAIL {error}")
            passed, failed = 0, 1
        total_passed += passed
        total_failed += failed
    say(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed or not total_passed else 0


if __name__ == "__main__":
    sys.exit(main())
