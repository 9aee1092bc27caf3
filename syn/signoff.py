#!/usr/bin/env python3
"""One sign-off line per unit layout from the flow's reports."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = [(check, corner) for corner in CORNERS for check in ("setup", "hold")]
SIGNOFF_KEYS = [f"{check}_{figure}_{corner}" for check, corner in CHECKS for figure in ("slack", "negative")] + [
    "signal_nets",
    "unrouted_nets",
    "open_nets_found",
    "cells",
    "cell_area_um2",
]


class Missing(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise Missing(f"{path}: cannot read '{line}'")
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            raise Missing(f"{path}: {words[0]} has no figure ('{words[1]}')")
    for key in SIGNOFF_KEYS:
        if key not in figures:
            raise Missing(f"{path}: no {key}")
    return figures


def count_drc(path):
    # The router writes one "violation type" entry per marker
    if not path.is_file():
        raise Missing(f"no report {path}")
    return sum(1 for line in path.read_text().splitlines() if re.match(r"\s*violation type", line))


def read_verdict(path, passed, failed):
    if not path.is_file():
        raise Missing(f"no report {path}")
    text = path.read_text()
    if re.search(rf"^{passed}", text, re.M):
        return "pass"
    if re.search(rf"^{failed}", text, re.M):
        return "FAIL"
    raise Missing(f"{path}: no verdict")


def unit_line(build, unit):
    base = build / unit
    reports = base / "flow" / "reports" / "asap7" / unit / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    equivalence = read_verdict(base / "eqcheck.txt", "PASS equivalence", "FAIL equivalence")
    hardened = read_verdict(base / "hardened.txt", "PASS hardened", "FAIL hardened")

    slacks = [figures[f"{check}_slack_{corner}"] for check, corner in CHECKS]
    # The printed slack is rounded; the report says on the unrounded one whether it is negative
    good = (
        all(slack >= 0 for slack in slacks)
        and all(figures[f"{check}_negative_{corner}"] == 0 for check, corner in CHECKS)
        and drc == 0
        and figures["unrouted_nets"] == 0
        and figures["open_nets_found"] == 0
        and equivalence == "pass"
        and hardened == "pass"
    )
    line = (
        f"{unit:<18} {int(figures['cells']):>8} {figures['cell_area_um2']:>10.1f}"
        + "".join(f" {slack:>9.1f}" for slack in slacks)
        + f" {drc:>5} {int(figures['unrouted_nets']):>8} {equivalence:>5} {hardened:>8}"
    )
    return good, line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="layout build folder, one subfolder per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = f"{'unit':<18} {'cells':>8} {'area um2':>10}" + "".join(
        f" {check + ' ' + corner:>9}" for corner in CORNERS for check in ("setup", "hold")
    ) + f" {'DRC':>5} {'unrouted':>8} {'equiv':>5} {'hardened':>8}"
    print(header)
    failed = 0
    for unit in args.units:
        try:
            good, line = unit_line(Path(args.dir), unit)
        except Missing as error:
            good, line = False, f"{unit:<18} missing: {error}"
        print(line + ("" if good else "  FAIL"))
        failed += not good
    if failed:
        print(f"FAIL sign-off: {failed} of {len(args.units)} layouts")
        sys.exit(1)
    print(f"PASS sign-off: {len(args.units)} layouts")


if __name__ == "__main__":
    main()
