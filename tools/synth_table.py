#!/usr/bin/env python3
import re
import sys

# Instances of each top, and their names in the table
CAR_UNITS = {
    "u_setup": "car_setup",
    "u_coarse": "car_coarse",
    "u_fine": "car_fine",
    "u_order_group.u_issue": "car_issue",
    "u_bary": "car_bary",
    "u_lod": "car_lod",
    "u_order_group.u_order": "car_order",
    "u_regs": "car_regs",
    "u_order_group.u_token_fifo": "token FIFO",
}
BIN_UNITS = {
    "u_regs": "car_bin_regs",
    "u_wr_group.u_bank": "car_bin_bank",
    "u_front": "car_bin_front",
    "u_walk": "car_bin_walk",
    "u_list": "car_bin_list",
    "u_wr_group.u_axi_wr": "car_bin_axi_wr",
    "u_replay": "car_bin_replay",
    "u_axi_rd": "car_bin_axi_rd",
}
TEX_UNITS = {
    "u_regs": "car_tex_regs",
    "u_in": "car_tex_in",
    "u_lod": "car_tex_lod",
    "u_probe": "car_tex_probe",
    "u_addr": "car_tex_addr",
    "u_tag": "car_tex_tag",
    "u_fill": "car_tex_fill",
    "u_data": "car_tex_data",
    "u_filter": "car_tex_filter",
}
TOPS = {"car_top": CAR_UNITS, "car_bin_top": BIN_UNITS, "car_tex_top": TEX_UNITS}
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L", "rdata_out", "rd_out"}
CLOCK_PINS = {"CLK", "rclk", "wclk", "clk"}
# Register-file and SRAM macros of the macro mode count like registers
MACRO = re.compile(r"(fakeregfile|fakeram7)_\w+$")
INSTANCE = re.compile(r"^\s+(\w+_ASAP7_\w+|fakeregfile_\w+|fakeram7_\w+)\s+(\S+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def fail(message):
    sys.exit(f"synth_table: {message}")


def read_log(path, top):
    slack = {}
    cell_area = {}
    total = None
    in_top = False
    with open(path) as log:
        for line in log:
            fields = line.split()
            timing = re.match(r"(wns|tns) (-?[0-9.]+)$", line.strip())
            if timing and timing.group(1) not in slack:
                slack[timing.group(1)] = float(timing.group(2))
            elif line.strip() == f"=== {top} ===":
                in_top = True
            elif in_top and len(fields) == 3 and fields[2] == "cells":
                total = (int(fields[0]), float(fields[1]))
            elif in_top and len(fields) == 3 and ("_ASAP7_" in fields[2] or MACRO.match(fields[2])):
                cell_area[fields[2]] = float(fields[1]) / int(fields[0])
            elif in_top and line.strip().startswith("Chip area"):
                in_top = False
    for key in ("wns", "tns"):
        if key not in slack:
            fail(f"no {key} line in {path}")
    if total is None or not cell_area:
        fail(f"no cell report for {top} in {path}")
    return slack, cell_area, total


def read_netlist(path):
    cells = []  # type, name, input nets
    driver = {}
    current = None
    with open(path) as netlist:
        for line in netlist:
            if current is None:
                match = INSTANCE.match(line)
                if match:
                    current = (match.group(1), match.group(2).lstrip("\\"), [])
                    outputs = 0
                continue
            if line.strip() == ");":
                if outputs == 0:
                    fail(f"no output pin on {current[1]}")
                cells.append(current)
                current = None
                continue
            match = PIN.match(line)
            if not match:
                fail(f"unparsed netlist line: {line.strip()}")
            pin, net = match.group(1), match.group(2).strip()
            nets = [part.strip() for part in net.strip("{} ").split(",")] if net.startswith("{") else [net]
            if pin in OUTPUT_PINS:
                for part in nets:
                    driver[part] = len(cells)
                outputs += 1
            elif pin not in CLOCK_PINS:
                current[2].extend(nets)
    return cells, driver


def unit_of(name, units, top):
    # The instance path of a unit is one level deep, or two inside a layout group
    parts = name.split(".")
    return units.get(".".join(parts[:2]), units.get(parts[0], top))


def is_sink(kind):
    return kind.startswith("DFF") or MACRO.match(kind) is not None


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: tools/synth_table.py SYNTH_LOG NETLIST [TOP]")
    top = sys.argv[3] if len(sys.argv) == 4 else "car_top"
    if top not in TOPS:
        fail(f"no unit table for {top}")
    units = TOPS[top]
    slack, cell_area, total = read_log(sys.argv[1], top)
    cells, driver = read_netlist(sys.argv[2])

    # Registers belong to the unit of their instance path. Other cells belong to the unit whose
    # registers they feed, or count as between units when they feed several or only ports.
    labels = list(units.values()) + [top]
    mask = [0] * len(cells)
    work = []
    for index, (kind, name, _) in enumerate(cells):
        if is_sink(kind):
            label = unit_of(name, units, top)
            mask[index] = 1 << labels.index(label)
            work.append(index)
    while work:
        index = work.pop()
        for net in cells[index][2]:
            source = driver.get(net)
            if source is None or is_sink(cells[source][0]):
                continue
            if mask[source] | mask[index] != mask[source]:
                mask[source] |= mask[index]
                work.append(source)

    rows = {label: [0.0, 0, 0, 0, 0] for label in labels + ["between units"]}
    for index, (kind, name, _) in enumerate(cells):
        if kind not in cell_area:
            fail(f"cell {kind} is missing from the cell report")
        bits = mask[index]
        label = labels[bits.bit_length() - 1] if bits and bits & (bits - 1) == 0 else "between units"
        row = rows[label]
        row[0] += cell_area[kind]
        row[1] += 1
        if kind.startswith("DFFASR"):
            row[2] += 1
        elif kind.startswith("DFF"):
            row[3] += 1
        elif MACRO.match(kind):
            row[4] += 1
    whole = [sum(row[i] for row in rows.values()) for i in range(5)]
    if whole[1] != total[0] or abs(whole[0] - total[1]) > 0.5:
        fail(f"netlist gives {whole[1]} cells and {whole[0]:.1f} um2, the log {total[0]} and {total[1]}")
    for label in units.values():
        if rows[label][1] == 0:
            fail(f"no cell of {label} in the netlist")

    macros = whole[4] > 0
    head = ("unit", "area (um2)", "cells", "flops, async reset", "flops, no reset") + (("macros",) if macros else ())
    body = [(label, f"{v[0]:,.1f}", f"{v[1]:,}", f"{v[2]:,}", f"{v[3]:,}") + ((f"{v[4]:,}",) if macros else ())
            for label, v in list(rows.items()) + [("whole design", whole)] if v[1] or label in units.values()
            or label == "whole design"]
    widths = [max(len(row[i]) for row in [head] + body) for i in range(len(head))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(text.ljust(width) for text, width in zip(head, widths)).rstrip())
    print(rule)
    for row in body:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    print(rule)
    print(f"WNS {slack['wns']:.1f} ps, TNS {slack['tns']:.1f} ps")


if __name__ == "__main__":
    main()
