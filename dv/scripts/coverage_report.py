#!/usr/bin/env python3
# Coverage report of merged Verilator data

import os
import re
import sys
from collections import defaultdict

CORNER_FILE = "bsm_corner_cover.sv"
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else", "case", "elsif"}


class ReportError(Exception):
    pass


def parse_keys(text):
    keys = {}
    for field in text.split("\x01")[1:]:
        if "\x02" not in field:
            raise ReportError(f"bad field {field!r}")
        name, value = field.split("\x02", 1)
        keys[name] = value
    return keys


def source_lines(spans, default):
    if not spans:
        return [default]
    lines = []
    for span in spans.split(","):
        if "-" in span:
            first, last = span.split("-")
            lines.extend(range(int(first), int(last) + 1))
        else:
            lines.append(int(span))
    return lines


# Labels of the cover properties in the corner cover module
def planned_points(path):
    with open(path, encoding="utf-8") as source:
        return re.findall(r"^\s*(c_\w+):\s*$", source.read(), re.MULTILINE)


# Read the data, summing each point over every instance
def read_points(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise ReportError(f"no coverage data in {path}")
    points = defaultdict(int)
    spans = {}
    with open(path, encoding="latin-1") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path} is not a coverage file")
        for number, text in enumerate(data, start=2):
            if not text.strip():
                continue
            match = POINT.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line")
            keys = parse_keys(match.group(1))
            for name in ("f", "l", "t"):
                if name not in keys:
                    raise ReportError(f"{path}:{number}: point without {name}")
            key = (keys["t"], keys["f"], int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = keys.get("S", "")
    return points, spans


# Read the exclusions: file, line, kind, exact source text, reason
def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, start=1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if len(fields) != 5 or not fields[4].strip():
                raise ReportError(f"{path}:{number}: need file, line, kind, text and reason")
            kind = fields[2]
            if kind not in ("line", "branch") and not (
                kind.startswith("branch:") and kind.split(":", 1)[1] in BRANCH_KINDS
            ):
                raise ReportError(f"{path}:{number}: unknown kind {kind}")
            exclusions.append(
                {"file": fields[0], "line": int(fields[1]), "kind": kind,
                 "text": fields[3].strip(), "reason": fields[4], "row": number}
            )
    return exclusions


# Find each exclusion's line by its text, at the given line or moved
def place_exclusions(exclusions):
    placed = []
    stale = []
    for item in exclusions:
        try:
            with open(item["file"], encoding="utf-8") as source:
                lines = [line.strip() for line in source]
        except OSError:
            stale.append((item, "file not found"))
            continue
        line = item["line"]
        if not (0 < line <= len(lines) and lines[line - 1] == item["text"]):
            matches = [i + 1 for i, text in enumerate(lines) if text == item["text"]]
            if len(matches) != 1:
                stale.append((item, "text not found" if not matches else "text not unique"))
                continue
            line = matches[0]
        placed.append(dict(item, line=line))
    return placed, stale


def excluded(exclusions, point_type, file_name, line, comment):
    for item in exclusions:
        if item["file"] != file_name or item["line"] != line:
            continue
        if point_type == "line" and item["kind"] == "line":
            return True
        if point_type == "branch" and item["kind"] == "branch":
            return True
        if point_type == "branch" and item["kind"] == "branch:" + comment:
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    if len(sys.argv) != 5:
        print("usage: coverage_report.py MERGED_DAT EXCLUSIONS TARGET_PERCENT RTL_DIR")
        return 2
    data_path, exclusions_path, target_text, rtl_dir = sys.argv[1:]
    target = float(target_text)
    prefix = rtl_dir.rstrip("/") + "/"

    try:
        points, spans = read_points(data_path)
        exclusions = read_exclusions(exclusions_path)
    except (OSError, ReportError, ValueError) as error:
        print(f"coverage report: {error}")
        return 1
    placed, stale = place_exclusions(exclusions)

    # Lines and branches of the design files
    line_counts = defaultdict(list)
    branch_hits = defaultdict(lambda: [0, 0])
    excluded_lines = defaultdict(set)
    excluded_branches = defaultdict(int)
    uncovered = defaultdict(list)
    used = set()
    for key, count in points.items():
        point_type, file_name, line, column, comment = key
        if not file_name.startswith(prefix):
            continue
        if point_type == "line":
            for source_line in source_lines(spans[key], line):
                if excluded(placed, "line", file_name, source_line, comment):
                    excluded_lines[file_name].add(source_line)
                    used.add((file_name, source_line, "line"))
                    continue
                line_counts[(file_name, source_line)].append(count)
        elif point_type == "branch":
            if excluded(placed, "branch", file_name, line, comment):
                excluded_branches[file_name] += 1
                used.add((file_name, line, "branch"))
                continue
            branch_hits[file_name][1] += 1
            if count > 0:
                branch_hits[file_name][0] += 1
            else:
                uncovered[file_name].append(f"{line}: branch {comment}")

    line_hits = defaultdict(lambda: [0, 0])
    for (file_name, line), counts in line_counts.items():
        line_hits[file_name][1] += 1
        if max(counts) > 0:
            line_hits[file_name][0] += 1
        else:
            uncovered[file_name].append(f"{line}: line")

    files = sorted(set(line_hits) | set(branch_hits))
    if not files:
        print(f"coverage report: no points of {prefix} in {data_path}")
        return 1

    # Per file and in total
    print(f"line and branch coverage of {prefix}, exclusions from {exclusions_path}")
    print(f"  {'file':34} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6} {'excluded':>9}")
    totals = [0, 0, 0, 0, 0]
    for file_name in files:
        lines = line_hits[file_name]
        branches = branch_hits[file_name]
        skipped = len(excluded_lines[file_name]) + excluded_branches[file_name]
        print(f"  {file_name:34} {lines[0]:>5}/{lines[1]:<5} {percent(*lines):6.1f} "
              f"{branches[0]:>5}/{branches[1]:<5} {percent(*branches):6.1f} {skipped:>9}")
        for index, value in enumerate(lines + branches + [skipped]):
            totals[index] += value
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"  {'total':34} {totals[0]:>5}/{totals[1]:<5} {line_percent:6.1f} "
          f"{totals[2]:>5}/{totals[3]:<5} {branch_percent:6.1f} {totals[4]:>9}")

    # Exclusions that no longer match the source, or that matched no point
    print(f"exclusions: {len(placed)} applied, {len(stale)} not found")
    for item, problem in stale:
        print(f"  not applied, row {item['row']}: {item['file']}:{item['line']} ({problem})")
    for item in placed:
        point_type = "line" if item["kind"] == "line" else "branch"
        if (item["file"], item["line"], point_type) not in used:
            print(f"  no point excluded by row {item['row']}: {item['file']}:{item['line']}")

    # Uncovered points, for the log
    listing = os.path.join(os.path.dirname(os.path.abspath(data_path)), "uncovered.txt")
    with open(listing, "w", encoding="utf-8") as output:
        for file_name in files:
            for entry in sorted(uncovered[file_name], key=lambda text: int(text.split(":")[0])):
                output.write(f"{file_name}:{entry}\n")
    print(f"uncovered lines and branches listed in {listing}")

    # Cover points of the testbench
    corner = defaultdict(int)
    checker = defaultdict(int)
    corner_path = None
    for key, count in points.items():
        point_type, file_name, line, column, comment = key
        if point_type != "user":
            continue
        if os.path.basename(file_name) == CORNER_FILE:
            corner[comment] += count
            corner_path = file_name
        else:
            checker[f"{file_name}:{line}"] += count
    if not corner:
        print("coverage report: no corner cover points in the data")
        return 1

    # Count a planned point that left no data as missed
    try:
        for name in planned_points(corner_path):
            corner[name] += 0
    except OSError as error:
        print(f"coverage report: {error}")
        return 1
    print("corner cover points:")
    for name in sorted(corner):
        state = f"hit ({corner[name]})" if corner[name] else "missed"
        print(f"  {name:30} {state}")
    missed = sorted(name for name, count in corner.items() if not count)
    print(f"corner cover points: {len(corner) - len(missed)} hit, {len(missed)} missed")
    if checker:
        print(f"checker cover points: {sum(1 for c in checker.values() if c)} of {len(checker)} hit")
        for name in sorted(checker):
            if not checker[name]:
                print(f"  missed: {name}")

    # Figures against the target
    below = []
    for name, value in (("lines", line_percent), ("branches", branch_percent)):
        verdict = "met" if value >= target else "MISSED"
        print(f"coverage {name}: {value:.1f}% against {target:g}%, {verdict}")
        if value < target:
            below.append(name)
    status = 0
    if below:
        print(f"coverage report: below the target: {' '.join(below)}")
        status = 1
    if missed:
        print(f"coverage report: corner cover points missed: {' '.join(missed)}")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
