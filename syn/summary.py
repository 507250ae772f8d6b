#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
SRAM_BUDGET_BITS = 1835008
NUMBERS = ["cell_area", "cells", "flops", "macros", "macro_bits", "setup_slack_wc",
           "setup_tns_wc", "worst_levels"]
TEXTS = ["design", "abc_script", "worst_start", "worst_end"]


def unit_sources(design):
    lines = (ROOT / "rtl/tsh.f").read_text().splitlines()
    entries = [re.sub(r"//.*", "", line).strip() for line in lines]
    sources = [entry for entry in entries if entry and not entry.startswith("+")]
    folders = [str(pathlib.PurePath(entry).parent) for entry in sources
               if pathlib.PurePath(entry).name == design + ".sv"]
    shared = ("rtl/pkg/", "rtl/if/", "rtl/common/")
    if design != "tsh_top":
        sources = [entry for entry in sources if entry.startswith(shared)
                   or entry.endswith("_pkg.sv") or str(pathlib.PurePath(entry).parent) in folders]
    return [ROOT / entry for entry in sources] + \
        [ROOT / "syn" / name for name in ("config.mk", "constraint.sdc", "report.tcl")]


def top_units():
    text = (ROOT / "rtl/top/tsh_top.sv").read_text()
    return set(re.findall(r"^\s*(tsh_\w+)\s*(?:#\s*\(|u_\w+\s*\()", text, re.M))


def read_report(path, numbers=NUMBERS, texts=TEXTS):
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in numbers + texts or not value:
            raise ValueError(f"unexpected line '{line}'")
        fields[key] = value if key in texts else float(value)
    missing = [key for key in numbers + texts if key not in fields]
    if missing:
        raise ValueError("no " + ", ".join(missing))
    return fields


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--instances", action="store_true")
    parser.add_argument("build")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()
    build = pathlib.Path(args.build)

    results = {}
    problems = []
    for design in args.designs:
        base = build / design / "reports/asap7" / design / "base"
        report = base / "synth_unit.txt"
        status = build / design / "status"
        status = status.read_text().strip() if status.exists() else "not run"
        if status == "started":
            status = "still running or stopped"
        if status != "finished" or not report.exists():
            problems.append(f"{design}: {status if status != 'finished' else 'no report'}")
            continue
        if report.stat().st_mtime < max(path.stat().st_mtime for path in unit_sources(design)):
            problems.append(f"{design}: stale, older than the sources")
            continue
        try:
            results[design] = read_report(report)
        except ValueError as error:
            problems.append(f"{design}: report {report}: {error}")
    if not args.instances:
        for unit in sorted(top_units() - set(args.designs)):
            problems.append(f"{unit}: not in the unit list")

    header = f"{'design':<14} {'cell um2':>10} {'cells':>8} {'flops':>7} {'macros':>6} " \
             f"{'macro bits':>10} {'WNS ps':>8} {'levels':>6}  worst path"
    print(header)
    for design, fields in results.items():
        print(f"{design:<14} {fields['cell_area']:>10.1f} {fields['cells']:>8.0f} "
              f"{fields['flops']:>7.0f} {fields['macros']:>6.0f} {fields['macro_bits']:>10.0f} "
              f"{fields['setup_slack_wc']:>8.1f} {fields['worst_levels']:>6.0f}  "
              f"{fields['worst_start']} -> {fields['worst_end']}")
    if args.instances:
        for design in results:
            print()
            print((build / design / "reports/asap7" / design / "base"
                   / "synth_unit_area.txt").read_text(), end="")

    totals = {key: sum(fields[key] for fields in results.values())
              for key in ("cell_area", "cells", "flops", "macros", "macro_bits")}
    print(f"{'total':<14} {totals['cell_area']:>10.1f} {totals['cells']:>8.0f} "
          f"{totals['flops']:>7.0f} {totals['macros']:>6.0f} {totals['macro_bits']:>10.0f}")
    print()

    print("synthesized: " + (" ".join(results) or "none"))
    if not args.instances:
        print("not in the unit figures: the own logic of tsh_top, a few flip-flops")
    area_mapped = [design for design, fields in results.items() if fields["abc_script"] == "area"]
    if area_mapped:
        print("mapped with the ABC area script: " + " ".join(area_mapped))
    for problem in problems:
        print("not synthesized: " + problem)

    missed = []
    failing = [design for design, fields in results.items() if fields["setup_slack_wc"] < 0]
    if failing:
        missed.append("negative setup slack at the slow corner in " + " ".join(failing))
    whole = args.designs == ["tsh_top"] or not args.instances
    if whole and totals["macro_bits"] > SRAM_BUDGET_BITS:
        missed.append(f"SRAM macro bits {totals['macro_bits']:.0f} above the budget of "
                      f"{SRAM_BUDGET_BITS}")
    for line in missed:
        print("missed: " + line)
    if problems:
        print("synth: FAILED, not every design was synthesized and reported")
        return 1
    if missed:
        print("synth: FAILED, targets missed")
        return 1
    print("synth: every design met 320 MHz at the slow corner" +
          (f", SRAM macro bits {totals['macro_bits']:.0f} within {SRAM_BUDGET_BITS}"
           if whole else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
