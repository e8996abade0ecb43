#!/usr/bin/env python3
# =============================================================================
# zb_pnr_report.py : layout figures of one unit
# =============================================================================

import json
import pathlib
import sys

from zb_synth_report import finish, judge, read_expected

CORNERS = ("slow", "fast")
FINAL_STAGE = "6_final"


def fail(message):
    print(f"pnr-report: {message}", file=sys.stderr)
    sys.exit(1)


def read_corners(path):
    if not path.is_file():
        fail(f"missing {path}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("stage", "parasitics"):
            figures[words[0]] = words[1]
        elif len(words) == 2 and words[0] in ("area_um2", "instances"):
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "utilization":
            figures[words[0]] = float(words[1])
        elif len(words) == 3 and words[0] in ("setup_ws", "hold_ws") and words[1] in CORNERS:
            figures[f"{words[0]}_{words[1]}"] = float(words[2])
        else:
            fail(f"{path}: cannot parse '{line}'")
    return figures


def read_drc(path):
    if not path.is_file():
        return None
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"{path}: no {key}")
    return int(metrics[key])


def main():
    if len(sys.argv) != 4:
        fail("usage: zb_pnr_report.py WORK_HOME PLATFORM NICKNAME")
    work, platform, nickname = pathlib.Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    reports = work / "reports" / platform / nickname / "base"
    logs = work / "logs" / platform / nickname / "base"

    figures = read_corners(reports / "zb_corners.rpt")
    expected = [f"{kind}_{corner}" for kind in ("setup_ws", "hold_ws") for corner in CORNERS]
    expected += ["stage", "parasitics", "area_um2", "utilization", "instances"]
    for key in expected:
        if key not in figures:
            fail(f"zb_corners.rpt: no {key}")
    for key in expected:
        print(f"{key:<16} {figures[key]}")
    drc = read_drc(logs / "5_2_route.json")
    print(f"{'drc_count':<16} {'none' if drc is None else drc}")

    # slacks, DRC and stage against their targets
    unit, _, build = nickname.rpartition("_")
    gated = {key.replace("_ws", ""): figures[key] for key in expected[:4]}
    if drc is not None:
        gated["drc_count"] = drc
    misses = judge(f"pnr/{build}/{unit}", gated, read_expected())
    if figures["stage"] != FINAL_STAGE:
        misses.append(f"pnr/{build}/{unit} stage {figures['stage']} is not {FINAL_STAGE}")
    if drc is None:
        misses.append(f"pnr/{build}/{unit} drc_count missing, the unit was not routed")
    finish(misses)


if __name__ == "__main__":
    main()
