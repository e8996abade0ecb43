#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and bin counts of a coverage file
# =============================================================================
"""Summarize a merged Verilator coverage file.

Line and branch coverage are given per unit (the folder under rtl/). A line
counts as hit when any instance of any block that holds it was hit. The
covergroup bins of the testbench are printed with their counts, because
get_coverage() reads 0 in Verilator. Constant tables (files ending in _rom.sv
or _table.sv) are left out of the line figures, because each of their lines
is one table entry, and are printed apart. The exit code is non-zero when the
file is missing or holds no point of the RTL.
"""

import argparse
import collections
import pathlib
import re
import sys

ENTRY = re.compile(r"^C '(.*)' (\d+)$")
TABLE_FILE = re.compile(r"_(rom|table)\.sv$")


def fields(key):
    result = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            result[name] = value
    return result


def line_set(text):
    lines = set()
    for item in text.split(","):
        if "-" in item:
            first, last = item.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif item:
            lines.add(int(item))
    return lines


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    if "rtl" not in parts:
        return None
    index = parts.index("rtl")
    return parts[index + 1] if index + 2 < len(parts) else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--unhit", action="store_true", help="list unhit lines per file")
    args = parser.parse_args()

    path = pathlib.Path(args.data)
    if not path.exists():
        print(f"coverage file {path} missing")
        return 1

    lines = collections.defaultdict(dict)  # (unit, file) -> line -> hit
    branches = collections.defaultdict(dict)  # (unit, file) -> (line, column, comment) -> hit
    bins = {}
    for text in path.read_text(errors="replace").splitlines():
        match = ENTRY.match(text)
        if not match:
            continue
        info = fields(match.group(1))
        count = int(match.group(2))
        page = info.get("page", "")
        if page.startswith("v_covergroup"):
            name = info.get("h", "")
            bins[name] = bins.get(name, 0) + count
            continue
        unit = unit_of(info.get("f", ""))
        if unit is None:
            continue
        where = (unit, info["f"])
        if page.startswith("v_line"):
            for number in line_set(info.get("S", info.get("l", ""))):
                lines[where][number] = lines[where].get(number, False) or count > 0
        elif page.startswith("v_branch"):
            point = (info.get("l"), info.get("n"), info.get("o"))
            branches[where][point] = branches[where].get(point, False) or count > 0

    if not lines:
        print("no RTL line point in the coverage file")
        return 1

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    tables = {where: hits for where, hits in lines.items() if TABLE_FILE.search(where[1])}
    for where in tables:
        del lines[where]
    for (unit, _), hits in lines.items():
        per_unit[unit][0] += sum(hits.values())
        per_unit[unit][1] += len(hits)
    for (unit, _), hits in branches.items():
        per_unit[unit][2] += sum(hits.values())
        per_unit[unit][3] += len(hits)

    print(f"{'unit':<14} {'lines':>15} {'branches':>15}")
    total = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        hit_lines, all_lines, hit_branches, all_branches = per_unit[unit]
        total = [a + b for a, b in zip(total, per_unit[unit])]
        print(f"{unit:<14} {hit_lines:>6}/{all_lines:<6} {100 * hit_lines / all_lines:5.1f}%"
              f" {hit_branches:>6}/{all_branches:<6}"
              f" {100 * hit_branches / max(all_branches, 1):5.1f}%")
    print(f"{'all':<14} {total[0]:>6}/{total[1]:<6} {100 * total[0] / total[1]:5.1f}%"
          f" {total[2]:>6}/{total[3]:<6} {100 * total[2] / max(total[3], 1):5.1f}%")

    for (unit, name), hits in sorted(tables.items()):
        print(f"excluded, constant table: {name} ({sum(hits.values())} of {len(hits)} lines hit)")

    if args.unhit:
        for (unit, name), hits in sorted(lines.items()):
            missed = sorted(number for number, hit in hits.items() if not hit)
            if missed:
                print(f"unhit {name}: {','.join(str(number) for number in missed)}")

    print()
    hit = sum(1 for count in bins.values() if count)
    print(f"covergroup bins: {hit} of {len(bins)} hit")
    for name in sorted(bins):
        mark = "" if bins[name] else "   UNHIT"
        print(f"  {name:<48} {bins[name]:>10}{mark}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
