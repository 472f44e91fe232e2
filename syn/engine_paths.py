#!/usr/bin/env python3

import re
import sys
from pathlib import Path

START = re.compile(r"^Startpoint: (\S+)")
END = re.compile(r"^Endpoint: (\S+)")
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
SHOWN = 20


def paths(report):
    """Start, end and slack of every path of a full report_checks report."""
    start = end = None
    for line in report.read_text().splitlines():
        if match := START.match(line):
            start = match.group(1)
        elif match := END.match(line):
            end = match.group(1)
        elif (match := SLACK.match(line)) and start and end:
            yield start, end, float(match.group(1))
            start = end = None


def unit(point):
    """The unit instance of a start or end point, or the top level."""
    return point.split("/")[0] if "/" in point else "top"


def main():
    folder = Path(sys.argv[1])
    status = 0
    lines = []
    for delay, name in (("setup", "paths_max.rpt"), ("hold", "paths_min.rpt")):
        report = folder / name
        if not report.is_file():
            print(f"engine timing: missing {report}")
            return 1
        found = list(paths(report))
        if not found:
            print(f"engine timing: no path in {report}")
            return 1
        between = sorted((path for path in found if unit(path[0]) != unit(path[1])),
                         key=lambda path: path[2])
        failing = [path for path in between if path[2] < 0]
        status |= bool(failing)
        lines += [f"## Worst {delay} paths between units", "",
                  f"{len(failing)} failing of {len(between)} between units among the "
                  f"{len(found)} worst endpoints.", "",
                  "| Slack (ps) | From | To |", "|---|---|---|"]
        shown = failing if len(failing) > SHOWN else between[:SHOWN]
        lines += [f"| {slack:.1f} | `{start}` | `{end}` |" for start, end, slack in shown]
        lines.append("")
    text = "\n".join(lines)
    (folder / "report.md").write_text(text)
    print(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
