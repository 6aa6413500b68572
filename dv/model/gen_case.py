#!/usr/bin/env python3
# =============================================================================
# gen_case.py : write one named test case for the testbench
# =============================================================================
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pkmodel import cases  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", help="case name, or 'list'")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.name == "list":
        print("\n".join(sorted(cases.CASES)))
        return 0
    if args.name not in cases.CASES or args.outdir is None:
        parser.error("unknown case or missing outdir (known: %s)" % " ".join(sorted(cases.CASES)))
    case = cases.CASES[args.name](args.seed)
    case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
