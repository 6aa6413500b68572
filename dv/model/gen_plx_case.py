#!/usr/bin/env python3
# =============================================================================
# gen_plx_case.py : write one plot extractor scene as a case folder
# =============================================================================
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from plxmodel import scenes  # noqa: E402
from plxmodel.casefile import scene_folder  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", help="scene name, or 'list'")
    parser.add_argument("outdir", nargs="?")
    args = parser.parse_args()
    if args.name == "list":
        print("\n".join(sorted(scenes.SCENES)))
        return 0
    if args.name not in scenes.SCENES or args.outdir is None:
        parser.error("unknown scene or missing outdir (known: %s)" % " ".join(sorted(scenes.SCENES)))
    folder, _ = scene_folder(scenes.SCENES[args.name]())
    folder.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
