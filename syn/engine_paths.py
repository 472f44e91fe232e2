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
    loads = {}
    try:
        for unit in UNITS + ("cpn_pe_lane",):
            loads[unit] = set((folder / "cut" / f"{unit}.loads").read_text().split())
        reports = {check: (paths(folder / f"failing_{check}.rpt"),
                           paths(folder / f"worst_{check}.rpt"),
                           paths(folder / f"between_{check}.rpt")) for check, _ in CHECKS}
    except (OSError, ValueError) as error:
        print(f"engine timing: {error}")
        return 1

    lines = ["# Paths between units", "",
             "| Check | Failing between units | Undecided | Failing inside a unit "
             "| Worst between units (ps) |", "|---|---|---|---|---|"]
    listed = []
    for check, title in CHECKS:
        failing, worst, through_units = reports[check]
        if not worst:
            print(f"engine timing: no path in worst_{check}.rpt")
            return 1
        if len(failing) >= FAILING_LIMIT:
            print(f"engine timing: failing_{check}.rpt stops at its limit of {FAILING_LIMIT} endpoints")
            return 1
        between, undecided, inside = [], [], 0
        for start, end, slack in failing:
            start_unit = place(start)[0]
            end_unit, module, cell = place(end)
            if start_unit != end_unit:
                between.append((slack, start, end))
            elif cell is None or cell in loads[module]:
                inside += 1
            else:
                undecided.append((slack, start, end))
        margin = [slack for start, end, slack in through_units if place(start)[0] != place(end)[0]]
        if not margin:
            print(f"engine timing: no path between units in between_{check}.rpt")
            return 1
        if min(margin) < 0 and not between:
            print(f"engine timing: between_{check}.rpt has a failing path between units "
                  f"that failing_{check}.rpt lacks")
            return 1
        lines.append(f"| {title} | {len(between)} | {len(undecided)} | {inside} | {min(margin):.1f} |")
        listed += [(title, "between units", *path) for path in sorted(between)[:SHOWN]]
        listed += [(title, "undecided", *path) for path in sorted(undecided)[:SHOWN]]
        status |= bool(between or undecided)

    lines += ["", "An undecided endpoint lies inside a unit but past its ports, and its worst path "
              "starts in the same unit, so a failing path between units to it could be hidden.",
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
