#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import os
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")

# the macro simulation models stand in for the PDK's memories and are not design
MACRO_MODELS = "rtl/common/macros/"


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"coverage: FAIL {path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, separator, value = item.partition("\x02")
                if not separator:
                    sys.exit(f"coverage: FAIL {path}:{number}: field not understood: {item[:80]}")
                fields[name] = value
            for name in ("f", "l", "t"):
                if name not in fields:
                    sys.exit(f"coverage: FAIL {path}:{number}: point without its {name} field")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def function_lines(root, path, name):
    pattern = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    first = None
    with open(os.path.join(root, path), encoding="utf-8") as source:
        for number, line in enumerate(source, 1):
            if first is None and pattern.search(line):
                first = number
            elif first is not None and re.match(r"^\s*endfunction\b", line):
                return first, number
    return None


def read_exclusions(path, root):
    exclusions = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            where = f"{path}:{number}"
            if len(words) >= 4 and words[1] == "function":
                if not os.path.isfile(os.path.join(root, words[0])):
                    sys.exit(f"coverage: FAIL {where}: no file {words[0]}")
                found = function_lines(root, words[0], words[2])
                if found is None:
                    sys.exit(f"coverage: FAIL {where}: no function {words[2]} in {words[0]}")
                exclusions.append((words[0], found[0], found[1], "any"))
            elif len(words) >= 5 and words[1].isdigit() and words[2].isdigit() and \
                    words[3] in ("line", "branch", "any"):
                exclusions.append((words[0], int(words[1]), int(words[2]), words[3]))
            else:
                sys.exit(f"coverage: FAIL {where}: an exclusion is a file with a function name or "
                         "with first and last line and type, followed by its reason")
    return exclusions


def read_cover_points(path):
    listed = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) == 2:
                listed.append((words[0], words[1], None))
            elif len(words) >= 4 and words[2] == "missed":
                listed.append((words[0], words[1], " ".join(words[3:])))
            else:
                sys.exit(f"coverage: FAIL {path}:{number}: a cover point is a module and a "
                         "label, optionally followed by missed and its reason")
    return listed


def excluded(path, point, exclusions):
    for pattern, first, last, kind in exclusions:
        if (fnmatch.fnmatch(path, pattern) and first <= int(point["l"]) <= last
                and kind in ("any", point["t"])):
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--worst", type=int, default=12)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions, root)
    listed = read_cover_points(args.cover_points)

    # a point is hit when any instance of its module hit it
    merged = {}
    excluded_count = 0
    for point in points:
        if point["t"] not in ("line", "branch"):
            continue
        path = os.path.relpath(os.path.abspath(os.path.join(root, point["f"])), root)
        if not path.startswith("rtl" + os.sep) or path.startswith(MACRO_MODELS):
            continue
        if excluded(path, point, exclusions):
            excluded_count += 1
            continue
        key = (path, point["l"], point.get("n", ""), point["t"], point.get("o", ""))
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

    overall = total(files)
    if overall["line"][1] == 0 or overall["branch"][1] == 0:
        sys.exit(f"coverage: FAIL no line or branch point of rtl/ in {args.data}")

    def row(name, sums):
        low = [kind for kind in ("line", "branch") if percent(*sums[kind]) < args.minimum]
        mark = "  under " + " and ".join(low) if low else ""
        return (f"  {name:40s} {percent(*sums['line']):6.1f}% of {sums['line'][1]:5d}"
                f"  {percent(*sums['branch']):6.1f}% of {sums['branch'][1]:5d}{mark}")

    print("coverage by unit (lines, branches)")
    units = sorted({path.split(os.sep)[1] for path in files})
    for unit in units:
        print(row("rtl/" + unit, total([path for path in files if path.split(os.sep)[1] == unit])))
    print(row("rtl", overall))
    print(f"  macro simulation models left out, {excluded_count} points excluded by "
          f"{os.path.basename(args.exclusions)}")

    print("worst files by lines")
    ranked = sorted(files, key=lambda path: percent(*files[path]["line"]))
    for path in ranked[:args.worst]:
        print(row(path, files[path]))
    print("worst files by branches")
    ranked = sorted(files, key=lambda path: percent(*files[path]["branch"]))
    for path in ranked[:args.worst]:
        print(row(path, files[path]))

    failed = []
    for kind in ("line", "branch"):
        if percent(*overall[kind]) < args.minimum:
            failed.append(f"{kind} coverage of rtl/ {percent(*overall[kind]):.1f}% "
                          f"below {args.minimum:.0f}%")

    # cover points from the list, every instance hit
    instances = collections.defaultdict(list)
    for point in points:
        if point["t"] == "user":
            module = point.get("page", "").partition("/")[2]
            instances[(module, point.get("o", ""))].append(point)
    print("cover points")
    hit_count = 0
    known_count = 0
    for module, label, reason in listed:
        found = instances.get((module, label), [])
        hit = sum(1 for point in found if point["count"] > 0)
        reached = bool(found) and hit == len(found)
        if reached:
            hit_count += 1
            state = "hit" if reason is None else "hit, listed as missed"
        elif reason is not None:
            known_count += 1
            state = "missed, listed: " + reason
        else:
            state = "MISSED"
            failed.append(f"cover point {module} {label} hit in {hit} of {len(found)} instances")
        print(f"  {module:20s} {label:34s} {hit} of {len(found)} instances {state}")
    print(f"  {hit_count} of {len(listed)} hit, {known_count} missed and listed with a reason")

    for reason in failed:
        print(f"coverage: FAIL {reason}")
    if failed:
        sys.exit(1)
    print("coverage: PASS")


if __name__ == "__main__":
    main()
