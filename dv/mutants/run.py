#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
BUILD = ROOT / "build" / "mutants"
COLUMNS = ["id", "file", "line", "old", "new", "operator", "class", "test", "status"]
COPIED = ["rtl", "dv", "sw"]
TIMEOUT = int(os.environ.get("MUTANTS_TIMEOUT", "1200"))

SIM_FLAGS = "+verilator+rand+reset+2 +verilator+seed+7"
VERILATOR = "verilator --binary --timing --assert -Wall --x-assign unique --x-initial unique -j 2"
TESTS = {
    "lookup/tb_gr_lkfe": "bash dv/unit/lookup/run.sh tb_gr_lkfe",
    "lookup/tb_gr_nhop": "bash dv/unit/lookup/run.sh tb_gr_nhop",
    "lookup/tb_gr_pool": "bash dv/unit/lookup/run.sh tb_gr_pool",
    "walk": "sh dv/unit/walk/run.sh",
    "cmd": "make -C dv/unit/cmd test",
    "nhop_upd": "make -C dv/unit/nhop_upd test",
    "alloc": f"{VERILATOR} --Mdir build/alloc --top-module gr_alloc_tb -f dv/unit/alloc/gr_alloc_tb.f"
             f" -o gr_alloc_tb && build/alloc/gr_alloc_tb {SIM_FLAGS}",
    "build": f"{VERILATOR} -Wno-fatal --Mdir build/build --top-module tb_build -Idv/unit/build"
             f" -f dv/unit/build/tb_build.f -o tb_build && build/build/tb_build {SIM_FLAGS}",
    "acl": f"{VERILATOR} --timescale 1ns/1ps -MAKEFLAGS \"OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0\""
           f" -Idv/unit/acl --Mdir build/acl --top-module gr_acl_tb -f dv/unit/acl/gr_acl_tb.f"
           f" -o gr_acl_tb && build/acl/gr_acl_tb {SIM_FLAGS}",
    # Copy in the cuckoo properties, because the rule engine testbench needs them and the copy has no formal/
    "aclupd": f"mkdir -p formal && cp {ROOT}/formal/gr_cuckoo_sva.sv formal/ && make -C dv/unit/aclupd test",
    "aclupd_smoke": f"{VERILATOR} -MAKEFLAGS \"OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1\""
                    f" --Mdir build/aclupd_smoke --top-module gr_aclupd_smoke_tb"
                    f" -f dv/unit/aclupd_smoke/gr_aclupd_smoke_tb.f -o gr_aclupd_smoke_tb"
                    f" && build/aclupd_smoke/gr_aclupd_smoke_tb {SIM_FLAGS}",
    # Require a clean summary as well, because the counter testbench ends with $finish after a failure
    "cnt": f"{VERILATOR} --Mdir build/cnt --top-module gr_cnt_tb -f dv/unit/cnt/gr_cnt_tb.f"
           f" -o gr_cnt_tb && set -o pipefail && build/cnt/gr_cnt_tb {SIM_FLAGS} | tee build/cnt/sim.log"
           f" && grep -q '^[0-9]* passed, 0 failed$' build/cnt/sim.log",
}

print_lock = threading.Lock()


class JobSlots:
    """Job slots taken from the jobserver of the calling make, or a fixed count.

    The runner holds one implicit slot as a make job. Every further job reads
    one token from the jobserver and writes it back when it ends.
    """

    def __init__(self, jobs):
        self.lock = threading.Lock()
        self.implicit_free = True
        self.read_fd = self.write_fd = None
        self.local = None
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth="):
                self.connect(flag.split("=", 1)[1])
        if self.read_fd is None:
            self.local = threading.Semaphore(max(jobs, 1))

    def connect(self, auth):
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR)
            else:
                read_fd, write_fd = (int(number) for number in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            # Make closes the pipe of a recipe that it does not see as recursive
            self.read_fd = self.write_fd = None

    def describe(self, jobs):
        return "jobs from make" if self.local is None else f"{jobs} at a time"

    def acquire(self):
        if self.local is not None:
            self.local.acquire()
            return None
        with self.lock:
            if self.implicit_free:
                self.implicit_free = False
                return b""
        return os.read(self.read_fd, 1)

    def release(self, token):
        if self.local is not None:
            self.local.release()
        elif token == b"":
            with self.lock:
                self.implicit_free = True
        else:
            os.write(self.write_fd, token)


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
    for name in COPIED:
        shutil.copytree(BUILD / "source" / name, folder / name, symlinks=True)

    # Create the build folders, because Verilator makes only the last level of --Mdir
    for name in ("cmd", "nhopupd"):
        (folder / "build" / name).mkdir(parents=True)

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


def run_test(folder, test, log):
    """Run one unit test in a copy and return passed, failed, build error or time-out."""
    command = TESTS[test]

    # Hide the calling make, whose command-line variables would override those of the unit makefiles
    hidden = {"MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"}
    overrides = os.environ.get("MAKEFLAGS", "").partition(" -- ")[2]
    hidden |= {word.split("=", 1)[0] for word in overrides.split() if "=" in word}
    environment = {name: value for name, value in os.environ.items() if name not in hidden}
    with open(log, "w") as handle:
        process = subprocess.Popen(["bash", "-c", command], cwd=folder, stdout=handle, env=environment,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            returncode = process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            # End the whole group of this run, because make and the simulator outlive bash
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out"
    text = log.read_text(errors="replace")
    if "Exiting due to" in text or ": error:" in text:
        return "build error"
    return "passed" if returncode == 0 else "failed"


def baseline(test):
    folder = BUILD / ("base_" + test.replace("/", "_"))
    prepare(folder)
    start = time.time()
    outcome = run_test(folder, test, folder / "test.log")
    say(f"baseline {test}: {outcome} in {time.time() - start:.0f} s")
    return test, outcome


def mutant(row):
    folder = BUILD / row["id"]
    prepare(folder)
    start = time.time()
    note = apply(folder, row)
    if note is None:
        outcome = "line gone"
    else:
        outcome = run_test(folder, row["test"], folder / "test.log")
        outcome = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    seconds = time.time() - start
    say(f"{row['id']} {unit_of(row):6} {row['operator']:16} {row['file']}:{row['line']}: "
        f"{outcome} in {seconds:.0f} s{note or ''}")
    return row, outcome, seconds


def main():
    global BUILD, slots
    parser = argparse.ArgumentParser(description="Run the mutation table")
    parser.add_argument("--build", type=pathlib.Path, default=BUILD)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("units", nargs="*")
    arguments = parser.parse_args()
    BUILD = arguments.build.resolve()
    slots = JobSlots(arguments.jobs)

    rows = read_table()
    units = arguments.units or sorted({unit_of(row) for row in rows})
    selected = [row for row in rows if unit_of(row) in units and not row["status"].startswith("gone")]
    if not selected:
        print(f"mutants: no rows for units {' '.join(units)}")
        return 1
    print(f"mutants: {len(selected)} rows of units {' '.join(units)}, {slots.describe(arguments.jobs)}, "
          f"{TIMEOUT} s limit each", flush=True)

    # Snapshot the sources once, so that every run sees the same RTL
    shutil.rmtree(BUILD / "source", ignore_errors=True)
    for name in COPIED:
        shutil.copytree(ROOT / name, BUILD / "source" / name, symlinks=True)

    # Check each catching test on the unmodified copy, then run its mutants
    # A test starts its mutants as soon as its own baseline has passed, so
    # that one slow baseline does not hold back the others.
    tests = sorted({row["test"] for row in selected})
    futures = []
    with concurrent.futures.ThreadPoolExecutor(len(selected) + len(tests)) as pool:
        base = {pool.submit(in_slot, baseline, test): test for test in tests}
        for done in concurrent.futures.as_completed(base):
            test, outcome = done.result()
            own = [row for row in selected if row["test"] == test]
            if outcome == "passed":
                futures += [pool.submit(in_slot, mutant, row) for row in own]
                continue
            for row in own:
                say(f"{row['id']} {unit_of(row):6} not run, {test} fails on the unmodified RTL")
        results = [future.result() for future in futures]
    runnable = [row for row, _, _ in results]
    results.sort(key=lambda result: selected.index(result[0]))

    # Report per unit and in total
    with open(BUILD / "results.tsv", "w") as handle:
        for row, outcome, seconds in results:
            handle.write(f"{row['id']}\t{unit_of(row)}\t{row['test']}\t{outcome}\t{seconds:.0f}\n")
    for unit in units:
        own = [(outcome, seconds) for row, outcome, seconds in results if unit_of(row) == unit]
        counts = {name: sum(outcome == name for outcome, _ in own)
                  for name in ("killed", "survived", "build error", "time-out", "line gone")}
        print(f"mutants: {unit}: " + ", ".join(f"{count} {name}" for name, count in counts.items())
              + f", {sum(seconds for _, seconds in own):.0f} s")

    outcomes = [outcome for _, outcome, _ in results]
    survivors = [row for row, outcome, _ in results if outcome == "survived"]
    unwaived = [row["id"] for row in survivors if not row["status"].startswith("waived")]
    if unwaived:
        print(f"mutants: unwaived survivors: {' '.join(unwaived)}")
    failed = unwaived or len(runnable) < len(selected) or any(
        outcome in ("build error", "time-out", "line gone") for outcome in outcomes)
    print("mutants: " + ("failed" if failed else "passed"))
    print(f"{outcomes.count('killed')} killed, {outcomes.count('survived')} survived, "
          f"{outcomes.count('build error')} build errors, {outcomes.count('time-out')} time-outs, "
          f"{outcomes.count('line gone')} lines gone, {len(selected) - len(runnable)} not run")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
