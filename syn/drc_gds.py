#!/usr/bin/env python3
"""Final GDS with its pin shapes on the drawing layers, for KLayout's deck."""

import argparse
import sys

import klayout.db as db

# Datatypes of the asap7 layer map
DRAWING = 0
PIN = 251


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("gds_in")
    parser.add_argument("gds_out")
    parser.add_argument("--flatten", action="store_true", help="flatten the top cell")
    parser.add_argument("--leave-out", nargs="*", default=[], metavar="LAYER/DATATYPE",
                        help="layers to delete before the check")
    args = parser.parse_args()

    layout = db.Layout()
    layout.read(args.gds_in)
    print(f"read {args.gds_in}: top cell {layout.top_cell().name}, {layout.cells()} cells")

    # Copy the port pins, because the deck reads only the drawing datatype and the flow writes some of them
    # on the pin datatype alone
    top = layout.top_cell()
    copied = 0
    uncovered = 0
    for index in list(layout.layer_indexes()):
        info = layout.get_info(index)
        pins = top.shapes(index)
        if info.datatype != PIN or pins.is_empty():
            continue
        drawing = layout.layer(info.layer, DRAWING)
        uncovered += (db.Region(pins) - db.Region(top.begin_shapes_rec(drawing))).count()
        top.shapes(drawing).insert(pins)
        copied += pins.size()
        print(f"layer {info.layer}: {pins.size()} pin shapes copied to datatype {DRAWING}")

    if copied == 0:
        print(f"error: no shapes on datatype {PIN} in {args.gds_in}")
        return 1

    # Delete layers that the check is to leave out
    for name in args.leave_out:
        layer, datatype = (int(value) for value in name.split("/"))
        index = layout.find_layer(layer, datatype)
        if index is None:
            print(f"error: no layer {name} in {args.gds_in}")
            return 1
        layout.delete_layer(index)
        print(f"layer_left_out {name}")

    # Flatten, because the deck's deep mode then has no instances whose surroundings it must compare
    if args.flatten:
        top.flatten(-1, True)
        print(f"flattened {top.name}")
    layout.write(args.gds_out)
    print(f"pin_shapes {copied}")
    print(f"pin_pieces_without_drawing {uncovered}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
