#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""

import re
import subprocess
import sys
from pathlib import Path

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"\^", "&"),
]

CONTROL_WORDS = re.compile(r"\b(if|case)\b|valid|ready|stall|flush|kill|state|_en\b|\?|hold|busy|stop|full|empty")

# Unit of each RTL file and the test that must catch its mutants
UNIT_TESTS = {
    "fetch": "fetch",
    "predecode": "fetch",
    "decode": "decode",
    "thread_select": "thread_select",
    "rename": "rename",
    "secded": "rename",
    "rob": "rob",
    "csr": "csr",
    "issue_queue": "issue_queue",
    "iq": "issue_queue",
    "regfile": "execute",
    "bypass": "execute",
    "alu": "execute",
    "muldiv": "execute",
    "multiplier": "execute",
    "divider": "execute",
    "lsu": "lsu",
    "redundancy": "redundancy",
    "apb": "redundancy",
}


def unit_of(path):
    stem = Path(path).stem.removeprefix("bsm_")
    for key in sorted(UNIT_TESTS, key=len, reverse=True):
        if stem.startswith(key):
            return key
    return None


def candidates(files):
    rows = []
    for path in files:
        unit = unit_of(path)
        if unit is None:
            continue
        in_block_comment = False
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            code = text.split("//")[0]
            if "/*" in code:
                in_block_comment = True
            if in_block_comment:
                if "*/" in code:
                    in_block_comment = False
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith(("import", "localparam", "parameter", "typedef", "`")):
                continue
            if re.match(r"^(input|output|logic|module|end|begin|always|assign\s*$)", stripped) and "=" not in stripped:
                continue
            faults = line_faults(code, text)
            if faults:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((path, number, unit, kind, text, faults[0]))
    return rows


def line_faults(code, text):
    faults = []
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, replacement, text, count=1)
            if new != text:
                faults.append(new)
    return faults


def read_table(table):
    taken = set()
    next_id = 1
    if table.exists():
        for line in table.read_text().splitlines():
            if line.startswith(("#", "id\t")):
                continue
            fields = line.split("\t")
            taken.add((fields[1], int(fields[2])))
            next_id = max(next_id, int(fields[0].lstrip("M")) + 1)
    return taken, next_id


def place(table, spots):
    """Append a row for each FILE:LINE[:N], with the N-th operator that applies to the line."""
    taken, next_id = read_table(table)
    rows = []
    for spot in spots:
        parts = spot.split(":")
        path, number = parts[0], int(parts[1])
        choice = int(parts[2]) if len(parts) > 2 else 1
        text = Path(path).read_text().splitlines()[number - 1]
        unit = unit_of(path)
        faults = line_faults(text.split("//")[0], text)
        if unit is None or (path, number) in taken or choice > len(faults):
            sys.exit(f"draw: {spot} has no unit, is already in the table or has no operator {choice}")
        kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
        rows.append((path, number, unit, kind, text, faults[choice - 1]))
        taken.add((path, number))
    with table.open("a") as out:
        for path, number, unit, kind, old, new in rows:
            out.write(f"M{next_id:02d}\t{path}\t{number}\t{unit}\t{kind}\t{UNIT_TESTS[unit]}\t{old.strip()}\t{new.strip()}\n")
            print(f"draw: M{next_id:02d} at {path}:{number}, {kind}")
            next_id += 1


def main():
    if sys.argv[1] == "--at":
        place(Path(sys.argv[2]), sys.argv[3:])
        return
    count = int(sys.argv[1])
    seed = int(sys.argv[2])
    table = Path(sys.argv[3])
    files = sorted(str(p) for p in Path("rtl").glob("bsm_*.sv"))
    pool = candidates(files)
    taken, next_id = read_table(table)
    pool = [row for row in pool if (row[0], row[1]) not in taken]

    # Shuffle once with shuf so the draw is reproducible from the seed
    listing = "\n".join(f"{i}" for i in range(len(pool)))
    source = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed}) <<'END'\n{listing}\nEND"],
                            capture_output=True, text=True, check=True).stdout.split()
    order = [pool[int(i)] for i in source]
    # Half of the rows in control logic, unless the call gives the control count
    control_count = int(sys.argv[4]) if len(sys.argv) > 4 else (count + 1) // 2
    control = [row for row in order if row[3] == "control"][:control_count]
    data = [row for row in order if row[3] == "data"][: count - control_count]

    print(f"draw: {len(pool)} candidate lines, {len(control)} control and {len(data)} data drawn")
    header = ("# Deliberate test bugs. Each row is applied to a copy of the tree and run\n"
              "# against its test, which must fail. The product never contains them.\n"
              "id\tfile\tline\tunit\tclass\ttest\told\tnew\n")
    fresh = not table.exists() or table.stat().st_size == 0
    with table.open("a") as out:
        if fresh:
            out.write(header)
        for path, number, unit, kind, old, new in sorted(control + data):
            out.write(f"M{next_id:02d}\t{path}\t{number}\t{unit}\t{kind}\t{UNIT_TESTS[unit]}\t{old.strip()}\t{new.strip()}\n")
            next_id += 1


if __name__ == "__main__":
    main()
