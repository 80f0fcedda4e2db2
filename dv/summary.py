#!/usr/bin/env python3
"""Test summary over the results folder."""

import pathlib
import sys


def main():
    results = pathlib.Path(sys.argv[1])
    known_file = pathlib.Path(sys.argv[2])
    tests = sys.argv[3:]

    # Read the known failures and their reasons
    known = {}
    for line in known_file.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()

    passed, failed, known_failed, fixed = [], [], [], []
    for test in tests:
        status_file = results / f"{test}.status"
        status = status_file.read_text().strip() if status_file.exists() else "missing"
        if status == "0":
            (fixed if test in known else passed).append(test)
        elif test in known:
            known_failed.append(test)
        else:
            failed.append(test)

    # Report every test, then the closing line
    for test in passed:
        print(f"summary: {test} passed")
    for test in known_failed:
        print(f"summary: {test} failed, known issue: {known[test]}")
    for test in fixed:
        print(f"summary: {test} passed but is listed as a known failure, remove it from the list")
    for test in failed:
        print(f"summary: {test} FAILED, see its log in {results}")
    print(f"{len(passed)} passed, {len(failed) + len(fixed)} failed")
    return 1 if failed or fixed else 0


if __name__ == "__main__":
    sys.exit(main())
