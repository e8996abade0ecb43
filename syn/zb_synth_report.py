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
# Targets
# -----------------------------------------------------------------------------
COUNTS = ("drc", "unrouted")


def judge(run, figures):
    """Misses of one run, each as a line."""
    misses = []
    for figure, value in figures.items():
        if (value > 0) if figure in COUNTS else (value < 0):
            misses.append(f"{run} {figure} {value:g} misses its target")
    return misses


def setup_figures(run):
    """Setup slack of a run, and of its soft reset paths where it has them."""
    slack = slacks(run)
    figures = {f"setup_{corner}": slack[(corner, "setup")] for corner in CORNERS}
    if (run / "soft_reset.txt").is_file():
        for line in read_text(run / "soft_reset.txt").splitlines():
            fields = line.split()
            if len(fields) == 4 and fields[1] == "setup":
                figures[f"soft_setup_{fields[0]}"] = float(fields[2])
    return figures


def finish(misses):
    for line in misses:
        print(f"MISS {line}")
    if misses:
        sys.exit(f"{len(misses)} miss(es)")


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
    library = {t: n for t, n in by_type.items() if t.startswith("sg13g2_") or MACRO.match(t)}
    flops = sum(n for t, n in library.items() if FLOP.match(t))
    macros = {t: n for t, n in library.items() if MACRO.match(t)}
    cells = sum(n for t, n in library.items() if not MACRO.match(t))
    return cells, flops, macros


def runtime(run, name="runtime.txt"):
    fields = read_text(run / name).split()
    if len(fields) != 4 or fields[1] != "s" or fields[3] != "KB":
        fail(f"{run}/{name}: unparsed run time")
    return float(fields[0]), int(fields[2])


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
# Submodules and paths between units
# -----------------------------------------------------------------------------
def part_lines(out, build, unit):
    folder = out / build / unit / "parts"
    parts = ["top"] + read_text(folder / "parts.txt").split()
    flat_cells, flat_flops, _ = cell_stats(out / build / unit)
    lines = [f"Submodules of {unit} ({build}), each mapped alone",
             "",
             f"{'instance':<16} {'cells':>8} {'flops':>7} {'macros':>6}"]
    total_cells = total_flops = 0
    for part in parts:
        cells, flops, macros = cell_stats(folder / part)
        total_cells += cells
        total_flops += flops
        name = f"{unit} logic" if part == "top" else part
        lines.append(f"{name:<16} {cells:>8} {flops:>7} {sum(macros.values()):>6}")
    lines.append(f"{'sum':<16} {total_cells:>8} {total_flops:>7}")
    lines.append(f"{'flat unit':<16} {flat_cells:>8} {flat_flops:>7}")
    lines.append("")
    return lines


def boundary_lines(run, units):
    worst = {}
    for line in read_text(run / "boundary.txt").splitlines():
        fields = line.split()
        if (len(fields) != 6 or fields[0] not in CORNERS or fields[1] not in units
                or fields[2] not in units):
            fail(f"{run}/boundary.txt: unparsed line '{line}'")
        corner, start_unit, end_unit, slack, start, end = fields
        key = (corner, start_unit, end_unit)
        if key not in worst or float(slack) < worst[key][0]:
            worst[key] = (float(slack), start, end)
    lines = ["Worst setup path between units in the flat top, per pair",
             "",
             f"{'from':<12} {'to':<12} {'slow':>8} {'fast':>8}  path (slow corner)"]
    pairs = sorted({k[1:] for k in worst if k[0] == "slow"}, key=lambda p: worst[("slow",) + p][0])
    for pair in pairs:
        slack, start, end = worst[("slow",) + pair]
        fast = worst.get(("fast",) + pair)
        fast_text = f"{fast[0]:>8.3f}" if fast else f"{'-':>8}"
        lines.append(f"{pair[0]:<12} {pair[1]:<12} {slack:>8.3f} {fast_text}  {start} -> {end}")
    if not pairs:
        lines.append("none")
    lines.append("")
    return lines


def unit_lines(run, units):
    worst = {}
    for line in read_text(run / "units.txt").splitlines():
        fields = line.split()
        if (len(fields) != 6 or fields[0] not in CORNERS or fields[1] not in ("setup", "hold")
                or fields[2] not in units):
            fail(f"{run}/units.txt: unparsed line '{line}'")
        corner, check, unit, slack, start, end = fields
        worst[(corner, check, unit)] = (float(slack), start, end)
    lines = ["Worst path ending in each unit of the flat top",
             "",
             f"{'unit':<12} {'setup slow':>11} {'setup fast':>11} {'hold slow':>10} "
             f"{'hold fast':>10}  setup path (slow corner)"]
    for unit in units:
        keys = [(c, k, unit) for k in ("setup", "hold") for c in CORNERS]
        missing = [k for k in keys if k not in worst]
        if missing:
            fail(f"{run}/units.txt: no path for {missing}")
        slack_text = " ".join(f"{worst[k][0]:>{w}.3f}" for k, w in zip(keys, (11, 11, 10, 10)))
        _, start, end = worst[("slow", "setup", unit)]
        lines.append(f"{unit:<12} {slack_text}  {start} -> {end}")
    lines.append("")
    return lines


def soft_reset_lines(run):
    lines = ["Soft reset through the datapath clear pins into the hard-reset registers",
             "",
             f"{'corner':<7} {'check':<6} {'slack':>8} {'endpoints':>10}"]
    for line in read_text(run / "soft_reset.txt").splitlines():
        fields = line.split()
        if len(fields) != 4 or fields[0] not in CORNERS or fields[1] not in CHECKS:
            fail(f"{run}/soft_reset.txt: unparsed line '{line}'")
        lines.append(f"{fields[0]:<7} {fields[1]:<6} {float(fields[2]):>8.3f} {int(fields[3]):>10}")
    lines.append("")
    return lines


def flat_lines(run, units):
    cells, flops, macros = cell_stats(run)
    slack = slacks(run)
    synth_s, synth_kb = runtime(run)
    sta_s, sta_kb = runtime(run, "sta_runtime.txt")
    lines = ["Flat top zb_ofdm_top",
             "",
             f"cells {cells}, flops {flops}, macros {sum(macros.values())}",
             f"setup slow {slack[('slow', 'setup')]:.3f}, setup fast {slack[('fast', 'setup')]:.3f}, "
             f"hold slow {slack[('slow', 'hold')]:.3f}, hold fast {slack[('fast', 'hold')]:.3f}",
             f"Yosys {synth_s:.0f} s, {synth_kb / 1048576:.1f} GiB peak; "
             f"OpenROAD {sta_s:.0f} s, {sta_kb / 1048576:.1f} GiB peak",
             "",
             "Worst setup paths at the slow corner"]
    for slack_value, start, end in worst_setup_paths(run):
        lines.append(f"  {slack_value:>8.3f}  {start} -> {end}")
    lines.append("")
    return lines + soft_reset_lines(run) + unit_lines(run, units) + boundary_lines(run, units)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    args = sys.argv[1:]
    if args[:1] == ["--flat"]:
        if args.count("--") != 1 or args.index("--") < 3:
            fail("usage: zb_synth_report.py --flat OUT BUILD... -- UNIT...")
        split = args.index("--")
        out = Path(args[1])
        lines = []
        misses = []
        for build in args[2:split]:
            lines += [f"Build {build}", ""] + flat_lines(out / build / "flat", args[split + 1:])
            misses += judge(f"synth/{build}/flat", setup_figures(out / build / "flat"))
        print("\n".join(lines))
        finish(misses)
        return
    if args.count("--") != 3:
        fail("usage: zb_synth_report.py OUT BUILD... -- UNIT... -- PART_UNIT... "
             "-- PART_BUILD FLAT_BUILD...")
    first = args.index("--")
    second = args.index("--", first + 1)
    third = args.index("--", second + 1)
    out = Path(args[0])
    builds = args[1:first]
    units = args[first + 1:second]
    part_units = args[second + 1:third]
    part_build = args[third + 1]
    flat_builds = args[third + 2:]
    misses = []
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
            misses += judge(f"synth/{build}/{unit}", setup_figures(run))
            synth_s, _ = runtime(run)
            macro_text = ", ".join(f"{n} {t}" for t, n in sorted(macros.items())) or "none"
            for name, count in macros.items():
                depth, width = MACRO.match(name).group(2, 3)
                macro_bits += count * int(depth) * int(width)
            lines.append(f"{unit:<12} {cells:>8} {flops:>7} {slack[('slow', 'setup')]:>11.3f} "
                         f"{slack[('fast', 'setup')]:>11.3f} {slack[('slow', 'hold')]:>10.3f} "
                         f"{slack[('fast', 'hold')]:>10.3f} {synth_s:>8.0f}  {macro_text}")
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
        if build == part_build:
            for unit in part_units:
                lines += part_lines(out, build, unit)
        if build in flat_builds:
            lines += flat_lines(out / build / "flat", units)
            misses += judge(f"synth/{build}/flat", setup_figures(out / build / "flat"))
    text = "\n".join(lines)
    (out / "summary.txt").write_text(text + "\n")
    print(text)
    finish(misses)


if __name__ == "__main__":
    main()
