#!/usr/bin/env python3
"""Draws one-line RTL faults into dv/mutants/table.tsv and runs them against their tests."""

import argparse
import concurrent.futures as futures
import csv
import os
import pathlib
import random
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
ACTIVE = ROOT / "dv" / "mutants" / "active.txt"
EQUIVALENCE = ROOT / "formal" / "mutants"
EQY_TIMEOUT = 3600
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
HANDLED = ("killed", "equivalent")
# Files of a handled mutant's build folder that are kept: logs, the test record and proof status
KEPT_FILES = re.compile(r"(\.log|^logfile\.txt|^results\.json|^status|^PASS|^FAIL)$")

# Fault operators, tried in a random order per line; each acts on the first match
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=])>(?![>=])", ">="),
    ("add-to-sub", r"(?<![+'])\+(?![+:])", "-"),
    ("sub-to-add", r"(?<![-'])-(?![-:>])", "+"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("xor-to-or", r"\^", "|"),
    ("shift-right-less", r">>\s*1\b", ">> 2"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|busy|free|kill|last|first|_en\b|enable|done|start|flag|"
    r"seq|slot|owner|full|empty|credit|bound|bank|pending|stall|iter|layer|hdr|trl|kind",
    re.IGNORECASE)
SKIP_LINE = re.compile(r"^\s*(//|localparam|parameter|typedef|input|output|logic|import|module|"
                       r"endmodule|function|endfunction|package|`|\*|/\*)")
SKIP_FILE = re.compile(r"(_pkg|_chk|_bind|_table|_rom|_twiddle|macros/)")


def describe(error):
    """One line for an OSError. A failed tree copy (shutil.Error) holds one error per file."""
    if isinstance(error, shutil.Error) and error.args and isinstance(error.args[0], list):
        failures = error.args[0]
        more = f" and {len(failures) - 1} more files" if len(failures) > 1 else ""
        return f"{failures[0][2]}{more}"
    return str(error)


def rtl_units():
    units = []
    for folder in sorted((ROOT / "rtl").iterdir()):
        if folder.is_dir() and folder.name not in ("common", "lint", "top"):
            units.append(folder.name)
    return units


def candidate_lines(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        rel = path.relative_to(ROOT).as_posix()
        if SKIP_FILE.search(rel):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            if not code.strip() or SKIP_LINE.match(code):
                continue
            if not any(re.search(op[1], mutable_part(code)) for op in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "datapath"
            lines.append((unit, rel, number, kind, code.rstrip()))
    return lines


def mutable_part(code):
    """Right-hand side of an assignment, or the whole line for a condition."""
    match = re.match(r"^(\s*(?:assign\s+)?[\w\.\[\]\s:+\-']+?)(<=|=)(?!=)(.*)$", code)
    if match and not re.match(r"^\s*(if|else|case|for)\b", code):
        return match.group(3)
    return code


def apply_operator(code, rng):
    rhs = mutable_part(code)
    prefix = code[: len(code) - len(rhs)]
    order = list(OPERATORS)
    rng.shuffle(order)
    for name, pattern, replacement in order:
        mutated, count = re.subn(pattern, replacement, rhs, count=1)
        if count and mutated != rhs:
            return name, prefix + mutated
    return None, None


def shuf(items, count):
    """Draws with shuf, so the draw is a plain uniform pick of lines."""
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", "-n", str(count)], input=text, capture_output=True,
                         text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def default_test(unit):
    listing = ROOT / "dv" / unit / "tests.txt"
    if not listing.exists():
        return ""
    for line in listing.read_text().splitlines():
        match = re.search(r"name=(\S+)", line.split("#", 1)[0])
        if match:
            return match.group(1)
    return ""


def draw(count, seed):
    if TABLE.exists():
        sys.exit(f"{TABLE} exists: later draws only add rows (use --add)")
    rows = add_rows([], count, seed)
    write_table(rows)


def add_rows(rows, count, seed, files=None, test=None):
    rng = random.Random(seed)
    pool = [line for unit in rtl_units() for line in candidate_lines(unit)]
    if files:
        # A new module's share is drawn from its own lines only
        pool = [p for p in pool if p[1] in files]
    used = {(r["file"], int(r["line"])) for r in rows}
    pool = [p for p in pool if (p[1], p[2]) not in used]
    control = [p for p in pool if p[3] == "control"]
    datapath = [p for p in pool if p[3] == "datapath"]
    picked = shuf(control, count // 2) + shuf(datapath, count - count // 2)
    next_id = 1 + max((int(r["id"]) for r in rows), default=0)
    for unit, rel, number, kind, code in picked:
        name, new = apply_operator(code, rng)
        rows.append({"id": str(next_id), "unit": unit, "file": rel, "line": str(number),
                     "class": kind, "operator": name, "old": code.strip(),
                     "new": new.strip(), "test": test or default_test(unit)})
        next_id += 1
    return rows


def read_table():
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run(rows, build, jobs, only=None, keep_all=False):
    active = set()
    if ACTIVE.exists():
        active = {line.split("#", 1)[0].strip() for line in ACTIVE.read_text().splitlines()}
        active.discard("")
    chosen = [row for row in rows if row["unit"] in active]
    if only:
        chosen = [row for row in rows if row["id"] in only]
    # Mutants with an equivalence proof first, then the longest tests. Each
    # mutant gets three slots, so that its short runs go beside the Verilator
    # build and usually kill the mutant before the build is needed.
    costs = test_costs()
    proofs = {row["id"] for row in chosen if proof_job(row)}
    order = sorted(chosen, key=lambda row: (row["id"] not in proofs, -costs.get(row["test"], 0)))
    workers = max(1, jobs // 2)
    with futures.ThreadPoolExecutor(max_workers=workers) as pool:
        outcome = dict(zip((row["id"] for row in order),
                           pool.map(lambda row: run_one(row, build, min(3, jobs), keep_all), order)))
    outcomes = [outcome[row["id"]] for row in chosen]
    results = list(zip(chosen, outcomes))
    handled = sum(1 for _, r in results if r in HANDLED)
    for row, result in results:
        print(f"mutant {row['id']:>3} {row['unit']:<8} {result:<10} {row['file']}:{row['line']}")
    waived = waivers()
    known = listed("open.txt")

    # A mutant that could not be written or run fails the pass even when it is waived or open
    errors = [row for row, r in results if r == "error"]
    blocking = [row for row, r in results
                if r not in HANDLED and (r == "error" or row["id"] not in waived | known)]
    for row, result in results:
        if result in HANDLED or result == "error":
            continue
        if row["id"] in waived:
            print(f"  waived: mutant {row['id']}")
        elif row["id"] in known:
            print(f"  known issue: mutant {row['id']} {result}")
    waived_count = sum(1 for row, r in results
                       if r not in HANDLED and r != "error" and row["id"] in waived)
    print(f"mutants: {handled} killed or equivalent, {waived_count} waived, "
          f"{len(results) - handled - waived_count - len(blocking)} listed open, "
          f"{len(blocking) - len(errors)} unexpected survivors, {len(errors)} not run")
    if len(waived) > 2:
        print("more than two mutants are waived")
        return 1
    return 1 if blocking else 0


def test_costs():
    """CPU seconds of each test's builds and runs in the last full pass."""
    costs = {}
    path = ROOT / "dv" / "durations.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 2 and words[0].count(":") >= 1:
                test = words[0].split(":")[1]
                costs[test] = costs.get(test, 0.0) + float(words[1])
    return costs


def listed(name):
    path = ROOT / "dv" / "mutants" / name
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")}


def waivers():
    return listed("waived.txt")


def make_copy(row, build):
    """Copy of the tree with the mutant applied, or None when its line is gone."""
    copy = build / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        # The line may have moved with later edits: take it where it now is,
        # and of several copies the one nearest its drawn position
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            return None
        index = min(found, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return copy


def proof_job(row):
    """formal/mutants/m<id>.eqy, or m<id>.sby for a proof under input rules, or None."""
    for suffix in (".eqy", ".sby"):
        job = EQUIVALENCE / f"m{row['id']}{suffix}"
        if job.exists():
            return job
    return None


def prove_equivalent(row, copy, jobs):
    """Runs the mutant's eqy or SymbiYosys job with gold on the product tree and gate on the copy."""
    job = proof_job(row)
    if job is None:
        return False
    folder = copy / "build" / "eqy"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    (folder / "gold").symlink_to(ROOT, target_is_directory=True)
    (folder / "gate").symlink_to(copy, target_is_directory=True)
    tool = "eqy" if job.suffix == ".eqy" else "sby"
    try:
        proc = subprocess.run([tool, "-f", "-j", str(jobs), "-d", "work", str(job)], cwd=folder,
                              capture_output=True, text=True, timeout=EQY_TIMEOUT, check=False)
    except (OSError, subprocess.TimeoutExpired):
        return False
    (folder / f"{tool}.log").write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0 and (folder / "work" / "PASS").exists()


def run_one(row, build, jobs, keep_all=False):
    try:
        result = try_one(row, build, jobs, keep_all)
    except OSError as error:
        print(f"ERROR: mutant {row['id']}: {describe(error)}", flush=True)
        return "error"
    if result in HANDLED and not keep_all:
        prune(build / f"m{row['id']}" / "build")
    return result


def prune(folder):
    """Keeps the logs, test record and proof status of a handled mutant's build folder.

    Its models, vectors and proof work folders are deleted, because only a survivor is
    looked into. A failed deletion leaves the files and is not an error of the mutant."""
    # os.walk, unlike a glob, never follows the links gold and gate of a proof folder
    for parent, folders, files in os.walk(folder, topdown=False):
        try:
            for name in files + [name for name in folders if os.path.islink(os.path.join(parent, name))]:
                if not KEPT_FILES.search(name):
                    os.unlink(os.path.join(parent, name))
            if parent != str(folder) and not os.listdir(parent):
                os.rmdir(parent)
        except OSError:
            pass


def try_one(row, build, jobs, keep_all):
    copy = make_copy(row, build)
    if copy is None:
        return "line-gone"
    # The first failing run kills the mutant, so the rest are stopped
    proc = subprocess.run([sys.executable, "dv/run.py", "--sim", "both", "--stop-on-fail", "--filter",
                           f"^{re.escape(row['test'])}$", "-j", str(jobs),
                           "--build", str(copy / "build")] + (["--keep-all"] if keep_all else []),
                          cwd=copy, capture_output=True, text=True, check=False)
    out = proc.stdout
    (copy / "build").mkdir(exist_ok=True)
    (copy / "build" / "mutant.log").write_text(out + proc.stderr)
    if "BUILD FAILED" in out:
        return "no-build"
    if "no test matched" in out:
        return "no-test"
    if proc.returncode == 0:
        return "equivalent" if prove_equivalent(row, copy, jobs) else "survived"
    if "wall-clock limit" in out or "exit 124" in out:
        return "timeout"
    return "killed"


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", type=int, default=1)
    draw_cmd.add_argument("--add", action="store_true")
    draw_cmd.add_argument("--files", nargs="*", help="with --add: draw only from these RTL files")
    draw_cmd.add_argument("--test", help="with --add: the test of the new rows")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run_cmd.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    run_cmd.add_argument("--only", nargs="*", help="mutant ids to run, active or not")
    run_cmd.add_argument("--keep-all", action="store_true",
                         help="keep the models, vectors and proof folders of handled mutants too")
    opts = parser.parse_args()
    if opts.cmd == "draw":
        if opts.add:
            write_table(add_rows(read_table(), opts.count, opts.seed, opts.files, opts.test))
        else:
            draw(opts.count, opts.seed)
        return 0
    build = pathlib.Path(opts.build).resolve()
    try:
        build.mkdir(parents=True, exist_ok=True)
        return run(read_table(), build, opts.jobs, opts.only, opts.keep_all)
    except OSError as error:
        print(f"ERROR: {describe(error)}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
