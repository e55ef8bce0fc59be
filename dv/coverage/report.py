#!/usr/bin/env python3
"""Line and branch coverage of the RTL from merged coverage data; fails below the required share."""
import argparse
import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    # Keys are made of \001-separated name and \002-separated value pairs
    result = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            result[name] = value
    return result


# Blocks: title, file-name prefix of its RTL, and the test-list kinds that run it (a unit line
# runs it when its target starts with the prefix's stem). The rasterizer holds every other file.
BLOCKS = (
    ("rasterizer", "", ("top", "macro", "sys")),
    ("binner", "car_bin_", ("bin", "sys")),
    ("texture", "car_tex_", ("tex", "texsys")),
)


def expected_blocks(path):
    if path is None:
        return {"rasterizer", "binner"}
    expected = set()
    with open(path) as handle:
        for line in handle:
            field = line.split()
            if not field or field[0].startswith("#") or len(field) < 3:
                continue
            for title, prefix, kinds in BLOCKS:
                stem = prefix[len("car_"):]
                if field[1] in kinds or (field[1] == "unit" and stem and field[2].startswith(stem)):
                    expected.add(title)
    return expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+")
    parser.add_argument("--require", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--exclusions", default=None)
    parser.add_argument("--missed", default=None, help="file that lists every point not hit")
    parser.add_argument("--list", default=None, help="test list, which tells the blocks expected")
    args = parser.parse_args()

    # Excluded lines: "file:line reason" or "file:first-last reason", every one with its reason
    excluded = set()
    if args.exclusions:
        with open(args.exclusions) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                place, _, reason = line.partition(" ")
                if not reason.strip():
                    print(f"coverage: exclusion without a reason: {place}")
                    return 1
                name, _, numbers = place.rpartition(":")
                first, _, last = numbers.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    excluded.add((name, number))

    # A point counts once, however many instances hold it
    hits = collections.defaultdict(int)
    kinds = {}
    for path in args.data:
        with open(path, errors="replace") as handle:
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                info = fields(match.group(1))
                source = info.get("f", "")
                if args.rtl not in source:
                    continue
                page = info.get("page", "")
                if page.startswith("v_user"):
                    kind = "cover"
                else:
                    kind = "branch" if "branch" in page else ("line" if "line" in page else page)
                if kind not in ("line", "branch", "cover"):
                    continue
                point = (source[source.index(args.rtl):], int(info.get("l", 0)), info.get("n", ""),
                         info.get("o", ""), kind)
                hits[point] += int(match.group(2))
                kinds[point] = kind

    if not hits:
        print("coverage: no RTL points found in the data")
        return 1

    # Each block's own files are judged apart. The rasterizer's include the modules that the
    # blocks share.
    def block(name):
        base = name.split("/")[-1]
        for title, prefix, _ in BLOCKS:
            if prefix and base.startswith(prefix):
                return title
        return "rasterizer"

    # A block that the list does not run for its own sake (the rasterizer under the texture
    # system test) is printed but not judged
    expected = expected_blocks(args.list)

    def judged(title):
        return args.list is None or title in expected

    per_file = collections.defaultdict(lambda: [0, 0])
    totals = collections.defaultdict(lambda: [0, 0])
    block_totals = collections.defaultdict(lambda: [0, 0])
    missed = []
    for point, count in sorted(hits.items()):
        if (point[0], point[1]) in excluded:
            continue
        title = block(point[0])
        per_file[point[0]][1] += 1
        block_totals[(title, point[4])][1] += 1
        if judged(title):
            totals[point[4]][1] += 1
        if count > 0:
            per_file[point[0]][0] += 1
            block_totals[(title, point[4])][0] += 1
            if judged(title):
                totals[point[4]][0] += 1
        else:
            missed.append(point)

    for name, (covered, total) in sorted(per_file.items()):
        print(f"{name:40s} {covered:6d} / {total:6d}  {100.0 * covered / total:6.2f}%")
    status = 0
    for kind in ("line", "branch"):
        covered, total = totals[kind]
        share = 100.0 * covered / total if total else 0.0
        print(f"COVERAGE {kind} covered={covered} total={total} pct={share:.2f}")
        if total == 0 or share < args.require:
            status = 1
    for title, _, _ in BLOCKS:
        present = any(key[0] == title for key in block_totals)
        if not present:
            if title in expected:
                print(f"coverage: block {title} has no data, though the test list runs it")
                status = 1
            continue
        note = "" if judged(title) else " (not judged: the list does not run this block)"
        for kind in ("line", "branch"):
            covered, total = block_totals[(title, kind)]
            share = 100.0 * covered / total if total else 0.0
            print(f"COVERAGE {title} {kind} covered={covered} total={total} pct={share:.2f}{note}")
            if judged(title) and (total == 0 or share < args.require):
                status = 1
        covered, total = block_totals[(title, "cover")]
        print(f"COVERAGE {title} cover covered={covered} total={total}{note}")

    # Cover points of the test plans: every one must be hit
    covered, total = totals["cover"]
    print(f"COVERAGE cover covered={covered} total={total}")
    if total == 0 or covered < total:
        status = 1
        for point in missed:
            if point[4] == "cover" and judged(block(point[0])):
                print(f"COVERAGE missed cover point {point[0]}:{point[1]} {point[2]}")
    if args.missed:
        with open(args.missed, "w") as handle:
            for point in missed:
                handle.write(f"{point[0]}:{point[1]} {point[4]} {point[2]} {point[3]}\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
