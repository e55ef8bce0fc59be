#!/usr/bin/env python3
"""Writes the cell part of the platform's DRC deck, or its routing part as groups of rules, for syn/drc.sh."""
import re
import sys
from pathlib import Path

# The routing part starts at the M2 section, the lowest routing layer; everything above it is drawn
# only inside the library cells and via definitions.
SPLIT = re.compile(r"^###\s+M2\s*$")
SECTION = re.compile(r"^###\s+(\S+)\s*$")
INPUT = re.compile(r"^(\w+) = input\((\d+), (\d+)\)$")
ASSIGNED = re.compile(r"^(\w+) = ")
OUTPUT = re.compile(r'\.output\("')

# Groups of the routing part in deck order, each run as its own job. The V1 section is split by
# statement, because its two halves read different parts of V1 (syn/drc_layers.py).
GROUPS = [
    ("m2", {"M2"}),
    ("m3", {"M3"}),
    ("v1_via", {"V1"}),
    ("v1_space", {"V1"}),
    ("v2_v3", {"V2", "V3"}),
    ("upper", None),
]


def replace(line, text):
    """The text in place of the line, with the line's own ending kept."""
    return text + ("\r" if line.endswith("\r") else "")


def v1_half(text):
    """The V1 group a statement of the V1 section belongs to, or None for both."""
    if not text.strip() or text.startswith("#") or "m2ovlp5v1 =" in text or text.startswith("m2ovlp5v1.forget"):
        return None
    if '.output("V1.S.' in text or "v1spaceortho" in text:
        return "v1_space"
    return "v1_via"


def sections(lines, start, stop):
    """The deck's sections from start to stop as (name, first line, end line)."""
    found = []
    for i in range(start, stop):
        match = SECTION.match(lines[i].rstrip("\r"))
        if match:
            found.append([match.group(1), i])
    return [(name, first, found[k + 1][1] if k + 1 < len(found) else stop)
            for k, (name, first) in enumerate(found)]


def group_lines(lines, cut, tail):
    """The body lines of every group, in deck order."""
    groups = {name: [] for name, _ in GROUPS}
    named = set().union(*(names for _, names in GROUPS if names))
    for name, first, end in sections(lines, cut, tail):
        for i in range(first, end):
            if name == "V1":
                half = v1_half(lines[i].rstrip("\r"))
                for group in ("v1_via", "v1_space"):
                    if half in (None, group):
                        groups[group].append(i)
            elif name in named:
                groups[next(g for g, names in GROUPS if names and name in names)].append(i)
            else:
                groups["upper"].append(i)
    return groups


def check(lines, cut, tail, groups):
    """Every output statement of the routing part in exactly one group, and every variable a group
    reads assigned in that group."""
    outputs = [i for i in range(cut, tail) if OUTPUT.search(lines[i])]
    placed = sorted(i for body in groups.values() for i in body if OUTPUT.search(lines[i]))
    if placed != outputs:
        sys.exit("the groups do not hold every output statement of the routing part once")
    assigned = {}
    for i in range(cut, tail):
        match = ASSIGNED.match(lines[i])
        if match:
            assigned[match.group(1)] = i
    for name, body in groups.items():
        text = "\n".join(lines[i] for i in body)
        for variable, line in assigned.items():
            if re.search(rf"\b{variable}\b", text) and line not in body:
                sys.exit(f"group {name} reads {variable} without its assignment")


def live(text, head_lines):
    """The lines of a group that can run: a block under a flag the deck sets false never does."""
    false = {m.group(1) for m in (re.match(r"^(\w+) = false\b", line.rstrip("\r")) for line in head_lines) if m}
    kept, skip = [], False
    for line in text:
        flag = re.match(r"^if (\w+)\s*$", line.rstrip("\r"))
        if flag and flag.group(1) in false:
            skip = True
        elif skip and line.rstrip("\r") == "end":
            skip = False
        elif not skip:
            kept.append(line)
    return kept


def main():
    deck, part, out = sys.argv[1:4]
    lines = open(deck, newline="").read().split("\n")
    body = [i for i, line in enumerate(lines) if line.rstrip("\r") == 'info("DRC section")']
    split = [i for i, line in enumerate(lines) if SPLIT.match(line.rstrip("\r"))]
    if len(body) != 1 or len(split) != 1:
        sys.exit(f"{deck}: section markers not found once each")
    head, cut = body[0] + 1, split[0]
    tail = next(i for i in range(len(lines) - 1, -1, -1) if "</text>" in lines[i])

    settings = {"deep": None, "tiles": None}
    layers = {}
    for i in range(head):
        text = lines[i].rstrip("\r")
        if text == "deep":
            settings["deep"] = i
        elif text.startswith("tiles("):
            settings["tiles"] = i
        match = INPUT.match(text)
        if match:
            layers[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if None in settings.values() or not layers:
        sys.exit(f"{deck}: run settings or layer inputs not found")

    if part == "cells":
        keep = list(range(cut)) + list(range(tail, len(lines)))
        with open(out, "w", newline="") as handle:
            handle.write("\n".join(lines[i] for i in keep))
        return
    if part != "groups":
        sys.exit(f"unknown part {part}")

    # Every group runs flat. Flat results hold each violation once, where tiles cut or repeat the
    # ones on a tile boundary.
    head_lines = list(lines[:head])
    head_lines[settings["deep"]] = replace(lines[settings["deep"]], "# deep")
    head_lines[settings["tiles"]] = replace(lines[settings["tiles"]], "flat")

    groups = group_lines(lines, cut, tail)
    check(lines, cut, tail, groups)
    folder = Path(out)
    folder.mkdir(parents=True, exist_ok=True)
    listing = []
    for name, _ in GROUPS:
        text = [lines[i] for i in groups[name]]
        with open(folder / f"{name}.lydrc", "w", newline="") as handle:
            handle.write("\n".join(head_lines + text + lines[tail:]))
        used = sorted({layers[v] for v in layers if re.search(rf"\b{v}\b", "\n".join(live(text, head_lines)))})
        listing.append(f"{name} " + ",".join(f"{layer}/{datatype}" for layer, datatype in used))
    (folder / "groups.txt").write_text("\n".join(listing) + "\n")


if __name__ == "__main__":
    main()
