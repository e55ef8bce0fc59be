#!/usr/bin/env python3
import json
import sys
from pathlib import Path

UNITS = ["car_regs", "car_coarse", "car_fine", "car_setup", "car_order_group", "car_bary",
         "car_lod", "car_bin_regs", "car_bin_front", "car_bin_walk", "car_bin_list", "car_bin_wr_group",
         "car_bin_replay", "car_bin_axi_rd", "car_tex_regs_group", "car_tex_in", "car_tex_lod",
         "car_tex_probe", "car_tex_addr", "car_tex_tag", "car_tex_fill", "car_tex_data",
         "car_tex_filter"]
COLUMNS = ["unit", "WC setup", "WC hold", "BC setup", "BC hold", "router DRC", "KLayout DRC",
           "unrouted", "area um2", "macros", "equivalence"]
CORNER_LINES = ["WC setup", "WC hold", "BC setup", "BC hold", "unrouted"]


def metric(path, key):
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise KeyError(f"{path}: no {key}")
    return metrics[key]


def corner_report(path):
    corners = {}
    for line in path.read_text().splitlines():
        words = line.split()
        corners[" ".join(words[:-1])] = words[-1]
    missing = [name for name in CORNER_LINES if name not in corners]
    if missing:
        raise KeyError(f"{path}: no {', '.join(missing)}")
    return corners


def router_drc(reports, logs, unit, failures):
    # The router's report lists one block per violation and is empty when there are none
    (reports / "5_route_drc.rpt").stat()
    count = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if int(count) != 0:
        failures.append(f"{unit}: {count} router DRC violations")
    return str(count)


def signoff_figures(corners, unit, failures):
    # A release needs no negative slack at either corner and every net routed
    for name in CORNER_LINES[:4]:
        if float(corners[name]) < 0:
            failures.append(f"{unit}: {name} slack {corners[name]} ps")
    if int(corners["unrouted"]) != 0:
        failures.append(f"{unit}: {corners['unrouted']} unrouted nets")


def total(path):
    # The summary ends with the total, which a run that did not finish never writes
    totals = [line.split()[1] for line in path.read_text().splitlines()
              if line.startswith("violations ")]
    if len(totals) != 1:
        raise ValueError(f"{path}: no total")
    return totals[0]


def klayout_drc(work, failures, unit):
    if (work / "drc.txt").exists():
        return total(work / "drc.txt")

    # A part that stopped or never ran is named, and the unit still fails
    parts = []
    for part, name in (("cells", "cell part"), ("routing", "routing part")):
        status = work / f"{part}.status"
        if (work / f"{part}.txt").exists():
            parts.append(f"{name} {total(work / f'{part}.txt')}")
        elif status.exists():
            parts.append(f"{name} {status.read_text().strip()}")
        else:
            parts.append(f"{name} not run")
    failures.append(f"{unit}: KLayout DRC incomplete ({', '.join(parts)})")
    return ", ".join(parts)


def equivalence(path, unit, failures):
    # Only a proof counts
    result = path.read_text().strip()
    if not result:
        raise ValueError(f"{path} is empty")
    if result != "equivalent":
        failures.append(f"{unit}: equivalence {result}")
    return result


def unit_row(build, unit, failures):
    base = build / "pnr" / unit
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"

    def read(reader, *args):
        try:
            return reader(*args)
        except (OSError, KeyError, ValueError, IndexError) as error:
            failures.append(f"{unit}: {error}")
            return None

    corners = read(corner_report, reports / "6_corners.rpt")
    cells = [corners[name] if corners else "missing" for name in CORNER_LINES]
    if corners:
        read(signoff_figures, corners, unit, failures)
    area = read(metric, logs / "6_report.json", "finish__design__instance__area")
    macros = read(metric, logs / "6_report.json", "finish__design__instance__count__macros")
    values = [
        read(router_drc, reports, logs, unit, failures),
        read(klayout_drc, build / "drc" / unit, failures, unit),
        cells[4],
        None if area is None else f"{area:.0f}",
        None if macros is None else str(macros),
        read(equivalence, build / "eq" / unit / "result.txt", unit, failures),
    ]
    return [unit] + cells[:4] + ["missing" if value is None else value for value in values]


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build")
    units = sys.argv[2:] or UNITS
    failures = []
    rows = [unit_row(build, unit, failures) for unit in units]

    widths = [max(len(row[index]) for row in rows + [COLUMNS]) for index in range(len(COLUMNS))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(name.ljust(width) for name, width in zip(COLUMNS, widths)))
    print(rule)
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    print(rule)
    for failure in failures:
        print(failure, file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
