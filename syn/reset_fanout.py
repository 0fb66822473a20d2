#!/usr/bin/env python3
"""Reset fan-out of a synthesized netlist"""

import argparse
import collections
import re
import sys

CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
OUTPUT_PINS = ("Y", "QN", "Q", "CON", "SN", "H", "L")
RESET_PINS = ("RESETN", "SETN")
PASS_CELLS = ("INV", "BUF")
TIE_CELLS = ("TIEHI", "TIELO")
KEYWORDS = ("module", "input", "output", "wire", "assign")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist")
    args = parser.parse_args()

    # Read every cell instance and the net each output drives
    # Registers are counted by the register or port behind their set or reset pin, largest first.
    print(f"reset fan-out of {args.netlist}", file=sys.stderr)
    with open(args.netlist) as handle:
        text = handle.read()
    cells = []
    driver = {}
    for match in CELL.finditer(text):
        kind, name, body = match.groups()
        if kind in KEYWORDS:
            continue
        pins = dict(PIN.findall(body))
        cells.append((kind, name, pins))
        for pin in OUTPUT_PINS:
            if pin in pins:
                driver[pins[pin]] = (kind, name, pins)
    if not cells:
        sys.exit("reset fan-out: no cell instances found")

    # Follow a reset net back through buffers and inverters to its source
    def source(net):
        for _ in range(64):
            cell = driver.get(net)
            if cell is None:
                return net
            kind, name, pins = cell
            if not kind.startswith(PASS_CELLS):
                return name
            net = pins["A"]
        return net

    # Count registers per source, leaving out pins tied inactive by a constant cell
    counts = collections.Counter()
    for kind, name, pins in cells:
        for pin in RESET_PINS:
            if pin in pins:
                net = pins[pin]
                tie = driver.get(net)
                if tie is not None and tie[0].startswith(TIE_CELLS):
                    continue
                counts[source(net)] += 1
    for origin, count in counts.most_common():
        print(f"{count:8d}  {origin}")
    print(f"{sum(counts.values()):8d}  in all", file=sys.stderr)


if __name__ == "__main__":
    main()
