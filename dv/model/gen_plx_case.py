#!/usr/bin/env python3
# =============================================================================
# gen_plx_case.py : write one plot extractor scene as a case folder
# =============================================================================
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from plxmodel import random_scenes, scenes, scenes_spec  # noqa: E402
from plxmodel.casefile import scene_folder  # noqa: E402


SCENES = dict(scenes.SCENES)
SCENES.update(scenes_spec.SCENES)
SCENES.update(random_scenes.SCENES)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", help="scene name, or 'list', 'kept' or 'themes'")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--seed", type=int, help="seed of a random scene, in place of its own")
    args = parser.parse_args()
    if args.name == "list":
        print("\n".join(sorted(set(SCENES) - set(random_scenes.KEPT) - set(scenes.FAILING))))
        return 0
    if args.name == "kept":
        print("\n".join(sorted(set(random_scenes.KEPT) | set(scenes.FAILING))))
        return 0
    if args.name == "themes":
        print("\n".join(random_scenes.THEMES))
        return 0
    if args.name not in SCENES or args.outdir is None:
        parser.error("unknown scene or missing outdir (known: %s)" % " ".join(sorted(SCENES)))
    if args.seed is not None and args.name not in random_scenes.SCENES:
        parser.error("--seed is taken by the random scenes only")
    scene = SCENES[args.name]() if args.seed is None else SCENES[args.name](seed=args.seed)
    folder, _ = scene_folder(scene)
    folder.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
