#!/usr/bin/env python3
"""Summary over the results folder."""

import argparse
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser(description="Summarize test and CI results")
    parser.add_argument("--title", default="summary")
    parser.add_argument("--times", action="store_true", help="print a table of step times")
    parser.add_argument("results", type=pathlib.Path)
    parser.add_argument("known_file", type=pathlib.Path)
    parser.add_argument("names", nargs="*")
    arguments = parser.parse_args()
    results = arguments.results
    title = arguments.title

    # Read the known failures and their reasons
    known = {}
    for line in arguments.known_file.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()

    passed, failed, known_failed, fixed, missing = [], [], [], [], []
    for name in arguments.names:
        status_file = results / f"{name}.status"
        status = status_file.read_text().strip() if status_file.exists() else None
        if status is None:
            missing.append(name)
        elif status == "0":
            (fixed if name in known else passed).append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)

    def took(name):
        time_file = results / f"{name}.time"
        return f" in {time_file.read_text().split()[0]} s" if time_file.exists() else ""

    # Print the wall and CPU seconds of every step and testbench build, longest first
    if arguments.times:
        rows = []
        names = list(arguments.names) + sorted(path.stem for path in results.glob("build-*.time"))
        for name in names:
            time_file = results / f"{name}.time"
            fields = time_file.read_text().split() if time_file.exists() else []
            if len(fields) == 2:
                rows.append((name, int(fields[0]), int(fields[1])))
        rows.sort(key=lambda row: (-row[2], -row[1], row[0]))
        width = max([len(name) for name, _, _ in rows] + [len("Total")])
        rule = f"{'=' * width}  {'=' * 8}  {'=' * 8}"
        print(rule)
        print(f"{'Step':{width}}  {'Wall s':>8}  {'CPU s':>8}")
        print(rule)
        for name, wall, cpu in rows:
            print(f"{name:{width}}  {wall:8d}  {cpu:8d}")
        print(rule)
        print(f"{'Total':{width}}  {sum(row[1] for row in rows):8d}  {sum(row[2] for row in rows):8d}")
        print(rule)

    # Report every step, then the closing line
    for name in passed:
        print(f"{title}: {name} passed{took(name)}")
    for name in known_failed:
        print(f"{title}: {name} failed, known issue: {known[name]}")
    for name in fixed:
        print(f"{title}: {name} passed but is listed as a known failure, remove it from the list")
    for name in failed:
        print(f"{title}: {name} FAILED{took(name)}, see {results / name}.log")
    for name in missing:
        print(f"{title}: {name} FAILED, it did not run because a step it needs failed")
    bad = len(failed) + len(fixed) + len(missing)
    print(f"{len(passed)} passed, {bad} failed"
          + (f", {len(known_failed)} known failures" if known_failed else ""))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
