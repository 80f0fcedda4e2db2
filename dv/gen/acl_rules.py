#!/usr/bin/env python3
# ACL load rule generator

import argparse
import sys

from routes import rng_from_name, say

TABLES = 32
SLOTS = 1168
RULES_PER_TABLE = (SLOTS * 9 + 9) // 10
ID_LIMIT = 32768
FIRST_PASS_TABLES = 31

IPV4_SOURCE_LENGTHS = [0, 8, 16, 24, 32]
IPV4_DESTINATION_LENGTHS = [8, 16, 20, 24, 32]
IPV6_SOURCE_LENGTHS = [0, 16, 32, 48, 64]
IPV6_DESTINATION_LENGTHS = [16, 32, 48, 64, 128]

HEADER = """# ACL load rules
# tuple <table> <tuple in the ACL_TUPLE layout, hex>
# rule <table> <pass> <beat 0> <beat 1> <beat 2> <beat 3>, beats in hex
# Tables 0 to 30 are filled in pass 1 with identifiers 0 to 32,611. Table 31
# is filled in pass 2 with the identifiers of table 0, after they are deleted.
"""


def pick_tuple(rng, table):
    family = 0 if table < 20 else 1
    if family == 0:
        source_length = int(rng.choice(IPV4_SOURCE_LENGTHS))
        destination_length = int(rng.choice(IPV4_DESTINATION_LENGTHS))
    else:
        source_length = int(rng.choice(IPV6_SOURCE_LENGTHS))
        destination_length = int(rng.choice(IPV6_DESTINATION_LENGTHS))
    exact = [int(flag) for flag in rng.integers(0, 2, 3)]
    return family, source_length, destination_length, exact


def tuple_word(family, source_length, destination_length, exact):
    return (source_length | destination_length << 8 | family << 16 | exact[0] << 17
            | exact[1] << 18 | exact[2] << 19)


def random_prefix(rng, family, length):
    bits = 32 if family == 0 else 128
    value = int.from_bytes(rng.bytes(bits // 8), "big")
    if length == 0:
        return 0
    return value & (((1 << length) - 1) << (bits - length))


def make_rule(rng, table, rule_id, tuple_fields):
    family, source_length, destination_length, exact = tuple_fields
    bits = 32 if family == 0 else 128
    rule = {
        "table": table,
        "id": rule_id,
        "rank": int(rng.integers(0, 65536)),
        "action": int(rng.choice([0, 0, 0, 1, 3])),
        "class": int(rng.integers(0, 8)),
        "vrf": int(rng.integers(0, 1024)),
        "family": family,
        "source_length": source_length + int(rng.integers(0, 2)) * min(4, bits - source_length),
        "destination_length": destination_length,
    }
    rule["source"] = random_prefix(rng, family, rule["source_length"])
    rule["destination"] = random_prefix(rng, family, destination_length)

    # Exact fields carry a single value, the others a range or any
    rule["protocol_any"] = 0 if exact[0] else int(rng.integers(0, 2))
    rule["protocol"] = int(rng.choice([6, 17, 1, 47, 50, 58]))
    for side, flag in (("source", exact[1]), ("destination", exact[2])):
        low = int(rng.integers(0, 65536))
        high = low if flag else min(65535, low + int(rng.integers(0, 4096)))
        rule[side + "_low"], rule[side + "_high"] = low, high
    return rule


def hashed_key(rule, tuple_fields):
    family, source_length, destination_length, exact = tuple_fields
    bits = 32 if family == 0 else 128
    cut = lambda value, length: value >> (bits - length) if length else 0
    return (rule["vrf"], family, cut(rule["source"], source_length),
            cut(rule["destination"], destination_length),
            rule["protocol"] if exact[0] else None,
            rule["source_low"] if exact[1] else None,
            rule["destination_low"] if exact[2] else None)


def beats(rule):
    head = (0x30 | rule["table"] << 32 | rule["id"] << 40 | rule["rank"] << 56
            | rule["action"] << 72 | rule["class"] << 91 | rule["vrf"] << 96
            | rule["family"] << 106)
    last = (rule["source_length"] | rule["destination_length"] << 8 | rule["source_low"] << 16
            | rule["source_high"] << 32 | rule["destination_low"] << 48
            | rule["destination_high"] << 64 | rule["protocol"] << 80
            | rule["protocol_any"] << 88 | 1 << 95 | 1 << 99)
    return [head, rule["source"], rule["destination"], last]


def main():
    parser = argparse.ArgumentParser(description="Generate the ACL load rules")
    parser.add_argument("--seed", default="acl_load")
    parser.add_argument("--load", type=int, default=RULES_PER_TABLE)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()
    rng = rng_from_name(arguments.seed)
    if FIRST_PASS_TABLES * arguments.load > ID_LIMIT:
        sys.exit(f"acl_rules: {FIRST_PASS_TABLES} tables of {arguments.load} exceed the identifiers")

    lines = [HEADER]
    for table in range(TABLES):
        tuple_fields = pick_tuple(rng, table)
        lines.append(f"tuple {table} {tuple_word(*tuple_fields):05x}\n")

        # Draw rules until the table has its count of distinct hashed keys
        keys = set()
        count = 0
        first_id = table * arguments.load if table < FIRST_PASS_TABLES else 0
        while count < arguments.load:
            rule = make_rule(rng, table, first_id + count, tuple_fields)
            key = hashed_key(rule, tuple_fields)
            if key in keys:
                continue
            keys.add(key)
            passes = 1 if table < FIRST_PASS_TABLES else 2
            lines.append(f"rule {table} {passes} " + " ".join(f"{word:032x}" for word in beats(rule))
                         + "\n")
            count += 1
        family, source_length, destination_length, exact = tuple_fields
        say(f"acl_rules: table {table}: {count} rules, "
            f"{'IPv6' if family else 'IPv4'} /{source_length} /{destination_length}, "
            f"exact protocol {exact[0]} source port {exact[1]} destination port {exact[2]}")

    with open(arguments.out, "w") as handle:
        handle.writelines(lines)
    say(f"acl_rules: {TABLES} tables of {arguments.load} rules ({arguments.load / SLOTS:.1%} of "
        f"{SLOTS} slots) written to {arguments.out}")


if __name__ == "__main__":
    main()
