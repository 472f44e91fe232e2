#!/usr/bin/env python3

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

CONTROL_UNITS = ["seq", "rb", "ls", "reg"]
CONTROL_LINE = re.compile(r"\b(if|case|casez)\b|_state\w*\s*<?=")
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|localparam|parameter|module|endmodule|function|"
    r"endfunction|task|endtask|genvar|integer|for)\b")
DECLARATION = re.compile(r"^\s*(wire|reg)\b")

HEADING = """# RTL mutants

Every row below is a deliberate bug of one line, used to measure whether the
tests notice it. `make mutants` applies each row to its own copy of the tree
in build/mutants/ and runs the named test there, so the shipped RTL never
holds a mutant. The rows were drawn by scripts/draw_mutants.py and later draws
only append rows.

A row is run once its status is `active`, which it becomes when the tests of
its unit first pass. A mutant is killed when its test fails. A survivor gets
a new test, or the row is marked `equivalent:` or `waived:` with the reason.
At most two rows are waived.

| id | unit | file | line | old | new | test | status |
|---|---|---|---|---|---|---|---|
"""


# FAULT OPERATORS
def outside_brackets(line, position):
    return line[:position].count("[") == line[:position].count("]")


def negate_condition(line):
    found = []
    for match in re.finditer(r"\bif\s*\(", line):
        depth = 0
        for index in range(match.end() - 1, len(line)):
            depth += {"(": 1, ")": -1}.get(line[index], 0)
            if depth == 0:
                condition = line[match.end():index]
                found.append((match.start(), index + 1,
                              line[match.start():match.end()] + f"!({condition}))"))
                break
    return found


def swap(pattern, replacement):
    def operator(line):
        return [(m.start(), m.end(), replacement) for m in re.finditer(pattern, line)]
    return operator


def arithmetic(symbol, replacement):
    def operator(line):
        found = []
        for match in re.finditer(re.escape(symbol) + r"(?![:+-])", line):
            before = line[:match.start()].rstrip()
            if before and re.match(r"[\w)\]}]", before[-1]) and outside_brackets(line, match.start()):
                found.append((match.start(), match.end(), replacement))
        return found
    return operator


def constant_plus_one(line):
    found = []
    for match in re.finditer(r"\b(\d+)'([dh])([0-9a-fA-F_]+)\b", line):
        if not outside_brackets(line, match.start()):
            continue
        width = int(match.group(1))
        base = 10 if match.group(2) == "d" else 16
        value = (int(match.group(3).replace("_", ""), base) + 1) % (1 << width)
        digits = str(value) if base == 10 else format(value, "x")
        found.append((match.start(), match.end(), f"{width}'{match.group(2)}{digits}"))
    return found


def delete_invert(line):
    return [(m.start(), m.end(), m.group(1)) for m in re.finditer(r"~(\w+|\()", line)]


OPERATORS = [
    ("negate a condition", negate_condition),
    ("== to !=", swap(r"(?<![=!<>])==(?!=)", "!=")),
    ("!= to ==", swap(r"(?<![=!])!=(?!=)", "==")),
    ("&& to ||", swap(r"&&", "||")),
    ("|| to &&", swap(r"\|\|", "&&")),
    ("+ to -", arithmetic("+", "-")),
    ("- to +", arithmetic("-", "+")),
    ("constant + 1", constant_plus_one),
    ("1'b0 to 1'b1", swap(r"\b1'b0\b", "1'b1")),
    ("1'b1 to 1'b0", swap(r"\b1'b1\b", "1'b0")),
    ("delete a ~", delete_invert),
]


def unique_text(line, start, end, replacement):
    """Widens the old text until it occurs once in the line."""
    left, right = start, end
    while True:
        old = line[left:right]
        lead = len(old) - len(old.lstrip())
        trail = len(old) - len(old.rstrip())
        core = old.strip()
        if core and line.count(core) == 1 and line.find(core) == left + lead:
            break
        if left == 0 and right == len(line):
            return None
        left, right = max(0, left - 1), min(len(line), right + 1)
        while left > 0 and re.match(r"[\w']{2}", line[left - 1:left + 1]):
            left -= 1
        while right < len(line) and re.match(r"[\w']{2}", line[right - 1:right + 1]):
            right += 1
    new = line[left:start] + replacement + line[end:right]
    new = new[lead:len(new) - trail]
    if core == new:
        return None
    return core, new


# CANDIDATE LINES
def code_lines(path):
    """Yields the lines that hold logic, without comments, declarations and reset branches."""
    in_comment = False
    in_reset = False
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw
        if in_comment:
            if "*/" not in text:
                continue
            text = text.split("*/", 1)[1]
            in_comment = False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text, in_comment = text.split("/*", 1)[0], True
        text = text.split("//", 1)[0].rstrip()
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)", text):
            in_reset = True
            continue
        if in_reset:
            if not re.search(r"\belse\b", text):
                continue
            in_reset = False
        if not text.strip() or "`" in text or "$" in text or "rst_n" in text:
            continue
        if SKIP_LINE.match(text):
            continue
        if DECLARATION.match(text) and "=" not in text:
            continue
        yield number, text


def instances(path):
    text = re.sub(r"//.*", "", path.read_text())
    return set(re.findall(r"^\s*(cpn_\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M))


def unit_files(root, unit, claimed):
    """The unit's own file and every file below it in the hierarchy not claimed by an earlier unit."""
    short = unit[4:] if unit.startswith("cpn_") else unit
    files = []
    queue = [f"cpn_{short}"]
    while queue:
        module = queue.pop(0)
        path = root / "rtl" / f"{module}.v"
        if module in claimed or not path.exists():
            continue
        claimed.add(module)
        files.append(path)
        queue.extend(sorted(instances(path)))
    return short, files


def pick(seed, key, count):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
    return int.from_bytes(digest[:8], "little") % count


def random_source(seed, path):
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(keys, count, source):
    if not keys or count == 0:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(keys) + "\n")
    done = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", handle.name],
                          check=True, capture_output=True, text=True)
    Path(handle.name).unlink()
    return done.stdout.split()


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            cells = [cell.strip() for cell in re.split(r"(?<!\\)\|", line)[1:-1]]
            if len(cells) == 8 and re.fullmatch(r"M\d+", cells[0]):
                rows.append(cells)
    return rows


def cell(text):
    return "`" + text.replace("|", "\\|") + "`"


def main():
    parser = argparse.ArgumentParser(description="Draws RTL mutants once and appends them to the table.")
    parser.add_argument("units", nargs="+", help="units such as pe or cpn_cbuf")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1", help="seed of the random source given to shuf")
    parser.add_argument("--control-units", nargs="*", default=CONTROL_UNITS)
    parser.add_argument("--table", default="dv/mutants/table.md")
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    root = Path(args.root)
    table = root / args.table
    rows = read_table(table)
    taken = {(row[2], row[3]) for row in rows}

    candidates = {}
    control, data = [], []
    claimed = set()
    for unit in args.units:
        short, files = unit_files(root, unit, claimed)
        if not files:
            print(f"no RTL found for unit {unit}", file=sys.stderr)
            return 1
        for path in files:
            name = path.relative_to(root).as_posix()
            for number, text in code_lines(path):
                if (name, str(number)) in taken:
                    continue
                faults = []
                for label, operator in OPERATORS:
                    for start, end, replacement in operator(text):
                        change = unique_text(text, start, end, replacement)
                        if change:
                            faults.append((label,) + change)
                if not faults:
                    continue
                key = f"{name}:{number}"
                candidates[key] = (short, name, number, faults)
                is_control = short in args.control_units or CONTROL_LINE.search(text)
                (control if is_control else data).append(key)

    # Draw half from control logic and half from the rest, and top up from
    # the other group where one runs short.
    control_count = min((args.count + 1) // 2, len(control))
    data_count = min(args.count - control_count, len(data))
    control_count = min(args.count - data_count, len(control))
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        random_source(args.seed, source)
        drawn = shuffle(sorted(control), control_count, source)
        drawn += shuffle(sorted(data), data_count, source)
    if len(drawn) < args.count:
        print(f"only {len(drawn)} lines could be drawn ({len(control)} control, "
              f"{len(data)} other)", file=sys.stderr)

    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    new_rows = []
    for key in drawn:
        short, name, number, faults = candidates[key]
        label, old, new = faults[pick(args.seed, key, len(faults))]
        new_rows.append(f"| M{next_id:02d} | {short} | {name} | {number} | {cell(old)} | "
                        f"{cell(new)} | {short} | pending |")
        next_id += 1

    table.parent.mkdir(parents=True, exist_ok=True)
    text = table.read_text() if table.exists() else HEADING
    if not text.endswith("\n"):
        text += "\n"
    table.write_text(text + "".join(row + "\n" for row in new_rows))
    print(f"appended {len(new_rows)} rows to {table}")
    return 0 if len(drawn) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
