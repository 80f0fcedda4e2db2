#!/usr/bin/env python3
"""Layout summary, one line per run."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def parse_layout(path):
    figures = {}
    patterns = [
        (r"cells (\d+) macros (\d+) area ([\d.]+) die ([\d.]+)",
         lambda m: {"cells": m[1], "macros": m[2], "area": m[3], "die": m[4]}),
        (r"nets (\d+) routed (\d+)", lambda m: {"nets": m[1], "routed": m[2]}),
        (r"clock (WC|BC) sinks (-?[\d.]+) (-?[\d.]+)",
         lambda m: {f"early {m[1]}": m[2], f"late {m[1]}": m[3]}),
        (r"port_clk early (-?[\d.]+) late (-?[\d.]+)", lambda m: {"early": m[1], "late": m[2]}),
        (r"(setup|hold) (WC|BC) (-?[\d.]+)", lambda m: {f"{m[1]} {m[2]}": m[3]}),
        (r"hold (WC|BC) (inputs|outputs) (-?[\d.]+)", lambda m: {f"hold {m[1]} {m[2]}": m[3]}),
    ]
    for line in read_text(path).splitlines():
        for pattern, fields in patterns:
            match = re.fullmatch(pattern, line.strip())
            if match is not None:
                figures.update({name: float(value) for name, value in fields(match).items()})
                break
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    wanted = ["cells", "macros", "area", "die", "nets", "routed", "early", "late"]
    for corner in CORNERS:
        wanted += [f"setup {corner}", f"hold {corner}", f"early {corner}", f"late {corner}",
                   f"hold {corner} inputs", f"hold {corner} outputs"]
    for name in wanted:
        if name not in figures:
            raise ReportError(f"{path}: no {name} figure")
    return figures


def parse_drc(path):
    metrics = json.loads(read_text(path))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


def netlist_ports(path):
    """Return the input and output port bits of the flat netlist."""
    text = read_text(path)
    modules = re.findall(r"^module\s+(\S+)\s*\((.*?)^endmodule", text, re.S | re.M)
    if len(modules) != 1:
        raise ReportError(f"{path}: {len(modules)} modules, expected one flat module")
    top, body = modules[0]
    inputs, outputs = set(), set()
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+?)\s*;", body, re.M):
        bits = [name] if msb == "" else [
            f"{name}[{bit}]" for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1)]
        (inputs if direction == "input" else outputs).update(bits)
    if not inputs or not outputs:
        raise ReportError(f"{path}: no ports of {top}")
    return inputs, outputs


def sdc_delays(path):
    """Return the port bits with a minimum and with a maximum delay, per command."""
    delays = {(command, limit): set() for command in ("set_input_delay", "set_output_delay")
              for limit in ("min", "max")}
    clocks = set()
    for line in read_text(path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock":
            match = re.search(r"\[get_ports \{?([^}\]]+)\}?\]", line)
            if match is not None:
                clocks.update(match[1].split())
            elif "-name" not in words:
                raise ReportError(f"{path}: cannot parse '{line}'")
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        match = re.search(r"\[get_ports \{([^}]+)\}\]\s*$", line)
        if match is None:
            raise ReportError(f"{path}: cannot parse '{line}'")
        limits = [limit for limit in ("min", "max") if f"-{limit}" in words] or ["min", "max"]
        for limit in limits:
            delays[(words[0], limit)].update(match[1].split())
    return delays, clocks


def port_clock_latency(path):
    """Return the early and late source latency of port_clk in the SDC."""
    latency = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if not words or words[0] != "set_clock_latency" or "port_clk" not in line:
            continue
        match = re.fullmatch(r"set_clock_latency (.*?)(-?[\d.]+) \[get_clocks \{port_clk\}\]",
                             line.strip())
        if match is None or "-source" not in match[1].split():
            raise ReportError(f"{path}: cannot parse '{line}'")
        flags = match[1].split()
        edges = [edge for edge in ("early", "late") if f"-{edge}" in flags] or ["early", "late"]
        for edge in edges:
            latency[edge] = float(match[2])
    return latency


def check_ports(netlist, sdc):
    inputs, outputs = netlist_ports(netlist)
    delays, clocks = sdc_delays(sdc)
    inputs -= clocks
    missing = []
    for command, ports in (("set_input_delay", inputs), ("set_output_delay", outputs)):
        for limit in ("min", "max"):
            missing += [f"{port} {limit}" for port in sorted(ports - delays[(command, limit)])]
    return len(inputs) + len(outputs), missing


def summarize(work_home, run):
    base = Path(work_home)
    reports = base / "reports" / "asap7" / run / "base"
    logs = base / "logs" / "asap7" / run / "base"
    results = base / "results" / "asap7" / run / "base"
    # Refuse a run whose repairs saw an ideal port clock
    sdc = results / "6_final.sdc"
    latency = port_clock_latency(sdc)
    if latency.get("early", 0.0) <= 0.0 or latency.get("late", 0.0) <= 0.0:
        raise ReportError(f"{sdc}: port clock latency unset, port_clk is "
                          f"{latency or 'ideal'}")

    figures = parse_layout(reports / "6_layout.rpt")
    drc = parse_drc(logs / "5_2_route.json")
    ports, missing = check_ports(results / "6_final.v", sdc)

    misses = []
    if figures["routed"] != figures["nets"]:
        misses.append(f"{int(figures['nets'] - figures['routed'])} nets unrouted")
    if drc != 0:
        misses.append(f"{drc} DRC")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if figures[f"{check} {corner}"] < 0:
                misses.append(f"{check} {corner}")
    if missing:
        misses.append(f"{len(missing)} port delays missing, first {missing[0]}")

    slack = " ".join(f"{check} {corner} {figures[f'{check} {corner}']:+.1f}"
                     for check in ("setup", "hold") for corner in CORNERS)
    slack += " port hold " + " ".join(
        f"{corner} in {figures[f'hold {corner} inputs']:+.1f} out {figures[f'hold {corner} outputs']:+.1f}"
        for corner in CORNERS)
    sinks = " ".join(f"{corner} {figures[f'early {corner}']:.1f}-{figures[f'late {corner}']:.1f}"
                     for corner in CORNERS)
    clocks = (f"sinks {sinks} ps port_clk {figures['early']:.1f}/{figures['late']:.1f} ps "
              f"(repair {latency['early']:.1f}/{latency['late']:.1f})")
    verdict = "met" if not misses else "MISSED: " + ", ".join(misses)
    print(f"pnr {run}: cells {int(figures['cells'])} macros {int(figures['macros'])} "
          f"area {figures['area']:.1f} um2 die {figures['die']:.1f} um2 "
          f"nets {int(figures['routed'])}/{int(figures['nets'])} routed drc {drc} "
          f"{slack} ps ports {ports - len({entry.split()[0] for entry in missing})}/{ports} "
          f"min+max, {clocks}, {verdict}")
    return not misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work_home", help="WORK_HOME of the flow")
    parser.add_argument("runs", nargs="+", help="run name, the UNIT of the flow")
    args = parser.parse_args()
    status = 0
    for run in args.runs:
        try:
            if not summarize(args.work_home, run):
                status = max(status, 1)
        except ReportError as error:
            print(f"pnr {run}: FAILED, {error}")
            status = 2
    sys.exit(status)


if __name__ == "__main__":
    main()
