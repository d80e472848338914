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
DOC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc")
PLAN = os.path.join(DOC, "verification_plan.rst")
COVER_PATHS = ("rtl/", "dv/tb/", "dv/coverage/")

# LPM engine runs, told apart by the top module of their hierarchy
LPM_TOP = re.compile(r"(tb_)?kac_lpm_")
LPM_UNITS = ("kac_lpm_reg", "kac_lpm_ctx", "kac_lpm_walk", "kac_lpm_node")
LPM_GROUPS = (("lpm_flow", "flow control"), ("lpm_update", "update"), ("lpm_walk", "walk"),
              ("lpm_err", "errors"), ("lpm_host", "host"))
LPM_PLAN = os.path.join(DOC, "lpm_verification_plan.rst")

# Flow table runs, the update engine's testbench among them. kac_flow_top has no line or
# branch points, because it holds only instances and continuous assignments.
FLOW_TOP = re.compile(r"(tb_)?kac_flow_")
FLOW_UNITS = ("kac_flow_front", "kac_flow_mem", "kac_flow_match", "kac_flow_upd", "kac_flow_age",
              "kac_flow_reg")
FLOW_PLAN = os.path.join(DOC, "flow_verification_plan.rst")

# Exclusions, each of which must name an identifier of the lines that it excludes
ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
EXCLUSIONS = "dv/coverage/exclusions.vlt"
EXCLUDE_LINE = re.compile(r'coverage_off -file "([^"]+)" -lines (\d+)(?:-(\d+))? *// *(.*)')
NAME = re.compile(r"\b(?:[a-z][a-z0-9]*_[a-z0-9_]+|[A-Z][a-z0-9]+(?:[A-Z][a-z0-9]*)+)\b")


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    owners = [unit for unit in UNITS if name.startswith(unit)]
    if name.startswith("kac_crc"):
        return "kac_hash"
    return max(owners, key=len) if owners else name


def lpm_unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    return "kac_lpm_reg" if name == "kac_axil_slave" else name


def flow_unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    return "kac_flow_reg" if name == "kac_axil_slave" else name


def group_of(name, groups=GROUPS):
    for prefix, _ in groups:
        if name.startswith(prefix + "_"):
            return prefix
    return None


def plan_tables(path):
    """Title and rows of each table in the Cover points section of a plan."""
    with open(path, encoding="utf-8") as plan:
        text = plan.read()
    section = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text,
                        re.M | re.S)
    if not section:
        sys.exit(f"FAIL coverage: no Cover points section in {path}")
    for table in re.split(r"^\.\. list-table::", section.group(1), flags=re.M)[1:]:
        title = table.splitlines()[0].strip()
        rows = [[cell.split("\n\n")[0].strip() for cell in re.split(r"^     - ", row, flags=re.M)]
                for row in re.split(r"^   \* - ", table, flags=re.M)[1:]]
        yield title, rows


def read_plan():
    """Planned cover names, and the names listed as not hit with their reasons."""
    planned, excluded = [], {}
    for title, rows in plan_tables(PLAN):
        for cells in rows:
            match = re.fullmatch(r"``(\w+)``", cells[0])
            if not match or not group_of(match.group(1)):
                continue
            if title.lower().startswith("not hit"):
                excluded[match.group(1)] = " ".join(cells[-1].split())
            else:
                planned.append(match.group(1))
    return planned, excluded


def expand(cell):
    """Literals of a plan cell, a range such as {0..7} giving one per value."""
    match = re.fullmatch(r"``([\w.\[\]]*?)(?:\{(\d+)\.\.(\d+)\}([\w.\[\]]*))?``", cell)
    if not match:
        return None
    head, first, last, tail = match.groups()
    if first is None:
        return [head]
    return [f"{head}{value}{tail}" for value in range(int(first), int(last) + 1)]


def read_lpm_plan():
    """LPM points with the unit and cover that count each, and those listed as not hit."""
    planned, excluded = {}, {}
    for title, rows in plan_tables(LPM_PLAN):
        for cells in rows:
            names = expand(cells[0])
            if not names or not group_of(names[0], LPM_GROUPS) or len(cells) < 4:
                continue
            units, covers = expand(cells[2]), expand(cells[3])
            if not units or not covers or len(covers) not in (1, len(names)):
                sys.exit(f"FAIL coverage: bad unit or cover for {cells[0]} in {LPM_PLAN}")
            covers = covers * len(names) if len(covers) == 1 else covers
            for name, cover in zip(names, covers):
                if title.lower().startswith("not hit"):
                    excluded[name] = " ".join(cells[-1].split())
                planned[name] = (units[0], cover)
    return planned, excluded


def lpm_cover_of(hier):
    """Cover name in its unit, with the generate scope that indexes it."""
    parts = hier.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".").split(".")
    if len(parts) > 1 and parts[-2].endswith("]"):
        return ".".join(parts[-2:])
    return parts[-1]


def unit_table(points, unit_of_path):
    """Print lines and branches per unit and return whether one is below target."""
    totals = collections.defaultdict(lambda: [0, 0])
    for (path, kind, _, _, _), count in points.items():
        totals[(unit_of_path(path), kind)][0] += 1
        totals[(unit_of_path(path), kind)][1] += count > 0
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
    return failed


def lpm_report(points, covers):
    """Print the LPM figures and return whether one is below target, and the problems."""
    print()
    print("LPM engine")
    failed = unit_table(points, lpm_unit_of)
    units = {lpm_unit_of(path) for path, _, _, _, _ in points}
    problems = [f"no coverage of LPM unit {unit}" for unit in LPM_UNITS if unit not in units]

    # Cover points of the plan, per group
    planned, excluded = read_lpm_plan()
    print()
    print(f"{'group':14} {'planned':>8} {'hit':>5} {'not hit, listed':>16} {'missed':>7}")
    for prefix, label in LPM_GROUPS:
        names = [name for name in planned if group_of(name, LPM_GROUPS) == prefix]
        hit = [name for name in names if covers.get(planned[name], (0, ""))[0] > 0]
        listed = [name for name in names if name not in hit and name in excluded]
        missed = len(names) - len(hit) - len(listed)
        print(f"{label:14} {len(names):8} {len(hit):5} {len(listed):16} {missed:7}")
    for name, (unit, cover) in planned.items():
        hits, place = covers.get((unit, cover), (None, ""))
        if hits is None:
            problems.append(f"cover point not compiled: {name} ({unit} {cover})")
        elif hits == 0 and name in excluded:
            print(f"listed exclusion: {name} ({place}), {excluded[name]}")
        elif hits == 0:
            problems.append(f"cover point never hit: {name} ({place})")
        elif name in excluded:
            print(f"note: {name} is listed as not hit, but was hit")

    # Every other cover of the engine must be hit
    counted = set(planned.values())
    for (unit, cover), (hits, place) in sorted(covers.items()):
        if (unit, cover) in counted:
            continue
        if group_of(cover.split(".")[-1], LPM_GROUPS):
            problems.append(f"cover point not in the plan: {unit} {cover} ({place})")
        elif hits == 0:
            problems.append(f"cover point never hit: {unit} {cover} ({place})")
    others = [key for key in covers if key not in counted]
    print(f"other cover points hit: {sum(covers[key][0] > 0 for key in others)}/{len(others)}")
    return failed, problems


def read_flow_plan():
    """Flow points as (unit, cover), and those listed as not hit with their reasons."""
    planned, excluded, problems = [], {}, []
    for title, rows in plan_tables(FLOW_PLAN):
        for cells in rows:
            if cells[0] == "Unit":
                continue
            units = expand(cells[0]) if len(cells) >= 3 else None
            covers = expand(cells[1]) if len(cells) >= 3 else None
            if not units or len(units) != 1 or not covers:
                problems.append(f"unparsed row in {FLOW_PLAN}: {' | '.join(cells)}")
                continue
            reason = " ".join(cells[-1].split()) if len(cells) >= 4 else ""
            if title.lower().startswith("not hit") and not reason:
                problems.append(f"no reason for a point not hit in {FLOW_PLAN}: "
                                f"{' | '.join(cells)}")
                continue
            for cover in covers:
                planned.append((units[0], cover))
                if title.lower().startswith("not hit"):
                    excluded[(units[0], cover)] = reason
    if not planned:
        problems.append(f"no flow table cover points in {FLOW_PLAN}")
    return planned, excluded, problems


def flow_report(points, covers):
    """Print the flow table figures and return whether one is below target, and the problems."""
    print()
    print("Flow table")
    failed = unit_table(points, flow_unit_of)
    units = {flow_unit_of(path) for path, _, _, _, _ in points}
    problems = [f"no coverage of flow unit {unit}" for unit in FLOW_UNITS if unit not in units]

    # Cover points of the plan, per unit
    planned, excluded, plan_problems = read_flow_plan()
    problems += plan_problems
    print()
    print(f"{'unit':16} {'planned':>8} {'hit':>5} {'not hit, listed':>16} {'missed':>7}")
    for unit in sorted({unit for unit, _ in planned}):
        keys = [key for key in planned if key[0] == unit]
        hit = [key for key in keys if covers.get(key, (0, ""))[0] > 0]
        listed = [key for key in keys if key not in hit and key in excluded]
        print(f"{unit:16} {len(keys):8} {len(hit):5} {len(listed):16} "
              f"{len(keys) - len(hit) - len(listed):7}")
    for key in planned:
        hits, place = covers.get(key, (None, ""))
        if hits is None:
            problems.append(f"cover point not compiled: {key[0]} {key[1]}")
        elif hits == 0 and key in excluded:
            print(f"listed exclusion: {key[0]} {key[1]} ({place}), {excluded[key]}")
        elif hits == 0:
            problems.append(f"cover point never hit: {key[0]} {key[1]} ({place})")
        elif key in excluded:
            print(f"note: {key[0]} {key[1]} is listed as not hit, but was hit")

    # Every cover of the flow table is in the plan
    for key, (_, place) in sorted(covers.items()):
        if key not in planned:
            problems.append(f"cover point not in the plan: {key[0]} {key[1]} ({place})")
    return failed, problems


def check_exclusions():
    """Problems with the exclusions: no reason, or lines that no longer hold what it names."""
    problems = []
    with open(os.path.join(ROOT, EXCLUSIONS), encoding="utf-8") as vlt:
        for number, line in enumerate(vlt, 1):
            if not line.startswith("coverage_off"):
                continue
            match = EXCLUDE_LINE.match(line.strip())
            if not match or not match.group(4):
                problems.append(f"exclusion without a reason at {EXCLUSIONS}:{number}")
                continue
            path, first, last, reason = match.groups()
            first, last = int(first), int(last or first)
            try:
                with open(os.path.join(ROOT, path), encoding="utf-8") as source:
                    text = "".join(source.readlines()[first - 1:last])
            except OSError:
                problems.append(f"exclusion of a missing file at {EXCLUSIONS}:{number}: {path}")
                continue
            names = NAME.findall(reason)
            if not names or not any(re.search(rf"\b{name}\b", text) for name in names):
                problems.append(f"exclusion at {EXCLUSIONS}:{number} names nothing in "
                                f"{path} lines {first} to {last}: {reason}")
    return problems


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: report.py <merged coverage.dat>")

    # Collect points, a point being covered when any instance of it is hit
    points = collections.defaultdict(int)
    covers = {}
    lpm_points = collections.defaultdict(int)
    lpm_covers = {}
    flow_points = collections.defaultdict(int)
    flow_covers = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(sys.argv[1], encoding="latin-1") as dat:
        for line in dat:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                if line.startswith("#") or not line.strip():
                    continue
                print(f"FAIL coverage: unparsed line in {sys.argv[1]}: {line.strip()[:80]}")
                sys.exit(1)
            items = [item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]]
            if any(len(item) != 2 for item in items):
                print(f"FAIL coverage: unparsed point in {sys.argv[1]}: {line.strip()[:80]}")
                sys.exit(1)
            fields = dict(items)
            path = fields.get("f", "")
            kind = fields.get("page", "").split("/")[0].replace("v_", "")
            count = int(match.group(2))
            hier = fields.get("h", "")
            lpm = bool(LPM_TOP.match(hier))
            flow = bool(FLOW_TOP.match(hier))
            if kind == "user":
                if not any(root in path for root in COVER_PATHS):
                    continue
                start = min(path.find(root) for root in COVER_PATHS if root in path)
                place = f"{path[start:]}:{fields.get('l')}"
                if lpm or flow:
                    target = lpm_covers if lpm else flow_covers
                    key = (os.path.splitext(os.path.basename(path))[0], lpm_cover_of(hier))
                    hits, _ = target.get(key, (0, ""))
                    target[key] = (max(hits, count), place)
                    continue
                name = hier.split(".")[-1]
                hits, _ = covers.get(name, (0, ""))
                covers[name] = (max(hits, count), place)
                continue
            if "rtl/" not in path:
                continue
            key = (path, kind, fields.get("l"), fields.get("n"), fields.get("o", ""))
            target = lpm_points if lpm else flow_points if flow else points
            target[key] = max(target[key], count)
    for found, block in ((points, "classifier"), (lpm_points, "LPM engine"),
                         (flow_points, "flow table")):
        if not found:
            print(f"FAIL coverage: no RTL coverage points found for the {block}")
            sys.exit(1)

    # Line and branch figures per unit
    failed = unit_table(points, unit_of)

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

    # LPM engine
    lpm_failed, lpm_problems = lpm_report(lpm_points, lpm_covers)
    failed = failed or lpm_failed
    problems += lpm_problems

    # Flow table
    flow_failed, flow_problems = flow_report(flow_points, flow_covers)
    failed = failed or flow_failed
    problems += flow_problems
    problems += check_exclusions()

    for problem in problems:
        print(problem)
    if failed or problems:
        print(f"FAIL coverage: below {TARGET:.0f}% or cover points missed")
        sys.exit(1)
    print(f"PASS coverage: every unit at or above {TARGET:.0f}%, every planned cover point hit "
          "or listed")


if __name__ == "__main__":
    main()
