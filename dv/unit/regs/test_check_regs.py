#!/usr/bin/env python3
# =============================================================================
# test_check_regs.py : the register checker against planted mismatches
# =============================================================================

import os
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
CHECKER = os.path.join(HERE, "check_regs.py")

# file, text, replacement: each copy must fail the check
MUTATIONS = [
    ("header", "VZ_DR_TAIL(q)           (VZ_QUEUE(q) + 0x10u)", "VZ_DR_TAIL(q) (VZ_QUEUE(q) + 0x14u)"),
    ("header", "(((v) >> 8) & 0x3Fu)", "(((v) >> 8) & 0x1Fu)"),
    ("header", "#define VZ_RETRY_LIMIT_RESET         0x2u", "#define VZ_RETRY_LIMIT_RESET 0x3u"),
    ("header", "#define VZ_QUEUE_FAILED_ACCESS       VZ_ACCESS_W1C",
     "#define VZ_QUEUE_FAILED_ACCESS VZ_ACCESS_RW"),
    ("header", "#define VZ_Q_CTRL_CLEAR_STOP    (1u << 1)", "#define VZ_Q_CTRL_CLEAR_STOP (1u << 2)"),
    ("header", "  VZ_CAUSE_CONST_DED     = 23\n", "  VZ_CAUSE_CONST_DED     = 24\n"),
    ("header", "#define VZ_MOD_CFG_RESET_MASK        VZ_MOD_CFG_VALID\n", ""),
    ("doc", "     - RO, WC\n     - 0x0\n     - retry attempts started",
     "     - RO\n     - 0x0\n     - retry attempts started"),
    ("doc", "     - 0x1000\n     - [23:0]", "     - [23:0]"),
    ("doc", "[21:16] QUARANTINED", "[22:16] QUARANTINED"),
    ("doc", ".. list-table:: Modulus table entry", ".. list-table Modulus table entry"),
    ("doc", "\nRegister map\n", "\nRegisters\n"),
]


def run(doc, header):
    result = subprocess.run([sys.executable, CHECKER, doc, header], capture_output=True, text=True)
    return result.returncode, result.stdout.strip().splitlines()[-1:]


def main():
    doc_path, header_path = sys.argv[1], sys.argv[2]
    sources = {"doc": open(doc_path).read(), "header": open(header_path).read()}
    passed = failed = 0
    with tempfile.TemporaryDirectory() as folder:
        for number, (target, old, new) in enumerate(MUTATIONS):
            if sources[target].count(old) != 1:
                print("FAIL mutation %d: text not found once in the %s" % (number, target))
                failed += 1
                continue
            copies = dict(sources)
            copies[target] = copies[target].replace(old, new)
            paths = {}
            for kind, text in copies.items():
                paths[kind] = os.path.join(folder, "%d.%s" % (number, kind))
                with open(paths[kind], "w") as handle:
                    handle.write(text)
            code, last = run(paths["doc"], paths["header"])
            if code == 0:
                print("FAIL mutation %d (%s: %r) not caught" % (number, target, old))
                failed += 1
            else:
                passed += 1
    print("self-test: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
