#!/usr/bin/env python3
"""Writes one part of the platform's DRC deck, with its run settings, for syn/drc.sh."""
import re
import sys

# The routing part starts at the M2 section, the lowest routing layer; everything above it is drawn
# only inside the library cells and via definitions.
SPLIT = re.compile(r"^###\s+M2\s*$")


def replace(line, text):
    """The text in place of the line, with the line's own ending kept."""
    return text + ("\r" if line.endswith("\r") else "")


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
    for i in range(head):
        text = lines[i].rstrip("\r")
        if text == "deep":
            settings["deep"] = i
        elif text.startswith("tiles("):
            settings["tiles"] = i
    if None in settings.values():
        sys.exit(f"{deck}: run settings not found")

    out_lines = list(lines)
    if part == "routing":
        # The routing rules look no further than 1 um, the deck's own tile border, so this part runs
        # flat in tiles, where the hierarchical mode takes hours on a large unit.
        out_lines[settings["deep"]] = replace(lines[settings["deep"]], "# deep")
        out_lines[settings["tiles"]] = replace(lines[settings["tiles"]], "tiles(25.um)")
        # The construction layers just below the section marker are device layers, so they stay out
        keep = list(range(head)) + list(range(cut, len(lines)))
    elif part == "cells":
        keep = list(range(cut)) + list(range(tail, len(lines)))
    else:
        sys.exit(f"unknown part {part}")
    with open(out, "w", newline="") as handle:
        handle.write("\n".join(out_lines[i] for i in keep))


if __name__ == "__main__":
    main()
