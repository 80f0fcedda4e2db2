#!/usr/bin/env python3
# Trie encoding model

import argparse
import os
import sys
import time

import numpy as np

from routes import FAMILY_NAME, VRF_COUNT, read_routes, say, seed_from_name, sort_family

STRIDE = 8
ENTRIES = 256
LEVELS = {0: 4, 1: 16}
POOL_LEVELS = 16
RUN_WORD_BITS = 26
NODE_WORD_BITS = 278
ROOT_EXTENSION_BITS = 19
ROOT_ENTRIES = 2 * VRF_COUNT
SPARSE_RUNS = 8
CHILD = 1 << 25
NODE_INDEX_BITS = 18
RUN_BASE_BITS = 21

RUN_MEMORY_BITS = 56 * 2 ** 20
RUN_MEMORY_LIMIT = 0.85
HEADROOM = 1.25
MIN_NODE_DEPTH = 256
MIN_RUN_DEPTH = 1024
CHUNK_NODES = 16384


def parse_args():
    parser = argparse.ArgumentParser(description="Encode a route list as the stride-8 trie.")
    parser.add_argument("--routes", required=True, help="route list file")
    parser.add_argument("--image", help="write a table image to this file")
    parser.add_argument("--data-seed", default="next_hop_data_a",
                        help="seed name for the next-hop data of the image")
    parser.add_argument("--alloc", help="write the node counts and run blocks of the image to this file")
    return parser.parse_args()


def leaf_words(routes):
    return ((routes["length"] << 17) | (routes["ecmp"] << 16) | routes["target"]).astype(np.uint32)


def block_words(runs):
    return np.where(runs > SPARSE_RUNS, 1 << np.ceil(np.log2(np.maximum(runs, 1))).astype(np.int64), 0)


class Image:
    """Node words and run blocks for a table image."""

    def __init__(self):
        self.lines = []
        self.roots = {}
        self.pending = []
        self.blocks = []
        self.node_counts = [0] * POOL_LEVELS

    def place(self, level, name, word):
        if level == 0:
            self.roots[name] = word
        else:
            self.lines.append(f"N {level:x} {name:x} {word:070x}\n")

    def add_nodes(self, level, names, entries, starts, runs):
        for row, name in enumerate(names):
            where = np.flatnonzero(starts[row])
            values = entries[row, where].tolist()
            count = int(runs[row])
            if count > SPARSE_RUNS:
                bitmap = int.from_bytes(np.packbits(starts[row], bitorder="little").tobytes(), "little")
                self.pending.append((level, 1 << (count - 1).bit_length(), name, bitmap, values))
                continue
            word = 1 << 277 | (count - 1) << 264
            for slot, value in enumerate(values):
                word |= value << (26 * slot)
            for slot, start in enumerate(where.tolist()[1:], 1):
                word |= start << (208 + 8 * (slot - 1))
            self.place(level, name, word)

    def finish(self):
        # Place the largest blocks first, so that every block is aligned without gaps
        self.pending.sort(key=lambda node: (node[0], -node[1]))
        next_run = [0] * POOL_LEVELS
        for level, size, name, bitmap, values in self.pending:
            base = next_run[level]
            next_run[level] += size
            if next_run[level] > 1 << RUN_BASE_BITS:
                raise ValueError(f"level {level}: run pool address out of range")
            self.place(level, name, base << 256 | bitmap)
            self.blocks.append((level, base, size))
            self.lines += [f"U {level:x} {base + i:x} {value:07x}\n" for i, value in enumerate(values)]
        self.pending = []


def encode_family(family, routes, stats, index_base, image):
    keep = routes["length"] > 0
    routes = sort_family({name: column[keep] for name, column in routes.items()})
    if routes["length"].size == 0:
        return [0] * POOL_LEVELS

    length = routes["length"]
    prefix = routes["prefix"]
    word = leaf_words(routes)
    vrfs, node = np.unique(routes["vrf"], return_inverse=True)
    node_count = vrfs.size
    inherited = np.zeros(node_count, np.uint32)
    active = np.arange(length.size)
    counts = [0] * POOL_LEVELS

    for level in range(LEVELS[family]):
        counts[level] = node_count
        top = STRIDE * (level + 1)
        key_byte = prefix[active, level].astype(np.int64)
        here = length[active] <= top

        # Find the child nodes of the next level
        deeper = ~here
        child_key = node[deeper] * ENTRIES + key_byte[deeper]
        child_keys, child_node = np.unique(child_key, return_inverse=True)
        child_parent = child_keys >> 8
        child_entry = child_keys & 0xFF
        child_inherited = np.zeros(child_keys.size, np.uint32)
        child_base = index_base[level + 1] if level + 1 < POOL_LEVELS else 0
        child_word = (CHILD | (child_base + np.arange(child_keys.size))).astype(np.uint32)
        if child_keys.size and child_base + child_keys.size > 1 << NODE_INDEX_BITS:
            raise ValueError(f"level {level + 1}: node index out of range")

        # Group the routes that end here by length, shortest first
        ending = []
        active_length = length[active]
        for source_length in range(top - STRIDE + 1, top + 1):
            select = active_length == source_length
            ending.append((1 << (top - source_length), node[select], key_byte[select], word[active[select]]))

        level_runs = []
        for first in range(0, node_count, CHUNK_NODES):
            last = min(first + CHUNK_NODES, node_count)
            entries = np.repeat(inherited[first:last], ENTRIES).reshape(-1, ENTRIES)
            flat = entries.reshape(-1)

            # Paint leaves, longer prefixes over shorter ones
            for span, owner, start, value in ending:
                low, high = np.searchsorted(owner, [first, last])
                if low == high:
                    continue
                where = (owner[low:high] - first) * ENTRIES + start[low:high]
                if span > 1:
                    where = (where[:, None] + np.arange(span)).reshape(-1)
                flat[where] = np.repeat(value[low:high], span)

            # Push the covering leaf into each child, then point at it
            low, high = np.searchsorted(child_parent, [first, last])
            where = (child_parent[low:high] - first) * ENTRIES + child_entry[low:high]
            child_inherited[low:high] = flat[where]
            flat[where] = child_word[low:high]

            starts = np.ones(entries.shape, bool)
            starts[:, 1:] = entries[:, 1:] != entries[:, :-1]
            runs = starts.sum(axis=1)
            level_runs.append(runs)
            if image is not None:
                if level == 0:
                    names = [(family, vrf) for vrf in vrfs[first:last].tolist()]
                else:
                    names = (index_base[level] + np.arange(first, last)).tolist()
                image.add_nodes(level, names, entries, starts, runs)

        runs = np.concatenate(level_runs)
        blocks = block_words(runs)
        stats[level]["nodes"] += node_count
        stats[level]["dense"] += int(np.sum(runs > SPARSE_RUNS))
        stats[level]["sparse"] += int(np.sum(runs <= SPARSE_RUNS))
        stats[level]["runs"] += int(runs[runs > SPARSE_RUNS].sum())
        stats[level]["run_words"] += int(blocks.sum())
        stats[level]["max_runs"] = max(stats[level]["max_runs"], int(runs.max()))
        stats[level]["family_run_words"][family] += int(blocks.sum())

        active = active[deeper]
        node = child_node
        node_count = child_keys.size
        inherited = child_inherited
        if node_count == 0:
            break
    return counts


def power_of_two(count, minimum):
    wanted = max(minimum, int(np.ceil(count * HEADROOM)))
    return 1 << (wanted - 1).bit_length()


def report(stats):
    say("")
    say("level     nodes    dense   sparse   max runs  dense runs   run words   node words   NODE_DEPTH   RUN_DEPTH")
    total = {"nodes": 0, "dense": 0, "sparse": 0, "runs": 0, "run_words": 0}
    node_depth_sum = 0
    run_depth_sum = 0
    notes = []
    for level in range(POOL_LEVELS):
        entry = stats[level]
        node_depth = ROOT_ENTRIES if level == 0 else power_of_two(entry["nodes"], MIN_NODE_DEPTH)
        run_depth = power_of_two(entry["run_words"], MIN_RUN_DEPTH)
        node_words = ROOT_ENTRIES if level == 0 else entry["nodes"]
        if level > 0:
            node_depth_sum += node_depth
        run_depth_sum += run_depth
        for name in total:
            total[name] += entry[name]
        if run_depth > 1 << RUN_BASE_BITS:
            notes.append(f"note: level {level} RUN_DEPTH exceeds the {RUN_BASE_BITS}-bit run base of a dense node")
        if node_depth > 1 << NODE_INDEX_BITS:
            notes.append(f"note: level {level} NODE_DEPTH exceeds the {NODE_INDEX_BITS}-bit node index of a child")
        say(f"{level:5d} {entry['nodes']:9d} {entry['dense']:8d} {entry['sparse']:8d} "
            f"{entry['max_runs']:10d} {entry['runs']:11d} {entry['run_words']:11d} {node_words:12d} "
            f"{node_depth:12d} {run_depth:11d}")
    say(f"total {total['nodes']:9d} {total['dense']:8d} {total['sparse']:8d} "
        f"{'':10s} {total['runs']:11d} {total['run_words']:11d}")
    for note in notes:
        say(note)

    run_bits = total["run_words"] * RUN_WORD_BITS
    limit = RUN_MEMORY_LIMIT * RUN_MEMORY_BITS
    root_bits = ROOT_ENTRIES * (NODE_WORD_BITS + ROOT_EXTENSION_BITS)
    node_bits = root_bits + (total["nodes"] - stats[0]["nodes"]) * NODE_WORD_BITS
    family_words = [sum(stats[level]["family_run_words"][family] for level in range(POOL_LEVELS))
                    for family in (0, 1)]
    say("")
    say(f"run words by family: IPv4 {family_words[0]}, IPv6 {family_words[1]}")
    say(f"run memory per lane copy:  {run_bits:12d} bits "
        f"({100.0 * run_bits / RUN_MEMORY_BITS:.1f}% of {RUN_MEMORY_BITS} bits)")
    say(f"node memory per lane copy: {node_bits:12d} bits (root table {root_bits} bits)")
    say(f"total memory per lane copy: {run_bits + node_bits:11d} bits")
    say(f"suggested depths: node pools {root_bits + node_depth_sum * NODE_WORD_BITS} bits, "
        f"run pools {run_depth_sum * RUN_WORD_BITS} bits per lane copy")
    verdict = "PASS" if run_bits <= limit else "MISS"
    say(f"{verdict}: run memory {run_bits} bits against the target of at most "
        f"{int(limit)} bits (85% of {RUN_MEMORY_BITS})")
    return verdict == "PASS"


def next_hop_data(name, index):
    value = (seed_from_name(name) + index * 0x9E3779B97F4A7C15) & (2 ** 64 - 1)
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & (2 ** 64 - 1)
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & (2 ** 64 - 1)
    return value ^ (value >> 31)


def write_image(path, table, image, routes_path, data_seed):
    group_file = os.path.splitext(routes_path)[0] + ".groups"
    routes_name = os.path.basename(routes_path)
    next_hops = set()
    root_lines = []
    for family in (0, 1):
        routes = table[family]
        direct = routes["ecmp"] == 0
        next_hops.update(routes["target"][direct].tolist())
        defaults = {vrf: (ecmp, target) for vrf, length, ecmp, target in zip(
            routes["vrf"].tolist(), routes["length"].tolist(),
            routes["ecmp"].tolist(), routes["target"].tolist()) if length == 0}
        for vrf in range(VRF_COUNT):
            node_word = image.roots.get((family, vrf), 0)
            extension = int((family, vrf) in image.roots) << 18
            if vrf in defaults:
                ecmp, target = defaults[vrf]
                extension |= 1 << 17 | ecmp << 16 | target
            root_lines.append(f"R {family:x} {vrf:x} {node_word:070x} {extension:05x}\n")
    if os.path.exists(group_file):
        with open(group_file) as source:
            for line in source:
                if line.strip() and line[0] != "#":
                    next_hops.add(int(line.split()[1]))

    with open(path, "w") as out:
        out.write(f"# image of {routes_name}, next-hop data seed {data_seed}\n")
        out.writelines(root_lines)
        out.writelines(image.lines)
        out.writelines(f"H {index:x} {next_hop_data(data_seed, index):016x}\n"
                       for index in sorted(next_hops))


def write_alloc(path, image, image_path):
    # Level 0 nodes are root entries, so only levels 1 and up get a count
    with open(path, "w") as out:
        out.write(f"# allocation of {os.path.basename(image_path)}: C level nodes, B level base words\n")
        out.writelines(f"C {level} {image.node_counts[level]}\n" for level in range(1, POOL_LEVELS))
        out.writelines(f"B {level} {base} {size}\n" for level, base, size in image.blocks)


def encode_table(table, image, started):
    stats = [{"nodes": 0, "dense": 0, "sparse": 0, "runs": 0, "run_words": 0, "max_runs": 0,
              "family_run_words": [0, 0]} for _ in range(POOL_LEVELS)]
    index_base = [0] * POOL_LEVELS
    for family in (0, 1):
        say(f"encoding {FAMILY_NAME[family]} ({time.time() - started:.1f} s)")
        base = [family * VRF_COUNT] + index_base[1:]
        counts = encode_family(family, table[family], stats, base, image)
        index_base = [index_base[level] + counts[level] for level in range(POOL_LEVELS)]
    if image is not None:
        image.node_counts = index_base[:]
        image.finish()
    return stats


def main():
    args = parse_args()
    if args.alloc and not args.image:
        print("error: --alloc needs --image", file=sys.stderr)
        return 1
    started = time.time()
    say(f"reading {args.routes}")
    try:
        table = read_routes(args.routes)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    image = Image() if args.image else None
    try:
        stats = encode_table(table, image, started)
    except ValueError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    passed = report(stats)
    if image is not None:
        write_image(args.image, table, image, args.routes, args.data_seed)
        say(f"wrote {args.image}")
        if args.alloc:
            write_alloc(args.alloc, image, args.image)
            say(f"wrote {args.alloc}")
    say(f"done in {time.time() - started:.1f} s")
    return 0 if passed else 2


if __name__ == "__main__":
    sys.exit(main())
