#!/usr/bin/env python3
# ============================================================================
# cov_report.py : line and branch coverage per unit
# ============================================================================
"""Usage: cov_report.py MERGED_DAT EXCLUSIONS KNOWN_ISSUES TARGET_PERCENT

Reads a verilator_coverage data file, drops points outside rtl/ and the
excluded lines, and prints line, branch and user cover figures per unit.
A unit below the target fails unless the known-issues list names
coverage-<unit> (coverage-total for the total), which makes it XFAIL. A
listed unit that meets the target is XPASS. Exits non-zero on a FAIL, when
an exclusion has no reason or matches nothing, or when the file is empty."""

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
            # A module's parameter sets (ids_fifo__W12, ids_axi__Sz1) share
            # its source lines, so a point is hit when any of them hits it.
            page = fields.get("page", "").split("__", 1)[0]
            key = (name, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                   fields.get("o", ""), page)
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


def read_known(path):
    known = set()
    with open(path, encoding="utf-8") as text:
        for line in text:
            words = line.split()
            if words and not words[0].startswith("#"):
                known.add(words[0])
    return known


def excluded(rules, name, line):
    for rule in rules:
        if rule[0] == name and (rule[1] is None or rule[1][0] <= line <= rule[1][1]):
            rule[3] += 1
            return True
    return False


def main():
    merged, exclusion_file, known_file = sys.argv[1], sys.argv[2], sys.argv[3]
    target = float(sys.argv[4])
    points = read_points(merged)
    rules = read_exclusions(exclusion_file)
    known = read_known(known_file)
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

    def verdict(name, row):
        low = percent(row["line"]) < target or percent(row["branch"]) < target
        listed = f"coverage-{name}" in known
        if low:
            return ("XFAIL" if listed else "FAIL"), not listed
        return ("XPASS" if listed else "PASS"), False

    def show(name, row):
        word, bad = verdict(name, row)
        print(f"{name:<8} {row['line'][0]:>7}/{row['line'][1]:<7} {percent(row['line']):6.1f} "
              f"{row['branch'][0]:>7}/{row['branch'][1]:<7} {percent(row['branch']):6.1f} "
              f"{row['user'][0]:>5}/{row['user'][1]:<5}  {word}")
        return bad

    failed = False
    total = {"line": [0, 0], "branch": [0, 0], "user": [0, 0]}
    print(f"{'unit':<8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'user':>11}  verdict")
    for unit in sorted(units):
        for kind in total:
            total[kind][0] += units[unit][kind][0]
            total[kind][1] += units[unit][kind][1]
        failed |= show(unit, units[unit])
    failed |= show("total", total)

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
