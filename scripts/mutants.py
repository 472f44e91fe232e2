#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv"))
import run_tests  # noqa: E402

SURVIVAL_ALLOWED = ("waived", "equivalent")
MAX_WAIVED = 2


class Mutant:
    def __init__(self, cells):
        self.id, self.unit, self.file, line, old, new, self.test, self.status = cells
        self.line = int(line)
        self.runs = [word for word in re.split(r"[\s,]+", self.test) if word]
        self.old = unquote(old)
        self.new = unquote(new)
        self.result = None
        self.detail = ""
        self.seconds = 0.0

    @property
    def allowed_to_survive(self):
        return self.status.startswith(SURVIVAL_ALLOWED)


def unquote(text):
    text = text.strip()
    if len(text) >= 2 and text[0] == text[-1] == "`":
        text = text[1:-1]
    return text.replace("\\|", "|")


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        cells = [cell.strip() for cell in re.split(r"(?<!\\)\|", line)[1:-1]]
        if len(cells) == 8 and re.fullmatch(r"M\d+", cells[0]):
            rows.append(Mutant(cells))
    return rows


def copy_tree(root, destination):
    if destination.exists():
        shutil.rmtree(destination)

    def skip(folder, names):
        if Path(folder).resolve() == root.resolve():
            return [name for name in names if name in ("build", ".git")]
        return []

    shutil.copytree(root, destination, ignore=skip, symlinks=True)

    # The top-level vectors are linked, not written again, because writing them
    # takes about a minute a copy and no mutant touches their generator.
    vectors = root / "build" / "vectors"
    if vectors.is_dir():
        (destination / "build").mkdir(exist_ok=True)
        (destination / "build" / "vectors").symlink_to(vectors.resolve())


class Processors:
    """Where the rows fill every CPU, each test run keeps to a CPU of its own, as the
    runs of dv/run_tests.py do."""

    def __init__(self, jobs):
        cpus = sorted(os.sched_getaffinity(0))
        self.free = cpus if jobs >= len(cpus) > 0 else []
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            return self.free.pop(0) if self.free else None

    def give(self, cpu):
        if cpu is not None:
            with self.lock:
                self.free.append(cpu)


PROCESSORS = Processors(1)


def run_test(tree, test, work, args, runner_args):
    """Runs one test in a tree; returns pass, fail, build, timeout or missing."""
    results = work / "results.json"
    command = [sys.executable, run_tests.__file__,
               "--root", str(tree), "--out", str(work / "test"), "--json", str(results),
               "--jobs", "1", "--timeout", str(args.timeout), "--log-limit", str(args.log_limit)]
    command += runner_args + [test]
    log = work / "mutant.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    cpu = PROCESSORS.take()
    try:
        with open(log, "w") as handle:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                           stdin=subprocess.DEVNULL,
                           preexec_fn=None if cpu is None else
                           lambda: os.sched_setaffinity(0, {cpu}))
    finally:
        PROCESSORS.give(cpu)
    shutil.rmtree(work / "test" / "cache", ignore_errors=True)
    if not results.exists():
        return "missing", f"no such test, see {log}"
    outcomes = json.loads(results.read_text())
    statuses = {outcome["status"] for outcome in outcomes}
    for status in ("fail", "timeout", "build"):
        if status in statuses:
            reason = next(o["reason"] for o in outcomes if o["status"] == status)
            return status, reason
    return "pass", ""


class Baseline:
    """Each seed that a mutant runs must first pass on the unchanged tree, or no kill
    would mean anything. A seed runs once, whichever row asks for it first."""

    def __init__(self, root, out, args, runner_args, passed=()):
        self.root, self.out, self.args, self.runner_args = root, out, args, runner_args
        self.lock = threading.Lock()
        self.runs = {run: [threading.Lock(), ("pass", "")] for run in passed}

    def __call__(self, run):
        with self.lock:
            entry = self.runs.setdefault(run, [threading.Lock(), None])
        with entry[0]:
            if entry[1] is None:
                work = self.out / "baseline" / run.replace(":", "-")
                entry[1] = run_test(self.root, run, work, self.args, self.runner_args)
                print(f"baseline {run}: {entry[1][0]} {entry[1][1]}".rstrip(), flush=True)
        return entry[1]


def earlier_passes(root, path):
    """Runs that passed in a test step on this very tree. The results must be newer than
    every file of the tree that a run reads, or they are not used."""
    if not path:
        return set()
    results = Path(path)
    if not results.exists():
        print(f"{path} is missing, so every baseline runs here")
        return set()
    made = results.stat().st_mtime
    # Python's byte-code caches are written by this script itself and do not count.
    sources = [file for folder in ("rtl", "dv", "formal", "tools") if (root / folder).exists()
               for file in (root / folder).rglob("*")
               if file.is_file() and "__pycache__" not in file.parts]
    if any(file.stat().st_mtime > made for file in sources):
        print(f"{path} is older than the tree, so every baseline runs here")
        return set()
    return {f"{outcome['name']}:{outcome['seed']}" for outcome in json.loads(results.read_text())
            if outcome["status"] == "pass"}


def prune(tree, kept):
    """Keeps only the logs of the finished runs, in build/TEST/."""
    build = tree / "build"
    keep = {build} | {build / name for name in kept}
    for path in list(tree.iterdir()) + (list(build.iterdir()) if build.exists() else []):
        if path in keep:
            continue
        if path.is_dir() and not path.is_symlink():
            shutil.rmtree(path)
        else:
            path.unlink()


def expand(runs, seeds):
    """The runs of a row in order: a bare name stands for every seed of that test in CI,
    NAME:SEED for that seed alone. Returns the runs and the first entry that is not in CI."""
    expanded = []
    for run in runs:
        name, _, seed = run.partition(":")
        if name not in seeds or (seed and seed not in seeds[name]):
            return expanded, run
        expanded += [f"{name}:{seed}"] if seed else [f"{name}:{each}" for each in seeds[name]]
    return expanded, None


def apply(mutant, tree):
    path = tree / mutant.file
    if not path.exists():
        return f"{mutant.file} is gone"
    lines = path.read_text().split("\n")
    if mutant.line > len(lines) or mutant.old not in lines[mutant.line - 1]:
        return f"line {mutant.line} no longer holds the old text"
    lines[mutant.line - 1] = lines[mutant.line - 1].replace(mutant.old, mutant.new, 1)
    path.write_text("\n".join(lines))
    return None


def run_mutant(mutant, root, out, seeds, baseline, args, runner_args):
    """Runs the row's runs in order, each after its baseline, up to the first that fails."""
    start = time.monotonic()
    tree = out / mutant.id
    copy_tree(root, tree)
    problem = apply(mutant, tree)
    runs, missing = expand(mutant.runs, seeds)
    if problem:
        mutant.result, mutant.detail = "stale", problem
    elif missing or not runs:
        mutant.result, mutant.detail = "no kill", f"{missing or mutant.test} is no run of CI"
    else:
        mutant.result = "survived"
        for run in runs:
            base_status, base_reason = baseline(run)
            if base_status != "pass":
                mutant.result = "no kill"
                mutant.detail = f"{run} fails without the mutant: {base_reason}"
                break
            name = run.partition(":")[0]
            status, reason = run_test(tree, run, tree / "build" / name, args, runner_args)
            if status == "pass":
                continue
            mutant.result, mutant.detail = {
                "fail": ("killed", f"{run}: {reason}"),
                "build": ("no kill", f"does not build: {reason}"),
                "timeout": ("no kill", f"time-out: {reason}"),
            }.get(status, ("no kill", reason))
            break
    prune(tree, {run.partition(":")[0] for run in runs})
    mutant.seconds = time.monotonic() - start
    return mutant


def longest_first(rows, seeds, history):
    """Rows by the seconds of their first run in an earlier test step, longest first, so
    that the parallel rows end together. A run without a time is taken as long. Rows that
    start with the same run are spread out, so that parallel rows seldom wait on one
    baseline."""
    def first(row):
        runs, _ = expand(row.runs[:1], seeds)
        return runs[0] if runs else row.test

    def expected(run):
        name, _, seed = run.partition(":")
        times = [history.get(f"{kind} {name} seed {seed}") for kind in ("top", "unit")]
        return max([value for value in times if value is not None], default=float("inf"))

    queues = {}
    for row in rows:
        queues.setdefault(first(row), []).append(row)
    order = sorted(queues, key=expected, reverse=True)
    return [queues[run][index] for index in range(max(map(len, queues.values())))
            for run in order if index < len(queues[run])]


def main():
    parser = argparse.ArgumentParser(
        description="Runs the active rows of the mutant table, each on its own copy of the tree. "
        "Options after -- go to dv/run_tests.py.")
    parser.add_argument("--table", default="dv/mutants/table.md")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--log-limit", type=float, default=4.0, help="MB of log a run")
    parser.add_argument("--root", default=".")
    parser.add_argument("--baseline-results", default="",
                        help="results.json of a test step on this tree; its passes count as baselines")
    parser.add_argument("runner_args", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    runner_args = [word for word in args.runner_args if word != "--"]
    global PROCESSORS
    PROCESSORS = Processors(max(1, args.jobs))

    root = Path(args.root).resolve()
    out = Path(args.out).resolve()
    table = root / args.table
    if not table.exists():
        print(f"{args.table} is missing")
        return 1
    rows = read_table(table)
    active = [row for row in rows if row.status != "pending"]
    print(f"{len(rows)} mutants in the table, {len(active)} active")
    if not active:
        print("no active mutants to run")
        return 1

    # Results of an earlier run are cleared, so none is read as this run's.
    if out == root or out in root.parents:
        print(f"{args.out} holds the tree and cannot be cleared")
        return 1
    shutil.rmtree(out, ignore_errors=True)

    # VECTORS
    prepare = root / "dv" / "tb" / "prepare.py"
    if prepare.exists() and subprocess.call([sys.executable, str(prepare)], cwd=root,
                                            stdout=subprocess.DEVNULL) != 0:
        print(f"{prepare.relative_to(root)} failed")
        return 1

    # SEEDS
    tests, problems = run_tests.discover(root)
    seeds = {}
    for test in run_tests.select(tests, [], problems, run_tests.TOP_LISTS[0], True):
        seeds.setdefault(test.name, []).append(test.seed)

    # ROWS
    passed = earlier_passes(root, args.baseline_results)
    if passed:
        print(f"{len(passed)} runs passed in {args.baseline_results} on this tree and serve as baselines")
    baseline = Baseline(root, out, args, runner_args, passed)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        history = run_tests.read_history(root / "dv" / "tests" / "seconds.json")
        runs = [pool.submit(run_mutant, row, root, out, seeds, baseline, args, runner_args)
                for row in longest_first(active, seeds, history)]
        for future in concurrent.futures.as_completed(runs):
            mutant = future.result()
            print(f"{mutant.id}: {mutant.result} ({mutant.seconds:.0f} s)", flush=True)

    # REPORT
    print()
    print("| id | unit | file | line | test | status | result |")
    print("|---|---|---|---|---|---|---|")
    for mutant in active:
        result = mutant.result + (f" ({mutant.detail})" if mutant.detail else "")
        print(f"| {mutant.id} | {mutant.unit} | {mutant.file} | {mutant.line} | {mutant.test} "
              f"| {mutant.status} | {result} |")
    killed = sum(mutant.result == "killed" for mutant in active)
    bad = [mutant for mutant in active
           if mutant.result != "killed" and not mutant.allowed_to_survive]
    waived = sum(mutant.status.startswith("waived") for mutant in rows)
    print()
    print(f"{killed} killed, {len(active) - killed} not killed, "
          f"{len(bad)} not killed and not waived, {len(rows) - len(active)} pending")
    if waived > MAX_WAIVED:
        print(f"{waived} rows are waived, at most {MAX_WAIVED} may be")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
