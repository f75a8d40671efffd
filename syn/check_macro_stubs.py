#!/usr/bin/env python3
"""Check the macro port stubs against the platform's LEF and Liberty files."""

import argparse
import os
import re
import sys

STUB_MODULE = re.compile(r"^\s*module\s+(\w+)")
STUB_PORT = re.compile(r"^\s*(input|output|inout)\s+(?:logic|wire)?\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*(\w+)")
LEF_PIN = re.compile(r"^\s*PIN\s+(\w+)(?:\[(\d+)\])?\s*$")
LEF_DIRECTION = re.compile(r"^\s*DIRECTION\s+(\w+)")
LEF_USE = re.compile(r"^\s*USE\s+(\w+)")
LIB_TYPE = re.compile(r"^\s*type\s*\(\s*(\w+)\s*\)")
LIB_FIELD = re.compile(r"^\s*(bit_from|bit_to|bus_type|direction)\s*:\s*(\w+)")
LIB_PIN = re.compile(r"^\s*(pin|bus)\s*\(\s*(\w+)\s*\)")


def read_stubs(path):
    """Return {module: {port: (direction, msb, lsb)}} of the stub file."""
    modules = {}
    ports = None
    with open(path) as source:
        for line in source:
            line = line.split("//")[0]
            match = STUB_MODULE.match(line)
            if match:
                ports = modules.setdefault(match.group(1), {})
                continue
            match = STUB_PORT.match(line)
            if match and ports is not None:
                direction, msb, lsb, name = match.groups()
                ports[name] = (direction, int(msb or 0), int(lsb or 0))
    return modules


def read_lef(path, macro):
    """Return the signal pins of one LEF macro as {port: (direction, msb, lsb)}."""
    bits = {}
    pin = None
    inside = False
    with open(path) as lef:
        for line in lef:
            words = line.split()
            if words[:2] == ["MACRO", macro]:
                inside = True
            elif words[:2] == ["END", macro]:
                inside = False
            if not inside:
                continue
            match = LEF_PIN.match(line)
            if match:
                pin = [match.group(1), int(match.group(2) or 0), None, "SIGNAL"]
                continue
            if pin is None:
                continue
            match = LEF_DIRECTION.match(line)
            if match:
                pin[2] = match.group(1).lower()
            match = LEF_USE.match(line)
            if match:
                pin[3] = match.group(1)
            if words[:1] == ["END"] and len(words) == 2 and words[1].startswith(pin[0]):
                name, index, direction, use = pin
                if use in ("SIGNAL", "CLOCK"):
                    bits.setdefault(name, []).append((index, direction))
                pin = None
    return collapse(bits)


def read_liberty(path, macro):
    """Return the pins of one Liberty cell as {port: (direction, msb, lsb)}."""
    types = {}
    ports = {}
    current_type = None
    current_pin = None
    cell = None
    with open(path) as liberty:
        for line in liberty:
            line = line.split("/*")[0]
            words = line.split("(")
            if words[0].strip() == "cell":
                cell = words[1].split(")")[0].strip()
            match = LIB_TYPE.match(line)
            if match:
                current_type = types.setdefault(match.group(1), {})
                current_pin = None
                continue
            match = LIB_PIN.match(line)
            if match and cell == macro:
                current_pin = ports.setdefault(match.group(2), {"kind": match.group(1)})
                current_type = None
                continue
            match = LIB_FIELD.match(line)
            if not match:
                continue
            key, value = match.groups()
            if current_type is not None and key in ("bit_from", "bit_to"):
                current_type[key] = int(value)
            elif current_pin is not None and key in ("bus_type", "direction") and key not in current_pin:
                current_pin[key] = value
    result = {}
    for name, pin in ports.items():
        if pin["kind"] == "bus":
            width = types.get(pin.get("bus_type"), {})
            result[name] = (pin.get("direction"), width.get("bit_from"), width.get("bit_to"))
        else:
            result[name] = (pin.get("direction"), 0, 0)
    return result


def collapse(bits):
    """Turn the bits of each LEF pin into (direction, msb, lsb)."""
    ports = {}
    for name, entries in bits.items():
        indexes = sorted(index for index, _ in entries)
        directions = {direction for _, direction in entries}
        if len(directions) != 1 or indexes != list(range(indexes[0], indexes[-1] + 1)):
            ports[name] = ("mixed", -1, -1)
        else:
            ports[name] = (directions.pop(), indexes[-1], indexes[0])
    return ports


def compare(macro, stub, source, pins):
    """Print each difference between the stub and one file, and return their count."""
    faults = 0
    for name in sorted(set(stub) | set(pins)):
        if stub.get(name) != pins.get(name):
            print(f"macro-pins: {macro}.{name}: stub {stub.get(name)}, {source} {pins.get(name)}")
            faults += 1
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stubs", help="SystemVerilog file of the port stubs")
    parser.add_argument("platform", help="platform folder with lef/ and lib/NLDM/")
    args = parser.parse_args()

    modules = read_stubs(args.stubs)
    if not modules:
        print(f"macro-pins: no module in {args.stubs}")
        return 1

    # Compare every stub with the macro's LEF and Liberty files
    passed = failed = 0
    for macro, stub in modules.items():
        faults = 0
        for source, path, reader in (
            ("LEF", os.path.join(args.platform, "lef", macro + ".lef"), read_lef),
            ("Liberty", os.path.join(args.platform, "lib", "NLDM", macro + ".lib"), read_liberty),
        ):
            if not os.path.isfile(path):
                print(f"macro-pins: {macro}: no {source} file {path}")
                faults += 1
                continue
            pins = reader(path, macro)
            if not pins:
                print(f"macro-pins: {macro}: no pins read from {path}")
                faults += 1
                continue
            faults += compare(macro, stub, source, pins)
        if faults:
            failed += 1
            print(f"macro-pins: {macro}: {faults} findings")
        else:
            passed += 1
            print(f"macro-pins: {macro}: {len(stub)} ports match the LEF and Liberty files")

    print(f"macro-pins: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
