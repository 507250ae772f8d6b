#!/usr/bin/env python3
import argparse
import pathlib
import sys

from summary import read_report

NUMBERS = ["setup_wns_wc", "setup_tns_wc", "hold_wns_wc", "hold_tns_wc", "setup_wns_bc",
           "setup_tns_bc", "hold_wns_bc", "hold_tns_bc", "core_area", "utilization", "macros",
           "drc", "cells", "cell_area"]
TEXTS = ["design", "stage"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    failed = False
    print(f"{'unit':<14} {'stage':<9} {'WNS WC':>8} {'TNS WC':>10} {'WNS BC':>8} {'TNS BC':>10} "
          f"{'hold WC':>8} {'hold BC':>8} {'cells':>7} {'cell um2':>9} {'core um2':>10} {'util':>6} "
          f"{'macros':>6} {'DRC':>5}")
    for design in args.designs:
        design = pathlib.Path(design).name
        path = pathlib.Path(args.build) / design / "reports/asap7" / design / "base/pnr_unit.txt"
        try:
            fields = read_report(path, NUMBERS, TEXTS)
        except (OSError, ValueError) as error:
            print(f"{design:<14} no report: {error}")
            failed = True
            continue
        drc = "-" if fields["drc"] < 0 else f"{fields['drc']:.0f}"
        print(f"{design:<14} {fields['stage']:<9} {fields['setup_wns_wc']:>8.1f} "
              f"{fields['setup_tns_wc']:>10.1f} {fields['setup_wns_bc']:>8.1f} "
              f"{fields['setup_tns_bc']:>10.1f} {fields['hold_wns_wc']:>8.1f} "
              f"{fields['hold_wns_bc']:>8.1f} {fields['cells']:>7.0f} {fields['cell_area']:>9.1f} "
              f"{fields['core_area']:>10.1f} "
              f"{fields['utilization']:>6.3f} {fields['macros']:>6.0f} {drc:>5}")
        closed = fields["stage"] == "finish" and fields["drc"] == 0 and min(
            fields["setup_wns_wc"], fields["setup_wns_bc"], fields["hold_wns_wc"],
            fields["hold_wns_bc"]) >= 0
        if design != "tsh_top" and not closed:
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
