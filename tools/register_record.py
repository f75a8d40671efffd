#!/usr/bin/env python3
"""Check of the kept safety registers in a gatesyn register record."""

import argparse
import os
import re
import sys
from collections import defaultdict

FATES = {"kept", "merged", "copied", "removed", "moved", "made", "unknown"}
HEADER = ["# source", "fate", "instance", "pin", "polarity", "detail"]
INSTANCE = re.compile(r"^\s*[A-Za-z_][\w$]*\s+(?:#\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\(")


class RecordError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise RecordError(f"missing file {path}")
    with open(path) as source:
        return [line.rstrip("\n") for line in source]


class Pattern:
    """A register name with * for any text. It matches a whole name, or the
    part of a name behind an instance, so that one list serves a unit on its
    own and the same unit inside the core."""

    def __init__(self, unit, text, reason):
        self.unit = unit
        self.text = text
        self.reason = reason
        body = ".*".join(re.escape(part) for part in text.split("*"))
        self.regex = re.compile(rf"(?:^|\.){body}$")
        self.kept = 0

    def matches(self, name):
        return self.regex.search(name) is not None


def read_list(path, unit):
    patterns = []
    for number, line in enumerate(read_lines(path), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            raise RecordError(f"{path}:{number}: expected unit, register and reason: {line!r}")
        if unit is None or fields[0] == unit:
            patterns.append(Pattern(*fields))
    return patterns


def read_record(path):
    """Yield (name, fate, instance, detail) for each register bit."""
    lines = read_lines(path)
    if len(lines) < 3 or not lines[0].startswith("# generated-by:"):
        raise RecordError(f"{path}: no generated-by line")
    if lines[1].split("\t") != HEADER:
        raise RecordError(f"{path}:2: unexpected header: {lines[1]!r}")
    for number, line in enumerate(lines[2:], 3):
        fields = line.split("\t")
        if len(fields) != 6 or fields[1] not in FATES or not fields[0]:
            raise RecordError(f"{path}:{number}: unparsed line: {line!r}")
        name = fields[0].replace("/", ".")
        yield number, name, fields[1], fields[2], fields[5]


def read_instances(path):
    instances = set()
    for line in read_lines(path):
        match = INSTANCE.match(line)
        if match:
            instances.add(match.group(1).lstrip("\\"))
    if not instances:
        raise RecordError(f"{path}: no instance found")
    return instances


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("register_list", help="unit, register pattern and reason on each line")
    parser.add_argument("record", help="register record of the synthesis")
    parser.add_argument("--unit", help="check only the lines of this unit (default: all lines)")
    parser.add_argument("--netlist", help="netlist that must hold the cell of every kept bit")
    args = parser.parse_args()

    try:
        patterns = read_list(args.register_list, args.unit)
        instances = read_instances(args.netlist) if args.netlist else None
        failures = []
        owners = defaultdict(list)
        bits = 0
        for number, name, fate, instance, detail in read_record(args.record):
            pattern = next((p for p in patterns if p.matches(name)), None)
            if pattern is None:
                continue
            bits += 1
            if fate != "kept":
                into = f" into {detail}" if fate == "merged" else f" ({detail})"
                failures.append(f"{name}: {fate}{into}: {pattern.reason}")
                continue
            pattern.kept += 1
            owners[instance].append(name)
            if instances is not None and instance not in instances:
                failures.append(f"{name}: cell {instance} is not in {args.netlist}")
        for instance, names in sorted(owners.items()):
            if len(names) > 1:
                failures.append(f"{', '.join(names)}: share the cell {instance}")
        for pattern in patterns:
            if pattern.kept == 0:
                failures.append(f"{pattern.text}: no kept register of {pattern.unit} matches")
    except RecordError as error:
        print(f"registers: not checked: {error}")
        return 1

    if not patterns:
        print(f"registers: no line of the list names {args.unit}")
    for pattern in patterns:
        print(f"registers: {pattern.unit:12} {pattern.text:38} {pattern.kept:6d} bits kept")
    shown = 40
    for failure in failures[:shown]:
        print(f"registers: failed: {failure}")
    if len(failures) > shown:
        print(f"registers: failed: {len(failures) - shown} more")
    print(f"registers: {bits} bits checked, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
