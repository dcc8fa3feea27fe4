#!/usr/bin/env python3
# =============================================================================
# cells.py : generic gate count of one unit by module
# =============================================================================

"""Sum a hierarchical Yosys stat report by module, over all instances.

The counts are Yosys generic gates before technology mapping, with every
submodule counted in its own row and not in its parent.
"""

import argparse
import re
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("stat", help="Yosys stat report of a hierarchical synthesis")
    parser.add_argument("--rows", type=int, default=20)
    args = parser.parse_args()

    text = Path(args.stat).read_text()
    modules = {}
    for section in re.split(r"\n=== ", text)[1:]:
        name = section.split(" ===")[0]
        if name == "design hierarchy":
            continue
        cells = re.search(r"^\s+(\d+)\s+cells$", section, re.M)
        flops = sum(int(n) for n in re.findall(r"^\s+(\d+)\s+\$_S?DFF\w*$", section, re.M))
        base = name.split("$")[0]
        count, total, total_flops = modules.get(base, (0, 0, 0))
        modules[base] = (count + 1, total + (int(cells.group(1)) if cells else 0),
                         total_flops + flops)

    grand = sum(total for _, total, _ in modules.values())
    print(f"{'module':<28} {'inst':>5} {'cells':>9} {'share':>6} {'flops':>8}")
    for base, (count, total, flops) in sorted(modules.items(), key=lambda kv: -kv[1][1]):
        if args.rows == 0:
            break
        args.rows -= 1
        print(f"{base:<28} {count:>5} {total:>9,} {100.0 * total / grand:>5.1f}% {flops:>8,}")
    print(f"{'total':<28} {'':>5} {grand:>9,}")


if __name__ == "__main__":
    main()
