#!/usr/bin/env python3
"""Violations per rule of a KLayout report database, and their total."""
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter


def main():
    root = ElementTree.parse(sys.argv[1]).getroot()
    items = root.find("items")
    if items is None:
        print(f"{sys.argv[1]}: no items section", file=sys.stderr)
        return 1
    rules = Counter()
    for item in items.findall("item"):
        category = item.findtext("category")
        if category is None:
            print(f"{sys.argv[1]}: an item without a category", file=sys.stderr)
            return 1
        rules[category.strip("'").split(" : ")[0]] += 1
    for rule, count in sorted(rules.items()):
        print(f"rule {rule} {count}")
    print(f"violations {sum(rules.values())}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
