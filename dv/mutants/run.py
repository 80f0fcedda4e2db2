#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import pathlib
import select
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "run", "status"]
COPIED = ["rtl", "dv", "sw", "formal", "Makefile"]
TIMEOUT = int(os.environ.get("MUTANTS_TIMEOUT", "5400"))

# Each catching test runs through the make target of its own CI step, so that
# the mutant and the step build and run the same model with the same
# arguments, apart from the compile jobs. The lookup step runs four
# testbenches, and a mutant runs only the one it needs.
TESTS = {
    "lookup/tb_gr_lkfe": ("lookup", "LOOKUP_TESTS=tb_gr_lkfe"),
    "lookup/tb_gr_nhop": ("lookup", "LOOKUP_TESTS=tb_gr_nhop"),
    "lookup/tb_gr_pool": ("lookup", "LOOKUP_TESTS=tb_gr_pool"),
    "walk": ("walk", ""),
    "cmd": ("cmd", ""),
    "nhop_upd": ("nhop_upd", ""),
    "alloc": ("alloc", ""),
    "build": ("build", ""),
    "build_model": ("build_model", ""),
    "build_lat": ("build_lat", ""),
    "acl": ("acl", ""),
    "aclupd": ("aclupd", ""),
    "aclupd_smoke": ("aclupd_smoke", ""),
    "cnt": ("cnt", ""),
    "ram": ("ram", ""),
    "prim": ("prim", ""),
}

print_lock = threading.Lock()


class JobSlots:
    """Job slots taken from the jobserver of the calling make, or a fixed count.

    The runner holds one implicit slot as a make job. Every further job reads
    one token from the jobserver and writes it back when it ends. No more than
    the given count run at once either way, so that the mutants of one step
    leave tokens for the long tests that make starts after them.

    A job that waits for a token also takes the implicit slot when it comes
    free. With few make jobs the jobserver can stay empty until the step
    ends, and a job blocked on it alone would wait for ever.
    """

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.implicit_free = True
        self.read_fd = self.write_fd = None
        self.cap = threading.Semaphore(max(jobs, 1))
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth="):
                self.connect(flag.split("=", 1)[1])

    def connect(self, auth):
        try:
            # Read the fifo without blocking, because other jobs race for its tokens
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
            else:
                read_fd, write_fd = (int(number) for number in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            # Make closes the pipe of a recipe that it does not see as recursive
            self.read_fd = self.write_fd = None

    def describe(self, jobs):
        return f"up to {jobs} at a time" + (" with jobs from make" if self.read_fd is not None else "")

    def acquire(self):
        self.cap.acquire()
        if self.read_fd is None:
            return None
        while True:
            with self.lock:
                if self.implicit_free:
                    self.implicit_free = False
                    return b""
            readable, _, _ = select.select([self.read_fd], [], [], 1.0)
            if not readable:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def release(self, token):
        if token == b"":
            with self.lock:
                self.implicit_free = True
        elif token is not None:
            os.write(self.write_fd, token)
        self.cap.release()


slots = None


def in_slot(function, *arguments):
    token = slots.acquire()
    try:
        return function(*arguments)
    finally:
        slots.release(token)


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def unit_of(row):
    return row["file"].split("/")[1]


def prepare(folder):
    """Copy the snapshot into a fresh folder with the test builds capped at two jobs."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        source = BUILD / "source" / name
        if source.is_dir():
            shutil.copytree(source, folder / name, symlinks=True)
        else:
            shutil.copy2(source, folder / name)

    # Cap the Verilator jobs of the copied test scripts to share the machine
    for script in list(folder.glob("dv/unit/*/run.sh")) + list(folder.glob("dv/unit/*/Makefile")):
        script.write_text(script.read_text().replace("-j 4", "-j 2"))


def apply(folder, row):
    """Apply the row to the copy, returning a note, or None if the line is gone."""
    path = folder / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"]) - 1
    note = ""
    if not (number < len(lines) and lines[number].strip() == row["old"]):
        # Accept a line that moved only if the old text is still unique in the file
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
        note = f" (moved to line {number + 1})"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    path.write_text("\n".join(lines))
    return note


def environment():
    """Environment of a test run in a copy."""
    # Hide the calling make, whose command-line variables would override those of the copied makefiles
    hidden = {"MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"}
    overrides = os.environ.get("MAKEFLAGS", "").partition(" -- ")[2]
    hidden |= {word.split("=", 1)[0] for word in overrides.split() if "=" in word}
    result = {name: value for name, value in os.environ.items() if name not in hidden}

    # Name the job server, so that a build waiting for a slot can lend its job
    for flag in os.environ.get("MAKEFLAGS", "").split():
        if flag.startswith("--jobserver-auth=fifo:"):
            result["CI_JOBSERVER"] = flag.split(":", 1)[1]

    # Keep the build slot wrapper of this checkout first on the path
    wrapper = str(ROOT / ".ci" / "bin")
    path = [entry for entry in result.get("PATH", "").split(":") if entry and entry != wrapper]
    result["PATH"] = ":".join([wrapper] + path)
    return result


def command_of(test):
    step, variables = TESTS[test]
    words = ["make", "--no-print-directory", f"test-{step}", "BUILD=build",
             f"TEST_TIMEOUT={TIMEOUT + 600}"]
    # Share the build slots of the calling make, which the copied makefile would otherwise replace
    for name in ("VERILATOR_SLOT_DIR", "VERILATOR_SLOTS"):
        if os.environ.get(name):
            words.append(f"{name}={os.environ[name]}")
    return words + variables.split()


def run_test(folder, test, log):
    """Run one test in a copy and return passed, failed, build error, crashed or time-out."""
    step = TESTS[test][0]
    results = folder / "build" / "results"
    with open(log, "w") as handle:
        process = subprocess.Popen(command_of(test), cwd=folder, stdout=handle, env=environment(),
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            # End the whole group of this run, because make and the simulator outlive the first process
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out"

    # Take the outcome from the status that the test target wrote
    status_file = results / f"{step}.status"
    step_log = results / f"{step}.log"
    if not status_file.exists() or not step_log.exists():
        return "build error"
    status = int(status_file.read_text().strip() or "-1")
    text = step_log.read_text(errors="replace")
    shutil.copy(step_log, log.with_name("step.log"))
    if "Exiting due to" in text or ": error:" in text:
        return "build error"
    if status == 0:
        return "passed"

    # Stop by timeout (124, or 137 after its kill) or by a signal is no failure of the test's checks
    if status in (124, 137) or status > 128:
        return "time-out" if status in (124, 137) else "crashed"
    return "failed"


def step_result(results, test):
    """Status and seconds of the CI step that ran this test on the unmodified sources."""
    step = TESTS[test][0]
    status_file = results / f"{step}.status"
    time_file = results / f"{step}.time"
    if not status_file.exists():
        return None, None
    seconds = int(time_file.read_text().split()[0]) if time_file.exists() else None
    return status_file.read_text().strip(), seconds


def baseline(test, results):
    """Check the test on the unmodified sources, from its CI step or by running it."""
    if results is not None:
        status, seconds = step_result(results, test)
        outcome = {None: "not run", "0": "passed"}.get(status, "failed")
        say(f"baseline {test}: {outcome} as step {TESTS[test][0]} in {results}"
            + (f", {seconds} s" if seconds is not None else ""))
        return test, outcome, seconds or 0
    folder = BUILD / ("base_" + test.replace("/", "_"))
    prepare(folder)
    start = time.time()
    outcome = run_test(folder, test, folder / "test.log")
    seconds = time.time() - start
    say(f"baseline {test}: {outcome} in {seconds:.0f} s")
    return test, outcome, seconds


def mutant(row):
    folder = BUILD / row["id"]
    prepare(folder)
    start = time.time()
    note = apply(folder, row)
    if note is None:
        outcome = "line gone"
    else:
        outcome = run_test(folder, row["run"], folder / "test.log")
        outcome = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    seconds = time.time() - start
    say(f"{row['id']} {unit_of(row):6} {row['operator']:16} {row['file']}:{row['line']}: "
        f"{outcome} by {row['run']} in {seconds:.0f} s{note or ''}")
    return row, outcome, seconds


def main():
    global BUILD, slots
    parser = argparse.ArgumentParser(description="Run the mutation table")
    parser.add_argument("--build", type=pathlib.Path, default=BUILD)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="mutants at a time (default one per core)")
    parser.add_argument("--results", type=pathlib.Path,
                        help="results folder of make test, whose steps serve as the baselines")
    parser.add_argument("--test", action="append", default=[],
                        help="run only the rows of this catching test or CI step (repeatable)")
    parser.add_argument("--id", action="append", default=[], help="run only this row (repeatable)")
    parser.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    BUILD = arguments.build.resolve()
    results = arguments.results.resolve() if arguments.results else None
    slots = JobSlots(arguments.jobs)

    # Select the rows by unit and by catching test
    rows = read_table()
    units = arguments.units or sorted({unit_of(row) for row in rows})
    selected = [row for row in rows if unit_of(row) in units and not row["status"].startswith("gone")]
    if arguments.test:
        selected = [row for row in selected
                    if row["test"] in arguments.test or TESTS[row["test"]][0] in arguments.test]
    if arguments.id:
        selected = [row for row in selected if row["id"] in arguments.id]
    if not selected:
        print(f"mutants: no rows for units {' '.join(units)} {' '.join(arguments.test)}")
        return 1
    tests = sorted({row["run"] for row in selected})
    print(f"mutants: {len(selected)} rows of {' '.join(tests)}, {slots.describe(arguments.jobs)}, "
          f"{TIMEOUT} s limit each", flush=True)

    # Snapshot the sources once, so that every run sees the same RTL
    shutil.rmtree(BUILD / "source", ignore_errors=True)
    (BUILD / "source").mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, BUILD / "source" / name, symlinks=True)
        else:
            shutil.copy2(ROOT / name, BUILD / "source" / name)

    # Check each catching test on the unmodified sources, then run its mutants
    # A test starts its mutants as soon as its own baseline has passed, so that
    # one slow baseline does not hold back the others. The tests with the
    # longest baselines start their mutants first.
    futures = []
    with concurrent.futures.ThreadPoolExecutor(len(selected) + len(tests)) as pool:
        if results is None:
            order = concurrent.futures.as_completed(
                [pool.submit(in_slot, baseline, test, None) for test in tests])
        else:
            order = sorted([pool.submit(baseline, test, results) for test in tests],
                           key=lambda future: -future.result()[2])
        for future in order:
            test, outcome, _ = future.result()
            own = [row for row in selected if row["run"] == test]
            if outcome == "passed":
                futures += [pool.submit(in_slot, mutant, row) for row in own]
                continue
            for row in own:
                say(f"{row['id']} {unit_of(row):6} not run, {test} did not pass on the unmodified RTL")
        results_list = [future.result() for future in futures]
    runnable = [row for row, _, _ in results_list]
    results_list.sort(key=lambda result: selected.index(result[0]))

    # Report per unit and in total
    with open(BUILD / "results.tsv", "w") as handle:
        for row, outcome, seconds in results_list:
            handle.write(f"{row['id']}\t{unit_of(row)}\t{row['run']}\t{outcome}\t{seconds:.0f}\n")
    for unit in units:
        own = [(outcome, seconds) for row, outcome, seconds in results_list if unit_of(row) == unit]
        if not own:
            continue
        counts = {name: sum(outcome == name for outcome, _ in own)
                  for name in ("killed", "survived", "build error", "crashed", "time-out", "line gone")}
        print(f"mutants: {unit}: " + ", ".join(f"{count} {name}" for name, count in counts.items())
              + f", {sum(seconds for _, seconds in own):.0f} s")

    outcomes = [outcome for _, outcome, _ in results_list]
    survivors = [row for row, outcome, _ in results_list if outcome == "survived"]
    unwaived = [row["id"] for row in survivors if not row["status"].startswith("waived")]
    if unwaived:
        print(f"mutants: unwaived survivors: {' '.join(unwaived)}")
    failed = unwaived or len(runnable) < len(selected) or any(
        outcome in ("build error", "crashed", "time-out", "line gone") for outcome in outcomes)
    print("mutants: " + ("failed" if failed else "passed"))
    print(f"{outcomes.count('killed')} killed, {outcomes.count('survived')} survived, "
          f"{outcomes.count('build error')} build errors, {outcomes.count('crashed')} crashed, "
          f"{outcomes.count('time-out')} time-outs, {outcomes.count('line gone')} lines gone, "
          f"{len(selected) - len(runnable)} not run")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
