#!/usr/bin/env python3
# =============================================================================
# zb_synth_report.py : per-unit synthesis and timing summary
# =============================================================================

import json
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^sg13g2_(s?df|dl)")
MACRO = re.compile(r"^RM_IHPSG13_(1P|2P)_(\d+)x(\d+)_")
BIT_INDEX = re.compile(r"\[\d+\]|_\d+_$")
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
PATHS_SHOWN = 3


def fail(message):
    sys.exit(f"synth report: {message}")


def read_text(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


# -----------------------------------------------------------------------------
# Cell statistics
# -----------------------------------------------------------------------------
def cell_stats(run):
    stat = json.loads(read_text(run / "stat.json"))
    modules = list(stat.get("modules", {}).values())
    if len(modules) != 1:
        fail(f"{run}: expected one flattened module")
    by_type = modules[0].get("num_cells_by_type")
    if by_type is None:
        fail(f"{run}: no cell counts")
    flops = sum(n for t, n in by_type.items() if FLOP.match(t))
    macros = {t: n for t, n in by_type.items() if MACRO.match(t)}
    cells = sum(n for t, n in by_type.items() if not MACRO.match(t))
    return cells, flops, macros


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
def slacks(run):
    found = {}
    for line in read_text(run / "slack.txt").splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[0] not in CORNERS or fields[1] not in CHECKS:
            fail(f"{run}/slack.txt: unparsed line '{line}'")
        found[(fields[0], fields[1])] = float(fields[2])
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in found:
                fail(f"{run}/slack.txt: no {check} slack at the {corner} corner")
    return found


def register_names(run):
    names = {}
    for line in read_text(run / "registers.txt").splitlines():
        fields = line.split()
        if len(fields) != 2:
            fail(f"{run}/registers.txt: unparsed line '{line}'")
        names[fields[0]] = fields[1]
    return names


def worst_setup_paths(run):
    names = register_names(run)
    text = read_text(run / "sta.rpt")
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"Endpoint: (\S+)", block)
        slack = re.search(r"(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)", block)
        corner = re.search(r"Corner: (\S+)|Scene: (\S+)", block)
        group = re.search(r"Path Type: (\S+)", block)
        if not (end and slack and group):
            fail(f"{run}/sta.rpt: unparsed path from {start}")
        paths.append((float(slack.group(1)), start, end.group(1), group.group(1),
                      corner and (corner.group(1) or corner.group(2))))
    setup = sorted(p for p in paths if p[3] == "max" and p[4] in (None, "slow"))
    if not setup:
        fail(f"{run}/sta.rpt: no setup paths")
    shown = []
    seen = set()
    for slack, start, end, _, _ in setup:
        start = names.get(start, start) if start.startswith("_") else start
        end = names.get(end, end) if end.startswith("_") else end
        key = (BIT_INDEX.sub("", start), BIT_INDEX.sub("", end))
        if key not in seen:
            seen.add(key)
            shown.append((slack, start, end))
        if len(shown) == PATHS_SHOWN:
            break
    return shown


# -----------------------------------------------------------------------------
# RAM wrapper inventory
# -----------------------------------------------------------------------------
def ram_bits(ast_path):
    ast = json.loads(read_text(ast_path))
    bodies = {}
    instances = []

    def walk(node, path):
        if isinstance(node, dict):
            if node.get("kind") == "Instance":
                path = f"{path}.{node['name']}"
                body = node.get("body")
                if isinstance(body, dict):
                    params = {m["name"]: m.get("value") for m in body.get("members", [])
                              if m.get("kind") == "Parameter"}
                    bodies[str(body.get("addr"))] = (body.get("name"), params)
                    instances.append((path, str(body.get("addr"))))
                elif isinstance(body, str):
                    instances.append((path, body.split()[0]))
            for value in node.values():
                walk(value, path)
        elif isinstance(node, list):
            for value in node:
                walk(value, path)

    walk(ast, "")
    rams = []
    for path, addr in instances:
        if addr not in bodies:
            fail(f"{ast_path}: unresolved instance body {path}")
        name, params = bodies[addr]
        if name in ("zb_ram_sp", "zb_ram_2p"):
            rams.append((path, name, int(params["Depth"]), int(params["Width"])))
    if not rams:
        fail(f"{ast_path}: no RAM wrapper instance found")
    return rams


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    if "--" not in sys.argv:
        fail("usage: zb_synth_report.py OUT BUILD... -- UNIT...")
    split = sys.argv.index("--")
    out = Path(sys.argv[1])
    builds = sys.argv[2:split]
    units = sys.argv[split + 1:]
    lines = []
    for build in builds:
        lines.append(f"Build {build}")
        lines.append("")
        lines.append(f"{'unit':<12} {'cells':>8} {'flops':>7} {'setup slow':>11} "
                     f"{'setup fast':>11} {'hold slow':>10} {'hold fast':>10} "
                     f"{'synth s':>8}  macros")
        macro_bits = 0
        for unit in units:
            run = out / build / unit
            cells, flops, macros = cell_stats(run)
            slack = slacks(run)
            runtime = read_text(run / "runtime.txt").split()[0]
            macro_text = ", ".join(f"{n} {t}" for t, n in sorted(macros.items())) or "none"
            for name, count in macros.items():
                depth, width = MACRO.match(name).group(2, 3)
                macro_bits += count * int(depth) * int(width)
            lines.append(f"{unit:<12} {cells:>8} {flops:>7} {slack[('slow', 'setup')]:>11.3f} "
                         f"{slack[('fast', 'setup')]:>11.3f} {slack[('slow', 'hold')]:>10.3f} "
                         f"{slack[('fast', 'hold')]:>10.3f} {runtime:>8}  {macro_text}")
        rams = ram_bits(out / build / "ast.json")
        wrapped = sum(d * w for _, _, d, w in rams)
        in_macros = sum(d * w for _, _, d, w in rams if d * w > 4096)
        lines.append("")
        lines.append(f"RAM wrapper bits {wrapped} ({in_macros} in macros, "
                     f"{wrapped - in_macros} in flops), macro capacity {macro_bits}")
        lines.append("")
        lines.append("Worst setup paths at the slow corner")
        for unit in units:
            for slack, start, end in worst_setup_paths(out / build / unit):
                lines.append(f"  {unit:<12} {slack:>8.3f}  {start} -> {end}")
        lines.append("")
    text = "\n".join(lines)
    (out / "summary.txt").write_text(text + "\n")
    print(text)


if __name__ == "__main__":
    main()
