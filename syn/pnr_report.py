#!/usr/bin/env python3
"""One line per laid-out unit from the reports of the layout checks, and the proofs and gate-level runs of make pnr."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
MODES = tuple(corner.lower() for corner in CORNERS)
# Stated clock, which every clock of every mode must keep
CLOCK = "core_clk"
CLOCK_PERIOD_PS = 2500.0
SLACK = r"(-?[0-9]+\.[0-9])"
LINE_PATTERNS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "area_um2": re.compile(r"^area_um2 ([0-9.]+)$"),
    "die_um": re.compile(r"^die_um ([0-9.]+) ([0-9.]+)$"),
    "parasitics": re.compile(r"^parasitics (\w+) routed_nets (\d+) bare_nets (\d+)$"),
    "setup_slack_ps": re.compile(rf"^setup_slack_ps (\w+) {SLACK} (\S+) (\S+)$"),
    "hold_slack_ps": re.compile(rf"^hold_slack_ps (\w+) {SLACK} (\S+) (\S+)$"),
    "clock_period_ps": re.compile(r"^clock_period_ps (\w+) (\S+) ([0-9]+\.[0-9]+)$"),
    "ports_without_delays": re.compile(r"^ports_without_delays (\w+) (\d+)$"),
    "unrouted_nets": re.compile(r"^unrouted_nets (\d+)$"),
    "open_nets": re.compile(r"^open_nets (\d+)$"),
    "wiring_faults": re.compile(r"^wiring_faults (\d+)$"),
    "drc_violations": re.compile(r"^drc_violations (\d+)$"),
}


class ReportError(Exception):
    pass


def read_slack(text):
    """Slack in ps; a value written as -0.0 still counts as negative."""
    value = float(text)
    return min(value, -0.1) if text.startswith("-") else value


def read_checks(path):
    """Parse one checks report; every line must match a known pattern, and no line may come twice."""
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
            name, value = (key, match.group(1)), read_slack(match.group(2))
        elif key == "parasitics":
            name, value = (key, match.group(1)), (int(match.group(2)), int(match.group(3)))
        elif key == "clock_period_ps":
            name, value = (key, match.group(1), match.group(2)), float(match.group(3))
        elif key == "ports_without_delays":
            name, value = (key, match.group(1)), int(match.group(2))
        elif key == "die_um":
            name, value = key, f"{float(match.group(1)):.0f}x{float(match.group(2)):.0f}"
        else:
            name = key
            value = float(match.group(1)) if "." in match.group(1) else int(match.group(1))
        if name in values:
            raise ReportError(f"{path}:{number}: second line for {name}")
        values[name] = value
    wanted = ["cells", "area_um2", "die_um", "unrouted_nets", "open_nets", "wiring_faults", "drc_violations"]
    wanted += [(kind, corner) for kind in ("setup_slack_ps", "hold_slack_ps", "parasitics") for corner in CORNERS]
    wanted += [("ports_without_delays", mode) for mode in MODES]
    wanted += [("clock_period_ps", mode, CLOCK) for mode in MODES]
    missing = [str(key) for key in wanted if key not in values]
    if missing:
        raise ReportError(f"{path}: no line for {', '.join(missing)}")
    return values


def unmet_checks(values):
    """Requirements that one layout misses, each as a short text, from every line of its report."""
    unmet = []
    if values["cells"] <= 0:
        unmet.append("no cells")
    for key, value in values.items():
        kind = key[0] if isinstance(key, tuple) else key
        if kind in ("setup_slack_ps", "hold_slack_ps") and value < 0:
            unmet.append(f"{kind.split('_')[0]} {key[1]} {value:.1f} ps")
        elif kind == "parasitics" and (value[0] == 0 or value[1] > 0):
            unmet.append(f"{value[1]} of {value[0]} routed nets without parasitics at {key[1]}")
        elif kind == "clock_period_ps" and value != CLOCK_PERIOD_PS:
            unmet.append(f"{key[2]} period {value:.1f} ps in mode {key[1]}")
        elif kind == "ports_without_delays" and value > 0:
            unmet.append(f"{value} ports without delays in mode {key[1]}")
        elif kind in ("unrouted_nets", "open_nets", "drc_violations") and value > 0:
            unmet.append(f"{value} {kind.replace('_', ' ')}")
    return unmet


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
    header += f" {'drc':>5} {'unrouted':>8} {'opens':>5} {'no_delay':>8}"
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
        unmet = unmet_checks(values)
        no_delay = sum(value for key, value in values.items() if key[0] == "ports_without_delays")
        line = f"{unit:<18} {values['cells']:>7} {values['area_um2']:>9.0f} {values['die_um']:>9}"
        for corner in CORNERS:
            line += f" {values[('setup_slack_ps', corner)]:>9.1f} {values[('hold_slack_ps', corner)]:>8.1f}"
        line += f" {values['drc_violations']:>5} {values['unrouted_nets']:>8} {values['open_nets']:>5} {no_delay:>8}"
        if runs:
            if read_status(runs / f"{unit}.layout_rc") != 0:
                unmet.append("layout exit status")
            proof, proved = proof_column(runs, unit)
            if not proved:
                unmet.append("proof")
            line += f" {proof:>8}"
        failed |= bool(unmet)
        print(line + ("  met" if not unmet else f"  NOT MET: {', '.join(unmet)}"))

    for run in args.gate_level:
        passed = (runs / f"{run}.done").is_file()
        failed |= not passed
        print(f"{run:<18} {'passed' if passed else 'FAILED, see ' + str(runs / (run + '.log'))}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
