#!/usr/bin/env python3
"""Prints the per-unit table of make pnr and fails on a unit that misses its criteria."""

import json
import re
import sys
from pathlib import Path

SIGNOFF_KEYS = ("setup_worst_slack_wc_ps", "setup_total_negative_slack_wc_ps", "setup_worst_slack_bc_ps",
                "hold_worst_slack_bc_ps", "hold_worst_slack_wc_ps", "unrouted_nets")
STAGE_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$")
PATH_LINE = re.compile(r"^(\S+) \(.*?\)\s+(\S+) \(.*?\)\s+(-?[\d.]+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def signoff(path):
    figures = {}
    for line in read_text(path).splitlines():
        match = re.match(r"^(\w+) (-?[\d.]+(?:e[-+]?\d+)?)$", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for key in SIGNOFF_KEYS:
        if key not in figures:
            raise ReportError(f"{path} has no {key}")
    return figures


def run_time(log_dir):
    """Wall time in minutes and peak memory in GB over the flow's stage logs."""
    seconds = 0.0
    peak_kb = 0
    stages = 0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = STAGE_LINE.match(line)
            if match:
                hours, minutes, secs, kb = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(kb))
                stages += 1
    if stages == 0:
        raise ReportError(f"no stage times in {log_dir}")
    return seconds / 60, peak_kb / 1024 / 1024


def equivalence(path):
    text = read_text(path)
    match = re.search(r"^equivalence: (.+)$", text, re.MULTILINE)
    seconds = re.search(r"^seconds: (\d+)$", text, re.MULTILINE)
    if not match or not seconds:
        raise ReportError(f"{path}: no result line")
    return match.group(1), int(seconds.group(1))


def failing_paths(path, count=8):
    """Negative-slack paths of the sign-off path report, worst first, by section."""
    found = {}
    section = None
    for line in read_text(path).splitlines():
        if line.startswith("== "):
            section = line[3:]
            continue
        match = PATH_LINE.match(line.strip())
        if match and section and float(match.group(3)) < 0:
            found.setdefault(section, []).append((float(match.group(3)), match.group(1), match.group(2)))
    return {name: sorted(paths)[:count] for name, paths in found.items()}


def unit_row(folder, unit):
    flow = folder / unit / "flow"
    logs = flow / "logs" / "asap7" / unit / "base"
    reports = flow / "reports" / "asap7" / unit / "base"

    final_json = logs / "6_report.json"
    final = json.loads(read_text(final_json))
    route_json = logs / "5_2_route.json"
    route = json.loads(read_text(route_json))
    read_text(reports / "5_route_drc.rpt")
    figures = signoff(reports / "6_signoff.rpt")
    minutes, peak_gb = run_time(logs)
    try:
        proof, proof_seconds = equivalence(folder / unit / "eq" / "equivalence.rpt")
    except ReportError as error:
        proof, proof_seconds = f"not run ({error})", 0

    row = {
        "cells": int(metric(final, final_json, "finish__design__instance__count__stdcell")),
        "area": float(metric(final, final_json, "finish__design__instance__area__stdcell")) +
                float(metric(final, final_json, "finish__design__instance__area__macros")),
        "macros": int(metric(final, final_json, "finish__design__instance__count__macros")),
        "wns": figures["setup_worst_slack_wc_ps"],
        "tns": figures["setup_total_negative_slack_wc_ps"],
        "setup_bc": figures["setup_worst_slack_bc_ps"],
        "hold": figures["hold_worst_slack_bc_ps"],
        "hold_wc": figures["hold_worst_slack_wc_ps"],
        "drc": int(metric(route, route_json, "detailedroute__route__drc_errors")),
        "unrouted": int(figures["unrouted_nets"]),
        "proof": proof,
        "minutes": minutes,
        "peak_gb": peak_gb,
        "proof_seconds": proof_seconds,
        "paths": failing_paths(reports / "6_signoff_paths.rpt"),
    }
    misses = []
    if row["wns"] < 0:
        misses.append("setup at WC")
    if row["setup_bc"] < 0:
        misses.append("setup at BC")
    if row["hold"] < 0:
        misses.append("hold at BC")
    if row["hold_wc"] < 0:
        misses.append("hold at WC")
    if row["drc"] != 0:
        misses.append("router DRC")
    if row["unrouted"] != 0:
        misses.append("unrouted nets")
    if row["proof"] != "proved":
        misses.append("equivalence")
    row["misses"] = misses
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("pnr table: usage: pnr_table.py FOLDER UNIT..")
    folder = Path(sys.argv[1])
    units = sys.argv[2:]

    rows = {}
    errors = {}
    for unit in units:
        try:
            rows[unit] = unit_row(folder, unit)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            errors[unit] = str(error)

    print(f"{'unit':<12} {'cells':>8} {'area um2':>10} {'macros':>6} {'WNS WC':>8} {'TNS WC':>10} {'WNS BC':>8} "
          f"{'hold BC':>8} {'hold WC':>8} {'DRC':>5} {'unrouted':>8} {'equal':>8} {'min':>6} {'GB':>5}  result")
    for unit in units:
        if unit in errors:
            print(f"{unit:<12} {'report error':>8}  {errors[unit]}")
            continue
        row = rows[unit]
        result = "pass" if not row["misses"] else "FAIL: " + ", ".join(row["misses"])
        print(f"{unit:<12} {row['cells']:>8} {row['area']:>10.1f} {row['macros']:>6} {row['wns']:>8.1f} "
              f"{row['tns']:>10.1f} {row['setup_bc']:>8.1f} {row['hold']:>8.1f} {row['hold_wc']:>8.1f} {row['drc']:>5} {row['unrouted']:>8} "
              f"{'yes' if row['proof'] == 'proved' else 'no':>8} {row['minutes']:>6.1f} {row['peak_gb']:>5.2f}  {result}")

    for unit in units:
        if unit not in rows:
            continue
        row = rows[unit]
        if row["proof"] != "proved":
            print(f"{unit}: equivalence {row['proof']} after {row['proof_seconds']} s")
        for section, paths in row["paths"].items():
            print(f"{unit}: failing paths, {section}")
            for slack, start, end in paths:
                print(f"  {slack:>9.2f}  {start} -> {end}")

    failed = sorted(set(errors) | {unit for unit, row in rows.items() if row["misses"]})
    if failed:
        sys.exit(f"pnr: units that fail: {' '.join(failed)}")


if __name__ == "__main__":
    main()
