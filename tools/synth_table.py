#!/usr/bin/env python3
"""Prints the per-unit table of make synth from the reports of tools/synth.tcl."""

import re
import sys
from pathlib import Path

REGISTER = re.compile(r"^(DFF|DHL|DLL|ASYNC_DFF)")
MACRO = re.compile(r"^fake(ram|regfile)")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
PATH_LINE = re.compile(r"^Path from (\S+) to (\S+): starts at .*, slack (-?[\d.]+)$")
RUN_NOTE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                      r"the clock of (\d+) ps is (met with|missed by) (-?[\d.]+) ps")


def fail(message):
    sys.exit(f"synth table: {message}")


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text()


def cell_usage(text):
    """Cells, area, registers and macros of each module."""
    modules = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^=== (\S+) ===$", line)
        if header:
            name = header.group(1)
            modules[name] = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0}
            continue
        match = CELL_LINE.match(line)
        if not match or name is None:
            continue
        count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        if cell == "cells":
            modules[name]["cells"] = count
            modules[name]["area"] = area
        elif REGISTER.match(cell):
            modules[name]["flops"] += count
        elif MACRO.match(cell):
            modules[name]["macros"] += count
    return modules


def is_port(name):
    return "/" not in name and "$" not in name


def module_paths(text):
    """Worst path of each module of the estimate, between registers and at its ports."""
    worst = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^Module (\S+): period", line)
        if header:
            name = header.group(1)
            worst.setdefault(name, {})
            continue
        match = PATH_LINE.match(line)
        if match and name is not None:
            start, end, slack = match.group(1), match.group(2), float(match.group(3))
            kind = "port" if is_port(start) or is_port(end) else "inner"
            if kind not in worst[name] or slack < worst[name][kind][0]:
                worst[name][kind] = (slack, start, end)
    return worst


def main():
    if len(sys.argv) < 3:
        fail("usage: synth_table.py FOLDER UNIT..")
    folder = Path(sys.argv[1])
    units = sys.argv[2:]

    log = read(folder, "synth.log")
    note = RUN_NOTE.search(log)
    if not note:
        fail("no FLOW-040 note in synth.log")
    usage = cell_usage(read(folder, "cells.txt"))
    paths = module_paths(read(folder, "estimate.txt"))

    rows = []
    for unit in units:
        if unit not in usage:
            fail(f"no cell usage for {unit}")
        if "inner" not in paths.get(unit, {}) or "port" not in paths.get(unit, {}):
            fail(f"no timed paths for {unit} in estimate.txt")
        figures = usage[unit]
        inner = paths[unit]["inner"]
        port = paths[unit]["port"]
        rows.append((unit, figures, inner, port))

    print(f"{'unit':<12} {'cells':>9} {'area um2':>11} {'flops':>8} {'macros':>7} {'inner ps':>9} {'ports ps':>9}  "
          "worst path between registers")
    for unit, figures, inner, port in rows:
        print(f"{unit:<12} {figures['cells']:>9} {figures['area']:>11.1f} {figures['flops']:>8} {figures['macros']:>7} "
              f"{inner[0]:>9.1f} {port[0]:>9.1f}  {inner[1]} -> {inner[2]}")
    sign = 1 if note.group(5) == "met with" else -1
    print(f"{'total':<12} {int(note.group(1)):>9} {float(note.group(3)):>11.1f} {int(note.group(2)):>8} "
          f"{'':>7} {sign * float(note.group(6)):>9.1f} {'':>9}  whole design at {note.group(4)} ps")
    for unit, figures, inner, port in rows:
        if port[0] < 0:
            print(f"{unit}: worst port path {port[1]} -> {port[2]}, {port[0]:.1f} ps")
    failing = [row[0] for row in rows if row[2][0] < 0]
    if failing:
        print(f"units with failing paths between registers: {' '.join(failing)}")
    if sign < 0:
        print(f"whole design: {note.group(0)}")


if __name__ == "__main__":
    main()
