#!/usr/bin/env python3
"""Violations per rule of KLayout report databases, and their total."""
import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter

NUMBER = re.compile(r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?")


def extent(item, path):
    """The lowest and highest y of an item's shapes."""
    ys = []
    for value in item.iter("value"):
        text = value.text or ""
        numbers = [float(n) for n in NUMBER.findall(text.split(":", 1)[-1])]
        if not numbers or len(numbers) % 2:
            raise ValueError(f"{path}: a value without coordinates: {text}")
        ys += numbers[1::2]
    if not ys:
        raise ValueError(f"{path}: an item without a value")
    return min(ys), max(ys)


def count(argument, rules):
    # A report of one band comes as report@low,high,margin in um, "-" for an open end. Only the items
    # whose centre lies at low <= y < high count, so an item that two bands report counts once.
    path, _, band = argument.partition("@")
    root = ElementTree.parse(path).getroot()
    items = root.find("items")
    if items is None:
        raise ValueError(f"{path}: no items section")
    low = high = margin = None
    if band:
        low, high, margin = (float(v) if v != "-" else None for v in band.split(","))
    for item in items.findall("item"):
        category = item.findtext("category")
        if category is None:
            raise ValueError(f"{path}: an item without a category")
        if band:
            bottom, top = extent(item, path)
            centre = (bottom + top) / 2
            if (low is not None and centre < low) or (high is not None and centre >= high):
                continue
            # The band's run saw everything within its halo; an item reaching past it may differ
            if (low is not None and bottom < low - margin) or (high is not None and top > high + margin):
                raise ValueError(f"{path}: an item of {category} reaches {margin} um past its band")
        rules[category.strip("'").split(" : ")[0]] += 1


def main():
    rules = Counter()
    try:
        for argument in sys.argv[1:]:
            count(argument, rules)
    except (OSError, ValueError, ElementTree.ParseError) as error:
        print(error, file=sys.stderr)
        return 1
    for rule, number in sorted(rules.items()):
        print(f"rule {rule} {number}")
    print(f"violations {sum(rules.values())}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
