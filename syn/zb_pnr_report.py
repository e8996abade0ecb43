#!/usr/bin/env python3
# =============================================================================
# zb_pnr_report.py : layout figures and targets of every run
# =============================================================================

import json
import pathlib
import sys

from zb_synth_report import finish, judge

CORNERS = ("slow", "fast")
STAGES = ("1_synth", "2_floorplan", "3_place", "4_cts", "5_1_grt", "5_route", "6_final")
FINAL_STAGE = "6_final"
SLACKS = tuple(f"{kind}_{corner}" for kind in ("setup", "hold") for corner in CORNERS)
COLUMNS = (("run", 18), ("stage", 11), ("flow", 4), ("drc", 5), ("unrouted", 8),
           ("setup_slow", 10), ("setup_fast", 10), ("hold_slow", 9), ("hold_fast", 9),
           ("area_um2", 10), ("util", 5), ("instances", 9))


def fail(message):
    sys.exit(f"pnr-report: {message}")


# -----------------------------------------------------------------------------
# Figures of one run
# -----------------------------------------------------------------------------
def read_corners(path):
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("stage", "parasitics"):
            figures[words[0]] = words[1]
        elif len(words) == 2 and words[0] in ("area_um2", "instances"):
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "utilization":
            figures["util"] = float(words[1])
        elif len(words) == 2 and words[0] == "unrouted":
            figures["unrouted"] = None if words[1] == "none" else int(words[1])
        elif len(words) == 3 and words[0] in ("setup_ws", "hold_ws") and words[1] in CORNERS:
            figures[f"{words[0][:-3]}_{words[1]}"] = float(words[2])
        else:
            fail(f"{path}: cannot parse '{line}'")
    for key in SLACKS + ("stage", "parasitics", "area_um2", "util", "instances", "unrouted"):
        if key not in figures:
            fail(f"{path}: no {key}")
    return figures


def read_drc(path):
    if not path.is_file():
        return None
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"{path}: no {key}")
    return int(metrics[key])


def run_figures(home, platform, run):
    base = home / run
    results = base / "results" / platform / run / "base"
    reports = base / "reports" / platform / run / "base"
    logs = base / "logs" / platform / run / "base"
    figures = {"stage": "none"}
    for stage in STAGES:
        if (results / f"{stage}.odb").is_file():
            figures["stage"] = stage
    status = base / "flow.status"
    figures["flow"] = status.read_text().strip() if status.is_file() else "none"
    corners = reports / "zb_corners.rpt"
    if corners.is_file():
        timed = read_corners(corners)
        figures["timed"] = timed.pop("stage")
        figures.update(timed)
    figures["drc"] = read_drc(logs / "5_2_route.json")
    return figures


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
def run_misses(run, figures):
    unit, _, build = run.rpartition("_")
    name = f"pnr/{build}/{unit}"
    misses = []
    if figures["stage"] != FINAL_STAGE:
        misses.append(f"{name} stage {figures['stage']} is not {FINAL_STAGE}")
    if "timed" not in figures:
        misses.append(f"{name} has no slack report")
        return misses
    if figures["stage"] == FINAL_STAGE and figures["timed"] != FINAL_STAGE:
        misses.append(f"{name} was timed at {figures['timed']}, not at {FINAL_STAGE}")
    if figures["drc"] is None:
        misses.append(f"{name} drc count missing, the unit was not routed")
    if figures["unrouted"] is None:
        misses.append(f"{name} unrouted nets not counted, the unit was not routed")
    gated = {key: figures[key] for key in SLACKS}
    gated.update({key: figures[key] for key in ("drc", "unrouted") if figures[key] is not None})
    return misses + judge(name, gated)


def cell(figures, key, width):
    value = figures.get(key)
    if value is None:
        text = "-"
    elif isinstance(value, float):
        text = f"{value:.1f}" if key == "util" else f"{value:.3f}"
    else:
        text = str(value)
    return f"{text:>{width}}" if key != "run" else f"{text:<{width}}"


def main():
    if len(sys.argv) < 4:
        fail("usage: zb_pnr_report.py PNR_HOME PLATFORM RUN...")
    home, platform, runs = pathlib.Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    lines = [" ".join(f"{name:<{width}}" if name == "run" else f"{name:>{width}}"
                      for name, width in COLUMNS)]
    misses = []
    for run in runs:
        figures = run_figures(home, platform, run)
        figures["run"] = run
        lines.append(" ".join(cell(figures, key, width) for key, width in COLUMNS))
        misses += run_misses(run, figures)
    text = "\n".join(lines)
    if home.is_dir():
        (home / "summary.txt").write_text(text + "\n")
    print(text)
    finish(misses)


if __name__ == "__main__":
    main()
