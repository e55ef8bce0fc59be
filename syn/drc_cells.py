#!/usr/bin/env python3
"""Place one instance of every cell and orientation a unit's top uses, apart, for the device rules."""
import sys

import klayout.db as db

GAP_UM = 40.0  # wider than the farthest device rule, so no two cells see each other


def read_top(source):
    """The layout of a GDS and its one top cell, or None after a message if it has more or none."""
    layout = db.Layout()
    layout.read(source)
    tops = layout.top_cells()
    if len(tops) != 1:
        print(f"{source}: {len(tops)} top cells", file=sys.stderr)
        return None
    return layout, tops[0]


def main():
    source, target = sys.argv[1], sys.argv[2]
    read = read_top(source)
    if read is None:
        return 1
    layout, top = read

    # The register-file macros have no layout in the GDS, only their abstracts, and are left out
    variants = {}
    empty = set()
    for instance in top.each_inst():
        if layout.cell(instance.cell_index).bbox().empty():
            empty.add(layout.cell(instance.cell_index).name)
            continue
        trans = instance.cell_inst.trans
        key = (instance.cell_index, trans.rot, trans.is_mirror())
        variants.setdefault(key, db.Trans(trans.rot, trans.is_mirror(), 0, 0))
    if not variants:
        print(f"{source}: the top cell places no cells", file=sys.stderr)
        return 1

    library = layout.create_cell(top.name + "_cells")
    # A square grid of pitch GAP_UM plus the largest cell keeps the coordinates small
    gap = int(round(GAP_UM / layout.dbu))
    boxes = {key: layout.cell(key[0]).bbox().transformed(trans) for key, trans in variants.items()}
    pitch = gap + max(max(box.width(), box.height()) for box in boxes.values())
    columns = max(1, int(len(variants) ** 0.5 + 0.999))
    for number, (key, trans) in enumerate(sorted(variants.items())):
        box = boxes[key]
        row, column = divmod(number, columns)
        shift = db.Trans(column * pitch - box.left, row * pitch - box.bottom)
        library.insert(db.CellInstArray(key[0], trans).transformed(shift))
    layout.prune_cell(top.cell_index(), -1)
    layout.write(target)
    print(f"cell variants placed: {len(variants)}")
    for name in sorted(empty):
        print(f"left out, no layout: {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
