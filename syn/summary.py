#!/usr/bin/env python3
# =============================================================================
# summary.py : per-unit table of a make synth run
# =============================================================================

"""Print the figures of every block and unit of a make synth run as a
reStructuredText table, with the design totals and the run time."""

import argparse
import re
from pathlib import Path

FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
MACRO = re.compile(r"^fake(?:regfile|ram7)_(\d+)x(\d+)$")
STDCELL = re.compile(r"_ASAP7_75t_[RLS]L?$")

# ==============================================================================
# Inputs
# ==============================================================================


def read_units(table):
    rows = []
    for line in Path(table).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, top, keep, *_ = line.split()
            rows.append({"name": name, "top": top, "block": keep == "-"})
    return rows


def read_stat(path):
    """Cell type -> (count, area) of the top module of a Yosys stat report."""
    cells = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"^\s+(\d+)\s+(\S+)\s+(\S+)$", line)
        if match and match.group(3) not in ("cells", "wires", "ports"):
            area = float(match.group(2)) if match.group(2) != "-" else 0.0
            cells[match.group(3)] = (int(match.group(1)), area)
    return cells


def read_sta(path):
    figures = {}
    for line in Path(path).read_text().splitlines():
        corner, key, *value = line.split(maxsplit=2)
        figures[(corner, key)] = value[0] if value else ""
    return figures


def read_run(log_dir):
    """Wall time in seconds and peak memory in GiB of the two Yosys steps."""
    seconds = 0.0
    peak = 0.0
    for log in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
        text = (log_dir / log).read_text()
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+).*Peak memory: (\d+)KB", text)
        hours = int(match.group(1) or 0)
        seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
        peak = max(peak, int(match.group(4)) / 2**20)
    return seconds, peak


# ==============================================================================
# Figures
# ==============================================================================


def unit_figures(row, base_dir):
    name = row["name"]
    stat = read_stat(base_dir / name / "reports/asap7" / name / "base/synth_stat.txt")
    sta = read_sta(base_dir / name / "sta.txt")
    seconds, peak = read_run(base_dir / name / "logs/asap7" / name / "base")
    figures = {"cells": 0, "flops": 0, "macros": 0, "macro_bits": 0, "area": 0.0,
               "boxes": {}, "seconds": seconds, "peak": peak}
    for cell, (count, area) in stat.items():
        macro = MACRO.match(cell)
        if macro:
            figures["macros"] += count
            figures["macro_bits"] += count * int(macro.group(1)) * int(macro.group(2))
            figures["area"] += area
        elif STDCELL.search(cell):
            figures["cells"] += count
            figures["area"] += area
            if FLOP.match(cell):
                figures["flops"] += count
        else:
            base = cell.split("__")[0]
            figures["boxes"][base] = figures["boxes"].get(base, 0) + count
    for corner in ("WC", "BC"):
        figures[corner] = int(sta[(corner, "setup_slack")])
    figures["start"] = sta[("WC", "start")]
    figures["end"] = sta[("WC", "end")]
    return figures


def instances(rows, figures):
    """Instances of every block and unit in vz_top."""
    count = {}
    for row in rows:
        if not row["block"]:
            count[row["name"]] = 1
    for row in rows:
        if row["block"]:
            count[row["name"]] = sum(figures[u["name"]]["boxes"].get(row["top"], 0) *
                                     count.get(u["name"], 0)
                                     for u in rows if u["name"] in count)
    return count


# ==============================================================================
# Table
# ==============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--units", required=True, help="syn/units.tsv")
    parser.add_argument("--dir", required=True, help="make synth build folder")
    args = parser.parse_args()

    base_dir = Path(args.dir)
    rows = read_units(args.units)
    figures = {row["name"]: unit_figures(row, base_dir) for row in rows}
    count = instances(rows, figures)

    header = ["Unit", "Instances", "Cells", "Flip-flops", "Macros", "Macro bits",
              "Area (um²)", "WC setup (ps)", "BC setup (ps)", "Worst path (WC)"]
    lines = [".. list-table:: Per-unit synthesis and timing (``make synth``)",
             "   :header-rows: 1", ""]
    lines.append("   * - " + "\n     - ".join(header))
    totals = {"cells": 0, "flops": 0, "macros": 0, "macro_bits": 0, "area": 0.0}
    for row in rows:
        fig = figures[row["name"]]
        for key in totals:
            totals[key] += fig[key] * count[row["name"]]
        path = f"``{fig['start']}`` to ``{fig['end']}``"
        cells = [row["top"] if row["block"] else row["name"], count[row["name"]],
                 f"{fig['cells']:,}", f"{fig['flops']:,}", f"{fig['macros']:,}",
                 f"{fig['macro_bits']:,}", f"{fig['area']:,.0f}", f"{fig['WC']:+,}",
                 f"{fig['BC']:+,}", path]
        lines.append("   * - " + "\n     - ".join(str(c) for c in cells))
    worst = min(fig["WC"] for fig in figures.values())
    worst_bc = min(fig["BC"] for fig in figures.values())
    lines.append("   * - " + "\n     - ".join(
        ["Design", "", f"{totals['cells']:,}", f"{totals['flops']:,}", f"{totals['macros']:,}",
         f"{totals['macro_bits']:,}", f"{totals['area']:,.0f}", f"{worst:+,}", f"{worst_bc:+,}",
         ""]))
    print("\n".join(lines))
    print()
    for row in rows:
        fig = figures[row["name"]]
        print(f"run: {row['name']:<10} {fig['seconds'] / 60:6.1f} min  "
              f"{fig['peak']:5.1f} GiB peak")
    print(f"run: total      {sum(f['seconds'] for f in figures.values()) / 60:6.1f} min")


if __name__ == "__main__":
    main()
