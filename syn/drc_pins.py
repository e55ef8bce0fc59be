#!/usr/bin/env python3
"""Copy the pin shapes of a GDS onto their layer's drawing datatype, for the platform's DRC deck."""
import sys

import klayout.db as db

PIN_DATATYPE = 251
DRAWING_DATATYPE = 0


def main():
    source, target = sys.argv[1], sys.argv[2]
    layout = db.Layout()
    layout.read(source)
    copied = 0
    for index in list(layout.layer_indexes()):
        info = layout.get_info(index)
        if info.datatype != PIN_DATATYPE:
            continue
        drawing = layout.layer(info.layer, DRAWING_DATATYPE)
        for cell in layout.each_cell():
            shapes = cell.shapes(index)
            copied += shapes.size()
            cell.shapes(drawing).insert(shapes)
    if copied == 0:
        print(f"{source}: no pin shapes on datatype {PIN_DATATYPE}", file=sys.stderr)
        return 1
    layout.write(target)
    print(f"pin shapes copied to datatype {DRAWING_DATATYPE}: {copied}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
