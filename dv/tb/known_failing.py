#!/usr/bin/env python3
# =============================================================================
# known_failing.py : failed checks of one run against its entries
# =============================================================================

import re
import sys

NUMBER = re.compile(r"^[-+]?\d+(\.\d+)?$")
BOUND = re.compile(r"^(>=|<=)([-+]?\d+(\.\d+)?)$")


def read_entries(path, name):
    entries = []
    with open(path) as known:
        for number, line in enumerate(known, 1):
            fields = line.split(maxsplit=3)
            if not fields or fields[0].startswith("#") or fields[0] != name:
                continue
            if len(fields) < 4 or not (fields[2] == "-" or BOUND.match(fields[2])):
                sys.exit(f"{path}:{number}: unparsed entry")
            entries.append((fields[1], fields[2]))
    return entries


def figure_of(clause, check):
    """Figure that follows the check in a failed clause, "-" for none, or None."""
    words = "_".join(clause.split())
    if words == check:
        return "-"
    rest = words[len(check):]
    if not words.startswith(check) or not (rest.startswith("_") or check.endswith(":")):
        return None
    figure = rest.lstrip("_").split("_")[0].rstrip(",")
    return figure if NUMBER.match(figure) else None


def within(figure, bound):
    if bound == "-" or figure == "-":
        return bound == figure
    sign, limit = BOUND.match(bound).group(1, 2)
    return float(figure) >= float(limit) if sign == ">=" else float(figure) <= float(limit)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: known_failing.py LIST NAME < failed clauses")
    entries = read_entries(sys.argv[1], sys.argv[2])
    clauses = [line.strip() for line in sys.stdin if line.strip()]
    matched = set()
    unknown = []
    for clause in clauses:
        hits = [entry for entry in entries if figure_of(clause, entry[0]) is not None]
        if not hits:
            unknown.append(f"not listed: {clause}")
            continue
        check, bound = hits[0]
        matched.add(hits[0])
        if not within(figure_of(clause, check), bound):
            unknown.append(f"beyond its listed figure {bound}: {clause}")

    # verdict on the first line, then the notes
    if not entries:
        print("FAIL" if clauses else "PASS")
    elif not clauses:
        print("STALE")
    else:
        print("FAIL" if unknown else "KNOWN")
    for line in unknown:
        print(line)
    for check, bound in entries:
        if (check, bound) not in matched and clauses:
            print(f"listed check passes: {check} {bound}")


if __name__ == "__main__":
    main()
