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
NODE_WORD_BITS = 303
ROOT_EXTENSION_BITS = 19
ROOT_ENTRIES = 2 * VRF_COUNT
SPARSE_RUNS = 8
CHILD = 1 << 25
NODE_INDEX_BITS = 18
RUN_BASE_BITS = 21
ORDER_BITS = 4
DENSE_HEAD_LSB = 256
DENSE_ORDER_LSB = DENSE_HEAD_LSB + RUN_BASE_BITS
DENSE_TAIL_LSB = DENSE_ORDER_LSB + ORDER_BITS
NODE_FORMAT_BIT = NODE_WORD_BITS - 1
SPARSE_LAST_LSB = 264
SPARSE_START_LSB = 208
NODE_DIGITS = (NODE_WORD_BITS + 3) // 4

RUN_MEMORY_BITS = 56 * 2 ** 20
RUN_MEMORY_LIMIT = 0.85
HEADROOM = 1.25
MIN_NODE_DEPTH = 4096
MIN_RUN_DEPTH = 4096
NODE_GRANULE = 4096
CHUNK_WORDS = 256
RUN_GRANULE = 64 * CHUNK_WORDS
CHUNK_NODES = 16384
PACKAGE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "pkg", "gr_pkg.sv")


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


def head_words(count):
    return 1 << (count.bit_length() - 1)


def tail_words(count):
    rest = count - head_words(count)
    return 1 << (rest - 1).bit_length() if rest else 0


def run_blocks(count):
    return [size for size in (head_words(count), tail_words(count)) if size]


def pair_words(runs):
    dense = runs > SPARSE_RUNS
    safe = np.maximum(runs, 1)
    head = 1 << np.floor(np.log2(safe)).astype(np.int64)
    rest = safe - head
    tail = np.where(rest > 0, 1 << np.ceil(np.log2(np.maximum(rest, 1))).astype(np.int64), 0)
    return np.where(dense, head + tail, 0)


def single_words(runs):
    return np.where(runs > SPARSE_RUNS, 1 << np.ceil(np.log2(np.maximum(runs, 1))).astype(np.int64), 0)


def dense_word(bitmap, head, order, tail):
    return tail << DENSE_TAIL_LSB | order << DENSE_ORDER_LSB | head << DENSE_HEAD_LSB | bitmap


def run_address(word, index):
    head = word >> DENSE_HEAD_LSB & ((1 << RUN_BASE_BITS) - 1)
    order = word >> DENSE_ORDER_LSB & ((1 << ORDER_BITS) - 1)
    tail = word >> DENSE_TAIL_LSB & ((1 << RUN_BASE_BITS) - 1)
    return head + index if index < 1 << order else tail + index - (1 << order)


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
            self.lines.append(f"N {level:x} {name:x} {word:0{NODE_DIGITS}x}\n")

    def add_nodes(self, level, names, entries, starts, runs):
        for row, name in enumerate(names):
            where = np.flatnonzero(starts[row])
            values = entries[row, where].tolist()
            count = int(runs[row])
            if count > SPARSE_RUNS:
                bitmap = int.from_bytes(np.packbits(starts[row], bitorder="little").tobytes(), "little")
                self.pending.append((level, name, bitmap, values))
                continue
            word = 1 << NODE_FORMAT_BIT | (count - 1) << SPARSE_LAST_LSB
            for slot, value in enumerate(values):
                word |= value << (RUN_WORD_BITS * slot)
            for slot, start in enumerate(where.tolist()[1:], 1):
                word |= start << (SPARSE_START_LSB + STRIDE * (slot - 1))
            self.place(level, name, word)

    def finish(self):
        # Place the largest blocks first, so that every block is aligned without gaps
        wanted = []
        for number, (level, _, _, values) in enumerate(self.pending):
            for part, size in enumerate(run_blocks(len(values))):
                wanted.append((level, size, number, part))
        wanted.sort(key=lambda block: (block[0], -block[1], block[2], block[3]))
        bases = [[0, 0] for _ in self.pending]
        next_run = [0] * POOL_LEVELS
        for level, size, number, part in wanted:
            base = next_run[level]
            next_run[level] += size
            if next_run[level] > 1 << RUN_BASE_BITS:
                raise ValueError(f"level {level}: run pool address out of range")
            bases[number][part] = base
            self.blocks.append((level, base, size))

        for (level, name, bitmap, values), (head, tail) in zip(self.pending, bases):
            word = dense_word(bitmap, head, len(values).bit_length() - 1, tail)
            self.place(level, name, word)
            self.lines += [f"U {level:x} {run_address(word, index):x} {value:07x}\n"
                           for index, value in enumerate(values)]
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
        blocks = pair_words(runs)
        stats[level]["nodes"] += node_count
        stats[level]["dense"] += int(np.sum(runs > SPARSE_RUNS))
        stats[level]["sparse"] += int(np.sum(runs <= SPARSE_RUNS))
        stats[level]["runs"] += int(runs[runs > SPARSE_RUNS].sum())
        stats[level]["run_words"] += int(blocks.sum())
        stats[level]["single_words"] += int(single_words(runs).sum())
        stats[level]["tails"] += int(np.sum((runs > SPARSE_RUNS) & (runs & (runs - 1) != 0)))
        stats[level]["max_runs"] = max(stats[level]["max_runs"], int(runs.max()))
        stats[level]["family_run_words"][family] += int(blocks.sum())

        active = active[deeper]
        node = child_node
        node_count = child_keys.size
        inherited = child_inherited
        if node_count == 0:
            break
    return counts


def round_up(count, granule):
    return -(-count // granule) * granule


def model_depths(stats):
    # Give every level a quarter more than the table needs, then cut the largest run pool to the budget
    node_depths = [ROOT_ENTRIES]
    run_depths = []
    for level in range(POOL_LEVELS):
        if level > 0:
            wanted = int(np.ceil(stats[level]["nodes"] * HEADROOM))
            node_depths.append(max(MIN_NODE_DEPTH, round_up(wanted, NODE_GRANULE)))
        wanted = max(MIN_RUN_DEPTH, int(np.ceil(stats[level]["run_words"] * HEADROOM)))
        run_depths.append(round_up(wanted, RUN_GRANULE if wanted > RUN_GRANULE else CHUNK_WORDS))
    largest = run_depths.index(max(run_depths))
    spare = RUN_MEMORY_BITS // RUN_WORD_BITS - (sum(run_depths) - run_depths[largest])
    run_depths[largest] = min(run_depths[largest], spare // RUN_GRANULE * RUN_GRANULE)
    return node_depths, run_depths


def package_depths(path):
    # Read the full-size pool depths, the set after GR_SMALL_POOLS
    with open(path) as source:
        text = source.read()
    text = text[text.index("`ifdef GR_SMALL_POOLS"):]
    text = text[text.index("`else"):text.index("`endif")]
    depths = {}
    for name in ("NODE_DEPTH", "RUN_DEPTH"):
        body = text[text.index(name):]
        body = body[body.index("{") + 1:body.index("}")]
        depths[name] = [int(value) for value in body.replace(",", " ").split()]
    return depths


def report(stats, package):
    say("")
    say("level     nodes    dense   tails   max runs  dense runs   run words  one block"
        "   NODE_DEPTH   RUN_DEPTH   model nodes   model runs")
    total = {"nodes": 0, "dense": 0, "tails": 0, "runs": 0, "run_words": 0, "single_words": 0}
    model_nodes, model_runs = model_depths(stats)
    misses = []
    for level in range(POOL_LEVELS):
        entry = stats[level]
        for name in total:
            total[name] += entry[name]
        nodes = ROOT_ENTRIES if level == 0 else package["NODE_DEPTH"][level]
        runs = package["RUN_DEPTH"][level]
        if level > 0 and entry["nodes"] > nodes:
            misses.append(f"level {level}: {entry['nodes']} nodes exceed NODE_DEPTH {nodes}")
        if entry["run_words"] > runs:
            misses.append(f"level {level}: {entry['run_words']} run words exceed RUN_DEPTH {runs}")
        say(f"{level:5d} {entry['nodes']:9d} {entry['dense']:8d} {entry['tails']:7d} "
            f"{entry['max_runs']:10d} {entry['runs']:11d} {entry['run_words']:11d} {entry['single_words']:10d} "
            f"{nodes:12d} {runs:11d} {model_nodes[level]:13d} {model_runs[level]:12d}")
    say(f"total {total['nodes']:9d} {total['dense']:8d} {total['tails']:7d} "
        f"{'':10s} {total['runs']:11d} {total['run_words']:11d} {total['single_words']:10d} "
        f"{sum(package['NODE_DEPTH'][1:]):12d} {sum(package['RUN_DEPTH']):11d} "
        f"{sum(model_nodes[1:]):13d} {sum(model_runs):12d}")

    run_bits = total["run_words"] * RUN_WORD_BITS
    single_bits = total["single_words"] * RUN_WORD_BITS
    limit = int(RUN_MEMORY_LIMIT * RUN_MEMORY_BITS)
    root_bits = ROOT_ENTRIES * (NODE_WORD_BITS + ROOT_EXTENSION_BITS)
    node_bits = root_bits + (total["nodes"] - stats[0]["nodes"]) * NODE_WORD_BITS
    pool_run_bits = sum(package["RUN_DEPTH"]) * RUN_WORD_BITS
    pool_node_bits = root_bits + sum(package["NODE_DEPTH"][1:]) * NODE_WORD_BITS
    family_words = [sum(stats[level]["family_run_words"][family] for level in range(POOL_LEVELS))
                    for family in (0, 1)]
    say("")
    say(f"run words by family: IPv4 {family_words[0]}, IPv6 {family_words[1]}")
    say(f"run memory per lane copy:   {run_bits:11d} bits "
        f"({100.0 * run_bits / RUN_MEMORY_BITS:.1f}% of {RUN_MEMORY_BITS} bits), "
        f"one block per node {single_bits} bits ({100.0 * single_bits / RUN_MEMORY_BITS:.1f}%)")
    say(f"node memory per lane copy:  {node_bits:11d} bits (root table {root_bits} bits)")
    say(f"total memory per lane copy: {run_bits + node_bits:11d} bits")
    say(f"package pools per lane copy: run {pool_run_bits} bits "
        f"({100.0 * pool_run_bits / RUN_MEMORY_BITS:.1f}% of {RUN_MEMORY_BITS}), node {pool_node_bits} bits")
    if package["NODE_DEPTH"][1:] == model_nodes[1:] and package["RUN_DEPTH"] == model_runs:
        say("package depths match the model")
    else:
        say("note: package depths differ from the model")
    for miss in misses:
        say(f"MISS {miss}")
    if pool_run_bits > RUN_MEMORY_BITS:
        misses.append("run pools")
        say(f"MISS package run pools exceed {RUN_MEMORY_BITS} bits")
    verdict = "PASS" if run_bits <= limit else "MISS"
    say(f"{verdict}: run memory {run_bits} bits against the target of at most "
        f"{limit} bits (85% of {RUN_MEMORY_BITS})")
    return verdict == "PASS" and not misses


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
            root_lines.append(f"R {family:x} {vrf:x} {node_word:0{NODE_DIGITS}x} {extension:05x}\n")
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
    stats = [{"nodes": 0, "dense": 0, "sparse": 0, "runs": 0, "run_words": 0, "single_words": 0,
              "tails": 0, "max_runs": 0, "family_run_words": [0, 0]} for _ in range(POOL_LEVELS)]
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

    passed = report(stats, package_depths(PACKAGE))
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
