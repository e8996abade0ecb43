#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick their faults
# =============================================================================
"""Append drawn one-line RTL faults to the mutant table.

The table is brought to a total number of rows shared among the units in
proportion to their size, counted in lines of logic without comments, blank
lines and constant tables. Rows already in the table that still apply count
towards their unit's share, and half of each share is control logic. Lines
are drawn with shuf, one draw per unit and kind. Each line gets the first
operator of the fixed list that applies to it, counted from a position given
by the draw seed. Rows that already exist are never redrawn, so a later draw
only adds rows. Rows whose line is gone are printed, never removed here.
"""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess

UNITS = ["input_cond", "p1_detect", "window_ctrl", "fft", "pilot_track",
         "chan_est", "eq_demap", "frame_ctrl"]

# unit testbench target that covers each unit
TESTS = {"input_cond": "test-p1", "p1_detect": "test-p1", "window_ctrl": "test-window",
         "pilot_track": "test-window", "fft": "test-fft", "chan_est": "test-chan_est",
         "eq_demap": "test-eq_demap", "frame_ctrl": "test-frame"}

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("add-to-sub", r" \+ ", " - "),
    ("sub-to-add", r" - ", " + "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-z(])", ""),
    ("asr-to-lsr", r">>>", ">>"),
    ("inc-constant", r"(?<![\w'])1(?![\w'])", "2"),
]

SKIP = re.compile(r"^\s*(//|`|logic|input|output|localparam|parameter|typedef|"
                  r"module|endmodule|import|end|begin|case|endcase|default:|"
                  r"\)|\(|\.|for|generate|endgenerate|always|assign\s+\w+\s*=\s*'0;)")
# constant tables written by a generator or by hand
TABLE_FILE = re.compile(r"_(rom|table)\.sv$")
CONTROL = re.compile(r"(state|valid|ready|start|done|busy|hold|drop|count|cnt|ptr|"
                     r"slot|sel|en_|_en\b|if \(|last|sos|eos|mark|lock|irq|err)")


def candidates(root):
    rows = []
    for unit in UNITS:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or "ZB_" in text or not text.strip():
                    continue
                if not any(re.search(op[1], text) for op in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((unit, kind, str(path.relative_to(root)), number, text))
    return rows


def shuf(items, count, seed):
    if not items:
        return []
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = pathlib.Path("/tmp") / f"zb_mutant_seed_{seed}"
    source.write_bytes(hashlib.sha256(seed.encode()).digest() * 4096)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=keys, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in out.stdout.split()]


def fault(text, seed):
    start = int(hashlib.sha256((seed + text).encode()).hexdigest(), 16) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    raise ValueError(text)


def unit_size(root, unit):
    size = 0
    for path in sorted((root / "rtl" / unit).glob("*.sv")):
        if TABLE_FILE.search(path.name):
            continue
        for text in path.read_text().splitlines():
            if text.strip() and not text.strip().startswith("//"):
                size += 1
    return size


def shares(sizes, total):
    # largest remainder, so the shares add up to the total
    whole = sum(sizes.values())
    exact = {unit: total * size / whole for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    order = sorted(exact, key=lambda unit: exact[unit] - result[unit], reverse=True)
    for unit in order[:total - sum(result.values())]:
        result[unit] += 1
    return result


def applies(root, row):
    path = root / row["file"]
    if not path.exists():
        return False
    # runs of blanks compare as one, as in the runner
    lines = [" ".join(text.split()) for text in path.read_text().splitlines()]
    old = " ".join(row["old"].split())
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == old:
        return True
    return lines.count(old) == 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--total", type=int, default=50)
    parser.add_argument("--seed", default="zabrze")
    parser.add_argument("--dry-run", action="store_true", help="print the shares only")
    args = parser.parse_args()

    root = pathlib.Path(__file__).resolve().parents[2]
    table = root / args.table
    existing = []
    if table.exists():
        with table.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    live = [row for row in existing if applies(root, row)]
    for row in existing:
        if row not in live:
            print(f"row {row['id']} ({row['file']}:{row['line']}): line gone")

    sizes = {unit: unit_size(root, unit) for unit in UNITS}
    target = shares(sizes, args.total)
    pool = [row for row in candidates(root) if (row[2], str(row[3])) not in taken]
    drawn = []
    odd = False
    for unit in UNITS:
        have = [row for row in live if row["unit"] == unit]
        have_control = sum(row["kind"] == "control" for row in have)
        new = max(0, target[unit] - len(have))
        # half of each share is control logic, odd shares alternate
        control_share = target[unit] // 2 + (target[unit] % 2 if odd else 0)
        odd ^= target[unit] % 2 == 1
        control = min(new, max(0, control_share - have_control))
        data = new - control
        print(f"{unit:<12} {sizes[unit]:>6} lines  share {target[unit]:>2}  "
              f"kept {len(have):>2}  new {control} control, {data} data")
        for kind, count in (("control", control), ("data", data)):
            lines = [row for row in pool if row[0] == unit and row[1] == kind]
            drawn += shuf(lines, count, f"{args.seed}-{unit}-{kind}")
    if args.dry_run:
        return

    fields = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t")
        writer.writeheader()
        for row in existing:
            writer.writerow({key: row[key] for key in fields})
        for unit, kind, path, number, text in drawn:
            name, new = fault(text, args.seed)
            writer.writerow({"id": next_id, "unit": unit, "kind": kind, "file": path,
                             "line": number, "operator": name, "old": text.strip(),
                             "new": new.strip(), "test": TESTS[unit]})
            next_id += 1


if __name__ == "__main__":
    main()
