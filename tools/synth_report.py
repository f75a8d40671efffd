#!/usr/bin/env python3
"""Timing summary of a gatesyn run of the core."""

import argparse
import os
import re
import sys
from collections import defaultdict

NUMBER = r"-?\d+(?:\.\d+)?"
WORST = re.compile(rf"^worst slack ({NUMBER})$")
ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
ESTIMATE_LINES = [
    ("module", re.compile(rf"^Module (\S+): period {NUMBER}, of which the aim leaves {NUMBER} unused$")),
    ("path", re.compile(rf"^Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
                        rf"is needed at {NUMBER}, slack ({NUMBER})$")),
    ("cell", re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+\s+\S+ \(.*\)$")),
    ("operator", re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+ bits, .+$")),
    ("text", re.compile(r"^(Figures \(ps, fF\): |Times count from |Cells have no names here|"
                        r"Operators that were built whole|\s+arrival\s+load\s+slew\s+pins\s+cell$)")),
    ("blank", re.compile(r"^\s*$")),
]


SUMMARY = re.compile(r"^Note: \[FLOW-040\] .*the clock of (\d+) ps is ([^,;]+), by an estimate of the layout")
LATEST = re.compile(r"^Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+), ")


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as report:
        return [line.rstrip("\n") for line in report]


def register_name(pin):
    """Name a register or port without bit indices, cell suffix and pin."""
    name = re.sub(r"\$_.*$", "", pin)
    name = re.sub(r"/(CLK|D|Q|QN)$", "", name)
    return re.sub(r"\[\d+\]", "", name)


def unit_of(pin):
    return pin.split("/")[0] if "/" in pin else "ports"


def read_worst(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if len(lines) != 1 or not WORST.match(lines[0]):
        raise ReportError(f"{path}: unparsed report: {lines!r}")
    return float(WORST.match(lines[0]).group(1))


def read_failing(path):
    endpoints = []
    for number, line in enumerate(read_lines(path), 1):
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        endpoints.append((float(match.group(2)), match.group(1), match.group(3)))
    return endpoints


def read_estimate(path):
    paths = []
    modules = 0
    for number, line in enumerate(read_lines(path), 1):
        for kind, pattern in ESTIMATE_LINES:
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        if kind == "module":
            modules += 1
        elif kind == "path":
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not modules or not paths:
        raise ReportError(f"{path}: no module or no path section")
    return paths


def read_summary(path):
    """Clock figure of the run's closing note, which prices long wires in full."""
    summary = latest = None
    for line in read_lines(path):
        if SUMMARY.match(line):
            summary = SUMMARY.match(line).group(2)
        elif LATEST.match(line):
            latest = LATEST.match(line).groups()
    if summary is None:
        raise ReportError(f"{path}: no clock figure in the closing note")
    return summary, latest


def worst_distinct(paths, count):
    worst = {}
    for slack, start, end in paths:
        pair = (register_name(start), register_name(end))
        worst[pair] = min(slack, worst.get(pair, slack))
    return sorted((slack, start, end) for (start, end), slack in worst.items())[:count]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("synth_dir", help="folder of the synthesis reports")
    parser.add_argument("--paths", type=int, default=20, help="distinct estimate paths listed")
    args = parser.parse_args()

    # Read the three reports
    try:
        worst = read_worst(os.path.join(args.synth_dir, "worst_slack.rpt"))
        failing = read_failing(os.path.join(args.synth_dir, "failing_endpoints.rpt"))
        estimate = read_estimate(os.path.join(args.synth_dir, "estimate.rpt"))
        summary, latest = read_summary(os.path.join(args.synth_dir, "synth.log"))
    except ReportError as error:
        print(f"synth: {error}")
        return 1
    if (worst < 0) != bool(failing):
        print(f"synth: worst slack {worst} does not match {len(failing)} failing endpoints")
        return 1

    # Failing endpoints before repair, by unit
    print(f"synth: worst setup slack before repair {worst:.1f} ps, {len(failing)} failing endpoints")
    units = defaultdict(list)
    for slack, endpoint, _ in failing:
        units[unit_of(endpoint)].append(slack)
    with open(os.path.join(args.synth_dir, "failing_units.rpt"), "w") as table:
        table.write(f"{'Unit':20} {'Failing':>8} {'Worst ps':>9}\n")
        for unit, slacks in sorted(units.items(), key=lambda item: min(item[1])):
            table.write(f"{unit:20} {len(slacks):8d} {min(slacks):9.1f}\n")

    # Worst distinct paths of the layout estimate
    rows = worst_distinct(estimate, args.paths)
    print(f"synth: worst slack of the layout estimate {rows[0][0]:.1f} ps, "
          f"{len(rows)} distinct paths of {len(estimate)} in its report")
    with open(os.path.join(args.synth_dir, "estimate_paths.rpt"), "w") as table:
        table.write(f"{'Slack ps':>9}  {'From':50} To\n")
        for slack, start, end in rows:
            table.write(f"{slack:9.1f}  {start:50} {end}\n")

    # Closing note of the run, whose wires are longer than the report's
    print(f"synth: closing note of the run: the clock is {summary}")
    if latest:
        print(f"synth: its latest path runs from {register_name(latest[0])} to {register_name(latest[1])}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
