#!/usr/bin/env python3
# Route table generator

import argparse
import os
import sys
import time

import numpy as np

from routes import (ADDRESS_BYTES, FAMILY_NAME, VRF_COUNT, describe, mask_prefixes,
                    rng_from_name, say, write_routes)

SIZES = {
    "full": (1048576, 262144, 1024),
    "medium": (65536, 16384, 64),
    "small": (2048, 512, 16),
}

IPV4_SHARE = {
    8: 0.00002, 9: 0.00002, 10: 0.00004, 11: 0.0001, 12: 0.0003, 13: 0.0006,
    14: 0.0011, 15: 0.0019, 16: 0.013, 17: 0.008, 18: 0.013, 19: 0.025,
    20: 0.040, 21: 0.045, 22: 0.115, 23: 0.095, 24: 0.570, 25: 0.012,
    26: 0.010, 27: 0.008, 28: 0.007, 29: 0.007, 30: 0.006, 31: 0.002,
    32: 0.006,
}

IPV6_SHARE = {
    19: 0.001, 20: 0.002, 22: 0.002, 24: 0.004, 28: 0.006, 29: 0.030,
    30: 0.005, 31: 0.004, 32: 0.130, 33: 0.010, 34: 0.010, 35: 0.010,
    36: 0.035, 37: 0.005, 38: 0.010, 39: 0.010, 40: 0.060, 41: 0.005,
    42: 0.010, 43: 0.005, 44: 0.080, 45: 0.010, 46: 0.025, 47: 0.030,
    48: 0.420, 52: 0.008, 56: 0.025, 60: 0.004, 64: 0.040, 96: 0.002,
    112: 0.002, 120: 0.002, 126: 0.002, 127: 0.003, 128: 0.008,
}

LARGE_VRF_SHARE = [0.40, 0.12, 0.08, 0.06, 0.05, 0.04]
SMALL_VRF_SIGMA = 1.0
SMALL_VRF_NO_IPV6 = 0.2
DEFAULT_SHARE = 0.3

# Block is the /16 (IPv4) or /32 (IPv6) that a cluster of routes lives under
FAMILY_PLAN = {
    0: {"share": IPV4_SHARE, "block": 16, "slot": 24, "routes_per_block": 22, "aggregated": 0.5},
    1: {"share": IPV6_SHARE, "block": 32, "slot": 48, "routes_per_block": 8, "aggregated": 0.4},
}
BLOCK_SIGMA = 1.2
BLOCK_CAP = 10.0
ROUTES_PER_WINDOW = 12
WINDOW_SPREAD = 6.0
AGGREGATE_COVER = 0.2
WINDOW_COVER = 0.5
SPREAD_ATTEMPT = 10
LENGTH_ATTEMPT = 20

HOME_SHARE = 0.85
HOME_ECMP = 0.15
OTHER_ECMP = 0.10
MAX_NEXT_HOPS = 512
MAX_GROUPS = 64
SMALL_VRF_GROUP = 0.3

IPV4_FIRST_BYTES = np.array([b for b in range(1, 224) if b not in (10, 127)])
IPV6_FIRST_WORDS = np.array([0x2001] + [base + offset for base in (0x2400, 0x2600, 0x2800, 0x2a00, 0x2c00)
                                         for offset in range(16)])


def parse_args():
    parser = argparse.ArgumentParser(description="Generate a route list on a named seed.")
    parser.add_argument("--seed", required=True, help="seed name, for example full_table_a")
    parser.add_argument("--size", choices=sorted(SIZES), default="full")
    parser.add_argument("--ipv4", type=int, help="IPv4 route count, overrides --size")
    parser.add_argument("--ipv6", type=int, help="IPv6 route count, overrides --size")
    parser.add_argument("--vrfs", type=int, help="VRF count, overrides --size")
    parser.add_argument("--block-sigma", type=float, default=BLOCK_SIGMA,
                        help="spread of route counts over the blocks of a VRF")
    parser.add_argument("--window-spread", type=float, default=WINDOW_SPREAD,
                        help="mean distance of a route from its window start, in slots")
    parser.add_argument("--home-share", type=float, default=HOME_SHARE,
                        help="share of block routes that use the block's own target")
    parser.add_argument("--out", required=True, help="route list file to write")
    return parser.parse_args()


def zipf_pick(rng, size):
    # Draw ranks with weight about 1/r, one per entry of size
    return np.minimum(np.floor(np.power(size, rng.random(size.shape))) - 1, size - 1).astype(np.int64)


def plan_vrfs(rng, ipv4_count, ipv6_count, vrfs):
    large = min(len(LARGE_VRF_SHARE), max(1, vrfs // 8))
    large_share = np.array(LARGE_VRF_SHARE[:large])
    large_share *= 0.75 / large_share.sum()
    small = rng.lognormal(0.0, SMALL_VRF_SIGMA, vrfs - large)
    small *= 0.25 / small.sum() if small.size else 0.0
    weight = np.concatenate([large_share, small])

    plan = {"large": large, "count": {}}
    ipv6_weight = weight.copy()
    ipv6_weight[large:] *= rng.random(vrfs - large) >= SMALL_VRF_NO_IPV6
    for family, total, share in ((0, ipv4_count, weight), (1, ipv6_count, ipv6_weight)):
        floor = (share > 0).astype(np.int64)
        counts = floor + rng.multinomial(total - floor.sum(), share / share.sum())
        plan["count"][family] = counts

    size = plan["count"][0] + plan["count"][1]
    next_hops = np.clip(np.round(np.sqrt(size)), 2, MAX_NEXT_HOPS).astype(np.int64)
    groups = np.clip(np.round(size / 4000), 0, MAX_GROUPS).astype(np.int64)
    groups[:large] = np.maximum(groups[:large], 1)
    groups[large:] = np.maximum(groups[large:], rng.random(vrfs - large) < SMALL_VRF_GROUP)
    plan["next_hops"] = next_hops
    plan["next_hop_base"] = np.concatenate([[0], np.cumsum(next_hops)[:-1]])
    plan["groups"] = groups
    plan["group_base"] = np.concatenate([[0], np.cumsum(groups)[:-1]])
    if next_hops.sum() > 65536 or groups.sum() > 4096:
        raise ValueError("next-hop or group plan exceeds the tables")
    return plan


def pick_targets(rng, vrfs, plan, ecmp_share):
    has_groups = plan["groups"][vrfs] > 0
    ecmp = (rng.random(vrfs.size) < ecmp_share) & has_groups
    next_hop = plan["next_hop_base"][vrfs] + zipf_pick(rng, plan["next_hops"][vrfs])
    group = plan["group_base"][vrfs] + zipf_pick(rng, np.maximum(plan["groups"][vrfs], 1))
    return ecmp.astype(np.int64), np.where(ecmp, group, next_hop)


def plan_blocks(rng, family, plan, inside):
    family_plan = FAMILY_PLAN[family]
    vrfs = inside.size
    blocks = np.maximum(1, np.ceil(inside / family_plan["routes_per_block"])).astype(np.int64)
    owner = np.repeat(np.arange(vrfs), blocks)

    # Weight blocks unevenly within each VRF, so a few blocks hold most routes
    sigma = plan["block_sigma"]
    weight = np.minimum(rng.lognormal(0.0, sigma, owner.size), BLOCK_CAP * np.exp(sigma ** 2 / 2))
    total = np.bincount(owner, weight, vrfs)
    weight /= total[owner]
    expected = weight * inside[owner]

    # Place blocks in allocated space, VPN VRFs in private space
    vpn = owner >= plan["large"]
    if family == 0:
        first = rng.choice(IPV4_FIRST_BYTES, owner.size)
        second = rng.integers(0, 256, owner.size)
        private = rng.random(owner.size)
        first = np.where(vpn & (private < 0.80), 10, first)
        first = np.where(vpn & (private >= 0.80) & (private < 0.95), 172, first)
        second = np.where(vpn & (private >= 0.80) & (private < 0.95), 16 + rng.integers(0, 16, owner.size), second)
        first = np.where(vpn & (private >= 0.95), 192, first)
        second = np.where(vpn & (private >= 0.95), 168, second)
        base = (first << 8) | second
    else:
        top = rng.choice(IPV6_FIRST_WORDS, owner.size)
        top = np.where(vpn, 0xfd00 | rng.integers(0, 256, owner.size), top)
        base = (top << 16) | rng.integers(0, 65536, owner.size)

    # Open a few windows per block, where its routes sit side by side
    windows = 1 + rng.poisson(expected / ROUTES_PER_WINDOW)
    slot_bits = family_plan["slot"] - family_plan["block"]
    window_start = rng.integers(0, 1 << slot_bits, windows.sum())
    window_base = np.concatenate([[0], np.cumsum(windows)[:-1]])

    ecmp, target = pick_targets(rng, owner, plan, HOME_ECMP)
    return {
        "owner": owner, "weight": weight, "first": np.concatenate([[0], np.cumsum(blocks)[:-1]]),
        "count": blocks, "base": base.astype(np.uint64), "windows": windows,
        "window_base": window_base, "window_start": window_start,
        "ecmp": ecmp, "target": target,
    }


def draw_lengths(rng, family, count):
    share = FAMILY_PLAN[family]["share"]
    lengths = np.array(list(share), np.int64)
    weight = np.array(list(share.values()))
    return rng.choice(lengths, count, p=weight / weight.sum())


def offset_draw(rng, size, limit):
    return np.minimum(np.floor(rng.exponential(3.0, size)).astype(np.int64), limit)


def draw_routes(rng, family, plan, blocks, vrf, length, attempt=0):
    family_plan = FAMILY_PLAN[family]
    block_length = family_plan["block"]
    slot_length = family_plan["slot"]
    slot_bits = slot_length - block_length
    vrfs = blocks["first"].size
    order = np.argsort(vrf, kind="stable")
    vrf = vrf[order]
    length = length[order]

    # Pick a block by weight inside the VRF
    cumulative = np.cumsum(blocks["weight"])
    offset = np.concatenate([[0.0], np.cumsum(np.bincount(blocks["owner"], blocks["weight"], vrfs))])
    pick = np.searchsorted(cumulative, offset[vrf] + rng.random(vrf.size) * (1.0 - 1e-9), side="right")
    block = np.clip(pick, blocks["first"][vrf], blocks["first"][vrf] + blocks["count"][vrf] - 1)

    # Give the block aggregate to distinct blocks in block order, and redraws to any block
    aggregate = length == block_length
    running = np.concatenate([[0], np.cumsum(aggregate)])
    vrf_start = np.searchsorted(vrf, np.arange(vrfs))
    rank = running[1:] - 1 - running[vrf_start][vrf]
    owned = aggregate & (rank < blocks["count"][vrf]) & (rng.random(vrf.size) < family_plan["aggregated"])
    if attempt > 0:
        rank = np.floor(rng.random(vrf.size) * blocks["count"][vrf]).astype(np.int64)
        owned = aggregate & (rng.random(vrf.size) < 0.5)
    block = np.where(owned, blocks["first"][vrf] + rank, block)

    # Place the route in a window of its block, or a covering route anywhere in it
    window = blocks["window_base"][block] + np.floor(rng.random(vrf.size) * blocks["windows"][block]).astype(np.int64)
    slot = (blocks["window_start"][window] + np.floor(rng.exponential(plan["window_spread"], vrf.size)).astype(np.int64)) % (1 << slot_bits)
    between = (length > block_length) & (length < slot_length) & (rng.random(vrf.size) >= WINDOW_COVER)
    slot = np.where(between, rng.integers(0, 1 << slot_bits, vrf.size), slot)
    if attempt >= SPREAD_ATTEMPT:
        slot = rng.integers(0, 1 << slot_bits, vrf.size)

    # Build the address as a high and a low 64-bit half, left aligned
    base = blocks["base"][block]
    high = (base << np.uint64(64 - block_length)) | (slot.astype(np.uint64) << np.uint64(64 - slot_length))
    low = np.zeros(vrf.size, np.uint64)
    longer = length > slot_length
    if family == 0:
        spare = np.clip(length - slot_length, 0, 8)
        step = np.clip(32 - length, 0, 31).astype(np.uint64)
        sub = offset_draw(rng, vrf.size, (1 << spare) - 1).astype(np.uint64)
        high |= np.where(longer, sub << (step + np.uint64(32)), np.uint64(0))
    else:
        spare = np.clip(length - slot_length, 0, 16)
        step = np.clip(64 - length, 0, 63).astype(np.uint64)
        sub = offset_draw(rng, vrf.size, (1 << spare) - 1).astype(np.uint64)
        high |= np.where(longer, sub << step, np.uint64(0))
        host = length > 64
        spare = np.clip(length - 64, 0, 62)
        step = np.clip(128 - length, 0, 63).astype(np.uint64)
        sub = offset_draw(rng, vrf.size, (1 << spare) - 1).astype(np.uint64)
        low = np.where(host, sub << step, np.uint64(0))

    # Place shorter routes over a block of the VRF or elsewhere in allocated space
    short = length < block_length
    if family == 0:
        elsewhere = (rng.choice(IPV4_FIRST_BYTES, vrf.size).astype(np.uint64) << np.uint64(56)) | \
            (rng.integers(0, 1 << 24, vrf.size).astype(np.uint64) << np.uint64(32))
    else:
        elsewhere = (rng.choice(IPV6_FIRST_WORDS, vrf.size).astype(np.uint64) << np.uint64(48)) | \
            rng.integers(0, 1 << 48, vrf.size).astype(np.uint64)
    cover = rng.random(vrf.size) < AGGREGATE_COVER
    high = np.where(short & ~cover, elsewhere, high)
    high = np.where(aggregate & ~owned, elsewhere, high)

    ecmp, target = pick_targets(rng, vrf, plan, OTHER_ECMP)
    home = (rng.random(vrf.size) < plan["home_share"]) & ~short
    ecmp = np.where(home, blocks["ecmp"][block], ecmp)
    target = np.where(home, blocks["target"][block], target)

    width = ADDRESS_BYTES[family]
    raw = np.concatenate([high[:, None], low[:, None]], axis=1).astype(">u8")
    prefix = raw.view(np.uint8).reshape(-1, 16)[:, :width]
    prefix = mask_prefixes(prefix, length)
    return {"vrf": vrf, "length": length, "prefix": prefix, "ecmp": ecmp, "target": target}


def concat(parts):
    return {name: np.concatenate([part[name] for part in parts]) for name in parts[0]}


def first_of_each(routes):
    keys = [routes["prefix"][:, i] for i in range(routes["prefix"].shape[1] - 1, -1, -1)]
    keys += [routes["length"], routes["vrf"]]
    order = np.lexsort(keys)
    columns = np.concatenate([routes["vrf"][order, None], routes["length"][order, None],
                              routes["prefix"][order].astype(np.int64)], axis=1)
    new = np.ones(order.size, bool)
    new[1:] = np.any(columns[1:] != columns[:-1], axis=1)
    return np.sort(order[new])


def generate_family(rng, family, plan):
    want = plan["count"][family]
    vrf = np.repeat(np.arange(want.size), want)
    length = draw_lengths(rng, family, vrf.size)
    inside = np.bincount(vrf, length >= FAMILY_PLAN[family]["block"], want.size)
    blocks = plan_blocks(rng, family, plan, inside)

    # Redraw duplicates with their VRF and length, so the length mix holds
    routes = draw_routes(rng, family, plan, blocks, vrf, length)
    for attempt in range(30):
        keep = np.zeros(vrf.size, bool)
        keep[first_of_each(routes)] = True
        if keep.all():
            return routes, blocks
        say(f"  {FAMILY_NAME[family]}: redrawing {np.sum(~keep)} duplicate routes")
        if attempt >= LENGTH_ATTEMPT:
            routes["length"][~keep] = draw_lengths(rng, family, np.sum(~keep))
        extra = draw_routes(rng, family, plan, blocks, routes["vrf"][~keep], routes["length"][~keep], attempt + 1)
        routes = concat([{name: column[keep] for name, column in routes.items()}, extra])
    raise RuntimeError(f"{FAMILY_NAME[family]}: could not draw enough distinct routes")


def default_routes(rng, family, plan):
    vrfs = plan["next_hops"].size
    chosen = np.nonzero((rng.random(vrfs) < DEFAULT_SHARE) & (np.arange(vrfs) >= plan["large"]))[0]
    return {
        "vrf": chosen,
        "length": np.zeros(chosen.size, np.int64),
        "prefix": np.zeros((chosen.size, ADDRESS_BYTES[family]), np.uint8),
        "ecmp": np.zeros(chosen.size, np.int64),
        "target": plan["next_hop_base"][chosen],
    }


def group_members(rng, plan):
    lines = []
    for vrf in np.nonzero(plan["groups"])[0].tolist():
        next_hops = plan["next_hops"][vrf]
        for group in range(plan["group_base"][vrf], plan["group_base"][vrf] + plan["groups"][vrf]):
            count = int(min(next_hops, rng.integers(2, 9)))
            members = plan["next_hop_base"][vrf] + rng.choice(next_hops, count, replace=False)
            lines += [f"{group} {member}\n" for member in members.tolist()]
    return lines


def placement_stats(table, blocks):
    for family in (0, 1):
        routes = table[family]
        keep = routes["length"] >= FAMILY_PLAN[family]["block"]
        block_bytes = FAMILY_PLAN[family]["block"] // 8
        key = np.concatenate([routes["vrf"][keep, None],
                              routes["prefix"][keep, :block_bytes].astype(np.int64)], axis=1)
        _, inverse, counts = np.unique(key, axis=0, return_inverse=True, return_counts=True)
        shared = np.mean(counts[inverse.ravel()] > 1)
        ordered = np.sort(counts)[::-1]
        top = ordered[:max(1, ordered.size // 10)].sum() / ordered.sum()
        say(f"  {FAMILY_NAME[family]}: {counts.size} /{FAMILY_PLAN[family]['block']} blocks in use, "
            f"{100.0 * shared:.1f}% of routes share their block, "
            f"top 10% of blocks hold {100.0 * top:.1f}%")


def main():
    args = parse_args()
    ipv4_count, ipv6_count, vrfs = SIZES[args.size]
    ipv4_count = args.ipv4 if args.ipv4 is not None else ipv4_count
    ipv6_count = args.ipv6 if args.ipv6 is not None else ipv6_count
    vrfs = args.vrfs if args.vrfs is not None else vrfs
    if not 1 <= vrfs <= VRF_COUNT:
        print(f"error: VRF count must be 1 to {VRF_COUNT}", file=sys.stderr)
        return 1

    started = time.time()
    rng = rng_from_name(args.seed)
    say(f"table {args.seed}: {ipv4_count} IPv4 and {ipv6_count} IPv6 routes in {vrfs} VRFs")
    plan = plan_vrfs(rng, ipv4_count, ipv6_count, vrfs)
    plan["block_sigma"] = args.block_sigma
    plan["window_spread"] = args.window_spread
    plan["home_share"] = args.home_share

    table = {}
    blocks = {}
    for family in (0, 1):
        say(f"drawing {FAMILY_NAME[family]} routes")
        routes, blocks[family] = generate_family(rng, family, plan)
        table[family] = concat([routes, default_routes(rng, family, plan)])

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    say(f"writing {args.out}")
    write_routes(args.out, table, f"table {args.seed}")
    group_file = os.path.splitext(args.out)[0] + ".groups"
    with open(group_file, "w") as out:
        out.write("# group next_hop\n")
        out.writelines(group_members(rng, plan))
    say(f"writing {group_file}")

    describe(table)
    placement_stats(table, blocks)
    say(f"done in {time.time() - started:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
