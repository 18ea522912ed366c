#!/usr/bin/env python3
# ============================================================================
# cov_report.py : line and branch coverage per unit
# ============================================================================
"""Usage: cov_report.py MERGED_DAT EXCLUSIONS TARGET_PERCENT

Reads a verilator_coverage data file, drops points outside rtl/ and the
excluded lines, and prints line, branch and user cover figures per unit.
Exits non-zero when any unit or the total is below the target, when an
exclusion has no reason or matches nothing, or when the file is empty."""

import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = defaultdict(int)
    with open(path, encoding="latin-1") as data:
        for line in data:
            match = POINT.match(line.rstrip("\n"))
            if not match:
                if line.startswith("C "):
                    sys.exit(f"coverage: unparsed line in {path}: {line[:80]}")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            name = os.path.relpath(os.path.abspath(fields.get("f", "")))
            key = (name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                   fields.get("o", ""), fields.get("page", ""))
            points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"coverage: exclusion without a reason, {path} line {number}")
            where = parts[0]
            if ":" in where:
                name, lines = where.split(":", 1)
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            else:
                name, span = where, None
            rules.append([name, span, parts[1], 0])
    return rules


def excluded(rules, name, line):
    for rule in rules:
        if rule[0] == name and (rule[1] is None or rule[1][0] <= line <= rule[1][1]):
            rule[3] += 1
            return True
    return False


def main():
    merged, exclusion_file, target = sys.argv[1], sys.argv[2], float(sys.argv[3])
    points = read_points(merged)
    rules = read_exclusions(exclusion_file)
    if not points:
        sys.exit("coverage: no coverage points read")

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "user": [0, 0]})
    missed = defaultdict(list)
    for (name, line, _, kind, comment, page), count in sorted(points.items()):
        if not name.startswith("rtl/") or kind not in ("line", "branch") and \
                not page.startswith("v_user"):
            continue
        if excluded(rules, name, line):
            continue
        parts = name.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        kind = "user" if page.startswith("v_user") else kind
        units[unit][kind][1] += 1
        if count > 0:
            units[unit][kind][0] += 1
        elif kind != "user":
            missed[unit].append(f"{name}:{line} {kind} {comment}")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    failed = False
    total = {"line": [0, 0], "branch": [0, 0], "user": [0, 0]}
    print(f"{'unit':<8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'user':>11}")
    for unit in sorted(units):
        row = units[unit]
        for kind in total:
            total[kind][0] += row[kind][0]
            total[kind][1] += row[kind][1]
        low = percent(row["line"]) < target or percent(row["branch"]) < target
        failed |= low
        print(f"{unit:<8} {row['line'][0]:>7}/{row['line'][1]:<7} {percent(row['line']):6.1f} "
              f"{row['branch'][0]:>7}/{row['branch'][1]:<7} {percent(row['branch']):6.1f} "
              f"{row['user'][0]:>5}/{row['user'][1]:<5}{'  below target' if low else ''}")
    low = percent(total["line"]) < target or percent(total["branch"]) < target
    failed |= low
    print(f"{'total':<8} {total['line'][0]:>7}/{total['line'][1]:<7} {percent(total['line']):6.1f} "
          f"{total['branch'][0]:>7}/{total['branch'][1]:<7} {percent(total['branch']):6.1f} "
          f"{total['user'][0]:>5}/{total['user'][1]:<5}{'  below target' if low else ''}")

    for rule in rules:
        if rule[3] == 0:
            print(f"coverage: exclusion matches no point: {rule[0]}")
            failed = True

    missed_path = os.path.join(os.path.dirname(merged), "missed.txt")
    with open(missed_path, "w", encoding="utf-8") as out:
        for unit in sorted(missed):
            out.write("\n".join(missed[unit]) + "\n")
    print(f"coverage: missed points listed in {missed_path}")
    print(f"coverage: {'FAIL' if failed else 'PASS'} against {target:.0f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
