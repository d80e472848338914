#!/usr/bin/env python3
"""Per-unit line, branch and cover-point figures from a merged coverage.dat."""

import collections
import os
import re
import sys

TARGET = 90.0
UNITS = ("kac_reg", "kac_keyq", "kac_hash", "kac_bloom", "kac_root",
         "kac_walk", "kac_match", "kac_rob")
GROUPS = (("fe", "front end"), ("walk", "walk"), ("err", "errors"),
          ("host", "host"), ("flow", "flow control"))
PLAN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                    "doc", "verification_plan.rst")
COVER_PATHS = ("rtl/", "dv/tb/")


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    owners = [unit for unit in UNITS if name.startswith(unit)]
    if name.startswith("kac_crc"):
        return "kac_hash"
    return max(owners, key=len) if owners else name


def group_of(name):
    for prefix, _ in GROUPS:
        if name.startswith(prefix + "_"):
            return prefix
    return None


def read_plan():
    """Planned cover names, and the names listed as not hit with their reasons."""
    with open(PLAN, encoding="utf-8") as plan:
        text = plan.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text,
                        re.M | re.S)
    if not section:
        sys.exit(f"FAIL coverage: no Cover points section in {PLAN}")
    planned, excluded = [], {}
    for table in re.split(r"^\.\. list-table::", section.group(1), flags=re.M)[1:]:
        title = table.splitlines()[0].strip()
        for row in re.split(r"^   \* - ", table, flags=re.M)[1:]:
            cells = [cell.strip() for cell in re.split(r"^     - ", row, flags=re.M)]
            match = re.fullmatch(r"``(\w+)``", cells[0])
            if not match or not group_of(match.group(1)):
                continue
            if title.lower().startswith("not hit"):
                excluded[match.group(1)] = " ".join(cells[-1].split())
            else:
                planned.append(match.group(1))
    return planned, excluded


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: report.py <merged coverage.dat>")

    # Collect points, a point being covered when any instance of it is hit
    points = collections.defaultdict(int)
    covers = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(sys.argv[1], encoding="latin-1") as dat:
        for line in dat:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1)
                          for item in match.group(1).split("\x01")[1:])
            path = fields.get("f", "")
            kind = fields.get("page", "").split("/")[0].replace("v_", "")
            count = int(match.group(2))
            if kind == "user":
                if not any(root in path for root in COVER_PATHS):
                    continue
                name = fields.get("h", "").split(".")[-1]
                start = min(path.find(root) for root in COVER_PATHS if root in path)
                hits, _ = covers.get(name, (0, ""))
                covers[name] = (max(hits, count), f"{path[start:]}:{fields.get('l')}")
                continue
            if "rtl/" not in path:
                continue
            key = (unit_of(path), kind, path, fields.get("l"),
                   fields.get("n"), fields.get("o", ""))
            points[key] = max(points[key], count)
    if not points:
        print("FAIL coverage: no RTL coverage points found")
        sys.exit(1)

    # Line and branch figures per unit
    totals = collections.defaultdict(lambda: [0, 0])
    for (unit, kind, _, _, _, _), count in points.items():
        totals[(unit, kind)][0] += 1
        totals[(unit, kind)][1] += count > 0
    failed = False
    print(f"{'unit':12} {'lines':>16} {'branches':>16}")
    for unit in sorted({unit for unit, _ in totals}):
        row = [f"{unit:12}"]
        for kind in ("line", "branch"):
            total, hit = totals.get((unit, kind), (0, 0))
            percent = 100.0 * hit / total if total else 100.0
            row.append(f"{f'{hit}/{total} {percent:5.1f}%':>16}")
            if percent < TARGET:
                failed = True
        print(" ".join(row))

    # Cover points of the plan, per group
    planned, excluded = read_plan()
    problems = []
    print()
    print(f"{'group':14} {'planned':>8} {'hit':>5} {'not hit, listed':>16} {'missed':>7}")
    for prefix, label in GROUPS:
        names = [name for name in planned if group_of(name) == prefix]
        hit = [name for name in names if covers.get(name, (0, ""))[0] > 0]
        listed = [name for name in names if name not in hit and name in excluded]
        missed = len(names) - len(hit) - len(listed)
        print(f"{label:14} {len(names):8} {len(hit):5} {len(listed):16} {missed:7}")
    for name in planned:
        hits, place = covers.get(name, (None, ""))
        if hits is None:
            problems.append(f"cover point not compiled: {name}")
        elif hits == 0 and name in excluded:
            print(f"listed exclusion: {name} ({place}), {excluded[name]}")
        elif hits == 0:
            problems.append(f"cover point never hit: {name} ({place})")
    for name in excluded:
        if name not in planned:
            problems.append(f"listed as not hit but not in the plan: {name}")
        elif covers.get(name, (0, ""))[0] > 0:
            print(f"note: {name} is listed as not hit, but was hit")
    for name, (hits, place) in sorted(covers.items()):
        if group_of(name) and name not in planned:
            problems.append(f"cover point not in the plan: {name} ({place})")
        elif not group_of(name) and hits == 0:
            problems.append(f"cover point never hit: {name} ({place})")
    others = sorted(name for name in covers if not group_of(name))
    print(f"other cover points hit: {sum(covers[name][0] > 0 for name in others)}/{len(others)}")

    for problem in problems:
        print(problem)
    if failed or problems:
        print(f"FAIL coverage: below {TARGET:.0f}% or cover points missed")
        sys.exit(1)
    print(f"PASS coverage: every unit at or above {TARGET:.0f}%, every planned cover point hit "
          "or listed")


if __name__ == "__main__":
    main()
