#!/usr/bin/env python3
"""Merges the line, branch and cover-point data of the last make test and checks it."""

import argparse
import json
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
RTL_LIST = ROOT / "rtl" / "ssn.f"
MACROS = ROOT / "rtl" / "common" / "macros"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
KNOWN = ROOT / "dv" / "known_failures.txt"
TARGET = 90.0
METRICS = ("line", "branch")
TOP_BENCHES = ("tb_top",)

# Cover points of the test plan whose bins the testbench does not list itself
PLAN_BINS = {
    "status": [f"status{s}" for s in range(7)],
    "stream": [f"stream/{w}" for w in ("short", "equal", "once", "more")],
    "abort": [f"abort/{a}" for a in ("none", "queue", "chain")],
    "antennas": [f"antennas{a}" for a in range(1, 5)],
    "soft": [f"soft/{m}/z{z}" for m in ("store", "combine") for z in (48, 96, 192, 384)]
    + [f"soft/{f}" for f in ("combined", "mismatch", "cut", "drop")],
}
HITS_LINE = re.compile(r"^coverage:((?: \S+=\d+)*)\s*$")
TALLY_LINE = re.compile(r"^coverage ([a-z ]+): (\d+) of (\d+) bins hit(?:, missing((?: \S+)+))?\s*$")
SUMMARY_LINE = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)\s*$")
PROCEDURAL = re.compile(r"^\s*(always\w*|initial|final|function|task)\b", re.MULTILINE)


class Failure(Exception):
    pass


def rtl_files(listing):
    """Files of a .f list and the lists it includes with -F, relative to the root."""
    files = []
    for line in listing.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-F") or line.startswith("-f"):
            files += rtl_files((listing.parent / line[2:].strip()).resolve())
        elif not line.startswith(("+", "-")):
            files.append((listing.parent / line).resolve())
    return files


def unit_of(path):
    return path.relative_to(ROOT / "rtl").parts[0]


def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def format_key(fields):
    return "".join(f"\x01{name}\x02{value}" for name, value in fields.items())


def read_points(path, wanted, points):
    """Adds a coverage file's RTL points, keyed without their instance, to points."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    text = path.read_text(encoding="utf-8", errors="strict")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = pattern.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line")
        fields = parse_key(match.group(1))
        if "f" not in fields or "l" not in fields or "t" not in fields:
            raise Failure(f"{path}:{number}: point without file, line or type")
        if fields["t"] not in METRICS:
            continue
        source = pathlib.Path(fields["f"]).resolve()
        if source not in wanted:
            continue
        # A line counts once over every instance and every parameter set
        fields["f"] = source.relative_to(ROOT).as_posix()
        fields.pop("h", None)
        kind, _, module = fields.get("page", "").partition("/")
        fields["page"] = f"{kind}/{module.split('__', 1)[0]}"
        key = format_key(fields)
        points[key] = points.get(key, 0) + int(match.group(2))


def load_exclusions():
    rules = []
    if not EXCLUSIONS.exists():
        return rules
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            raise Failure(f"{EXCLUSIONS.name}:{number}: needs a file, a scope and a reason")
        path, scope, reason = words
        source = ROOT / path
        if not source.exists():
            raise Failure(f"{EXCLUSIONS.name}:{number}: no file {path}")
        lines = excluded_lines(source, scope)
        if not lines:
            raise Failure(f"{EXCLUSIONS.name}:{number}: scope {scope} matches no line of {path}")
        rules.append({"number": number, "file": path, "scope": scope, "reason": reason,
                      "lines": lines, "points": 0})
    return rules


def excluded_lines(source, scope):
    """Line numbers of a scope: function:NAME (the whole function) or match:REGEX."""
    text = source.read_text().splitlines()
    kind, _, value = scope.partition(":")
    lines = set()
    if kind == "function":
        start = re.compile(rf"^\s*function\b.*\b{re.escape(value)}\s*\(")
        inside = False
        for number, line in enumerate(text, 1):
            if not inside and start.search(line):
                inside = True
            if inside:
                lines.add(number)
                if re.match(r"^\s*endfunction\b", line):
                    inside = False
    elif kind == "match":
        pattern = re.compile(value)
        lines = {number for number, line in enumerate(text, 1) if pattern.search(line)}
    else:
        raise Failure(f"unknown exclusion scope {scope}")
    return lines


def apply_exclusions(points, rules):
    kept = {}
    for key, count in points.items():
        fields = parse_key(key)
        rule = next((r for r in rules if r["file"] == fields["f"] and int(fields["l"]) in r["lines"]),
                    None)
        if rule:
            rule["points"] += 1
        else:
            kept[key] = count
    return kept


def summarize(points, folder, name):
    """Line and branch figures of a set of points, as verilator_coverage reports them."""
    data = folder / f"{name}.dat"
    with open(data, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in sorted(points.items()):
            handle.write(f"C '{key}' {count}\n")
    proc = subprocess.run(["verilator_coverage", "--report", "summary", str(data)],
                          capture_output=True, text=True, check=False)
    if proc.returncode != 0:
        raise Failure(f"verilator_coverage failed on {data}: {proc.stderr.strip()}")
    figures = {}
    for line in proc.stdout.splitlines():
        match = SUMMARY_LINE.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for metric in METRICS:
        if metric not in figures:
            raise Failure(f"verilator_coverage gave no {metric} figure for {name}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def known_patterns():
    patterns = []
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                patterns.append(re.compile(line.split()[0]))
    return patterns


def cover_points(rows):
    """Bins hit over every top-level run in either simulator, by cover point."""
    groups = {}
    hits = {}
    runs = [row for row in rows if row["kind"] == "run" and row.get("top") in TOP_BENCHES]
    if not runs:
        raise Failure("no top-level run in this pass")
    for row in runs:
        log = pathlib.Path(row["log"]) if row.get("log") else None
        if log is None or not log.exists():
            raise Failure(f"{row['task']}: no log")
        seen_hits = False
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("coverage"):
                continue
            match = HITS_LINE.match(line)
            if match:
                seen_hits = True
                for item in match.group(1).split():
                    name, _, count = item.partition("=")
                    hits[name] = hits.get(name, 0) + int(count)
                continue
            match = TALLY_LINE.match(line)
            if not match:
                raise Failure(f"{log}: unparsed line: {line}")
            names = groups.setdefault(match.group(1), set())
            names.update((match.group(4) or "").split())
        if not seen_hits:
            raise Failure(f"{row['task']}: run printed no cover-point hits ({row['why']})")
    # The testbench names its missing bins, so the hit bins of a group are the rest
    tallied = {}
    for group, missing in groups.items():
        tallied[group] = set(missing)
    for name in hits:
        for group in tallied:
            if group_of(name) == group:
                tallied[group].add(name)
    for group, names in PLAN_BINS.items():
        tallied[group] = set(names)
    unknown = [name for name in hits if not any(name in names for names in tallied.values())]
    if unknown:
        raise Failure(f"hits on bins of no cover point: {' '.join(sorted(unknown))}")
    return tallied, hits, len(runs)


def group_of(name):
    if re.match(r"^qam\d+/nfft\d+$", name):
        return "format"
    if re.match(r"^z\d+/kb\d+$", name):
        return "lifting size"
    if name.startswith("cp1/"):
        return "prefix"
    if name.startswith("channel/"):
        return "channel"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "test"),
                        help="the --build folder of the make test run")
    parser.add_argument("--partial", action="store_true",
                        help="take a pass of part of the suite (dv/run.py --filter --coverage) and give "
                             "its figures, with the top-level cover points when it ran a top-level test")
    parser.add_argument("--files", nargs="*", default=[],
                        help="also give the figures of each of these RTL files")
    parser.add_argument("--changed", metavar="COMMIT",
                        help="with --files: also give the figures of the points whose statements "
                             "include a line of those files that git blame gives to COMMIT")
    opts = parser.parse_args()
    build = pathlib.Path(opts.build).resolve()
    results = build / "results.json"
    try:
        if not results.exists():
            raise Failure(f"{results} is missing: run make test first")
        record = json.loads(results.read_text())
        if not record.get("complete"):
            raise Failure("the last make test did not finish")
        if not record.get("coverage"):
            raise Failure("make test ran without coverage")
        if "verilator" not in record["sims"]:
            raise Failure("the last make test ran no Verilator model")
        if (record.get("filter") or record.get("tier") != "ci") and not opts.partial:
            raise Failure("the last make test ran part of the suite")
        rows = record["tasks"]
        status = check(rows, build, opts.partial)
        if opts.files:
            file_figures(rows, build, opts.files, opts.changed)
        return status
    except (Failure, OSError) as failure:
        print(f"coverage FAILED: {failure}")
        return 1


def check(rows, build, partial=False):
    wanted = {path for path in rtl_files(RTL_LIST) if MACROS not in path.parents}
    units = sorted({unit_of(path) for path in wanted})
    runs = [row for row in rows
            if row["kind"] == "run" and row["sim"] == "verilator" and row.get("covered")]
    if not runs:
        raise Failure("no Verilator run was built with coverage")
    missing = [row["task"] for row in runs if not row.get("coverage")]
    if missing:
        raise Failure(f"no coverage data from {len(missing)} runs: {' '.join(missing)}")
    points = {}
    for row in runs:
        read_points(pathlib.Path(row["coverage"]), wanted, points)
    rules = load_exclusions()
    kept = apply_exclusions(points, rules)
    # A partial pass leaves out the files of most rules
    for rule in rules:
        if rule["points"] == 0 and not partial:
            raise Failure(f"exclusion on line {rule['number']} ({rule['file']} {rule['scope']}) "
                          "matches no coverage point")

    known = known_patterns()
    shortfalls = []
    folder = build / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    print(f"Line and branch coverage of the RTL, {len(runs)} Verilator runs merged, "
          f"{sum(r['points'] for r in rules)} points excluded by {len(rules)} rules")
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}")
    top_covered = any(row.get("top") in TOP_BENCHES for row in runs)
    for unit in units + ["all"]:
        subset = {key: count for key, count in kept.items()
                  if unit == "all" or parse_key(key)["f"].startswith(f"rtl/{unit}/")}
        if not subset:
            # A unit of instances and continuous assignments alone has no line or
            # branch point. It passes when an instrumented top-level build, which
            # holds every RTL file, has run. Any other unit without points counts as 0%.
            sources = [path for path in wanted if unit != "all" and unit_of(path) == unit]
            structural = not any(PROCEDURAL.search(path.read_text()) for path in sources)
            if sources and structural and top_covered:
                print(f"{unit:<10} {'no statement or branch':>33}")
                continue
            shortfalls.append((f"coverage:{unit}:lines", "no point measured"))
            print(f"{unit:<10} {'no point measured':>33}*")
            continue
        figures = summarize(subset, folder, unit)
        cells = []
        for metric in METRICS:
            hit, total = figures[metric]
            value = percent(hit, total)
            mark = ""
            if value < TARGET:
                mark = "*"
                shortfalls.append((f"coverage:{unit}:{metric}", f"{value:.1f}% ({hit}/{total})"))
            cells.append(f"{value:5.1f}% {hit:>4}/{total:<4}{mark}")
        print(f"{unit:<10} {cells[0]:>16} {cells[1]:>16}")
    print(f"* below {TARGET:.0f}%; uncovered lines by file: verilator_coverage --annotate DIR "
          f"{folder}/all.dat")

    if partial and not top_covered:
        groups, hits, top_runs = {}, {}, 0
        print("\nNo top-level run in this partial pass, so no cover points")
    else:
        groups, hits, top_runs = cover_points(rows)
        print(f"\nCover points of the test plan, {top_runs} top-level runs merged")
    for group in sorted(groups):
        names = sorted(groups[group])
        missed = [name for name in names if name not in hits]
        print(f"{group:<14} {len(names) - len(missed):>3} of {len(names):<3} bins hit"
              + (f", missed: {' '.join(missed)}" if missed else ""))
        for name in missed:
            shortfalls.append((f"coverage:bin:{name}", "not hit"))

    blocking = []
    for key, figure in shortfalls:
        listed = any(pattern.search(key) for pattern in known)
        print(f"  {'known issue' if listed else 'BELOW TARGET'}: {key} {figure}")
        if not listed:
            blocking.append(key)
    if blocking:
        print(f"coverage FAILED: {len(blocking)} figures below target that are not known issues")
        return 1
    print("coverage passed" + (f", with {len(shortfalls)} known shortfalls" if shortfalls else ""))
    return 0


def blamed_lines(path, commit):
    """Line numbers of a file at HEAD that git blame gives to commit."""
    full = subprocess.run(["git", "rev-parse", commit], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout.strip()
    out = subprocess.run(["git", "blame", "--porcelain", "HEAD", "--", path], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout
    lines = set()
    for line in out.splitlines():
        words = line.split()
        if len(words) >= 3 and re.fullmatch(r"[0-9a-f]{40}", words[0]) and words[0] == full:
            lines.add(int(words[2]))
    return lines


def span_of(fields):
    """Source lines a point stands for: its S field (as in 112-113,115), else its line."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def file_figures(rows, build, files, commit):
    """Line and branch figures per file, and of the lines a commit left in them."""
    wanted = {(ROOT / path).resolve() for path in files}
    missing = [path for path in files if not (ROOT / path).exists()]
    if missing:
        raise Failure(f"no file {' '.join(missing)}")
    runs = [row for row in rows
            if row["kind"] == "run" and row["sim"] == "verilator" and row.get("coverage")]
    points = {}
    for row in runs:
        read_points(pathlib.Path(row["coverage"]), wanted, points)
    kept = apply_exclusions(points, load_exclusions())
    folder = build / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    scopes = [("file", None)] + ([(f"lines of {commit}", commit)] if commit else [])
    print(f"\nBy file, {len(runs)} Verilator runs merged")
    print(f"{'file':<28} {'scope':<16} {'lines':>16} {'branches':>16}")
    for path in files:
        for label, scope_commit in scopes:
            lines = blamed_lines(path, scope_commit) if scope_commit else None
            subset = {key: count for key, count in kept.items()
                      if parse_key(key)["f"] == path
                      and (lines is None or span_of(parse_key(key)) & lines)}
            name = pathlib.Path(path).name
            if not subset:
                print(f"{name:<28} {label:<16} {'no point':>33}")
                continue
            figures = summarize(subset, folder, f"{pathlib.Path(path).stem}_{label.split()[0]}")
            cells = [f"{percent(*figures[m]):5.1f}% {figures[m][0]:>4}/{figures[m][1]:<4}"
                     if figures[m][1] else "no point" for m in METRICS]
            print(f"{name:<28} {label:<16} {cells[0]:>16} {cells[1]:>16}")
            if scope_commit:
                missed = sorted({(int(parse_key(key)["l"]), parse_key(key)["t"],
                                  parse_key(key).get("o", ""))
                                 for key, count in subset.items() if count == 0})
                for number, kind, arm in missed:
                    print(f"  not hit: {path}:{number} ({kind} {arm})")


if __name__ == "__main__":
    sys.exit(main())
