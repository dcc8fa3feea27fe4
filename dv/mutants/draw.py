#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the mutant table
# =============================================================================
"""Draws RTL lines with shuf and appends one mutant per line to mutants.tsv.

The table holds deliberate test bugs. Rows already in the table are kept;
a later draw only adds rows for units named on the command line. With
--ci-set the script instead marks the rows that CI runs, drawn once.
"""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "ci"]

# fixed operator list, tried in a rotating order per mutant
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\w|\)|\]) \+ (?=\w|\()", " - "),
    (r"(?<=\w|\)|\]) - (?=\w|\()", " + "),
    (r"(?<=\w|\)|\]) < (?=\w|\()", " <= "),
    (r"(?<=\w|\)|\]) > (?=\w|\()", " >= "),
    (r">=", ">"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\w|\)|\]) & (?=\w|\(|~)", " | "),
    (r"(?<=\w|\)|\]) \| (?=\w|\(|~)", " & "),
    (r"(?<=\w|\)|\]) \^ (?=\w|\()", " | "),
    (r"!(?=[\w(])", ""),
    (r"~(?=[\w(])", ""),
]

CONTROL = re.compile(
    r"state|valid|ready|count|cnt|ptr|busy|abort|gnt|grant|req\b|_en\b|last|done|"
    r"full|empty|credit|pend|head|tail|stop|retry|fault|stall|issue|alloc|free|"
    r"sel|arb|prio|wait|start|mask|lock|owner")
SKIP = re.compile(
    r"^\s*(//|assert|assume|cover|property|endproperty|\$|typedef|localparam|parameter|"
    r"input|output|import|module|endmodule|function|endfunction|`)")


def candidates(path):
    """Lines of a file that carry an operator, outside comments and assertions."""
    lines = path.read_text().splitlines()
    found = []
    in_asserts = False
    for number, text in enumerate(lines, start=1):
        if re.search(r"Assertions", text) and text.strip().startswith("//"):
            in_asserts = True
        if in_asserts or SKIP.search(text) or "assert property" in text:
            continue
        code = text.split("//")[0]
        if any(re.search(pattern, code) for pattern, _ in OPERATORS):
            found.append((number, code.rstrip()))
    return found


def changed_lines(path, base):
    """Line numbers of a file added or changed since a git revision."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def shuffled(items, seed):
    """Order items with shuf driven by a fixed byte stream."""
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def mutate(code, rotation):
    """Apply the first operator that matches, starting at a rotation."""
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(rotation + step) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():]
    return None


def unit_lines(unit):
    """RTL lines of a unit; the multiplier counts apart from the common library."""
    if unit == "modmul":
        files = [ROOT / "rtl" / "common" / "vz_modmul.sv"]
    elif unit == "common":
        files = [f for f in (ROOT / "rtl" / "common").glob("*.sv") if f.name != "vz_modmul.sv"]
    else:
        files = list((ROOT / "rtl" / unit).glob("*.sv"))
    return sum(len(f.read_text().splitlines()) for f in files)


def draw_ci_set(rows, count, seed):
    """Mark count rows for CI: units in proportion to their RTL lines, half control."""
    units = sorted({row[1] for row in rows})
    lines = {unit: unit_lines(unit) for unit in units}
    total = sum(lines.values())
    exact = {unit: count * lines[unit] / total for unit in units}
    quota = {unit: int(exact[unit]) for unit in units}
    for unit in sorted(units, key=lambda u: exact[u] - quota[u], reverse=True):
        if sum(quota.values()) == count:
            break
        quota[unit] += 1

    # half control: the odd quotas of the largest units give the extra row
    control = {unit: quota[unit] // 2 for unit in units}
    odd = [unit for unit in sorted(units, key=lambda u: -quota[u]) if quota[unit] % 2]
    for unit in odd[:(count + 1) // 2 - sum(control.values())]:
        control[unit] += 1

    picks = []
    for unit in units:
        pool = {kind: shuffled([row for row in rows if row[1] == unit and row[2] == kind],
                               f"{seed}-ci-{unit}-{kind}")
                for kind in ("control", "data")}
        take = {"control": control[unit], "data": quota[unit] - control[unit]}
        for kind, other in (("control", "data"), ("data", "control")):
            short = take[kind] - len(pool[kind])
            if short > 0:
                take[kind] -= short
                take[other] += short
        picks += pool["control"][:take["control"]] + pool["data"][:take["data"]]
    marked = {row[0] for row in picks}
    for row in rows:
        row[8] = "yes" if row[0] in marked else "-"
    return quota


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--dir", help="RTL folder of the unit")
    parser.add_argument("--count", type=int)
    parser.add_argument("--test")
    parser.add_argument("--glob", default="*.sv", help="files of the unit")
    parser.add_argument("--seed", default="vierzon")
    parser.add_argument("--add", action="store_true", help="add rows to a drawn unit")
    parser.add_argument("--changed", metavar="REV",
                        help="draw only from lines added or changed since a git revision")
    parser.add_argument("--ci-set", type=int, metavar="N",
                        help="mark N rows of the table for CI instead of drawing lines")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    for row in rows:
        row.extend(["-"] * (len(COLUMNS) - len(row)))

    if args.ci_set:
        if any(row[8] == "yes" for row in rows):
            raise SystemExit("the CI set is already drawn")
        quota = draw_ci_set(rows, args.ci_set, args.seed)
        print(" ".join(f"{unit}={n}" for unit, n in sorted(quota.items())))
        write_table(rows)
        return
    if not (args.unit and args.dir and args.count and args.test):
        parser.error("--unit, --dir, --count and --test are required to draw lines")
    if any(row[1] == args.unit for row in rows) and not args.add:
        raise SystemExit(f"unit {args.unit} already drawn")

    pool = {"control": [], "data": []}
    for path in sorted((ROOT / args.dir).glob(args.glob)):
        keep = changed_lines(path, args.changed) if args.changed else None
        for number, code in candidates(path):
            if keep is not None and number not in keep:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            pool[kind].append((path.relative_to(ROOT).as_posix(), number, code))

    picks = []
    halves = {"control": (args.count + 1) // 2, "data": args.count // 2}
    if args.add:
        drawn = {(row[3], row[4]) for row in rows}
        for kind in pool:
            pool[kind] = [item for item in pool[kind] if (item[0], str(item[1])) not in drawn]
    for kind, wanted in halves.items():
        for item in shuffled(pool[kind], f"{args.seed}-{args.unit}-{kind}"):
            if sum(1 for pick in picks if pick[0] == kind) == wanted:
                break
            picks.append((kind,) + item)

    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
    for kind, path, number, code in picks:
        new = mutate(code, next_id)
        if new is None:
            continue
        rows.append([f"M{next_id:02d}", args.unit, kind, path, str(number),
                     code.strip(), new.strip(), args.test, "-"])
        next_id += 1
    write_table(rows)


def write_table(rows):
    """The table with its header line."""
    with TABLE.open("w") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
