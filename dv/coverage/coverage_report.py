#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import os
import sys


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                if "\x02" in item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 5:
                sys.exit(f"{path}:{number}: an exclusion needs file, lines, type and a reason")
            exclusions.append((words[0], int(words[1]), int(words[2]), words[3]))
    return exclusions


def excluded(point, exclusions):
    for pattern, first, last, kind in exclusions:
        if (fnmatch.fnmatch(point["f"], "*" + pattern) and first <= int(point["l"]) <= last
                and kind in ("any", point["t"])):
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=12)
    args = parser.parse_args()

    rtl = os.path.join(os.path.abspath(args.root), "rtl") + os.sep
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)

    # a point is hit when any instance of its module hit it
    merged = {}
    skipped = 0
    for point in points:
        if point.get("t") not in ("line", "branch"):
            continue
        path = os.path.abspath(os.path.join(args.root, point["f"]))
        if not path.startswith(rtl):
            continue
        if excluded(point, exclusions):
            skipped += 1
            continue
        key = (os.path.relpath(path, args.root), point["l"], point.get("n", ""), point["t"],
               point.get("o", ""))
        merged[key] = merged.get(key, 0) + point["count"]

    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (path, _, _, kind, _), count in merged.items():
        files[path][kind][1] += 1
        if count > 0:
            files[path][kind][0] += 1

    def total(selected):
        sums = {"line": [0, 0], "branch": [0, 0]}
        for path in selected:
            for kind in sums:
                sums[kind][0] += files[path][kind][0]
                sums[kind][1] += files[path][kind][1]
        return sums

    failed = []
    overall = total(files)
    if overall["line"][1] == 0 or overall["branch"][1] == 0:
        sys.exit(f"coverage: no line or branch point of {rtl} in {args.data}")

    print("coverage by directory (line, branch)")
    directories = sorted({os.path.dirname(path) for path in files})
    for directory in directories:
        sums = total([path for path in files if os.path.dirname(path) == directory])
        print(f"  {directory:16s} {percent(*sums['line']):6.1f}% of {sums['line'][1]:5d}"
              f"  {percent(*sums['branch']):6.1f}% of {sums['branch'][1]:5d}")
    print(f"  {'rtl':16s} {percent(*overall['line']):6.1f}% of {overall['line'][1]:5d}"
          f"  {percent(*overall['branch']):6.1f}% of {overall['branch'][1]:5d}")
    print(f"  {skipped} points excluded by {args.exclusions}")

    print("worst files by line coverage")
    ranked = sorted(files, key=lambda path: percent(*files[path]["line"]))
    for path in ranked[:args.worst]:
        print(f"  {path:40s} {percent(*files[path]['line']):6.1f}% of {files[path]['line'][1]:5d}"
              f"  {percent(*files[path]['branch']):6.1f}% of {files[path]['branch'][1]:5d}")

    for kind in ("line", "branch"):
        if percent(*overall[kind]) < args.minimum:
            failed.append(f"{kind} coverage of rtl/ {percent(*overall[kind]):.1f}% "
                          f"below {args.minimum:.0f}%")

    # cover points from the list, every instance hit
    instances = collections.defaultdict(list)
    for point in points:
        if point.get("t") == "user":
            module = point.get("page", "").partition("/")[2]
            instances[(module, point.get("o", ""))].append(point)
    print("cover points")
    with open(args.cover_points, encoding="utf-8") as listing:
        for line in listing:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            found = instances.get((words[0], words[1]), [])
            hit = sum(1 for point in found if point["count"] > 0)
            state = "hit" if found and hit == len(found) else "MISSED"
            print(f"  {words[0]:18s} {words[1]:30s} {hit} of {len(found)} instances {state}")
            if state != "hit":
                failed.append(f"cover point {words[0]} {words[1]} hit in {hit} of "
                              f"{len(found)} instances")

    for reason in failed:
        print(f"coverage: FAIL {reason}")
    if failed:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
