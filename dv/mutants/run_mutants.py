#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the mutant table.

Each row is applied to its own copy of rtl/, dv/, sw/ and the Makefile, and
the row's make target runs there. A failing test kills the mutant. A build
error, a line that no longer matches and a wall-clock time-out are reported
as such and never count as a kill. A survivor listed in proofs.tsv is then
checked by eqy against the unmutated tree and counts as proved only when eqy
proves the two equivalent within the proof time limit. The exit code is
non-zero when a selected mutant survives or cannot be decided, unless its
row is waived as equivalent (waivers.tsv, at most two) or listed in
known_survivors.tsv with the test it still needs. Both lists excuse a
survivor only, never a build error, a lost line or a time-out. A listed row
is printed with its reason on every run.
"""

import argparse
import csv
import pathlib
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed

PROOF_TIMEOUT = 900
PROOF_PASS = "Successfully proved designs equivalent"


def squeeze(text):
    # column alignment changes with the formatter, so runs of blanks compare as one
    return " ".join(text.split())


def prove(root, copy, config):
    # the config reads the unmutated tree at @GOLD@ and the mutated copy at @GATE@
    if shutil.which("eqy") is None:
        return "no-eqy"
    source = root / config
    if not source.exists():
        return "no-proof-config"
    text = source.read_text().replace("@GOLD@", str(root)).replace("@GATE@", str(copy))
    (copy / "proof.eqy").write_text(text)
    try:
        result = subprocess.run(["eqy", "-f", "-j", "2", "-d", "proof", "proof.eqy"], cwd=copy,
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "proof-timeout"
    (copy / "proof.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and PROOF_PASS in result.stdout:
        return "proved"
    return "not-proved"


def run_one(root, build, row, timeout, proofs):
    copy = build / f"m{int(row['id']):03d}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "sw", "Makefile"):
        source = root / item
        if source.is_dir():
            shutil.copytree(source, copy / item)
        elif source.exists():
            shutil.copy(source, copy / item)

    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = squeeze(row["old"])
    if number > len(lines) or squeeze(lines[number - 1]) != old:
        # a line that moved keeps its row when its text is still unique
        matches = [index + 1 for index, text in enumerate(lines) if squeeze(text) == old]
        if len(matches) != 1:
            return row, "line-gone", ""
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    try:
        result = subprocess.run(["make", "-C", str(copy), row["test"], "BUILD=build"],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    finally:
        # a row's build takes up to about a gigabyte; its log is all that is kept
        shutil.rmtree(copy / "build", ignore_errors=True)
    log = result.stdout + result.stderr
    (copy / "mutant.log").write_text(log)
    if result.returncode == 0:
        if row["id"] in proofs:
            return row, prove(root, copy, proofs[row["id"]]), ""
        return row, "survived", ""
    if "No rule to make target" in log:
        return row, "no-test", ""
    # compile messages carry a column number, run-time assertion messages do not
    if "Exiting due to" in log or re.search(r"%Error(-[A-Z]+)?: \S+:\d+:\d+:", log):
        return row, "build-error", ""
    return row, "killed", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default="", help="comma-separated units, empty for all")
    parser.add_argument("--ids", default="", help="ids and ranges (3,43-60), empty for all")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    root = pathlib.Path(__file__).resolve().parents[2]
    table = root / args.table
    if not table.exists():
        print(f"mutant table {args.table} missing")
        return 1
    with table.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    units = {unit for unit in args.units.split(",") if unit}
    rows = [row for row in rows if not units or row["unit"] in units]
    ids = set()
    for item in (item for item in args.ids.split(",") if item):
        first, _, last = item.partition("-")
        ids.update(range(int(first), int(last or first) + 1))
    rows = [row for row in rows if not ids or int(row["id"]) in ids]
    if not rows:
        print("no mutant selected")
        return 1

    waivers = {}
    waiver_file = table.with_name("waivers.tsv")
    if waiver_file.exists():
        with waiver_file.open() as handle:
            waivers = {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}
    if len(waivers) > 2:
        print("more than two waived mutants")
        return 1
    known = {}
    known_file = table.with_name("known_survivors.tsv")
    if known_file.exists():
        with known_file.open() as handle:
            known = {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}

    proofs = {}
    proof_file = table.with_name("proofs.tsv")
    if proof_file.exists():
        with proof_file.open() as handle:
            proofs = {row["id"]: row["config"] for row in csv.DictReader(handle, delimiter="\t")}
    listed_ids = set(waivers) | set(known) | set(proofs)
    with table.open() as handle:
        table_ids = {row["id"] for row in csv.DictReader(handle, delimiter="\t")}
    if listed_ids - table_ids:
        print(f"listed rows not in the table: {', '.join(sorted(listed_ids - table_ids, key=int))}")
        return 1
    if set(waivers) & set(proofs):
        print("a row is both waived and proved")
        return 1

    # each result is printed as it comes, so a stopped run keeps its lines
    build = (root / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    killed = 0
    proved = 0
    waived = 0
    listed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, root, build, row, args.timeout, proofs) for row in rows]
        for future in as_completed(futures):
            row, status, _ = future.result()
            note = ""
            if status == "survived" and row["id"] in waivers:
                status = "survived, waived"
                note = f" ({waivers[row['id']]})"
                waived += 1
            elif status == "survived" and row["id"] in known:
                status = f"{status}, known"
                note = f" ({known[row['id']]})"
                listed += 1
            print(f"mutant {row['id']:>3} {row['unit']:<12} {row['operator']:<14} {status}{note}",
                  flush=True)
            killed += status == "killed"
            proved += status == "proved"
    decided = killed + proved + waived + listed
    print(f"{len(rows)} rows: {killed} killed, {proved} proved equivalent, {waived} waived, "
          f"{listed} known survivors, {len(rows) - decided} not killed")
    return 0 if decided == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
