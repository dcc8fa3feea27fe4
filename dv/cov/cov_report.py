#!/usr/bin/env python3
# =============================================================================
# cov_report.py : coverage figures, exclusions and cover-point check
# =============================================================================
"""Reads the data files written by make coverage and prints the figures.

Line and branch points are those of verilator_coverage, counted over rtl/ by
source position, so a point is hit when any instance in any passing run hit
it. A line is hit when any point on it was. Cover points are the cover
properties of dv/cov/cov_points.sv, listed in dv/cov/coverpoints.txt.
"""

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict

EXCLUSIONS = "dv/cov/exclusions.txt"
COVERPOINTS = "dv/cov/coverpoints.txt"
KNOWN_MISSES = "dv/cov/known_misses.txt"
REGION_SYNTH = "ifndef-SYNTHESIS"


# =============================================================================
# Data files
# =============================================================================

def read_dat(path):
    """Yield (fields, count) for every point of a Verilator coverage file.

    A line that is neither a comment nor a point, or a file without points,
    raises, so that a truncated or foreign file never counts as data.
    """
    points = 0
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            if not line.startswith("C '") or not re.search(r"' \d+$", line.rstrip("\n")):
                raise ValueError("%s:%d is not a coverage point" % (path, number))
            points += 1
            body, count = line.rstrip("\n").rsplit(" ", 1)
            fields = {}
            for item in body[3:-1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(count)
    if not points:
        raise ValueError("%s holds no coverage points" % path)


def span(fields):
    """Source lines of a point: its S list (such as 58-59,69), else its line."""
    lines = []
    for part in fields.get("S", fields["l"]).split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return tuple(lines)


def load_run(path):
    """Return (code points hit or not, user points by name) of one file.

    Code points are keyed by file, line, column, type and kind and carry the
    source lines that they span, instances of one module taken together.
    """
    code = {}
    user = defaultdict(int)
    for fields, count in read_dat(path):
        kind = fields.get("t")
        if kind == "user" and fields.get("page", "").startswith("v_user/vz_cov_"):
            user[fields["o"]] += count
        elif kind in ("line", "branch"):
            src = os.path.normpath(fields["f"])
            if not src.startswith("rtl" + os.sep):
                continue
            key = (src, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""),
                   span(fields))
            code[key] = code.get(key, False) or count > 0
    return code, user


# =============================================================================
# Exclusions
# =============================================================================

def synth_regions(path):
    """Line numbers inside `ifndef SYNTHESIS blocks of one file."""
    lines = set()
    depth = 0
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            stripped = text.strip()
            if depth == 0:
                if re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
                    depth = 1
                    lines.add(number)
                continue
            lines.add(number)
            if re.match(r"`if(n)?def\b", stripped):
                depth += 1
            elif stripped.startswith("`endif"):
                depth -= 1
    return lines


def read_exclusions(files):
    """Parse the exclusion list into (entry, matcher) pairs and format errors."""
    entries = []
    errors = []
    with open(EXCLUSIONS, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                errors.append("%s:%d has no reason" % (EXCLUSIONS, number))
                continue
            target, reason = parts
            pattern, _, spec = target.partition(":")
            matched = [f for f in files if fnmatch.fnmatch(f, pattern)]
            excluded = {}
            for src in matched:
                if spec == REGION_SYNTH:
                    excluded[src] = synth_regions(src)
                elif spec:
                    low, _, high = spec.partition("-")
                    excluded[src] = set(range(int(low), int(high or low) + 1))
                else:
                    excluded[src] = None
            entries.append({"target": target, "reason": reason, "lines": excluded,
                            "lines_out": set(), "branches_out": 0})
    return entries, errors


def first_text(entry):
    """Source text of a single-file line exclusion, to show a shifted line."""
    if len(entry["lines"]) != 1:
        return ""
    src, lines = next(iter(entry["lines"].items()))
    if not lines or entry["target"].endswith(REGION_SYNTH):
        return ""
    with open(src, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    first = min(lines)
    return "(%s)" % text[first - 1].strip() if first <= len(text) else "(past end of file)"


def excluded_by(entries, src, line):
    for entry in entries:
        lines = entry["lines"].get(src, False)
        if lines is None or (lines and line in lines):
            return entry
    return None


# =============================================================================
# Figures
# =============================================================================

def unit_of(src):
    return src.split(os.sep)[1]


def split(code, entries):
    """Lines (hit or not, with their points) and branches left after exclusions."""
    lines = defaultdict(list)
    branches = []
    for key in code:
        for line in key[5]:
            entry = excluded_by(entries, key[0], line)
            if entry:
                entry["lines_out"].add((key[0], line))
            else:
                lines[(key[0], line)].append(key)
        if key[3] == "branch":
            entry = excluded_by(entries, key[0], key[1])
            if entry:
                entry["branches_out"] += 1
            else:
                branches.append(key)
    return lines, branches


def figures(lines, branches, hit):
    """Per unit [lines hit, lines, branches hit, branches]."""
    table = defaultdict(lambda: [0, 0, 0, 0])
    for (src, _), keys in lines.items():
        row = table[unit_of(src)]
        row[1] += 1
        row[0] += any(hit(key) for key in keys)
    for key in branches:
        row = table[unit_of(key[0])]
        row[3] += 1
        row[2] += hit(key)
    return table


def pct(num, den):
    return 100.0 * num / den if den else 100.0


def run_name(run_id):
    if run_id.startswith("unit-"):
        return "test-" + run_id[5:]
    return run_id[4:].replace("_", ":", 1)


def wanted(test, run_id):
    if test == "any":
        return True
    if test == "test-top":
        return run_id.startswith("top-")
    if test.startswith("test-"):
        return run_id == "unit-" + test[5:]
    return run_id == "top-" + test.replace(":", "_")


# =============================================================================
# Report
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--cases", required=True)
    parser.add_argument("--known", default=None)
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()
    checks = []

    # runs expected, passed and failed
    expected = ["unit-" + u for u in args.units.split()]
    with open(args.cases, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text and not text.startswith("#"):
                expected.append("top-" + text.split()[0].replace(":", "_"))
    data = os.path.join(args.build, "data")
    passed = {os.path.basename(p)[:-4]: p for p in glob.glob(os.path.join(data, "*.dat"))}
    failed = {os.path.basename(p)[:-4]: p
              for p in glob.glob(os.path.join(data, "failed", "*.dat"))}
    runs = {run_id: load_run(path) for run_id, path in passed.items()}
    failed_runs = {run_id: load_run(path)[1] for run_id, path in failed.items()}
    # a top-level case listed as a known failure may fail, as in test-top
    known = set()
    if args.known:
        with open(args.known, encoding="utf-8") as handle:
            for text in handle:
                parts = text.split()
                if parts and not parts[0].startswith("#"):
                    known.add("top-" + parts[0].replace(":", "_"))
    missing = [r for r in expected if r not in passed]
    bad = [r for r in missing if r not in known]
    print("runs: %d of %d passed with data, %d known failures" %
          (len(expected) - len(missing), len(expected), len(missing) - len(bad)))
    for run_id in missing:
        state = "failed" if run_id in failed else "failed, no data"
        if run_id not in bad:
            state += ", known failure"
        print("  %-34s %s" % (run_name(run_id), state))
    checks.append(("runs", not bad, "%d of %d runs passed, %d known failures" %
                   (len(expected) - len(missing), len(expected), len(missing) - len(bad))))

    # the verdict of test-top's report on the same results
    if any(r.startswith("top-") for r in expected):
        verdict_path = os.path.join(args.build, "logs", "top-verdict.txt")
        verdict = ""
        if os.path.exists(verdict_path):
            with open(verdict_path, encoding="utf-8") as handle:
                verdict = handle.read().strip()
        verdict_ok = bool(re.fullmatch(r"test-top \d+ passed, 0 failed", verdict))
        checks.append(("test-top cases", verdict_ok, verdict or "no verdict"))

    # merged code points
    merged = os.path.join(args.build, "merged.dat")
    code = load_run(merged)[0] if os.path.exists(merged) else {}
    files = sorted({key[0] for key in code})
    entries, errors = read_exclusions(files)
    lines, branches = split(code, entries)
    unit_hits = set()
    top_hits = set()
    for run_id, (run_code, _) in runs.items():
        target = unit_hits if run_id.startswith("unit-") else top_hits
        target.update(key for key, covered in run_code.items() if covered)

    table = figures(lines, branches, lambda key: code[key])
    unit_table = figures(lines, branches, lambda key: key in unit_hits)
    top_table = figures(lines, branches, lambda key: key in top_hits)
    print()
    print("%-10s %-22s %-22s %-15s %-15s" % ("unit", "lines", "branches",
                                             "unit tb l/b %", "top tb l/b %"))
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        print("%-10s %6d/%-6d %6.1f%%   %6d/%-6d %6.1f%%   %5.1f/%5.1f    %5.1f/%5.1f" % (
            unit, row[0], row[1], pct(row[0], row[1]), row[2], row[3], pct(row[2], row[3]),
            pct(unit_table[unit][0], row[1]), pct(unit_table[unit][2], row[3]),
            pct(top_table[unit][0], row[1]), pct(top_table[unit][2], row[3])))
    line_pct = pct(total[0], total[1])
    branch_pct = pct(total[2], total[3])
    print("%-10s %6d/%-6d %6.1f%%   %6d/%-6d %6.1f%%" % (
        "total", total[0], total[1], line_pct, total[2], total[3], branch_pct))
    if code:
        line_note = "%.1f%% of rtl/ lines, target %.0f%%" % (line_pct, args.min)
        branch_note = "%.1f%% of rtl/ branches, target %.0f%%" % (branch_pct, args.min)
    else:
        line_note = branch_note = "no merged coverage data"
    checks.append(("lines", bool(code) and line_pct >= args.min, line_note))
    checks.append(("branches", bool(code) and branch_pct >= args.min, branch_note))

    # exclusions, each with a reason and still matching code
    stale = [e["target"] for e in entries if not e["lines_out"] and not e["branches_out"]]
    print()
    print("exclusions: %d entries, %d lines and %d branches, listed in %s" % (
        len(entries), sum(len(e["lines_out"]) for e in entries),
        sum(e["branches_out"] for e in entries), EXCLUSIONS))
    for entry in entries:
        print("  %-40s %5d lines %5d branches  %s" % (
            entry["target"], len(entry["lines_out"]), entry["branches_out"], first_text(entry)))
    for text in errors + ["%s matches no point" % s for s in stale]:
        print("  error: " + text)
    checks.append(("exclusions", not errors and not stale and bool(code),
                   "%d entries, %d stale or malformed" % (len(entries), len(errors) + len(stale))))

    # uncovered points, by file
    missed = defaultdict(list)
    for (src, line), keys in lines.items():
        if not any(code[key] for key in keys):
            missed[src].append("%d line" % line)
    for key in branches:
        if not code[key]:
            missed[key[0]].append("%d %s" % (key[1], key[4]))
    with open(os.path.join(args.build, "uncovered.txt"), "w", encoding="utf-8") as out:
        for src in sorted(missed):
            for item in sorted(missed[src], key=lambda text: int(text.split()[0])):
                out.write("%s:%s\n" % (src, item))
    print()
    print("largest uncovered areas (lines and branches missed, all in %s):" %
          os.path.join(args.build, "uncovered.txt"))
    for src in sorted(missed, key=lambda s: -len(missed[s]))[:12]:
        numbers = sorted({int(item.split()[0]) for item in missed[src]})
        print("  %-36s %4d  at %s" % (src, len(missed[src]),
                                      ", ".join(str(n) for n in numbers[:10]) +
                                      (" ..." if len(numbers) > 10 else "")))

    # cover points of the test plan
    print()
    print("cover points (%s):" % COVERPOINTS)
    compiled = set()
    for _, user in list(runs.values()) + [({}, u) for u in failed_runs.values()]:
        compiled.update(user)
    listed = []
    with open(COVERPOINTS, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split()
            listed.append((parts[0], parts[-1]))
    # a listed known miss is reported but does not fail the run
    known_misses = {}
    with open(KNOWN_MISSES, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text and not text.startswith("#"):
                parts = text.split(None, 1)
                known_misses[parts[0]] = parts[1] if len(parts) > 1 else ""
    for name in sorted(set(known_misses) - {n for n, _ in listed}):
        print("  error: %s is in %s but not in %s" % (name, KNOWN_MISSES, COVERPOINTS))
    checks.append(("known miss list", set(known_misses) <= {n for n, _ in listed},
                   "%d listed" % len(known_misses)))
    hit_count = 0
    for name, test in listed:
        hit_ids = sorted(r for r, (_, user) in runs.items() if user.get(name, 0) > 0)
        hits = [run_name(r) for r in hit_ids]
        named = [run_name(r) for r in hit_ids if any(wanted(t, r) for t in test.split(","))]
        if name not in compiled:
            note = "not compiled into any run"
        elif named:
            note = "hit by %s" % ", ".join(named[:3]) + (" ..." if len(named) > 3 else "")
        elif hits:
            note = "not hit by %s, hit by %s" % (test, ", ".join(hits[:3]))
        else:
            failing = sorted(run_name(r) for r, user in failed_runs.items() if user.get(name, 0))
            note = "never hit" + (" (hit in failing %s)" % ", ".join(failing[:3])
                                  if failing else "")
        ok = bool(named) and name in compiled
        hit_count += ok
        state = "ok" if ok else "MISS"
        if name in known_misses:
            if ok:
                note += "; listed as a known miss, take it off the list"
            else:
                state = "KNOWN"
                note += "; known miss: " + known_misses[name]
        print("  %-5s %-32s %-26s %s" % (state, name, test, note))
        checks.append(("cover " + name, ok or (name in known_misses and name in compiled), note))
    unlisted = sorted(compiled - {n for n, _ in listed})
    for name in unlisted:
        print("  error: %s is in cov_points.sv but not in %s" % (name, COVERPOINTS))
    checks.append(("cover point list", not unlisted, "%d unlisted" % len(unlisted)))
    print("cover points: %d of %d hit, %d listed as known misses" %
          (hit_count, len(listed), len(known_misses)))

    # closing
    print()
    for name, ok, note in checks:
        if not name.startswith("cover ") or not ok:
            print("%-6s %-34s %s" % ("pass" if ok else "FAIL", name, note))
    good = sum(1 for _, ok, _ in checks if ok)
    print("coverage: %d passed, %d failed" % (good, len(checks) - good))
    return 0 if good == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
