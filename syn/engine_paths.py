#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CHECKS = (("slow_max", "setup, slow corner"), ("slow_min", "hold, slow corner"),
          ("fast_min", "hold, fast corner"))
UNITS = ("cpn_reg", "cpn_seq", "cpn_agen", "cpn_rd", "cpn_wr", "cpn_cbuf", "cpn_tbuf", "cpn_pe",
         "cpn_chk", "cpn_ls", "cpn_rb")
LANE = re.compile(r"^g_lane\[\d+\]\.u_lane$")
PATH = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?[\d.]+)$")
HEADER = re.compile(r"^$|^-+$|^No paths found\.$|^Startpoint\s+Endpoint\s+Slack$")
SHOWN = 20
FAILING_LIMIT = 1000000


def paths(report):
    """Start, end and slack of each line of a summary report; a line not understood fails."""
    found = []
    for line in report.read_text().splitlines():
        if match := PATH.match(line.strip()):
            found.append((match.group(1), match.group(3), float(match.group(5))))
        elif not HEADER.match(line.strip()):
            raise ValueError(f"unparsed line in {report}: {line}")
    return found


def place(point):
    """The unit instance of a pin and the module that it holds, or the top level."""
    parts = point.split("/")
    instances = {f"u_{unit[4:]}": unit for unit in UNITS}
    if len(parts) > 2 and parts[0] in instances:
        if len(parts) > 3 and LANE.match(parts[1]):
            return "/".join(parts[:2]), "cpn_pe_lane", "/".join(parts[2:-1])
        return parts[0], instances[parts[0]], "/".join(parts[1:-1])
    return "top", "cpn_ntt", None


def main():
    folder = Path(sys.argv[1])
    status = 0
    try:
        reports = {check: [paths(folder / f"{kind}_{check}.rpt")
                           for kind in ("failing", "worst", "crossing", "between")]
                   for check, _ in CHECKS}
    except (OSError, ValueError) as error:
        print(f"engine timing: {error}")
        return 1

    lines = ["# Paths between units", "",
             "| Check | Failing between units | Undecided | Failing inside a unit "
             "| Worst between units (ps) |", "|---|---|---|---|---|"]
    listed = []
    for check, title in CHECKS:
        failing, worst, crossing, through_units = reports[check]
        if not worst or not through_units:
            print(f"engine timing: no path in worst_{check}.rpt or between_{check}.rpt")
            return 1
        for name, found in (("failing", failing), ("crossing", crossing)):
            if len(found) >= FAILING_LIMIT:
                print(f"engine timing: {name}_{check}.rpt stops at its limit of {FAILING_LIMIT}")
                return 1
        failing_ends = {end for start, end, slack in failing}
        crossing_ends = {end for start, end, slack in crossing}
        if not crossing_ends <= failing_ends:
            print(f"engine timing: crossing_{check}.rpt names endpoints that failing_{check}.rpt lacks")
            return 1

        # A failing path through unit pins that starts and ends in one unit leaves it and comes
        # back, and can hide a failing path between units to the same endpoint.
        between, undecided = [], []
        for start, end, slack in crossing:
            kind = between if place(start)[0] != place(end)[0] else undecided
            kind.append((slack, start, end))
        inside = len(failing_ends - crossing_ends)
        margin = [slack for start, end, slack in crossing + through_units
                  if place(start)[0] != place(end)[0]]
        if not margin:
            print(f"engine timing: no path between units in between_{check}.rpt")
            return 1
        lines.append(f"| {title} | {len(between)} | {len(undecided)} | {inside} | {min(margin):.1f} |")
        listed += [(title, "between units", *path) for path in sorted(between)[:SHOWN]]
        listed += [(title, "undecided", *path) for path in sorted(undecided)[:SHOWN]]
        status |= bool(between or undecided)

    lines += ["", "A failing endpoint inside a unit is one with no failing path through the pins of "
              "the units. An undecided endpoint has one, but it leaves and enters the same unit.",
              "", "## Failing endpoints", ""]
    if listed:
        lines += ["| Check | Kind | Slack (ps) | Startpoint | Endpoint |", "|---|---|---|---|---|"]
        lines += [f"| {title} | {kind} | {slack:.1f} | `{start}` | `{end}` |"
                  for title, kind, slack, start, end in listed]
    else:
        lines.append("None.")
    text = "\n".join(lines) + "\n"
    (folder / "report.md").write_text(text)
    print(text)
    return status


if __name__ == "__main__":
    sys.exit(main())
