#!/usr/bin/env python3
"""Sign-off table of the unit layouts."""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF_LINE = re.compile(
    r"^(?:(cells|unrouted) (\d+)|(area) (\d+(?:\.\d+)?)|(setup|hold) (\w+) (-?\d+(?:\.\d+)?))$")
NUMBER_LINE = {
    "equivalence.rpt": re.compile(r"^exit (\d+)$"),
    "registers.rpt": re.compile(r"^exit (\d+)$"),
    "time.rpt": re.compile(r"^seconds (\d+)$"),
}


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as report:
        return [line.rstrip("\n") for line in report]


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        if match.group(1):
            figures[match.group(1)] = int(match.group(2))
        elif match.group(3):
            figures["area"] = float(match.group(4))
        else:
            figures[(match.group(5), match.group(6))] = float(match.group(7))
    needed = ["cells", "area", "unrouted"] + [(kind, corner) for corner in CORNERS
                                              for kind in ("setup", "hold")]
    for key in needed:
        if key not in figures:
            name = " ".join(key) if isinstance(key, tuple) else key
            raise ReportError(f"{path}: no {name} figure")
    return figures


def count_drc(path):
    """Count the router's violations. Each starts with a header line and its
    details are indented below it."""
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        elif line.strip() and count == 0:
            raise ReportError(f"{path}:{number}: detail before any violation: {line!r}")
    return count


def read_number(path):
    lines = [line for line in read_lines(path) if line.strip()]
    pattern = NUMBER_LINE[os.path.basename(path)]
    if len(lines) != 1 or not pattern.match(lines[0]):
        raise ReportError(f"{path}: unparsed report: {lines!r}")
    return int(pattern.match(lines[0]).group(1))


def check_unit(folder):
    reports = os.path.join(folder, "reports")
    row = read_signoff(os.path.join(reports, "signoff.rpt"))
    row["drc"] = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    row["equivalence"] = read_number(os.path.join(reports, "equivalence.rpt"))
    row["registers"] = read_number(os.path.join(reports, "registers.rpt"))
    row["seconds"] = read_number(os.path.join(reports, "time.rpt"))
    failed = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if row[(kind, corner)] < 0:
                failed.append(f"{kind} slack at {corner}")
    if row["drc"]:
        failed.append("router DRC violations")
    if row["unrouted"]:
        failed.append("unrouted nets")
    if row["equivalence"]:
        failed.append(f"equivalence (exit {row['equivalence']})")
    if row["registers"]:
        failed.append("safety registers joined or missing")
    return row, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pnr_dir", help="folder that holds one folder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (f"{'Unit':14} {'Cells':>8} {'Area um2':>10} {'Setup WC':>9} {'Hold WC':>8} "
              f"{'Setup BC':>9} {'Hold BC':>8} {'DRC':>5} {'Unrouted':>9} {'Equivalence':>12} "
              f"{'Registers':>10} {'Minutes':>8}")
    print(header)
    failures = 0
    for unit in args.units:
        try:
            row, failed = check_unit(os.path.join(args.pnr_dir, unit))
        except ReportError as error:
            print(f"{unit:14} not checked: {error}")
            failures += 1
            continue
        equivalence = "pass" if row["equivalence"] == 0 else f"exit {row['equivalence']}"
        registers = "pass" if row["registers"] == 0 else "fail"
        print(f"{unit:14} {row['cells']:8d} {row['area']:10.1f} {row[('setup', 'WC')]:9.1f} "
              f"{row[('hold', 'WC')]:8.1f} {row[('setup', 'BC')]:9.1f} {row[('hold', 'BC')]:8.1f} "
              f"{row['drc']:5d} {row['unrouted']:9d} {equivalence:>12} {registers:>10} "
              f"{row['seconds'] / 60:8.1f}")
        if failed:
            print(f"{'':14} failed: {', '.join(failed)}")
            failures += 1
    print(f"pnr: {len(args.units) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
