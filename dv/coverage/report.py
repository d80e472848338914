#!/usr/bin/env python3
"""Per-unit line, branch and cover-point figures from a merged coverage.dat."""

import collections
import os
import re
import sys

TARGET = 90.0
UNITS = ("kac_reg", "kac_keyq", "kac_hash", "kac_bloom", "kac_root",
         "kac_walk", "kac_match", "kac_rob")


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    owners = [unit for unit in UNITS if name.startswith(unit)]
    if name.startswith("kac_crc"):
        return "kac_hash"
    return max(owners, key=len) if owners else name


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: report.py <merged coverage.dat>")

    # Collect points, a point being covered when any instance of it is hit
    points = collections.defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(sys.argv[1], encoding="latin-1") as dat:
        for line in dat:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1)
                          for item in match.group(1).split("\x01")[1:])
            path = fields.get("f", "")
            if "rtl/" not in path:
                continue
            kind = fields.get("page", "").split("/")[0].replace("v_", "")
            name = fields.get("o", "")
            if kind == "user":
                name = fields.get("h", "").split(".")[-1]
            key = (unit_of(path), kind, path, fields.get("l"),
                   fields.get("n"), name)
            points[key] = max(points[key], int(match.group(2)))

    # Sum per unit and kind
    totals = collections.defaultdict(lambda: [0, 0])
    missed_covers = []
    for (unit, kind, path, line, _, name), count in sorted(points.items()):
        totals[(unit, kind)][0] += 1
        totals[(unit, kind)][1] += count > 0
        if kind == "user" and count == 0:
            missed_covers.append(f"{unit}: {name} ({path}:{line})")

    # Report against the target
    failed = False
    print(f"{'unit':12} {'lines':>16} {'branches':>16} {'cover points':>14}")
    for unit in sorted({unit for unit, _ in totals}):
        row = [f"{unit:12}"]
        for kind in ("line", "branch", "user"):
            total, hit = totals.get((unit, kind), (0, 0))
            percent = 100.0 * hit / total if total else 100.0
            width = 14 if kind == "user" else 16
            row.append(f"{f'{hit}/{total} {percent:5.1f}%':>{width}}")
            if kind != "user" and percent < TARGET:
                failed = True
        print(" ".join(row))
    for cover in missed_covers:
        print(f"cover point never hit: {cover}")
    if not points:
        print("FAIL coverage: no RTL coverage points found")
        sys.exit(1)
    if failed or missed_covers:
        print(f"FAIL coverage: below {TARGET:.0f}% or cover points missed")
        sys.exit(1)
    print(f"PASS coverage: every unit at or above {TARGET:.0f}%")


if __name__ == "__main__":
    main()
