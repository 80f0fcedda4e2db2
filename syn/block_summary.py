#!/usr/bin/env python3
# Check and print the block timing report

import argparse
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("report", help="block_timing.rpt")
    parser.add_argument("shapes", help="shape list of the block read")
    parser.add_argument("units", help="unit list of a hierarchical run, empty otherwise")
    args = parser.parse_args()

    try:
        lines = [line.rstrip("\n") for line in open(args.report)]
    except OSError as error:
        print(f"block: no report: {error}")
        return 1
    shapes = [line.split()[0] for line in open(args.shapes) if line.strip()]
    units = [line.split() for line in open(args.units) if line.strip()]

    # List the lines the report must hold
    # A figure may be "none" only where a path can be missing: inside a unit
    # without registers, or into a unit that no other unit feeds.
    needed = [r"unit \S+ cells \d+ macros \d+$", r"block max WC slack", r"block min BC slack",
              r"build max WC slack", r"build min BC slack",
              r"fanout loads \d+ net "]
    if shapes:
        needed += [r"shape \S+ internal max WC slack", r"shape \S+ internal min BC slack"]
    for name, _, count, instances, _ in units:
        needed.append(rf"module {re.escape(name)} fanout (loads \d+ net |none$)")
        for check, corner in (("max", "WC"), ("min", "BC")):
            needed.append(rf"module {re.escape(name)} internal {check} {corner} (slack|none$)")
            for instance in instances.split(","):
                needed.append(rf"boundary {re.escape(instance)} {re.escape(name)} {check} {corner} (slack|none$)")

    missing = 0
    for pattern in needed:
        found = [line for line in lines if re.match(pattern, line)]
        if not found:
            print(f"block: the report has no line {pattern.replace(chr(92), '')!r}")
            missing += 1
            continue
        print(found[0])
    for line in lines:
        if re.match(r"(path|inst) ", line):
            print(line)
    if missing:
        print(f"block: {missing} report lines missing in {args.report}")
        return 1
    print(f"block: report complete, {len(needed)} lines, in {args.report}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
