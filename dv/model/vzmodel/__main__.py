# =============================================================================
# __main__.py : command line for case generation
# =============================================================================

import argparse
import importlib.util
import os
import sys

from .emit import generate


def load_case(cases_dir, name, seed):
    family, _, variant = name.partition(":")
    path = os.path.join(cases_dir, family + ".py")
    spec = importlib.util.spec_from_file_location("vzcase_" + family, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.build(variant or None, seed)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="vzmodel")
    parser.add_argument("case", help="family[:variant] of a file in the cases folder")
    parser.add_argument("seed", type=int)
    parser.add_argument("outdir")
    parser.add_argument("--cases", default="dv/tests/cases")
    args = parser.parse_args(argv)
    case = load_case(args.cases, args.case, args.seed)
    out = generate(case, args.outdir)
    jobs = sum(len(records) for records in out.completions.values())
    print("%s: %d completions, %d fault records" % (args.case, jobs, len(out.faults)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
