#!/usr/bin/env python3

import re
import sys
from collections import Counter
from pathlib import Path

ARRAY_LIMIT = 4096
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?")
STARTPOINT = re.compile(r"^Startpoint ([^,\s]+)")


def one_path(path):
    """Slack, startpoint and endpoint of a report of one path, or None if nothing is timed."""
    slack = start = end = None
    for line in path.read_text().splitlines():
        if match := ENDPOINT.match(line):
            end, slack = match.group(1), float(match.group(2))
        elif match := STARTPOINT.match(line):
            start = match.group(1)
    return (slack, start, end) if slack is not None else None


def at_port(pin):
    return "/" not in pin


def variable(pin):
    """The register or port of a pin, without bit, cell and pin names."""
    return re.sub(r"(\[[^\]]*\])+$", "", re.sub(r"\$.*$|/[A-Z]+$", "", pin))


class Run:
    def __init__(self, outdir):
        self.unit = outdir.name
        self.problem = None
        self.failing = []
        self.arrays = {}
        try:
            self.read(outdir)
        except (OSError, ValueError, AttributeError) as error:
            self.problem = f"no complete result in {outdir} ({error})"

    def read(self, outdir):
        results = dict(line.split(" ", 1) for line in
                       (outdir / "results.txt").read_text().splitlines()
                       if not line.startswith("#") and " " in line)
        self.cells = int(results["cells"])
        self.area = float(results["area"])
        self.memory = results["peak"].removeprefix("memory ")
        self.seconds = int((outdir / "seconds.txt").read_text())
        self.estimate = re.search(r"\[FLOW-040\] (.*)", (outdir / "synth.log").read_text()).group(1)

        self.worst = one_path(outdir / "worst_path.txt")
        self.internal = one_path(outdir / "internal_path.txt")
        self.mocked = re.findall(r"^(\S+) (\S+): (.*?), [^,]*, mocked$",
                                 (outdir / "memories.txt").read_text(), re.M)

        for line in (outdir / "failing.txt").read_text().splitlines():
            if match := ENDPOINT.match(line):
                self.failing.append((float(match.group(2)), match.group(3) or "-", match.group(1)))

        # Flops kept for each register variable of the source. An array names its bits by
        # element and bit, a vector by bit alone. The one word left of a cut memory is skipped.
        flops = Counter()
        arrays = set()
        mocked = {name for _, name, _ in self.mocked}
        for line in (outdir / "registers.txt").read_text().splitlines():
            fields = line.split("\t")
            if len(fields) > 2 and fields[1] == "kept":
                name = re.sub(r"(\[[^\]]*\])+$", "", fields[0])
                if name.rsplit(".", 1)[-1] not in mocked:
                    flops[name] += 1
                    if fields[0].count("[") - name.count("[") > 1:
                        arrays.add(name)
        self.arrays = {name: (count, "array" if name in arrays else "vector")
                       for name, count in flops.items() if count > ARRAY_LIMIT}


def slack_text(path):
    return f"{path[0]:.1f}" if path else "not timed"


def main():
    report = Path(sys.argv[1])
    runs = [Run(Path(outdir)) for outdir in sys.argv[2:]]

    lines = ["# Synthesis by unit", "",
             "ASAP7 RVT at the slow corner, 1,876 ps (533 MHz), measured by make synth. Slacks "
             "are timed on the netlist with ideal clocks and wires by fan-out, before any repair. "
             "Ports have half the period outside, so a path from an input straight to an output "
             "has no time left.", "",
             "| Unit | Cells | Area (um^2) | Worst slack (ps) | Worst register to register (ps) "
             "| Failing endpoints, register to register | Failing endpoints, through a port "
             "| Time (s) | Peak memory |", "|---|---|---|---|---|---|---|---|---|"]
    for run in runs:
        if run.problem:
            lines.append(f"| {run.unit} | {run.problem} | | | | | | | |")
            continue
        internal = sum(not at_port(start) and not at_port(end) for _, start, end in run.failing)
        lines.append(f"| {run.unit} | {run.cells} | {run.area:.1f} | {slack_text(run.worst)} "
                     f"| {slack_text(run.internal)} | {internal} | {len(run.failing) - internal} "
                     f"| {run.seconds} | {run.memory} |")

    lines += ["", "## Worst paths", "", "| Unit | Kind | Slack (ps) | Startpoint | Endpoint |",
              "|---|---|---|---|---|"]
    for run in runs:
        for kind, path in (("any", None if run.problem else run.worst),
                           ("register to register", None if run.problem else run.internal)):
            if path:
                lines.append(f"| {run.unit} | {kind} | {path[0]:.1f} | {path[1]} | {path[2]} |")

    lines += ["", "## Memories cut to one word", ""]
    mocked = [(run.unit, *memory) for run in runs if not run.problem for memory in run.mocked]
    if mocked:
        lines += ["| Unit | Module | Memory | Size |", "|---|---|---|---|"]
        lines += [f"| {unit} | {module} | {name} | {size} |" for unit, module, name, size in mocked]
    else:
        lines.append("None.")

    lines += ["", f"## Register variables over {ARRAY_LIMIT:,} bits", ""]
    arrays = [(run.unit, name, *figures) for run in runs for name, figures in run.arrays.items()]
    if arrays:
        lines += ["| Unit | Variable | Kind | Flops |", "|---|---|---|---|"]
        lines += [f"| {unit} | {name} | {kind} | {count} |" for unit, name, count, kind in arrays]
    else:
        lines.append("None.")

    lines += ["", "## Layout estimates", ""]
    lines += [f"- {run.unit}: {run.estimate}" for run in runs if not run.problem]
    summary_end = len(lines)

    lines += ["", "## Failing paths by register", ""]
    groups = {}
    for run in runs:
        for slack, start, end in run.failing:
            key = (run.unit, variable(start), variable(end))
            count, worst = groups.get(key, (0, slack))
            groups[key] = (count + 1, min(worst, slack))
    if groups:
        lines += ["| Unit | From | To | Endpoints | Worst slack (ps) |", "|---|---|---|---|---|"]
        lines += [f"| {unit} | {start} | {end} | {count} | {worst:.1f} |"
                  for (unit, start, end), (count, worst) in groups.items()]
    else:
        lines.append("None.")

    lines += ["", "## Failing endpoints", ""]
    failing = [(run.unit, *path) for run in runs for path in run.failing]
    if failing:
        lines += ["| Unit | Slack (ps) | Startpoint | Endpoint |", "|---|---|---|---|"]
        lines += [f"| {unit} | {slack:.1f} | {start} | {end} |"
                  for unit, slack, start, end in failing]
    else:
        lines.append("None.")

    report.parent.mkdir(parents=True, exist_ok=True)
    report.write_text("\n".join(lines) + "\n")
    print("\n".join(lines[:summary_end]))
    broken = sum(bool(run.problem) for run in runs)
    print(f"\n{len(failing)} failing endpoints, {len(arrays)} register variables over "
          f"{ARRAY_LIMIT:,} bits, {len(mocked)} memories cut to one word, {broken} units "
          f"without a result; every failing path in {report}")
    in_arrays = [entry for entry in arrays if entry[3] == "array"]
    return 1 if failing or in_arrays or mocked or broken else 0


if __name__ == "__main__":
    sys.exit(main())
