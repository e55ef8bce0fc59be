#!/usr/bin/env python3
import json
import sys
from pathlib import Path

UNITS = ["car_regs", "car_coarse", "car_fine", "car_setup", "car_order_group", "car_bary",
         "car_lod"]
COLUMNS = ["unit", "WC setup", "WC hold", "BC setup", "BC hold", "DRC", "unrouted", "area um2",
           "macros", "equivalence"]


def metric(path, key):
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise KeyError(f"{path}: no {key}")
    return metrics[key]


def unit_row(build, unit):
    base = build / "pnr" / unit
    reports = base / "reports" / "asap7" / unit / "base"
    logs = base / "logs" / "asap7" / unit / "base"

    corners = {}
    for line in (reports / "6_corners.rpt").read_text().splitlines():
        words = line.split()
        corners[" ".join(words[:-1])] = words[-1]
    wanted = ["WC setup", "WC hold", "BC setup", "BC hold", "unrouted"]
    missing = [name for name in wanted if name not in corners]
    if missing:
        raise KeyError(f"{reports / '6_corners.rpt'}: no {', '.join(missing)}")

    # The router's report lists one block per violation and is empty when there are none
    (reports / "5_route_drc.rpt").stat()
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    area = metric(logs / "6_report.json", "finish__design__instance__area")
    macros = metric(logs / "6_report.json", "finish__design__instance__count__macros")
    equivalence = (build / "eq" / unit / "result.txt").read_text().strip()
    if not equivalence:
        raise ValueError(f"{build / 'eq' / unit / 'result.txt'} is empty")

    return [unit] + [corners[name] for name in wanted[:4]] + [
        str(drc), corners["unrouted"], f"{area:.0f}", str(macros), equivalence]


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build")
    units = sys.argv[2:] or UNITS
    rows, failures = [], []
    for unit in units:
        try:
            rows.append(unit_row(build, unit))
        except (OSError, KeyError, ValueError, IndexError) as error:
            failures.append(f"{unit}: {error}")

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
