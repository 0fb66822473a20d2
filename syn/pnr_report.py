#!/usr/bin/env python3
"""One line per laid-out unit from the reports of the layout checks, and the proofs and gate-level runs of make pnr."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LINE_PATTERNS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "area_um2": re.compile(r"^area_um2 ([0-9.]+)$"),
    "die_um": re.compile(r"^die_um ([0-9.]+) ([0-9.]+)$"),
    "setup_slack_ps": re.compile(r"^setup_slack_ps (\w+) (-?[0-9.]+) (\S+) (\S+)$"),
    "hold_slack_ps": re.compile(r"^hold_slack_ps (\w+) (-?[0-9.]+) (\S+) (\S+)$"),
    "unrouted_nets": re.compile(r"^unrouted_nets (\d+)$"),
    "drc_violations": re.compile(r"^drc_violations (\d+)$"),
}


class ReportError(Exception):
    pass


def read_checks(path):
    """Parse one checks report; every line must match a known pattern."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        key = line.split()[0]
        pattern = LINE_PATTERNS.get(key)
        match = pattern.match(line) if pattern else None
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if key in ("setup_slack_ps", "hold_slack_ps"):
            values[(key, match.group(1))] = float(match.group(2))
        elif key == "die_um":
            values[key] = f"{float(match.group(1)):.0f}x{float(match.group(2)):.0f}"
        else:
            values[key] = float(match.group(1)) if "." in match.group(1) else int(match.group(1))
    wanted = ["cells", "area_um2", "die_um", "unrouted_nets", "drc_violations"]
    wanted += [(kind, corner) for kind in ("setup_slack_ps", "hold_slack_ps") for corner in CORNERS]
    missing = [str(key) for key in wanted if key not in values]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return values


def read_status(path):
    """Exit status kept by make pnr for one step, None when the step left none."""
    if not path.is_file():
        return None
    text = path.read_text().strip()
    if not re.fullmatch(r"-?\d+", text):
        raise ReportError(f"{path}: unparsed exit status: {text}")
    return int(text)


def proof_column(runs, unit):
    """Outcome of the equivalence proof of one unit, and whether it passed."""
    status = read_status(runs / f"{unit}.eq_rc")
    if status is None:
        return "not run", False
    return ("equal" if status == 0 else f"exit {status}"), status == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/pnr", help="layout work folder")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--runs", help="folder of the exit statuses of make pnr, to add the proofs")
    parser.add_argument("--gate-level", nargs="*", default=[], help="gate-level runs whose stamps must exist")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    if args.gate_level and not args.runs:
        parser.error("--gate-level needs --runs")
    runs = Path(args.runs) if args.runs else None

    header = f"{'unit':<18} {'cells':>7} {'area_um2':>9} {'die_um':>9}"
    for corner in CORNERS:
        header += f" {'setup_' + corner:>9} {'hold_' + corner:>8}"
    header += f" {'drc':>5} {'unrouted':>8}"
    if runs:
        header += f" {'proof':>8}"
    header += "  result"
    print(header)

    failed = False
    for unit in args.units:
        path = Path(args.work) / "reports" / args.platform / unit / "base" / "7_checks.rpt"
        try:
            if runs and read_status(runs / f"{unit}.layout_rc") is None:
                raise ReportError(f"no layout run recorded in {runs}")
            if runs and read_status(runs / f"{unit}.layout_rc") != 0 and not path.is_file():
                raise ReportError(f"layout failed, see {runs / (unit + '.log')}")
            values = read_checks(path)
        except ReportError as error:
            print(f"{unit:<18} error: {error}")
            failed = True
            continue
        slacks = [values[(kind, corner)] for corner in CORNERS for kind in ("setup_slack_ps", "hold_slack_ps")]
        met = min(slacks) >= 0 and values["drc_violations"] == 0 and values["unrouted_nets"] == 0
        line = f"{unit:<18} {values['cells']:>7} {values['area_um2']:>9.0f} {values['die_um']:>9}"
        for corner in CORNERS:
            line += f" {values[('setup_slack_ps', corner)]:>9.1f} {values[('hold_slack_ps', corner)]:>8.1f}"
        line += f" {values['drc_violations']:>5} {values['unrouted_nets']:>8}"
        if runs:
            if read_status(runs / f"{unit}.layout_rc") != 0:
                met = False
            proof, proved = proof_column(runs, unit)
            met = met and proved
            line += f" {proof:>8}"
        failed |= not met
        print(line + f"  {'met' if met else 'NOT MET'}")

    for run in args.gate_level:
        passed = (runs / f"{run}.done").is_file()
        failed |= not passed
        print(f"{run:<18} {'passed' if passed else 'FAILED, see ' + str(runs / (run + '.log'))}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
