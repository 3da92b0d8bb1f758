#!/usr/bin/env python3
import argparse
import filecmp
import os
import shutil


def dependencies(path):
    with open(path) as handle:
        text = handle.read().replace("\\\n", " ")
    target, _, files = text.partition(":")
    return target.strip(), files.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("built", help="object folder of a finished build")
    parser.add_argument("fresh", help="object folder just written by Verilator")
    args = parser.parse_args()

    reused = 0
    rebuilt = 0
    # Precompiled headers first, so that the objects built on them are not older
    names = sorted(name for name in os.listdir(args.built) if name.endswith(".d"))
    names.sort(key=lambda name: ".gch" not in name and "pch" not in name)
    for name in names:
        target, files = dependencies(os.path.join(args.built, name))
        if not os.path.exists(os.path.join(args.built, target)):
            continue
        same = True
        for dependency in files:
            if os.path.isabs(dependency):
                continue
            fresh = os.path.join(args.fresh, dependency)
            if not os.path.exists(fresh) or not filecmp.cmp(os.path.join(args.built, dependency), fresh,
                                                            shallow=False):
                same = False
                break
        if not same:
            rebuilt += 1
            continue

        # An object whose every source in the folder is unchanged is copied with a new time stamp
        for copied in (target, name):
            shutil.copyfile(os.path.join(args.built, copied), os.path.join(args.fresh, copied))
            os.utime(os.path.join(args.fresh, copied))
        reused += 1
    print(f"reuse-objects: {reused} objects reused, {rebuilt} to compile")


if __name__ == "__main__":
    main()
