#!/usr/bin/env python3
"""Runs the testbenches listed in dv/*/tests.txt in both simulators."""

import argparse
import heapq
import json
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIMULATORS = ("sim", "verilator")
SCRIPTED = "python"
PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "%Error", "Assertion failed", "ASSERTION FAILED")
# Testbenches under these folders print RESET_MARK when their first reset ends. A unique or
# priority violation after it fails the run and is never taken for a known failure, while the
# ones at time zero, before any flop is reset, are let through.
RESET_MARK = re.compile(r"^FIRST RESET RELEASED$", re.M)
RESET_MARKED = ("dv/top/", "dv/ldpc/")
VERILATOR_VIOLATIONS = (r"Assertion failed in \S+: (unique0?|priority) case,",
                        r"'(unique0?|priority) if' statement violated")
# The team simulator's own message text stays with its commands
SIM_VIOLATIONS = ROOT / "tools" / "sim_violations.txt"
DURATIONS = ROOT / "dv" / "durations.txt"
# A run without a measured time starts ahead of every measured one, and the first seed of its
# test ahead of the other seeds, so that a pass stopped part way leaves a time for most tests.
UNMEASURED = 1e7
COVERAGE_OPTIONS = ("--coverage-line", "--coverage-user", str(ROOT / "dv" / "coverage.vlt"))
# Modules built once per decoder lane, whose points the top-level builds leave to the unit builds
COVERAGE_TOP_OPTIONS = (str(ROOT / "dv" / "coverage_top.vlt"),)
COVERAGE_FILE = "coverage.dat"
# What a passed run leaves for make coverage and the summary
KEPT_RUN_FILES = ("run.log", COVERAGE_FILE)

# A Verilator build compiles with four jobs, so it takes two run slots. Its
# time limit is generous because a coverage build of the top level can take
# most of an hour on a loaded machine.
BUILD_SLOTS = 2
BUILD_TIMEOUT = 10800
GEN_TIMEOUT = 900


def describe(error):
    """One line for an OSError. A failed tree copy (shutil.Error) holds one error per file."""
    if isinstance(error, shutil.Error) and error.args and isinstance(error.args[0], list):
        failures = error.args[0]
        more = f" and {len(failures) - 1} more files" if len(failures) > 1 else ""
        return f"{failures[0][2]}{more}"
    return str(error)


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
            fields.setdefault("coverage", "1")
            tests.append(fields)
    return tests


def load_known():
    """Known failures: a task pattern, then require=REGEX and forbid=REGEX fields on the log.

    A failure counts as known only when its log holds every required line and no forbidden
    one, so a crash or a new fault of a listed test still fails the run.
    """
    path = ROOT / "dv" / "known_failures.txt"
    if not path.exists():
        return []
    known = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        pattern, *fields = line.split()
        if pattern.lstrip("^").startswith("coverage:"):
            continue
        require, forbid = [], []
        for field in fields:
            key, _, value = field.partition("=")
            if key not in ("require", "forbid") or not value:
                raise SystemExit(f"{path}:{number}: unknown field '{field}'")
            (require if key == "require" else forbid).append(re.compile(value, re.M))
        if not require:
            raise SystemExit(f"{path}:{number}: a known failure needs a require= signature")
        known.append((re.compile(pattern), require, forbid))
    return known


def load_violations():
    """Patterns of each simulator's unique and priority violation messages."""
    patterns = [line.strip() for line in SIM_VIOLATIONS.read_text().splitlines()
                if line.strip() and not line.lstrip().startswith("#")]
    if not patterns:
        raise SystemExit(f"{SIM_VIOLATIONS}: no violation pattern")
    return {"sim": [re.compile(p, re.M) for p in patterns],
            "verilator": [re.compile(p, re.M) for p in VERILATOR_VIOLATIONS]}


def load_durations():
    """CPU seconds per task from the latest pass that ran it, to start the longest first."""
    costs = {}
    if DURATIONS.exists():
        for line in DURATIONS.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) >= 2:
                costs[words[0]] = float(words[1])
    return costs


class Runner:
    """Starts commands in their own process group and keeps their CPU time."""

    def __init__(self):
        self.lock = threading.Lock()
        self.groups = set()
        self.stopping = False

    def run(self, cmd, cwd, log, timeout, env=None):
        start = time.monotonic()
        with open(log, "w") as handle:
            with self.lock:
                if self.stopping:
                    handle.write("\nRUNNER: stopped before start\n")
                    return 125, 0.0, 0.0
                proc = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                        env=env, start_new_session=True)
                self.groups.add(proc.pid)
            expired = threading.Event()

            def expire():
                expired.set()
                self.kill(proc.pid)

            timer = threading.Timer(timeout, expire)
            timer.start()
            # wait4 gives the CPU time of the command and of every child it waited for
            _, status, usage = os.wait4(proc.pid, 0)
            timer.cancel()
            proc.returncode = os.waitstatus_to_exitcode(status)
            with self.lock:
                self.groups.discard(proc.pid)
            code = proc.returncode
            if expired.is_set():
                handle.write(f"\nRUNNER: wall-clock limit of {timeout} s reached\n")
                code = 124
        return code, time.monotonic() - start, usage.ru_utime + usage.ru_stime

    @staticmethod
    def kill(pid):
        try:
            os.killpg(pid, signal.SIGKILL)
        except (ProcessLookupError, PermissionError):
            pass

    def stop(self):
        with self.lock:
            self.stopping = True
            groups = list(self.groups)
        for pid in groups:
            self.kill(pid)


def is_top(test):
    return test.get("flist", "").startswith("dv/top/")


def covered(test, coverage):
    """Coverage goes on every unit testbench and on the top-level testbenches of the default
    build. The top level's other parameter sets are built without it to save build time."""
    if not coverage or test["coverage"] == "0":
        return False
    return not is_top(test) or not test["params"].strip()


def build_key(test, coverage):
    coverage = covered(test, coverage)
    return (test.get("top"), test.get("flist"), test["vlt"], test["params"], coverage)


def param_args(test):
    """Top-level parameter overrides (params="NANT=4 LANES=96") as -G options."""
    return [f"-G{word}" for word in test["params"].split()]


def verilator_options(test, coverage):
    options = shlex.split(test["vlt"])
    if covered(test, coverage):
        wanted = COVERAGE_OPTIONS + (COVERAGE_TOP_OPTIONS if is_top(test) else ())
        options += [option for option in wanted if option not in options]
    return options


def take_next(ready, busy, held, jobs):
    """Pops the ready task to start now, or returns None.

    The first in order starts once its slots are free. While it waits for a build to end, a
    one-slot task behind it may take a free slot, because the build frees enough slots for the
    first one when it ends. busy counts the slots in use and held those of running builds."""
    if not ready:
        return None
    need = min(ready[0][2].slots, jobs)
    if busy == 0 or busy + need <= jobs:
        return heapq.heappop(ready)[2]
    if busy < jobs and held + need > jobs:
        fillers = [entry for entry in ready if entry[2].slots == 1]
        if fillers:
            entry = min(fillers)
            ready.remove(entry)
            heapq.heapify(ready)
            return entry[2]
    return None


class Task:
    def __init__(self, kind, name, cost, slots=1, deps=()):
        self.kind = kind
        self.name = name
        self.cost = cost
        self.slots = slots
        self.deps = list(deps)
        self.users = []
        self.priority = cost
        self.result = None
        self.wall = 0.0
        self.cpu = 0.0
        self.why = None
        self.log = None
        self.code = None
        self.dir = None
        for dep in self.deps:
            dep.users.append(self)


class Suite:
    def __init__(self, tests, sims, build, opts):
        self.tests = tests
        self.sims = sims
        self.build = build
        self.coverage = opts.coverage
        self.stop_on_fail = opts.stop_on_fail
        self.keep_all = opts.keep_all
        self.known = load_known()
        self.violations = load_violations()
        self.costs = load_durations()
        self.runner = Runner()
        self.tasks = []
        self.failed_blocking = False
        self.print_lock = threading.Lock()
        self.on_progress = None
        self.on_finish = None
        self.next_save = 0.0

    def estimate(self, key, test):
        """The measured time, else the longest measured seed of the same kind and test, else a
        tenth of the time limit."""
        if key in self.costs:
            return self.costs[key]
        if key.count(":") == 2:
            prefix = key.rsplit(":", 1)[0] + ":"
            seeds = [cost for name, cost in self.costs.items() if name.startswith(prefix)]
            if seeds:
                return max(seeds)
        return float(test["timeout"]) / 10

    def run_priority(self, task):
        if task.name in self.costs:
            return task.cost
        first = task.seed == task.test["seeds"].split(",")[0]
        return task.cost + UNMEASURED * (2 if first else 1)

    def plan(self):
        builds = {}
        gens = {}
        for test in self.tests:
            for sim in self.sims:
                if sim not in test["sims"].split(","):
                    continue
                for seed in test["seeds"].split(","):
                    deps = []
                    if sim == "verilator":
                        key = build_key(test, self.coverage)
                        if key not in builds:
                            name = f"build:{test['name']}"
                            builds[key] = Task("build", name, self.estimate(name, test), BUILD_SLOTS)
                            builds[key].test = test
                            self.tasks.append(builds[key])
                        deps.append(builds[key])
                    if test["gen"]:
                        gen_name = f"gen:{test['name']}:{seed}"
                        if gen_name not in gens:
                            gens[gen_name] = Task("gen", gen_name, self.estimate(gen_name, test))
                            gens[gen_name].test = test
                            gens[gen_name].seed = seed
                            self.tasks.append(gens[gen_name])
                        deps.append(gens[gen_name])
                    name = f"{sim}:{test['name']}:{seed}"
                    task = Task("run", name, self.estimate(name, test), 1, deps)
                    task.test = test
                    task.sim = sim
                    task.seed = seed
                    self.tasks.append(task)
        # A build or generator is worth its own time plus its most urgent user. When
        # the first failure ends the pass, the shortest go first to find it soon,
        # and a Verilator build waits until nothing else can run.
        for task in self.tasks:
            if self.stop_on_fail:
                task.priority = -task.cost - (1e9 if task.kind == "build" else 0)
            elif task.kind == "run":
                task.priority = self.run_priority(task)
        if not self.stop_on_fail:
            for task in self.tasks:
                if task.kind != "run":
                    task.priority = task.cost + max((user.priority for user in task.users), default=0)

    def keep_unmeasured(self):
        """Drops every task with a measured time that no unmeasured task needs."""
        kept = set()
        stack = [task for task in self.tasks if task.name not in self.costs]
        while stack:
            task = stack.pop()
            if task not in kept:
                kept.add(task)
                stack.extend(task.deps)
        self.tasks = [task for task in self.tasks if task in kept]
        for task in self.tasks:
            task.users = [user for user in task.users if user in kept]

    def tidy(self, task):
        """Removes the files of a passed task that no later task, summary or make coverage reads.

        A model loses its objects once linked, and the model itself goes, as do a generator's
        vectors, when every run that used it has passed. A passed run keeps its log and its
        coverage data. Everything of a failed task and of the inputs of a failed run stays."""
        if self.keep_all:
            return
        if task.kind == "build" and task.result:
            self.prune(task.obj, (f"V{task.test['top']}",))
        elif task.kind == "run" and task.result and getattr(task, "run_dir", None):
            self.prune(task.run_dir, KEPT_RUN_FILES)
        for dep in task.deps:
            dep.open_users -= 1
            if dep.open_users == 0 and dep.result and all(user.result for user in dep.users):
                if dep.kind == "build":
                    self.prune(dep.obj, ())
                else:
                    self.prune(dep.dir, ("gen.log",))

    def prune(self, folder, kept):
        """Deletes folder, or every entry of it but those named in kept."""
        try:
            if not kept:
                shutil.rmtree(folder)
                return
            for entry in folder.iterdir():
                if entry.name in kept:
                    continue
                if entry.is_dir() and not entry.is_symlink():
                    shutil.rmtree(entry)
                else:
                    entry.unlink()
        except OSError as error:
            self.say(f"cannot remove {folder}: {error}")

    def say(self, text):
        with self.print_lock:
            print(text, flush=True)

    def do_build(self, task):
        test = task.test
        obj = self.build / "verilator" / test["name"] / "obj"
        log = obj.parent / "build.log"
        obj.parent.mkdir(parents=True, exist_ok=True)
        cmd = ["bash", str(ROOT / "dv" / "vlt.sh"), "build", str(obj), test["top"],
               str(ROOT / test["flist"])] + verilator_options(test, self.coverage) + param_args(test)
        env = dict(os.environ)
        env.setdefault("SSN_CCACHE_DIR", str(self.build / "ccache"))
        code, task.wall, task.cpu = self.runner.run(cmd, ROOT, log, BUILD_TIMEOUT, env)
        task.obj = obj
        task.log = log
        if code != 0 and not self.runner.stopping:
            self.say(f"BUILD FAILED verilator {test['name']}: {log}")
        return code == 0

    def env(self, seed, run_dir, test):
        env = dict(os.environ, SSN_ROOT=str(ROOT), SSN_SEED=str(seed), SSN_RUN_DIR=str(run_dir))
        if test.get("random_state"):
            env["SIM_RANDOM_STATE_MODULE"] = test["random_state"]
        return env

    def do_gen(self, task):
        test = task.test
        gen_dir = self.build / "gen" / test["name"] / f"seed{task.seed}"
        if gen_dir.exists():
            shutil.rmtree(gen_dir)
        gen_dir.mkdir(parents=True)
        task.dir = gen_dir
        cmd = ["bash", "-c", test["gen"].replace("{seed}", task.seed)]
        code, task.wall, task.cpu = self.runner.run(cmd, gen_dir, gen_dir / "gen.log", GEN_TIMEOUT,
                                                    self.env(task.seed, gen_dir, test))
        task.code = code
        return code == 0

    def do_run(self, task):
        test, sim, seed = task.test, task.sim, task.seed
        run_dir = self.build / sim / test["name"] / f"seed{seed}"
        if run_dir.exists():
            shutil.rmtree(run_dir)
        task.run_dir = run_dir
        gen = next((dep for dep in task.deps if dep.kind == "gen"), None)
        build = next((dep for dep in task.deps if dep.kind == "build"), None)
        if gen is not None:
            # Both simulators read the same generated files
            if not gen.result:
                run_dir.mkdir(parents=True)
                if gen.dir is None:
                    return False, gen.why, None
                return False, f"generator exited {gen.code}", gen.dir / "gen.log"
            shutil.copytree(gen.dir, run_dir)
        run_dir.mkdir(parents=True, exist_ok=True)
        if build is not None and not build.result:
            if self.runner.stopping:
                return False, "stopped after an earlier failure", build.log
            return False, "build failed", build.log
        log = run_dir / "run.log"
        env = self.env(seed, run_dir, test)
        timeout = int(test["timeout"])
        if sim == SCRIPTED:
            cmd = ["bash", "-c", test["cmd"].replace("{seed}", seed)]
            code, task.wall, task.cpu = self.runner.run(cmd, run_dir, log, timeout, env)
            text = log.read_text(errors="replace")
            if code != 0:
                return False, f"exit {code} after {task.wall:.0f} s", log
            if PASS_MARK not in text:
                return False, "no pass line", log
            return True, f"{task.wall:.0f} s", log
        args = shlex.split(test["args"].replace("{seed}", seed)) + [f"+data={run_dir}"]
        if sim == "sim":
            cmd = ["bash", str(ROOT / "tools" / "sim.sh"), str(run_dir), test["top"], seed,
                   str(ROOT / test["flist"])] + param_args(test) + args
        else:
            if covered(test, self.coverage):
                args.append(f"+verilator+coverage+file+{run_dir / COVERAGE_FILE}")
            cmd = ["bash", str(ROOT / "dv" / "vlt.sh"), "run", str(build.obj), test["top"], seed,
                   str(run_dir)] + args
        code, task.wall, task.cpu = self.runner.run(cmd, run_dir, log, timeout, env)
        if code != 0 and self.runner.stopping:
            return False, "stopped after an earlier failure", log
        text = log.read_text(errors="replace")
        marked = test["flist"].startswith(RESET_MARKED)
        reset_mark = RESET_MARK.search(text)
        if reset_mark or marked:
            # Without its mark a marked testbench is checked over its whole log
            after = text[reset_mark.end():] if reset_mark else text
            for regex in self.violations[sim]:
                hit = regex.search(after)
                if hit:
                    task.violation = True
                    start = after.rfind("\n", 0, hit.start()) + 1
                    line = after[start:].split("\n", 1)[0].strip()
                    where = "after reset" if reset_mark else "and no reset mark"
                    return False, f"violation {where}: {line}", log
        failed_mark = next((mark for mark in FAIL_MARKS if mark in text), None)
        if code != 0:
            return False, f"exit {code} after {task.wall:.0f} s", log
        if failed_mark:
            return False, f"log contains '{failed_mark}'", log
        if PASS_MARK not in text:
            return False, "no pass line", log
        if marked and not reset_mark:
            return False, "no reset mark", log
        if sim == "verilator" and covered(test, self.coverage) and not (run_dir / COVERAGE_FILE).exists():
            return False, "no coverage data", log
        return True, f"{task.wall:.0f} s", log

    def execute(self, task):
        try:
            if task.kind == "build":
                task.result = self.do_build(task)
            elif task.kind == "gen":
                task.result = self.do_gen(task)
            else:
                ok, why, log = self.do_run(task)
                task.result = ok
                task.why = why
                task.log = log
                self.report(task)
        except Exception as error:  # noqa: BLE001, a crash is a failure of that task
            task.result = False
            task.why = f"runner error: {describe(error)}" if isinstance(error, OSError) else \
                f"runner error: {error!r}"
            task.log = None
            if task.kind == "run":
                self.report(task)
            else:
                self.say(f"FAILED {task.name}: {task.why}")

    def is_known(self, task):
        if getattr(task, "violation", False):
            return False
        text = None
        for pattern, require, forbid in self.known:
            if not pattern.search(task.name):
                continue
            if text is None:
                if not task.log or not pathlib.Path(task.log).exists():
                    return False
                text = pathlib.Path(task.log).read_text(errors="replace")
            if all(regex.search(text) for regex in require) and \
                    not any(regex.search(text) for regex in forbid):
                return True
        return False

    def report(self, task):
        if task.result:
            self.say(f"PASS {task.name} ({task.why})")
            return
        if self.runner.stopping and not self.is_known(task) and task.why.startswith("stopped"):
            self.say(f"STOPPED {task.name}")
            return
        self.say(f"FAIL {task.name}: {task.why} [{task.log}]")
        if not self.is_known(task):
            self.failed_blocking = True
            if self.stop_on_fail:
                self.runner.stop()

    def schedule(self, jobs):
        """Runs every task on at most jobs slots, longest first once its inputs exist."""
        waiting = {task: len(task.deps) for task in self.tasks}
        for task in self.tasks:
            task.open_users = len(task.users)
        ready = []
        order = 0
        for task in self.tasks:
            if not task.deps:
                heapq.heappush(ready, (-task.priority, order, task))
                order += 1
        busy = 0
        held = 0
        done = threading.Condition()
        finished = []

        def work(task):
            self.execute(task)
            with done:
                finished.append(task)
                done.notify()

        remaining = len(self.tasks)
        with done:
            while remaining:
                while (task := take_next(ready, busy, held, jobs)) is not None:
                    if self.stop_on_fail and self.failed_blocking:
                        task.result = False
                        task.why = "not run, an earlier run failed"
                        task.log = None
                        task.code = None
                        task.dir = None
                        finished.append(task)
                        continue
                    task.slots_taken = min(task.slots, jobs)
                    busy += task.slots_taken
                    held += task.slots_taken if task.slots_taken > 1 else 0
                    threading.Thread(target=work, args=(task,), daemon=True).start()
                while not finished:
                    done.wait()
                if self.on_progress and time.monotonic() > self.next_save:
                    self.next_save = time.monotonic() + 30
                    self.on_progress()
                while finished:
                    task = finished.pop()
                    remaining -= 1
                    if self.on_finish:
                        self.on_finish(task)
                    self.tidy(task)
                    busy -= getattr(task, "slots_taken", 0)
                    held -= task.slots_taken if getattr(task, "slots_taken", 0) > 1 else 0
                    for user in task.users:
                        waiting[user] -= 1
                        if waiting[user] == 0:
                            heapq.heappush(ready, (-user.priority, order, user))
                            order += 1

    def estimate_wall(self, jobs):
        """Wall time of the plan on jobs idle cores, from the CPU times of dv/durations.txt.

        Every task is taken to keep its slots busy for its CPU time divided by its slots."""
        waiting = {task: len(task.deps) for task in self.tasks}
        ready = [(-task.priority, order, task) for order, task in enumerate(self.tasks)
                 if not task.deps]
        heapq.heapify(ready)
        order = len(self.tasks)
        running = []
        now = 0.0
        busy = 0
        held = 0
        while ready or running:
            while (task := take_next(ready, busy, held, jobs)) is not None:
                slots = min(task.slots, jobs)
                busy += slots
                held += slots if slots > 1 else 0
                heapq.heappush(running, (now + task.cost / slots, order, task, slots))
                order += 1
            now, _, task, slots = heapq.heappop(running)
            busy -= slots
            held -= slots if slots > 1 else 0
            for user in task.users:
                waiting[user] -= 1
                if waiting[user] == 0:
                    heapq.heappush(ready, (-user.priority, order, user))
                    order += 1
        unknown = sum(1 for task in self.tasks if task.name not in self.costs)
        total = sum(task.cost for task in self.tasks)
        print(f"{len(self.tasks)} tasks ({unknown} without a measured time), {total / 60:.1f} CPU "
              f"minutes, about {now / 60:.1f} minutes on {jobs} idle cores")

    def records(self):
        rows = []
        for task in self.tasks:
            row = {"task": task.name, "kind": task.kind, "done": task.result is not None,
                   "ok": bool(task.result),
                   "wall": round(task.wall, 2), "cpu": round(task.cpu, 2)}
            if task.kind == "run":
                row.update(sim=task.sim, test=task.test["name"], seed=task.seed,
                           top=task.test.get("top"), why=task.why,
                           known=not task.result and self.is_known(task),
                           log=str(task.log) if task.log else None)
                row["covered"] = task.sim == "verilator" and covered(task.test, self.coverage)
                if row["covered"] and task.result is not None:
                    data = task.run_dir / COVERAGE_FILE if hasattr(task, "run_dir") else None
                    row["coverage"] = str(data) if data and data.exists() else None
            rows.append(row)
        return rows

    def summary(self, wall):
        groups = {}
        for task in self.tasks:
            group = task.kind if task.kind != "run" else task.sim
            groups[group] = groups.get(group, 0.0) + task.cpu
        parts = ", ".join(f"{name} {seconds / 60:.1f}" for name, seconds in sorted(groups.items()))
        total = sum(groups.values()) / 60
        print(f"CPU minutes: {parts}, total {total:.1f}; wall {wall / 60:.1f} minutes")


def save_durations(path, costs):
    lines = ["# CPU seconds per task from the latest pass that ran it, written by dv/run.py "
             "--save-durations"]
    for name, cost in sorted(costs.items(), key=lambda item: -item[1]):
        lines.append(f"{name} {cost:.0f}")
    partial = path.with_suffix(".tmp")
    partial.write_text("\n".join(lines) + "\n")
    partial.replace(path)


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
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator models with line and branch coverage and keep each run's data")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="stop at the first failure that is not a known issue")
    parser.add_argument("--estimate", action="store_true",
                        help="print the wall time the selection takes on --jobs idle cores, and run nothing")
    parser.add_argument("--keep-all", action="store_true",
                        help="keep the models, vectors and run folders of passed tasks too")
    parser.add_argument("--unmeasured", action="store_true",
                        help="only the tasks without a time in dv/durations.txt, and the builds and "
                             "generators they need")
    parser.add_argument("--save-durations", action="store_true",
                        help="write each task's CPU time to dv/durations.txt as it finishes")
    opts = parser.parse_args()

    build = pathlib.Path(opts.build).resolve()
    tests = [t for t in load_tests() if re.search(opts.filter, t["name"])
             and opts.tier in ("all", t["tier"])]
    sims = (SIMULATORS if opts.sim == "both" else (opts.sim,)) + (SCRIPTED,)
    if opts.list:
        # A reader that stops early, such as head, ends the listing quietly
        signal.signal(signal.SIGPIPE, signal.SIG_DFL)
        for test in tests:
            print(test["name"], test.get("top", "-"), test["seeds"], test["sims"], test["tier"])
        return 0
    if not tests:
        print("no test matched")
        return 1

    suite = Suite(tests, sims, build, opts)
    suite.plan()
    if opts.unmeasured:
        suite.keep_unmeasured()
        if not suite.tasks:
            print("every task of the selection has a measured time")
            return 0
    if opts.estimate:
        suite.estimate_wall(max(1, opts.jobs))
        return 0

    # Commands run in process groups of their own, so take them down on the way out
    def interrupted(number, _frame):
        suite.runner.stop()
        sys.exit(128 + number)

    signal.signal(signal.SIGTERM, interrupted)
    signal.signal(signal.SIGINT, interrupted)
    # A full disk or a lost folder ends the pass as failed, with one line that says why
    try:
        build.mkdir(parents=True, exist_ok=True)
        results = build / "results.json"
        if results.exists():
            results.unlink()
        start = time.monotonic()

        # The record is rewritten as tasks finish, so an interrupted pass leaves its times
        def save(complete):
            record = {"complete": complete, "coverage": opts.coverage, "filter": opts.filter,
                      "tier": opts.tier, "sims": list(sims),
                      "wall": round(time.monotonic() - start, 1), "tasks": suite.records()}
            partial = results.with_suffix(".tmp")
            partial.write_text(json.dumps(record, indent=1) + "\n")
            partial.replace(results)

        suite.on_progress = lambda: save(False)

        # Each finished task's time goes into the file at once, so a stopped pass keeps what
        # ended. A task taken down by a stop has no whole time and is left out.
        measured = dict(suite.costs)

        def record(task):
            if task.cpu > 0 and not suite.runner.stopping:
                measured[task.name] = task.cpu
                save_durations(DURATIONS, measured)

        if opts.save_durations:
            suite.on_finish = record
        suite.schedule(max(1, opts.jobs))
        wall = time.monotonic() - start
        save(True)
    except OSError as error:
        suite.runner.stop()
        print(f"ERROR: {describe(error)}, so the pass was stopped")
        return 1

    rows = suite.records()

    runs = [row for row in rows if row["kind"] == "run"]
    failures = [row for row in runs if not row["ok"]]
    blocking = [row for row in failures if not row["known"]]
    for row in failures:
        tag = "known issue" if row["known"] else "FAILED"
        print(f"  {tag}: {row['task']}: {row['why']}")
    suite.summary(wall)
    print(f"{len(runs) - len(failures)} passed, {len(failures)} failed")
    if failures and not blocking:
        print(f"all {len(failures)} failures are listed known issues")
    return 1 if blocking else 0


if __name__ == "__main__":
    sys.exit(main())
