#!/usr/bin/env python3
"""Runs the testbenches listed in dv/*/tests.txt in both simulators."""

import argparse
import concurrent.futures as futures
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIMULATORS = ("sim", "verilator")
SCRIPTED = "python"
PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "%Error", "Assertion failed", "ASSERTION FAILED")


def load_tests():
    tests = []
    for listing in sorted(ROOT.glob("dv/**/tests.txt")):
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = dict(word.split("=", 1) for word in shlex.split(line))
            needed = {"name", "cmd"} if fields.get("sims") == SCRIPTED else {"name", "top", "flist"}
            missing = needed - fields.keys()
            if missing:
                sys.exit(f"{listing}:{number}: missing {sorted(missing)}")
            fields.setdefault("seeds", "1")
            fields.setdefault("sims", ",".join(SIMULATORS))
            fields.setdefault("args", "")
            fields.setdefault("gen", "")
            fields.setdefault("vlt", "")
            fields.setdefault("timeout", "900")
            fields.setdefault("params", "")
            fields.setdefault("tier", "ci")
            tests.append(fields)
    return tests


def load_known():
    path = ROOT / "dv" / "known_failures.txt"
    if not path.exists():
        return []
    known = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            known.append(re.compile(line.split()[0]))
    return known


def run(cmd, cwd, log, timeout, env=None):
    start = time.monotonic()
    with open(log, "w") as handle:
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env, check=False)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nRUNNER: wall-clock limit of {timeout} s reached\n")
            code = 124
    return code, time.monotonic() - start


def build_key(test):
    return (test.get("top"), test.get("flist"), test["vlt"], test["params"])


def param_args(test):
    """Top-level parameter overrides (params="NANT=4 LANES=96") as -G options."""
    return [f"-G{word}" for word in test["params"].split()]


def build_verilator(test, build):
    obj = build / "verilator" / test["name"] / "obj"
    log = obj.parent / "build.log"
    obj.parent.mkdir(parents=True, exist_ok=True)
    cmd = ["bash", str(ROOT / "dv" / "vlt.sh"), "build", str(obj), test["top"],
           str(ROOT / test["flist"])] + shlex.split(test["vlt"]) + param_args(test)
    code, _ = run(cmd, ROOT, log, 1800)
    return code == 0, obj, log


def run_one(test, sim, seed, build, obj):
    run_dir = build / sim / test["name"] / f"seed{seed}"
    run_dir.mkdir(parents=True, exist_ok=True)
    log = run_dir / "run.log"
    env = dict(os.environ, SSN_ROOT=str(ROOT), SSN_SEED=str(seed), SSN_RUN_DIR=str(run_dir))
    if test.get("random_state"):
        env["SIM_RANDOM_STATE_MODULE"] = test["random_state"]
    if test["gen"]:
        gen_cmd = test["gen"].replace("{seed}", str(seed))
        code, _ = run(["bash", "-c", gen_cmd], run_dir, run_dir / "gen.log", 900, env)
        if code != 0:
            return False, f"generator exited {code}", run_dir / "gen.log"
    if sim == SCRIPTED:
        cmd_text = test["cmd"].replace("{seed}", str(seed))
        code, elapsed = run(["bash", "-c", cmd_text], run_dir, log, int(test["timeout"]), env)
        text = log.read_text(errors="replace")
        if code != 0:
            return False, f"exit {code} after {elapsed:.0f} s", log
        if PASS_MARK not in text:
            return False, "no pass line", log
        return True, f"{elapsed:.0f} s", log
    args = shlex.split(test["args"].replace("{seed}", str(seed)))
    args += [f"+data={run_dir}"]
    if sim == "sim":
        cmd = ["bash", str(ROOT / "tools" / "sim.sh"), str(run_dir), test["top"], str(seed),
               str(ROOT / test["flist"])] + param_args(test) + args
    else:
        cmd = ["bash", str(ROOT / "dv" / "vlt.sh"), "run", str(obj), test["top"], str(seed),
               str(run_dir)] + args
    code, elapsed = run(cmd, run_dir, log, int(test["timeout"]), env)
    text = log.read_text(errors="replace")
    failed_mark = next((mark for mark in FAIL_MARKS if mark in text), None)
    if code != 0:
        return False, f"exit {code} after {elapsed:.0f} s", log
    if failed_mark:
        return False, f"log contains '{failed_mark}'", log
    if PASS_MARK not in text:
        return False, "no pass line", log
    return True, f"{elapsed:.0f} s", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=SIMULATORS + ("both",), default="both",
                        help="scripted checks (sims=python) always run")
    parser.add_argument("--filter", default="")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--tier", default="ci",
                        help="tests of this tier (tier= in tests.txt, ci when absent), or all")
    parser.add_argument("--list", action="store_true")
    opts = parser.parse_args()

    build = pathlib.Path(opts.build).resolve()
    tests = [t for t in load_tests() if re.search(opts.filter, t["name"])
             and opts.tier in ("all", t["tier"])]
    sims = (SIMULATORS if opts.sim == "both" else (opts.sim,)) + (SCRIPTED,)
    if opts.list:
        for test in tests:
            print(test["name"], test.get("top", "-"), test["seeds"], test["sims"], test["tier"])
        return 0
    if not tests:
        print("no test matched")
        return 1
    known = load_known()

    objects = {}
    failures = []
    passed = 0
    with futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs // 2)) as pool:
        # One build serves every test with the same top, file list and options
        first = {}
        for t in tests:
            if "verilator" in sims and "verilator" in t["sims"].split(","):
                first.setdefault(build_key(t), t)
        builds = {pool.submit(build_verilator, t, build): key for key, t in first.items()}
        built = {}
        for job in futures.as_completed(builds):
            key = builds[job]
            ok, obj, log = job.result()
            built[key] = obj if ok else None
            if not ok:
                print(f"BUILD FAILED verilator {first[key]['name']}: {log}", flush=True)
        for t in tests:
            if build_key(t) in built:
                objects[t["name"]] = built[build_key(t)]

    jobs = {}
    with futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for test in tests:
            for sim in sims:
                if sim not in test["sims"].split(","):
                    continue
                for seed in test["seeds"].split(","):
                    key = f"{sim}:{test['name']}:{seed}"
                    if sim == "verilator" and objects.get(test["name"]) is None:
                        failures.append((key, "build failed", None))
                        print(f"FAIL {key}: build failed", flush=True)
                        continue
                    jobs[pool.submit(run_one, test, sim, seed, build, objects.get(test["name"]))] = key
        for job in futures.as_completed(jobs):
            key = jobs[job]
            ok, why, log = job.result()
            if ok:
                passed += 1
                print(f"PASS {key} ({why})", flush=True)
            else:
                failures.append((key, why, log))
                print(f"FAIL {key}: {why} [{log}]", flush=True)

    blocking = [f for f in failures if not any(k.search(f[0]) for k in known)]
    for key, why, log in failures:
        tag = "known issue" if (key, why, log) not in blocking else "FAILED"
        print(f"  {tag}: {key}: {why}")
    print(f"{passed} passed, {len(failures)} failed")
    if failures and not blocking:
        print(f"all {len(failures)} failures are listed known issues")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
