#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import os
import re
import resource
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

PASS_LINE = re.compile(r"^\s*PASS\b")
FAIL_LINE = re.compile(r"\b(FAIL|FAILED|ERROR|Error)\b")
TOP_DUT = "cpn_ntt"
# The first list is the one of make test, the second that of make regress.
TOP_LISTS = ("dv/tests/list.txt", "dv/tests/regress.txt")
# A list line with this word runs in four states from unknown values, with no
# random start state, so that reset must set every control output.
FOUR_STATE = "--four-state"


class Test:
    def __init__(self, kind, name, seed, files, top, plusargs, dut, prepare):
        self.kind = kind
        self.name = name
        self.seed = seed
        self.files = files
        self.top = top
        self.plusargs = plusargs
        self.dut = dut
        self.prepare = prepare
        self.status = None
        self.reason = ""
        self.seconds = 0.0
        self.log = None
        self.known = None
        self.source = None
        self.cpu = 0.0

    @property
    def label(self):
        return f"{self.kind} {self.name} seed {self.seed}"

    @property
    def group(self):
        return (self.files, self.top)


def read_lines(path):
    lines = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


def module_declared(root, name):
    pattern = re.compile(rf"^\s*module\s+{re.escape(name)}\b", re.M)
    for path in sorted((root / "rtl").glob("**/*.v")):
        if pattern.search(path.read_text(errors="replace")):
            return True
    return False


def discover(root):
    tests = []
    problems = []

    # UNIT TESTS
    unit_root = root / "dv" / "unit"
    for unit in sorted(p for p in unit_root.glob("*") if p.is_dir()):
        name = unit.name
        seeds = ["1"]
        if (unit / "seeds").exists():
            seeds = read_lines(unit / "seeds") or seeds
        plusargs = []
        if (unit / "plusargs").exists():
            plusargs = shlex.split(" ".join(read_lines(unit / "plusargs")))
        dut = name if name.startswith("cpn_") else f"cpn_{name}"
        if (unit / "dut").exists():
            dut = " ".join(read_lines(unit / "dut"))
        prepare = unit / "prepare.py"
        for seed in seeds:
            if not seed.isdigit():
                problems.append(f"{unit / 'seeds'}: bad seed '{seed}'")
                continue
            tests.append(Test("unit", name, seed, f"dv/unit/{name}/files.f",
                              f"tb_{name}", plusargs, dut,
                              prepare if prepare.exists() else None))

    # TOP-LEVEL TESTS
    prepare = root / "dv" / "tb" / "prepare.py"
    seen = {}
    for test_list in [root / name for name in TOP_LISTS]:
        if not test_list.exists():
            continue
        for line in read_lines(test_list):
            words = shlex.split(line)
            if len(words) < 2 or not words[1].isdigit():
                problems.append(f"{test_list}: bad line '{line}'")
                continue
            key = f"{words[0]}:{words[1]}"
            if key in seen:
                problems.append(f"{test_list}: {key} is also in {seen[key]}")
                continue
            seen[key] = test_list.relative_to(root)
            plusargs = [word for word in words[2:] if word != FOUR_STATE]
            dut = "none" if FOUR_STATE in words[2:] else TOP_DUT
            test = Test("top", words[0], words[1], "dv/tb/files.f", "tb",
                        [f"+TEST={words[0]}"] + plusargs, dut,
                        prepare if prepare.exists() else None)
            test.source = str(seen[key])
            tests.append(test)
    return tests, problems


def read_known(root):
    known = {}
    path = root / "dv" / "tests" / "known_issues.txt"
    if path.exists():
        for line in read_lines(path):
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def select(tests, filters, problems, test_list, units):
    """Without filters, the units and the named list run. A filter finds a test in any list."""
    if not filters:
        return [test for test in tests if test.source == test_list
                or (test.kind == "unit" and units)]
    chosen = []
    for item in filters:
        name, _, seed = item.partition(":")
        matches = [test for test in tests if test.name == name and seed in ("", test.seed)]
        if not matches:
            problems.append(f"no test matches {item}")
        chosen += [test for test in matches if test not in chosen]
    return chosen


def fill(template, **values):
    return shlex.split(template.format(**values))


def judge_log(text):
    lines = text.splitlines()
    bad = [line for line in lines if FAIL_LINE.search(line)]
    if bad:
        return f"log reports: {bad[0].strip()[:120]}"
    if not any(PASS_LINE.match(line) for line in lines):
        return "no PASS line in the log"
    return None


def run_logged(command, cwd, log, timeout, limit, cpu=None):
    """Returns the exit code, or None after a time-out, whether the log hit its bound,
    and the processor seconds (user and system) of the run.

    A run whose log reaches the bound is stopped there, because a flood of messages
    only fills the disk before the watchdog ends the run."""
    with open(log, "wb") as handle:
        handle.write(("command: " + shlex.join(command) + "\n").encode())
        handle.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True,
                                   preexec_fn=None if cpu is None else
                                   lambda: os.sched_setaffinity(0, {cpu}))
        cut = threading.Event()

        def copy():
            kept = 0
            for chunk in iter(lambda: process.stdout.read1(1 << 16), b""):
                if cut.is_set():
                    continue
                if kept + len(chunk) > limit:
                    handle.write(chunk[:limit - kept])
                    handle.write(f"\nlog cut at {limit} bytes, run stopped\n".encode())
                    cut.set()
                    stop(process)
                    continue
                handle.write(chunk)
                kept += len(chunk)

        # The run is reaped here rather than by Popen, so that its own rusage is read.
        usage = {}

        def reap():
            _, status, rusage = os.wait4(process.pid, 0)
            usage["code"] = os.waitstatus_to_exitcode(status)
            usage["cpu"] = rusage.ru_utime + rusage.ru_stime

        reader = threading.Thread(target=copy)
        reaper = threading.Thread(target=reap)
        reader.start()
        reaper.start()
        reaper.join(timeout)
        timed_out = reaper.is_alive()
        if timed_out:
            stop(process)
            reaper.join()
        process.returncode = usage["code"]
        reader.join()
        process.stdout.close()
    return None if timed_out else usage["code"], cut.is_set(), usage["cpu"]


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


class Runner:
    def __init__(self, args, root):
        self.args = args
        self.root = root
        self.out = Path(args.out).resolve()
        self.cache = (self.out / "cache").resolve()
        self.log_limit = int(args.log_limit * (1 << 20))
        self.built = {}
        self.prepared = {}
        # Every prepare.py writes the same vectors, so they run one at a time.
        self.build_lock = threading.Lock()
        self.prepare_lock = threading.Lock()
        # Where the runs fill every CPU, each run keeps to a CPU of its own. The
        # simulator otherwise spreads its helper threads over every CPU it may
        # use, and on two cores with two runs those threads cost processor time
        # without shortening either run.
        cpus = sorted(os.sched_getaffinity(0))
        self.free_cpus = cpus if args.jobs >= len(cpus) > 0 else []
        self.cpu_lock = threading.Lock()

    def log_path(self, test):
        path = self.out / test.kind / test.name / f"seed{test.seed}.log"
        path.parent.mkdir(parents=True, exist_ok=True)
        return path

    def build(self, test):
        """Compile check once per file list and top, so a broken build is named as such."""
        with self.build_lock:
            return self.build_once(test)

    def build_once(self, test):
        key = test.group
        if key in self.built:
            return self.built[key]
        if not (self.root / test.files).exists():
            result = f"missing file list {test.files}"
        else:
            command = fill(self.args.sim_build, files=test.files, top=test.top)
            log = self.out / "build" / f"{test.top}-{test.files.replace('/', '_')}.log"
            log.parent.mkdir(parents=True, exist_ok=True)
            code, cut, _ = run_logged(command, self.root, log, self.args.timeout,
                                      self.log_limit)
            result = None
            if cut:
                result = f"compile log passed {self.args.log_limit:g} MB, see {log}"
            elif code is None:
                result = f"compile timed out, see {log}"
            elif code != 0:
                result = f"compile error, see {log}"
        self.built[key] = result
        return result

    def prepare(self, test):
        if test.prepare is None:
            return None
        with self.prepare_lock:
            return self.prepare_once(test)

    def prepare_once(self, test):
        key = str(test.prepare)
        if key not in self.prepared:
            log = self.out / "build" / f"prepare-{test.kind}-{test.name}.log"
            log.parent.mkdir(parents=True, exist_ok=True)
            code, _, _ = run_logged([sys.executable, str(test.prepare)], self.root, log,
                                    self.args.timeout, self.log_limit)
            self.prepared[key] = None if code == 0 else f"prepare.py failed, see {log}"
        return self.prepared[key]

    def run(self, test):
        start = time.monotonic()
        test.log = self.log_path(test)
        with self.cpu_lock:
            cpu = self.free_cpus.pop(0) if self.free_cpus else None
        try:
            test.status, test.reason = self.execute(test, cpu)
        finally:
            if cpu is not None:
                with self.cpu_lock:
                    self.free_cpus.append(cpu)
        test.seconds = time.monotonic() - start
        return test

    def execute(self, test, cpu=None):
        problem = self.build(test)
        if problem:
            return ("build", problem)
        problem = self.prepare(test)
        if problem:
            return ("fail", problem)

        command = fill(self.args.sim_run, files=test.files, top=test.top,
                       seed=test.seed, cache=self.cache, name=test.name)
        if self.args.random_state and test.dut != "none":
            if not module_declared(self.root, test.dut):
                return ("fail", f"random start state: no module {test.dut} in rtl/, "
                                f"name the design module in dv/unit/{test.name}/dut")
            command += fill(self.args.random_state, seed=test.seed, dut=test.dut)
        command += test.plusargs

        returncode, cut, test.cpu = run_logged(command, self.root, test.log, self.args.timeout,
                                               self.log_limit, cpu)
        if cut:
            return ("fail", f"log passed {self.args.log_limit:g} MB, run stopped")
        if returncode is None:
            return ("timeout", f"killed after {self.args.timeout:g} s")
        text = test.log.read_text(errors="replace").split("\n", 1)[-1]
        if returncode != 0:
            return ("fail", f"simulator exit {returncode}")
        problem = judge_log(text)
        if problem:
            return ("fail", problem)
        return ("pass", "")


def read_history(path):
    """Seconds each test took when it last ran, by label."""
    if not path or not Path(path).exists():
        return {}
    try:
        return json.loads(Path(path).read_text())
    except json.JSONDecodeError:
        return {}


def write_history(path, history, finished):
    for test in finished:
        if test.status in ("pass", "fail"):
            history[test.label] = round(test.seconds, 1)
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")


def run_all(runner, tests, jobs, stop_at_failure, history, cached):
    """Run the longest tests first, by the seconds of an earlier run.

    A test without a time is taken as long. Where runs share a cache, the shortest
    test of each testbench runs ahead of the others, so that it fills the cache. Runs
    from a random start state keep nothing there, so they do not wait."""
    def expected(test):
        return history.get(test.label, float("inf"))

    groups = {}
    for test in tests:
        groups.setdefault(test.group + (cached(test),), []).append(test)
    ready = []
    waiting = {}
    for key, members in groups.items():
        leader = min(members, key=expected) if key[-1] else None
        ready += [test for test in members if leader in (None, test)]
        waiting[key] = [test for test in members if leader not in (None, test)]
    finished = []
    stopped = False
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = set()
        while pending or (ready and not stopped):
            ready.sort(key=expected, reverse=True)
            while ready and not stopped and len(pending) < jobs:
                pending.add(pool.submit(runner.run, ready.pop(0)))
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                test = future.result()
                finished.append(test)
                report(test, runner.root)
                ready += waiting.pop(test.group + (cached(test),), [])
                stopped = stopped or (stop_at_failure and test.status != "pass")

    for test in ready + [test for rest in waiting.values() for test in rest]:
        test.status, test.reason = "skipped", "not run after an earlier failure"
        finished.append(test)
    return finished


def report(test, root):
    try:
        log = test.log.relative_to(root.resolve())
    except ValueError:
        log = test.log
    words = {"pass": "PASS", "fail": "FAIL", "build": "BUILD ERROR",
             "timeout": "TIME-OUT"}
    status = words[test.status]
    if test.known is not None:
        status = "known issue now passes" if test.status == "pass" else "known issue (fails)"
    line = f"{status:<24} {test.label:<40} {test.seconds:7.1f} s {test.cpu:7.1f} s cpu"
    if test.status == "build":
        line += f"  {test.reason}"
    elif test.status != "pass":
        line += f"  {test.reason}  {log}"
    print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(
        description="Runs dv/unit/NAME/ (files.f, top tb_NAME, seeds, plusargs, dut, "
        "prepare.py) and the lines of a test list (name seed plusargs) on "
        "dv/tb/files.f with top tb and +TEST=name.")
    parser.add_argument("filters", nargs="*", help="NAME or NAME:SEED")
    parser.add_argument("--sim-build", required=True, help="compile check template")
    parser.add_argument("--sim-run", required=True, help="simulation template")
    parser.add_argument("--random-state", default="", help="random start state template")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds a test")
    parser.add_argument("--log-limit", type=float, default=4.0,
                        help="MB of log kept for a run; a run that reaches it fails")
    parser.add_argument("--stop-at-failure", action="store_true",
                        help="start no further test after one fails")
    parser.add_argument("--root", default=".", help="tree to test")
    parser.add_argument("--out", default="build/test", help="log folder")
    parser.add_argument("--json", help="write the results here")
    parser.add_argument("--history", help="seconds of earlier runs, read to start the longest "
                        "tests first and updated after this run")
    parser.add_argument("--list", action="store_true", help="list the tests without running them")
    parser.add_argument("--test-list", default=TOP_LISTS[0], choices=TOP_LISTS,
                        help="top-level list run without filters; filters search every list")
    parser.add_argument("--no-units", action="store_true", help="no unit test without filters")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    every, problems = discover(root)
    tests = select(every, args.filters, problems, args.test_list, not args.no_units)
    known = read_known(root)
    for test in every:
        for key in (test.name, f"{test.name}:{test.seed}"):
            if key in known:
                test.known = known[key]
    if args.list:
        for test in tests:
            known = f"  (known issue: {test.known})" if test.known is not None else ""
            state = "  (four states)" if test.dut == "none" else ""
            print(f"{test.label:<40} {test.files} {test.top} {shlex.join(test.plusargs)}"
                  f"{state}{known}")
        for problem in problems:
            print(f"problem: {problem}")
        return 1 if problems else 0
    for problem in problems:
        print(f"FAIL                     {problem}")
    if not tests:
        print("no tests found" + (f" for {' '.join(args.filters)}" if args.filters else ""))
        print("0 passed, 1 failed")
        return 1

    runner = Runner(args, root)
    # On a fresh tree the runs are ordered by the times kept in dv/tests.
    history = {**read_history(root / "dv" / "tests" / "seconds.json"),
               **read_history(args.history)}
    def cached(test):
        return "{cache}" in args.sim_run and not (args.random_state and test.dut != "none")

    finished = run_all(runner, tests, max(1, args.jobs), args.stop_at_failure, history, cached)
    if args.history:
        write_history(args.history, history, finished)
    finished.sort(key=lambda test: (test.kind, test.name, int(test.seed)))

    ran = [test for test in finished if test.status != "skipped"]
    regular = [test for test in ran if test.known is None]
    known_tests = [test for test in ran if test.known is not None]
    passed = sum(test.status == "pass" for test in regular)
    failed = len(regular) - passed + len(problems)

    if args.json:
        Path(args.json).parent.mkdir(parents=True, exist_ok=True)
        Path(args.json).write_text(json.dumps([
            {"kind": test.kind, "name": test.name, "seed": test.seed,
             "status": test.status, "reason": test.reason, "log": str(test.log),
             "seconds": round(test.seconds, 1), "cpu": round(test.cpu, 1),
             "known": test.known}
            for test in finished], indent=1) + "\n")

    print()
    for problem in problems:
        print(f"failed: {problem}")
    for test in regular:
        if test.status != "pass":
            print(f"failed: {test.label}: {test.reason}")
    listed = [test for test in every if test.known is not None]
    used = {test.name for test in listed} | {f"{t.name}:{t.seed}" for t in listed}
    for name in sorted(set(known) - used):
        if not args.filters:
            print(f"known issue {name} matches no test")
    elsewhere = [test for test in listed if test not in tests]
    if elsewhere and not args.filters:
        print("known issues run by the other list: " +
              ", ".join(f"{test.name}:{test.seed} ({test.source})" for test in elsewhere))
    now_pass = sum(test.status == "pass" for test in known_tests)
    print(f"known issues: {len(known_tests)} ({len(known_tests) - now_pass} fail, "
          f"{now_pass} now pass)")
    if len(ran) < len(finished):
        print(f"not run after the first failure: {len(finished) - len(ran)}")
    children = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"processor time: {sum(test.cpu for test in ran):.0f} s in {len(ran)} simulations, "
          f"{children.ru_utime + children.ru_stime:.0f} s with compile checks and vectors "
          f"(user and system)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
