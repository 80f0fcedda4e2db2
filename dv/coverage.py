#!/usr/bin/env python3
"""Code and cover-point coverage of the top-level tests"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

# Cover points of the test plan, each hit when any of its sources counts once
# A source is either a cover property of dv/cover (its label) or a count that
# the model prints on a cover: line of the test log.
PLAN_POINTS = [
    ("Uncertain change, old answer", ["log:old_answers"]),
    ("Uncertain change, new answer", ["log:new_answers"]),
    ("Key accepted as a completion leaves", ["key_at_completion"]),
    ("Result queue full, lane 0", ["result_queue_full_lane0"]),
    ("Result queue full, lane 1", ["result_queue_full_lane1"]),
    ("Completion queue full", ["completion_queue_full"]),
    ("Code 1 (Bad opcode)", ["code_bad_opcode"]),
    ("Code 2 (Bad frame)", ["code_bad_frame"]),
    ("Code 3 (Bad field)", ["code_bad_field"]),
    ("Code 6 (Unsupported)", ["code_unsupported"]),
    ("Code 10 (Not a member)", ["code_not_member"]),
    ("Code 11 (Group full)", ["code_group_full"]),
    ("Code 12 (Member exists)", ["code_member_exists"]),
    ("No change on a route delete", ["no_change_route_delete"]),
    ("No change on a /0 delete", ["no_change_default_delete"]),
    ("No change on a member add", ["no_change_member_add"]),
    ("Route command beside a default change", ["route_beside_default_change"]),
    ("Member add, first-pass move", ["first_pass_move"]),
    ("Member add, second-pass move", ["second_pass_move"]),
    ("Member remove to a member at quota", ["remove_gives_at_quota"]),
    ("Result stall across a route command",
     ["result_stall_over_route_lane0", "result_stall_over_route_lane1"]),
    ("Reset inside a multi-beat command", ["reset_in_frame"]),
]

# Cover points of the route-ACL build, all taken from the model's cover: lines
ACL_POINTS = [
    ("Code 7 (Not found)", ["log:code_7"]),
    ("Code 8 (Table full)", ["log:code_8"]),
    ("Code 9 (Stage full)", ["log:code_9"]),
    ("Code 13 (Rule exists)", ["log:code_13"]),
    ("Code 14 (Table busy)", ["log:code_14"]),
    ("Result with a rule hit", ["log:rule_hits"]),
    ("Result with a commit in flight", ["log:commit_in_flight"]),
    ("Commit in flight, old view", ["log:old_views"]),
    ("Commit in flight, new view", ["log:new_views"]),
]

POINT_SETS = {"route": PLAN_POINTS, "acl": ACL_POINTS}

LOG_COVER = re.compile(
    r"cover: (\d+) results with a change in flight, (\d+) old and (\d+) new answers")
LOG_CODES = re.compile(r"^cover: completions by code:(.*)$", re.M)
LOG_CODE = re.compile(r"code (\d+): (\d+)")
LOG_ACL = re.compile(
    r"cover: (\d+) results with a rule hit, (\d+) with a commit in flight, "
    r"(\d+) old and (\d+) new views where they differ, (\d+) optional table full")
RESULT_LINE = re.compile(r"^(\d+) passed, (\d+) failed", re.M)


def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="coverage build folder")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--root", default="rtl/", help="source folder that counts")
    parser.add_argument("--holes", type=int, default=15, help="largest holes to list")
    parser.add_argument("--points", choices=sorted(POINT_SETS), default="route",
                        help="cover points of the build")
    parser.add_argument("--groups", nargs="*", default=["rtl/acl/", "rtl/cnt/"],
                        help="folders with their own subtotal")
    parser.add_argument("tests", nargs="+")
    return parser.parse_args()


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    problems = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            where = fields[0]
            reason = fields[1].strip() if len(fields) > 1 else ""
            name, _, span = where.partition(":")
            if not reason:
                problems.append(f"{path}:{number}: exclusion without a reason")
            if not os.path.isfile(name):
                problems.append(f"{path}:{number}: no file {name}")
            lines = line_set(span) if span else None
            exclusions.append((name, lines, reason))
    return exclusions, problems


def excluded(exclusions, name, lines):
    for file_name, span, _ in exclusions:
        if file_name == name and (span is None or lines <= span):
            return True
    return False


def read_points(path):
    # Keys hold fields as \x01name\x02value, counts follow the quoted key
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, _, count = raw.rstrip("\n")[3:].rpartition("' ")
            fields = dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)
            fields["count"] = int(count)
            points.append(fields)
    return points


def main():
    arguments = parse_arguments()
    run_dir = os.path.join(arguments.dir, "run")
    failed = False

    # Check every run
    print(f"coverage: {len(arguments.tests)} tests")
    data_files = []
    missing = 0
    log_counts = collections.Counter()
    for test in arguments.tests:
        status_path = os.path.join(run_dir, f"{test}.status")
        data_path = os.path.join(run_dir, f"{test}.dat")
        log_path = os.path.join(run_dir, f"{test}.log")
        status = open(status_path).read().strip() if os.path.exists(status_path) else "none"
        log = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
        results = RESULT_LINE.findall(log)
        summary = f"{results[-1][0]} passed, {results[-1][1]} failed" if results else "no result"
        if status != "0" or not os.path.exists(data_path):
            print(f"coverage: {test} FAILED ({summary}, exit {status}), its data is missing")
            missing += 1
            failed = True
            continue
        data_files.append(data_path)
        for match in LOG_COVER.finditer(log):
            log_counts["log:old_answers"] += int(match.group(2))
            log_counts["log:new_answers"] += int(match.group(3))
        for match in LOG_CODES.finditer(log):
            for code, count in LOG_CODE.findall(match.group(1)):
                log_counts[f"log:code_{code}"] += int(count)
        for match in LOG_ACL.finditer(log):
            names = ["rule_hits", "commit_in_flight", "old_views", "new_views",
                     "table_full_optional"]
            for name, count in zip(names, match.groups()):
                log_counts[f"log:{name}"] += int(count)
    if not data_files:
        print("coverage: FAILED, no data file")
        return 1

    # Merge with verilator_coverage
    merged = os.path.join(arguments.dir, "merged.dat")
    print(f"coverage: merging {len(data_files)} data files into {merged}")
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True)
    annotate = os.path.join(arguments.dir, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                   check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    exclusions, problems = read_exclusions(arguments.exclusions)
    for problem in problems:
        print(f"coverage: {problem}")
    failed = failed or bool(problems)

    # Fold instances into source points and source lines
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    user_counts = collections.Counter()
    for point in points:
        page = point.get("page", "")
        name = point.get("f", "")
        if page.startswith("v_user/"):
            user_counts[point.get("o", "")] += point["count"]
            continue
        if not name.startswith(arguments.root):
            continue
        lines = line_set(point.get("S", "") or point.get("l", "0"))
        if excluded(exclusions, name, lines):
            continue
        if page.startswith("v_line/"):
            for line in lines:
                if excluded(exclusions, name, {line}):
                    continue
                line_hits[name][line] = line_hits[name].get(line, False) or point["count"] > 0
        elif page.startswith("v_branch/"):
            source = (point.get("l"), point.get("n"), point.get("o"))
            branch_hits[name][source] = branch_hits[name].get(source, False) or point["count"] > 0

    # Report per file
    totals = [0, 0, 0, 0]
    group_totals = {group: [0, 0, 0, 0] for group in arguments.groups}
    holes = []
    print(f"{'file':44} {'lines':>13} {'branches':>13}")
    for name in sorted(set(line_hits) | set(branch_hits)):
        lines = line_hits[name]
        branches = branch_hits[name]
        line_hit = sum(lines.values())
        branch_hit = sum(branches.values())
        totals[0] += line_hit
        totals[1] += len(lines)
        totals[2] += branch_hit
        totals[3] += len(branches)
        for group, counts in group_totals.items():
            if name.startswith(group):
                for index, value in enumerate((line_hit, len(lines), branch_hit, len(branches))):
                    counts[index] += value
        print(f"{name:44} {line_hit:6}/{len(lines):<6} {branch_hit:6}/{len(branches):<6}")

        # Group missed lines into ranges
        missed = sorted(line for line, hit in lines.items() if not hit)
        start = previous = None
        for line in missed + [None]:
            if previous is not None and (line is None or line > previous + 3):
                holes.append((previous - start + 1, name, start, previous))
                start = None
            if line is not None and start is None:
                start = line
            previous = line

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    # Subtotals of the listed folders
    for group, counts in group_totals.items():
        if counts[1] or counts[3]:
            print(f"coverage: {group:12} lines {counts[0]}/{counts[1]} "
                  f"({percent(counts[0], counts[1]):.1f}%), branches {counts[2]}/{counts[3]} "
                  f"({percent(counts[2], counts[3]):.1f}%)")

    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"coverage: lines {totals[0]}/{totals[1]} ({line_percent:.1f}%), "
          f"branches {totals[2]}/{totals[3]} ({branch_percent:.1f}%), "
          f"{len(exclusions)} exclusions, minimum {arguments.min:.0f}%")

    # List the largest holes
    print(f"coverage: largest unhit line ranges (annotated sources in {annotate})")
    for size, name, first, last in sorted(holes, reverse=True)[:arguments.holes]:
        print(f"  {name}:{first}-{last} ({size} lines)")

    # Report the cover points of the test plan
    counts = dict(user_counts)
    counts.update(log_counts)
    missed_points = 0
    plan_points = POINT_SETS[arguments.points]
    for label, sources in plan_points:
        count = sum(counts.get(source, 0) for source in sources)
        known = all(source in user_counts or source.startswith("log:") for source in sources)
        if not known:
            state = "NOT MEASURED"
            missed_points += 1
        elif count:
            state = f"hit {count}"
        else:
            state = "MISSED"
            missed_points += 1
        print(f"cover: {label:40} {state}")

    if line_percent < arguments.min or branch_percent < arguments.min:
        print(f"coverage: FAILED, below {arguments.min:.0f}%")
        failed = True
    if missed_points:
        print(f"coverage: FAILED, {missed_points} of {len(plan_points)} cover points missed")
        failed = True
    if missing:
        print(f"coverage: FAILED, {missing} of {len(arguments.tests)} tests left no data file")
    if not failed:
        print("coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
