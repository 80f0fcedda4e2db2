#!/usr/bin/env python3
"""Code and cover-point coverage of the top-level builds and the RAM unit test"""

import argparse
import collections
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

# Cover points of the route-ACL build
ACL_POINTS = [
    ("Code 7 (Not found)", ["code_not_found"]),
    ("Code 8 (Table full)", ["code_table_full"]),
    ("Code 9 (Stage full)", ["code_stage_full"]),
    ("Code 13 (Rule exists)", ["log:code_13"]),
    ("Code 14 (Table busy)", ["log:code_14"]),
    ("Displacement path of three moves or more", ["path_several_moves"]),
    ("Displacement path ending in the stash", ["path_to_stash"]),
    ("Table full", ["table_full"]),
    ("Commit while lookups run", ["commit_with_lookups"]),
    ("Discard", ["discard"]),
    ("Normalization after a commit", ["normalize_after_commit"]),
    ("Rule hit from the stash", ["hit_from_stash"]),
    ("Rule hit from way 0", ["hit_from_way0"]),
    ("Rule hit from way 1", ["hit_from_way1"]),
    ("Rank tie broken by identifier across two tables", ["rank_tie_by_id"]),
    ("Two increments of one rule in one cycle", ["double_increment"]),
    ("Counter read while both lanes increment it", ["read_during_increments"]),
    ("Result with a rule hit", ["log:rule_hits"]),
    ("Result with a commit in flight", ["log:commit_in_flight"]),
    ("Commit in flight, old view", ["log:old_views"]),
    ("Commit in flight, new view", ["log:new_views"]),
]

POINT_SETS = {"route": PLAN_POINTS, "acl": ACL_POINTS, "pool": (), "tiles": (), "ram": ()}

# Shared folders that fail the gate below the minimum, as the whole RTL does
SHARED_FOLDERS = ("rtl/pkg/", "rtl/prim/")

LOG_COVER = re.compile(
    r"cover: (\d+) results with a change in flight, (\d+) old and (\d+) new answers")
LOG_CODES = re.compile(r"^cover: completions by code:(.*)$", re.M)
LOG_CODE = re.compile(r"code (\d+): (\d+)")
LOG_ACL = re.compile(
    r"cover: (\d+) results with a rule hit, (\d+) with a commit in flight, "
    r"(\d+) old and (\d+) new views where they differ, (\d+) optional table full")
RESULT_LINE = re.compile(r"^(\d+) passed, (\d+) failed", re.M)

# One exclusion: the file, the code it names, then the reason
# The code is a quoted piece of exactly one source line, which names that
# line and the block it opens, or line, then or else and a quoted piece,
# which name the line alone or one arm of its ?: operators, or "function
# <name>" or "task <name>". It may be followed by "in" and a second such
# selector, inside whose code the first is looked up.
SELECTOR = r'(?:(?:function|task)\s+\w+|(?:(?:line|then|else)\s+)?"[^"]+")'
EXCLUSION = re.compile(
    rf'^(?P<file>\S+)\s+(?P<code>{SELECTOR})(?:\s+in\s+(?P<scope>{SELECTOR}))?(?:\s+(?P<reason>.*))?$')
OPENS = {"begin", "case", "casez", "casex", "function", "task", "fork"}
CLOSES = {"end", "endcase", "endfunction", "endtask", "join", "join_any", "join_none"}
KEYWORD = re.compile(r"\b(" + "|".join(sorted(OPENS | CLOSES)) + r")\b")


def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", required=True, help="folder of the test logs and statuses")
    parser.add_argument("--out", required=True, help="folder of the merged data and annotation")
    parser.add_argument("--build", nargs=4, action="append", required=True,
                        metavar=("NAME", "DIR", "EXCLUSIONS", "TESTS"),
                        help="a build: its name (" + ", ".join(POINT_SETS) + "), its testbench "
                             "folder with the data files in cov/, its exclusions and its tests")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--root", default="rtl/", help="source folder that counts")
    parser.add_argument("--holes", type=int, default=15, help="largest holes to list")
    return parser.parse_args()


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def code_of(line):
    return " ".join(line.split("//", 1)[0].split())


def block_end(lines, start):
    """Last line of the code that begins on line index start.

    A line runs on while its parentheses are open. If it opens begin, case,
    function or task, the code runs to the matching end, but an end that
    starts another arm ("end else begin") is left to that arm.
    """
    index = start
    text = code_of(lines[index])
    while text.count("(") > text.count(")") and index + 1 < len(lines):
        index += 1
        text += " " + code_of(lines[index])
    words = KEYWORD.findall(text)
    if words and words[0] in CLOSES:
        words = words[1:]
    depth = sum(1 if word in OPENS else -1 for word in words)
    while depth > 0 and index + 1 < len(lines):
        index += 1
        for word in KEYWORD.findall(code_of(lines[index])):
            depth += 1 if word in OPENS else -1
            if depth == 0:
                break
    if index > start and re.match(r"end\s+else\b", code_of(lines[index])):
        index -= 1
    return index


def find(lines, selector, ranges):
    """Spans of the code that a selector names inside the given line ranges."""
    whole = selector.startswith(('"', "function", "task"))
    if not whole:
        selector = selector.split(None, 1)[1]
    if selector.startswith('"'):
        text = " ".join(selector[1:-1].split())
        matches = lambda line: text in code_of(line)
    else:
        kind, name = selector.split()
        header = re.compile(rf"\b{kind}\b.*\b{re.escape(name)}\s*[(;]")
        matches = lambda line: header.search(code_of(line))
    found = sorted({index for first, last in ranges for index in range(first, last + 1)
                    if matches(lines[index])})
    return [(index, block_end(lines, index) if whole else index) for index in found]


def read_exclusions(path):
    """Line ranges of every exclusion, with the problems found."""
    exclusions = []
    problems = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            match = EXCLUSION.match(text)
            if not match:
                problems.append(f"{where}: cannot read the exclusion")
                continue
            name = match["file"]
            label = match["code"] + (f" in {match['scope']}" if match["scope"] else "")
            if not (match["reason"] or "").strip():
                problems.append(f"{where}: {label} has no reason")
            if not os.path.isfile(name):
                problems.append(f"{where}: no file {name}")
                continue
            lines = open(name, errors="replace").read().split("\n")

            # Find the scope, then the code inside it
            # A scope may name several blocks, but the code must be unique in them.
            ranges = [(0, len(lines) - 1)]
            if match["scope"]:
                ranges = find(lines, match["scope"], ranges)
            spans = find(lines, match["code"], ranges)
            if not spans:
                problems.append(f"{where}: the code is gone, no line of {name} matches {label}")
                continue
            if len(spans) > 1:
                problems.append(f"{where}: {label} matches {len(spans)} lines of {name}")
                continue
            span = spans[0]
            arm = {"then": "cond_then", "else": "cond_else"}.get(match["code"].split()[0])
            exclusions.append((name, set(range(span[0] + 1, span[1] + 2)), arm, where))
    return exclusions, problems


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


def read_runs(results, data_dir, tests, log_counts):
    """Data files of the passing runs, adding their log counts, and the failed runs."""
    data_files = []
    failed = []
    for test in tests:
        status_path = os.path.join(results, f"{test}.status")
        log_path = os.path.join(results, f"{test}.log")
        data_path = os.path.join(data_dir, f"{test}.dat")
        status = open(status_path).read().strip() if os.path.exists(status_path) else "none"
        log = open(log_path, errors="replace").read() if os.path.exists(log_path) else ""
        results_found = RESULT_LINE.findall(log)
        summary = (f"{results_found[-1][0]} passed, {results_found[-1][1]} failed"
                   if results_found else "no result")
        if status != "0" or not os.path.exists(data_path):
            print(f"coverage: {test} FAILED ({summary}, exit {status}), its data is missing")
            failed.append(test)
            continue
        print(f"coverage: {test} passed ({summary})")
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
    return data_files, failed


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(counts):
    return (f"lines {counts[0]}/{counts[1]} ({percent(counts[0], counts[1]):.1f}%), "
            f"branches {counts[2]}/{counts[3]} ({percent(counts[2], counts[3]):.1f}%)")


def fold(points, root, by_file, used):
    """Line and branch hits per source file, leaving out the excluded code."""
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    excluded_hits = set()
    for point in points:
        page = point.get("page", "")
        name = point.get("f", "")
        if not name.startswith(root) or page.startswith("v_user/"):
            continue
        lines = line_set(point.get("S", "") or point.get("l", "0"))
        if page.startswith("v_line/"):
            # A block that lies wholly in an exclusion must never run
            if point["count"] and any(lines <= span for span, arm, _ in by_file.get(name, [])
                                      if arm is None):
                excluded_hits.add((name, min(lines)))
            for line in lines:
                spans = [label for span, arm, label in by_file.get(name, [])
                         if line in span and arm is None]
                if spans:
                    used.update(spans)
                    continue
                line_hits[name][line] = line_hits[name].get(line, False) or point["count"] > 0
        elif page.startswith("v_branch/"):
            spans = [label for span, arm, label in by_file.get(name, [])
                     if lines <= span and arm in (None, point.get("o"))]
            if spans:
                used.update(spans)
                if point["count"]:
                    excluded_hits.add((name, min(lines)))
                continue
            source = (point.get("l"), point.get("n"), point.get("o"))
            branch_hits[name][source] = branch_hits[name].get(source, False) or point["count"] > 0
    return line_hits, branch_hits, excluded_hits


def totals_of(line_hits, branch_hits, select=lambda name: True):
    counts = [0, 0, 0, 0]
    for name in set(line_hits) | set(branch_hits):
        if select(name):
            lines = line_hits.get(name, {})
            branches = branch_hits.get(name, {})
            counts[0] += sum(lines.values())
            counts[1] += len(lines)
            counts[2] += sum(branches.values())
            counts[3] += len(branches)
    return counts


def main():
    arguments = parse_arguments()
    os.makedirs(arguments.out, exist_ok=True)
    failed = False
    log_counts = collections.Counter()
    user_counts = collections.Counter()
    merged_lines = collections.defaultdict(dict)
    merged_branches = collections.defaultdict(dict)
    merged_files = []
    builds = [name for name, _, _, _ in arguments.build]

    for name, folder, exclusion_path, test_text in arguments.build:
        tests = test_text.split()
        print(f"coverage: {name} build, {len(tests)} tests")

        # Check every run of the build
        data_files, failed_runs = read_runs(arguments.results, os.path.join(folder, "cov"),
                                            tests, log_counts)
        if failed_runs:
            print(f"coverage: FAILED, {len(failed_runs)} of {len(tests)} {name} tests "
                  "failed or left no data file")
            failed = True
        if not data_files:
            print(f"coverage: FAILED, no data file of the {name} build")
            failed = True
            continue

        # Merge the runs with verilator_coverage
        merged = os.path.join(arguments.out, f"{name}.dat")
        print(f"coverage: merging {len(data_files)} data files into {merged}")
        subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True)
        merged_files.append(merged)
        points = read_points(merged)

        # Place the exclusions on today's sources
        exclusions, problems = read_exclusions(exclusion_path)
        for problem in problems:
            print(f"coverage: {problem}")
        failed = failed or bool(problems)
        by_file = collections.defaultdict(list)
        for file_name, span, arm, where in exclusions:
            by_file[file_name].append((span, arm, where))

        used = set()
        line_hits, branch_hits, excluded_hits = fold(points, arguments.root, by_file, used)
        for file_name, span, arm, where in exclusions:
            if where not in used:
                print(f"coverage: note, {where} excludes no point of the {name} build")
        for file_name, line in sorted(excluded_hits):
            print(f"coverage: note, excluded code at {file_name}:{line} ran in the {name} build")
        print(f"coverage: {name} build, {figure(totals_of(line_hits, branch_hits))}, "
              f"{len(exclusions)} exclusions")

        # Merge per file: counted where any build counts it, hit where any build hit it
        for point in points:
            if point.get("page", "").startswith("v_user/"):
                user_counts[point.get("o", "")] += point["count"]
        for file_name, lines in line_hits.items():
            for line, hit in lines.items():
                merged_lines[file_name][line] = merged_lines[file_name].get(line, False) or hit
        for file_name, branches in branch_hits.items():
            for source, hit in branches.items():
                merged_branches[file_name][source] = (merged_branches[file_name].get(source, False)
                                                      or hit)

    if not merged_files:
        return 1
    annotate = os.path.join(arguments.out, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1"]
                   + merged_files, check=True, stdout=subprocess.DEVNULL)

    # Report per file and collect the holes
    holes = []
    print(f"{'file':44} {'lines':>13} {'branches':>13}")
    for name in sorted(set(merged_lines) | set(merged_branches)):
        lines = merged_lines.get(name, {})
        branches = merged_branches.get(name, {})
        print(f"{name:44} {sum(lines.values()):6}/{len(lines):<6} "
              f"{sum(branches.values()):6}/{len(branches):<6}")
        missed = sorted(line for line, hit in lines.items() if not hit)
        start = previous = None
        for line in missed + [None]:
            if previous is not None and (line is None or line > previous + 3):
                holes.append((previous - start + 1, name, start, previous))
                start = None
            if line is not None and start is None:
                start = line
            previous = line

    # Every unit folder must reach the minimum on its own
    units = sorted({"/".join(name.split("/")[:2]) + "/"
                    for name in set(merged_lines) | set(merged_branches)} | set(SHARED_FOLDERS))
    low_units = []
    low_shared = []
    for unit in units:
        counts = totals_of(merged_lines, merged_branches, lambda name: name.startswith(unit))
        low = (percent(counts[0], counts[1]) < arguments.min
               or percent(counts[2], counts[3]) < arguments.min)
        if unit in SHARED_FOLDERS and counts[1] == 0:
            low = True
            print(f"coverage: {unit:12} has no counted line")
        if low:
            (low_shared if unit in SHARED_FOLDERS else low_units).append(unit)
        print(f"coverage: {unit:12} {figure(counts)}" + (" BELOW MINIMUM" if low else ""))
    overall = totals_of(merged_lines, merged_branches)
    print(f"coverage: {' and '.join(builds)} merged, {figure(overall)}, "
          f"minimum {arguments.min:.0f}% over the RTL and in {' and '.join(SHARED_FOLDERS)}, "
          f"aim {arguments.min:.0f}% in every other unit folder")

    # List the largest holes
    print(f"coverage: largest unhit line ranges (annotated sources in {annotate})")
    for size, name, first, last in sorted(holes, reverse=True)[:arguments.holes]:
        print(f"  {name}:{first}-{last} ({size} lines)")

    # Report the cover points of each build
    counts = dict(user_counts)
    counts.update(log_counts)
    missed_points = 0
    total_points = 0
    for build in builds:
        for label, sources in POINT_SETS[build]:
            total_points += 1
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
            print(f"cover: {label:48} {state}")

    # Gate on the whole RTL and the shared folders, and report the unit folders below the aim
    if percent(overall[0], overall[1]) < arguments.min or percent(overall[2], overall[3]) < arguments.min:
        print(f"coverage: FAILED, the RTL is below {arguments.min:.0f}%")
        failed = True
    if low_shared:
        print(f"coverage: FAILED, shared folders below {arguments.min:.0f}%: {' '.join(low_shared)}")
        failed = True
    if low_units:
        print(f"coverage: unit folders below the {arguments.min:.0f}% aim: {' '.join(low_units)}")
    if missed_points:
        print(f"coverage: FAILED, {missed_points} of {total_points} cover points missed")
        failed = True
    if not failed:
        print("coverage: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
