#!/usr/bin/env python3
"""Counts of the design-rule checks of one finished layout."""

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter
from pathlib import Path

OPENROAD_KEYS = (
    "drc_boxes",
    "drc_markers_whole",
    "drc_check_boxes_again",
    "drc_markers_unconfirmed",
    "drc_violations",
)
CONFIRMED_LINE = re.compile(r"^(confirmed|not found again) (.+) (\S+) (-?\d+) (-?\d+) (-?\d+) (-?\d+)$")


class CheckError(Exception):
    pass


def openroad_counts(log_path, confirmed_path):
    """Read the count lines of the log and check them against the list of markers."""
    if not log_path.is_file():
        raise CheckError(f"missing log {log_path}")
    counts = {}
    for line in log_path.read_text(errors="replace").splitlines():
        key = line.split(" ", 1)[0]
        if key not in OPENROAD_KEYS:
            continue
        match = re.fullmatch(rf"{key} (\d+)", line.strip())
        if not match:
            raise CheckError(f"{log_path}: unparsed line: {line}")
        if key in counts:
            raise CheckError(f"{log_path}: {key} printed twice")
        counts[key] = int(match.group(1))
    missing = [key for key in OPENROAD_KEYS if key not in counts]
    if missing:
        raise CheckError(f"{log_path}: no line {', '.join(missing)}, the check did not finish")

    if not confirmed_path.is_file():
        raise CheckError(f"missing report {confirmed_path}")
    outcomes = Counter()
    for number, line in enumerate(confirmed_path.read_text().splitlines(), 1):
        match = CONFIRMED_LINE.match(line)
        if not match:
            raise CheckError(f"{confirmed_path}:{number}: unparsed line: {line}")
        outcomes[match.group(1)] += 1
    if sum(outcomes.values()) != counts["drc_markers_whole"]:
        raise CheckError(f"{confirmed_path}: {sum(outcomes.values())} markers listed, "
                         f"{counts['drc_markers_whole']} in the log")
    if outcomes["confirmed"] != counts["drc_violations"]:
        raise CheckError(f"{confirmed_path}: {outcomes['confirmed']} confirmed, "
                         f"{counts['drc_violations']} in the log")
    for key in OPENROAD_KEYS:
        print(f"{key} {counts[key]}")
    return counts["drc_violations"]


def rule_label(category):
    """Rule name of a report category, from its description where the name is blank."""
    text = category.findtext("name").strip() or (category.findtext("description") or "").strip()
    label = text.split(" : ")[0].strip()
    half = len(label) // 2
    if len(label) % 2 == 0 and label[:half] == label[half:]:
        label = label[:half]
    return label


def klayout_counts(report_path):
    """Count the items of a KLayout report by rule."""
    if not report_path.is_file():
        raise CheckError(f"missing report {report_path}, the deck did not finish")
    try:
        root = ElementTree.parse(report_path).getroot()
    except ElementTree.ParseError as error:
        raise CheckError(f"{report_path}: {error}") from error
    categories = root.find("categories")
    items = root.find("items")
    if categories is None or items is None:
        raise CheckError(f"{report_path}: no categories or items section")
    labels = {}
    for category in categories.findall("category"):
        labels[category.findtext("name")] = rule_label(category)
    counts = Counter()
    for item in items.findall("item"):
        name = item.findtext("category")
        if name is None or name.strip("'") not in labels:
            raise CheckError(f"{report_path}: an item without a known rule")
        counts[labels[name.strip("'")]] += 1
    print(f"drc_rules_klayout {len(labels)}")
    for rule, count in sorted(counts.items()):
        print(f"drc_rule_klayout {rule} {count}")
    total = sum(counts.values())
    print(f"drc_violations_klayout {total}")
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="checker", required=True)
    openroad = sub.add_parser("openroad")
    openroad.add_argument("log", type=Path)
    openroad.add_argument("confirmed", type=Path)
    klayout = sub.add_parser("klayout")
    klayout.add_argument("report", type=Path)
    args = parser.parse_args()

    try:
        if args.checker == "openroad":
            violations = openroad_counts(args.log, args.confirmed)
        else:
            violations = klayout_counts(args.report)
    except CheckError as error:
        print(f"error: {error}")
        return 1
    return 1 if violations else 0


if __name__ == "__main__":
    sys.exit(main())
