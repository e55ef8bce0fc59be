#!/usr/bin/env python3
"""Write the input of every job of the routing part: a flat GDS of a group's layers in one band."""
import bisect
import math
import sys
from pathlib import Path

import klayout.db as db

from drc_cells import read_top

M1, M2, V1 = (19, 0), (20, 0), (21, 0)

# Reach of the V1 rules, in nm, with a margin. The rules of one via (width, enclosures, inside M1
# and M2) look no further than 5.5 nm from the via, and the spacing rules no further than 30 nm for
# a pair and about 50 nm through the masks they subtract. A cut of a power rail's row is left out
# of a group's input when nothing but its own rail and row lies within the group's reach.
REACH_VIA_NM = 12
REACH_SPACE_NM = 60
REACH_METAL_NM = 12
V1_GROUPS = {"v1_via": "via", "v1_space": "space"}


def rail_row(layout, cell):
    """The M1 box, M2 box and cuts of a cell that holds one row of V1 cuts on a power rail: one M1 and
    one M2 rectangle, equal cuts inside both, each cut as wide as the rail across it."""
    if cell.child_instances():
        return None
    shapes = {}
    for index in layout.layer_indexes():
        info = layout.get_info(index)
        if cell.shapes(index).size():
            shapes[(info.layer, info.datatype)] = [s for s in cell.shapes(index).each()]
    if set(shapes) != {M1, M2, V1} or len(shapes[M1]) != 1 or len(shapes[M2]) != 1 or len(shapes[V1]) < 2:
        return None
    if not all(s.is_box() for group in shapes.values() for s in group):
        return None
    rail1, rail2 = shapes[M1][0].box, shapes[M2][0].box
    cuts = sorted((s.box for s in shapes[V1]), key=lambda box: box.left)
    if (rail1.bottom, rail1.top) != (rail2.bottom, rail2.top) or rail1.width() <= rail1.height():
        return None
    for cut in cuts:
        if (cut.width(), cut.height()) != (cuts[0].width(), cuts[0].height()):
            return None
        if not (cut.inside(rail1) and cut.inside(rail2)) or (cut.bottom, cut.top) != (rail1.bottom, rail1.top):
            return None
    return rail1, rail2, cuts


def marked(cuts, lefts, box, flags):
    """Flags the cuts that a box touches."""
    if box.bottom > cuts[0].top or box.top < cuts[0].bottom:
        return
    for i in range(bisect.bisect_right(lefts, box.right) - 1, -1, -1):
        if cuts[i].right < box.left:
            break
        flags[i] = True


def kept_cuts(layout, top, layers, rows, index, trans):
    """The cuts of one placed rail row that each V1 group must see, in the top cell's coordinates.

    The work is done in the row cell's own coordinates, where the cuts lie in one line.
    """
    rail1, rail2, cuts = rows[index]
    lefts = [cut.left for cut in cuts]
    nm = lambda value: int(round(value * 0.001 / layout.dbu))
    local = trans.inverted()
    band = (rail1 + rail2).transformed(trans)

    def near(layer, reach, rows_too):
        iterator = top.begin_shapes_rec_touching(layers[layer], band.enlarged(nm(reach) + 1))
        if not rows_too:
            iterator.unselect_cells(list(rows))
        return db.Region(iterator).transformed(local)

    # Everything on M1, M2 and V1 near the rail that is not this rail and its row
    other1 = near(M1, REACH_METAL_NM, True) - db.Region(rail1)
    other2 = near(M2, REACH_METAL_NM, True) - db.Region(rail2)
    other_v1 = near(V1, REACH_SPACE_NM, False)
    # A row on top of another would pair with it, so both keep every cut
    if near(V1, 0, True).count() != len(cuts) + near(V1, 0, False).count():
        every = db.Region()
        for cut in cuts:
            every.insert(cut.transformed(trans))
        return {"via": every, "space": every}

    via = [False] * len(cuts)
    dirty = [False] * len(cuts)
    for region, reach, flags in ((other1, REACH_METAL_NM, [via]), (other2, REACH_METAL_NM, [via, dirty]),
                                 (other_v1, REACH_VIA_NM, [via]), (other_v1, REACH_SPACE_NM, [dirty])):
        for polygon in region.each():
            box = polygon.bbox().enlarged(nm(reach))
            for group in flags:
                marked(cuts, lefts, box, group)

    # The rail's ends, across its width
    for reach, flags in ((REACH_VIA_NM, via), (REACH_SPACE_NM, dirty)):
        for box in (rail1, rail2, db.Box(cuts[0].left, cuts[0].bottom, cuts[-1].right, cuts[0].top)):
            for x in (box.left, box.right):
                marked(cuts, lefts, db.Box(x, box.bottom, x, box.top).enlarged(nm(reach)), flags)

    # A cut next to one that sees something else can pair with it, so it stays too
    space = [False] * len(cuts)
    for i in (i for i, flag in enumerate(dirty) if flag):
        marked(cuts, lefts, cuts[i].enlarged(nm(REACH_SPACE_NM)), space)

    result = {}
    for kind, flags in (("via", via), ("space", space)):
        region = db.Region()
        for cut, flag in zip(cuts, flags):
            if flag:
                region.insert(cut.transformed(trans))
        result[kind] = region
    return result


def bands(layout, top, band_um, halo_um):
    """Horizontal bands over the die, each as its own rows (None at the die's edges) and the window of
    shapes that its run reads."""
    box = top.bbox()
    count = max(1, math.ceil((box.height() * layout.dbu) / band_um))
    edges = [box.bottom + (box.height() * k) // count for k in range(count + 1)]
    halo = int(round(halo_um / layout.dbu))
    result = []
    for k in range(count):
        own = (None if k == 0 else edges[k] * layout.dbu, None if k == count - 1 else edges[k + 1] * layout.dbu)
        result.append((own, db.Box(box.left - halo, edges[k] - halo, box.right + halo, edges[k + 1] + halo)))
    return result


def main():
    source, listing, folder = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    band_um, halo_um, reach_um = (float(value) for value in sys.argv[4:7])
    read = read_top(source)
    if read is None:
        return 1
    layout, top = read
    layers = {key: layout.layer(*key) for key in (M1, M2, V1)}

    groups = []
    for line in listing.read_text().splitlines():
        name, spec = line.split()
        groups.append((name, [tuple(int(n) for n in item.split("/")) for item in spec.split(",")]))

    # Rail rows placed directly in the top cell; a row placed anywhere else keeps every cut
    rows = {}
    for cell in layout.each_cell():
        row = rail_row(layout, cell)
        if row:
            rows[cell.cell_index()] = row
    placed_elsewhere = {cell.cell_index() for cell in layout.each_cell() if cell.cell_index() != top.cell_index()
                        for inst in cell.each_inst() if inst.cell_index in rows}
    rows = {index: row for index, row in rows.items() if index not in placed_elsewhere}

    # V1 for each V1 group: every cut outside the rail rows, and the kept cuts of each row
    reduced = {}
    for group, kind in V1_GROUPS.items():
        reduced[kind] = layout.layer(db.LayerInfo(V1[0], 1000 + len(reduced)))
    for cell in layout.each_cell():
        if cell.cell_index() not in rows:
            for index in reduced.values():
                cell.shapes(index).insert(cell.shapes(layers[V1]))
    # Cuts are gathered first and inserted once: a change to the top cell between queries would
    # make every query rebuild the layout's search trees.
    kept = {"via": db.Region(), "space": db.Region()}
    cuts_seen = 0
    for index, row in rows.items():
        for parent in layout.cell(index).each_parent_inst():
            for trans in parent.child_inst().cell_inst.each_cplx_trans():
                row_kept = kept_cuts(layout, top, layers, rows, index, trans)
                cuts_seen += len(row[2])
                for kind, region in row_kept.items():
                    kept[kind].insert(region)
    for kind, region in kept.items():
        top.shapes(reduced[kind]).insert(region)
    print(f"rail rows: {len(rows)} cells, {cuts_seen} cuts")
    for kind, region in kept.items():
        print(f"cuts kept for the {kind} rules: {region.count()}", flush=True)

    # Each group's run of each band reads a flat GDS of the whole shapes that touch the band's
    # window. It loads faster and in less memory than the hierarchy, and KLayout then reports a
    # result that is a whole input layer at each of its shapes, as it reports every other result,
    # where on the hierarchy it would report it once in each cell that holds it. A band's runs may
    # start once its file NUMBER.done exists.
    folder.mkdir(parents=True, exist_ok=True)
    plan = bands(layout, top, band_um, halo_um)
    listing_lines = []
    for number, (own, _) in enumerate(plan, 1):
        spec = ",".join("-" if row is None else f"{row:.4f}" for row in own)
        listing_lines.append(f"{number} {spec},{halo_um - reach_um:g}")
    (folder / "bands.txt").write_text("\n".join(listing_lines) + "\n")
    print(f"bands: {len(plan)}", flush=True)
    for number, (_, window) in enumerate(plan, 1):
        for name, wanted in groups:
            out = db.Layout()
            out.dbu = layout.dbu
            out_top = out.create_cell(top.name)
            for key in wanted:
                index = reduced[V1_GROUPS[name]] if key == V1 and name in V1_GROUPS else layout.find_layer(*key)
                if index is not None:
                    out_top.shapes(out.layer(*key)).insert(db.Region(top.begin_shapes_rec_touching(index, window)))
            out.write(str(folder / f"{name}_{number}.gds"))
        (folder / f"{number}.done").write_text("")
    return 0


if __name__ == "__main__":
    sys.exit(main())
