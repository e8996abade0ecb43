# =============================================================================
# cases.py : case files for the top-level testbench
# =============================================================================

import os
import re
import sys

import numpy as np
import yaml

from . import CONST_CODE, DX_CODE, DY_CODE, FFT_CODE, GUARD_CODE, SLOT_CODE, fft_n
from . import channel, eq_demap, float_rx, rx_chain, tables, tx, window

HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "sw", "zb_ofdm_regs.h")

DEFAULT_LEVEL = -14.0
CYCLE_MARGIN = 1.3

# =============================================================================
# Register map
# =============================================================================


def read_header(path=HEADER):
    """Plain numeric defines of the register header."""
    defines = {}
    pattern = re.compile(r"^#define\s+(ZB_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if match:
                defines[match.group(1)] = int(match.group(2), 0)
    if "ZB_REG_CTRL" not in defines:
        raise RuntimeError("register header has no ZB_REG_CTRL")
    return defines


class HostScript:
    def __init__(self, regs):
        self.regs = regs
        self.lines = []

    def comment(self, text):
        self.lines.append("# " + text)

    def write(self, addr, data):
        self.lines.append("W %05x %08x" % (addr, data & 0xFFFFFFFF))

    def read(self, addr, data, mask):
        self.lines.append("R %05x %08x %08x" % (addr, data & 0xFFFFFFFF, mask & 0xFFFFFFFF))

    def wait_samples(self, count):
        self.lines.append("WAITSMP %d" % count)

    def wait_clocks(self, count):
        self.lines.append("WAITCLK %d" % count)

    def text(self):
        return "\n".join(self.lines) + "\n"


def field(regs, name, value):
    mask = regs[name + "_MASK"]
    shift = regs.get(name + "_SHIFT", 0)
    if value << shift & ~mask:
        raise ValueError("%s does not fit: %d" % (name, value))
    return (value << shift) & mask


def signal_writes(host, cfg, case_host):
    """Shadow bank values that the P2 symbols use before any commit."""
    regs = host.regs
    host.comment("shadow bank tables")
    images = tables.bank_images(cfg.size, cfg.guard, cfg.dx, cfg.dy, cfg.ext, -3.5 if cfg.miso else -3)
    if cfg.miso:
        images[tx.TBL_MISO_REF] = tables.pack_bits(tx.miso_ref(cfg.size, cfg.ext, cfg.dx, cfg.dy))
    for addr, data in tables.table_writes(images):
        host.write(addr, data)

    host.comment("shadow bank pilot amplitudes and TI weight")
    host.write(regs["ZB_REG_BANK_BOOST0"],
               field(regs, "ZB_BOOST0_SP", cfg.boost_sp) | field(regs, "ZB_BOOST0_CP", cfg.boost_cp))
    host.write(regs["ZB_REG_BANK_BOOST1"],
               field(regs, "ZB_BOOST1_P2", cfg.boost_p2)
               | field(regs, "ZB_BOOST1_TI", case_host.get("ti_weight", 0x4000)))


def l1_writes(host, cfg, case_host, commit=True):
    """Shadow bank values read from L1, then the commit."""
    regs = host.regs
    counts = tx.data_cells_per_symbol(cfg)
    plan = cfg.symbol_plan()
    c_p2, c_data = rx_chain.bank_cells(cfg)
    c_fc = next((c for (s, _), c in zip(plan, counts) if s == "FC"), 0)

    host.comment("shadow bank parameters")
    mode = (field(regs, "ZB_MODE_FFT", FFT_CODE[cfg.size])
            | field(regs, "ZB_MODE_GUARD", GUARD_CODE[cfg.guard])
            | (regs["ZB_MODE_MISO"] if cfg.miso else 0)
            | (regs["ZB_MODE_EXT"] if cfg.ext else 0)
            | field(regs, "ZB_MODE_DX", DX_CODE[cfg.dx])
            | field(regs, "ZB_MODE_DY", DY_CODE[cfg.dy])
            | (regs["ZB_MODE_FC"] if cfg.fc_present else 0)
            | field(regs, "ZB_MODE_NSEG", len(cfg.segments)))
    host.write(regs["ZB_REG_BANK_MODE"], mode)
    host.write(regs["ZB_REG_BANK_LEN"],
               field(regs, "ZB_LEN_LDATA", cfg.l_data) | field(regs, "ZB_LEN_NP2", cfg.n_p2))
    host.write(regs["ZB_REG_BANK_CELLS0"],
               field(regs, "ZB_CELLS0_P2", c_p2) | field(regs, "ZB_CELLS0_DATA", c_data))
    host.write(regs["ZB_REG_BANK_CELLS1"], field(regs, "ZB_CELLS1_FC", c_fc))
    host.write(regs["ZB_REG_BANK_FEF_LEN"], case_host.get("fef_len", 0))
    host.write(regs["ZB_REG_BANK_FEF_INT"], case_host.get("fef_interval", 0))
    stride = regs["ZB_SEG_STRIDE"]
    for index, seg in enumerate(cfg.segments):
        cons = CONST_CODE["CELL"] if seg.cell_form else CONST_CODE[seg.cons]
        host.write(regs["ZB_REG_SEG_START0"] + stride * index, seg.start & regs["ZB_SEG_START_MASK"])
        host.write(regs["ZB_REG_SEG_FORM0"] + stride * index,
                   field(regs, "ZB_SEG_CONS", cons)
                   | (regs["ZB_SEG_ROTATED"] if seg.rotated else 0)
                   | field(regs, "ZB_SEG_FEC", seg.fec_cells))
    if not commit:
        return
    host.write(regs["ZB_REG_BANK_COMMIT"], regs["ZB_BANK_COMMIT_GO"])
    host.read(regs["ZB_REG_BANK_STATUS"], regs["ZB_BANK_COMMITTED"],
              regs["ZB_BANK_COMMITTED"] | regs["ZB_BANK_REJECTED"])


def commit_mode(case):
    """before_p1, after_p2, at or never."""
    case_host = case.get("host", {})
    if case.get("noise_only", False):
        return "never"
    if "commit" in case_host:
        if case_host["commit"] not in ("before_p1", "after_p2", "at", "never"):
            raise ValueError("host.commit must be before_p1, after_p2, at or never")
        return case_host["commit"]
    return "before_p1" if case_host.get("commit_before_p1", True) else "never"


def frame_samples(tx_out, ratio):
    """First P1 and one frame length, both in input samples."""
    first = tx_out.frames[0].p1.start
    if len(tx_out.frames) > 1:
        length = tx_out.frames[1].p1.start - first
    else:
        length = len(tx_out.samples) - first
    return int(first * ratio), int(length * ratio)


def host_script(case, frames, regs, input_samples=0, tx_out=None):
    host = HostScript(regs)
    case_host = case.get("host", {})
    dc = case.get("downconverter", {})

    # The source plays from reset, so a soft reset pulse loads RATIO and
    # NCO_FREQ before the first sample, which keeps the TD index of the
    # bit-true model. With load_on_run the words reach the datapath only when
    # CTRL.RUN rises, and the lead samples before it pass at the reset ratio.
    host.comment("front end")
    ratio = int(round(dc.get("ratio", 1.4) * (1 << 28)))
    host.write(regs["ZB_REG_RATIO"], ratio)
    host.write(regs["ZB_REG_NCO_FREQ"], case_host.get("nco_freq", 0))
    if not case_host.get("load_on_run", False):
        host.write(regs["ZB_REG_CTRL"], regs["ZB_CTRL_SOFT_RST"])
        host.write(regs["ZB_REG_CTRL"], 0)

    host.comment("identity")
    host.read(regs["ZB_REG_ID"], regs["ZB_ID_MAGIC"] << regs["ZB_ID_MAGIC_SHIFT"],
              regs["ZB_ID_MAGIC_MASK"])

    host.comment("P1 tables, receiver stopped")
    for addr, data in tables.table_writes(tables.p1_images()):
        host.write(addr, data)

    host.comment("equalizer and acquisition")
    if "noise_var" in case_host:
        host.write(regs["ZB_REG_NOISE_VAR"], noise_var_word(case, frames[0]))
    if "p1_thresh" in case_host:
        host.write(regs["ZB_REG_P1_THRESH"], case_host["p1_thresh"])
    if "p1_range" in case_host:
        host.write(regs["ZB_REG_P1_RANGE"], case_host["p1_range"])
    if "win_advance" in case_host:
        host.write(regs["ZB_REG_WIN_ADVANCE"], field(regs, "ZB_WIN_ADVANCE", case_host["win_advance"]))
    if "l1pre_cells" in case_host:
        host.write(regs["ZB_REG_L1PRE"], case_host["l1pre_cells"])
    if "loss_cfg" in case_host:
        loss = case_host["loss_cfg"]
        host.write(regs["ZB_REG_LOSS_CFG"], field(regs, "ZB_LOSS_CFG_SYMS", loss["syms"])
                   | field(regs, "ZB_LOSS_CFG_THRESH", loss["thresh"]))
    host.write(regs["ZB_REG_IRQ_MASK"], case_host.get("irq_mask", 0))

    commit = commit_mode(case)
    bank_cfg = frames[case_host.get("commit_frame", 0)]
    if commit == "before_p1":
        signal_writes(host, bank_cfg, case_host)
        l1_writes(host, bank_cfg, case_host)
    elif not case.get("noise_only", False):
        signal_writes(host, bank_cfg, case_host)

    # the same frame in the other bank, left for a commit during the run
    if commit == "before_p1" and case_host.get("second_bank", False):
        host.comment("second bank, not committed")
        signal_writes(host, bank_cfg, case_host)
        l1_writes(host, bank_cfg, case_host, commit=False)

    if case_host.get("bank_reset_check", False):
        bank_is_reset(host, regs)

    if "run_after_samples" in case_host:
        host.comment("start in mid-frame")
        host.wait_samples(case_host["run_after_samples"])

    host.comment("start")
    ctrl = regs["ZB_CTRL_RUN"]
    for key, name in (("hold_loops", "ZB_CTRL_HOLD_LOOPS"), ("hold_noise", "ZB_CTRL_HOLD_NOISE"),
                      ("hold_window", "ZB_CTRL_HOLD_WINDOW"), ("cell_form", "ZB_CTRL_CELL_FORM")):
        if case_host.get(key, False):
            ctrl |= regs[name]
    host.write(regs["ZB_REG_CTRL"], ctrl)

    # L1 is read from the first P2 delivered whole and decoded for a fixed
    # time before the bank is written and committed
    if commit == "after_p2":
        host.comment("commit after the first complete P2")
        host.lines.append("WAITP2 %d" % frames[0].n_p2)
        host.wait_clocks(case_host.get("commit_latency_clocks", 5000))
        l1_writes(host, frames[0], case_host)

    # at a fixed input sample, whatever the receiver has delivered by then
    if commit == "at":
        point = case_host["commit_at"]
        host.comment("commit at frame %d symbol %s" % (point["frame"], point.get("symbol", "p1")))
        host.wait_samples(event_sample(tx_out, dc.get("ratio", 1.4), point))
        l1_writes(host, frames[0], case_host)

    ratio = dc.get("ratio", 1.4)
    if "first_data_frames" in case_host and tx_out is not None:
        first, length = frame_samples(tx_out, ratio)
        host.comment("first data cell against the first P1")
        host.lines.append("WAITDATA %d %d %d" % (first, length, case_host["first_data_frames"]))

    if "first_data_by_frame" in case_host and tx_out is not None:
        first_data_by(host, case_host["first_data_by_frame"], tx_out, ratio)

    # Every frame start without a bank is counted, so a re-anchor on anything
    # but a T2 P1 shows as an extra frame. The count is read where the last
    # symbol ends, ahead of the noise that follows it.
    if case_host.get("expect_frame_starts", False) and tx_out is not None:
        count = len(frames)
        last = tx_out.frames[-1].symbols[-1]
        host.comment("one frame start per transmitted frame")
        host.wait_samples(int((last.useful + last.n) * ratio))
        host.read(regs["ZB_REG_STATUS"], field(regs, "ZB_STATUS_FRAME", (count - 1) & 0xFF),
                  regs["ZB_STATUS_FRAME_MASK"])
        host.read(regs["ZB_REG_CNT_PARAM_NEEDED"], count, 0xFFFFFFFF)

    if case_host.get("expect_track", False):
        cfg = frames[-1]
        host.comment("locked on the transmitted mode at the end of the input")
        host.wait_samples(input_samples)
        want = (regs["ZB_STATUS_LOCK"] | field(regs, "ZB_STATUS_STATE", 3)
                | field(regs, "ZB_STATUS_FFT", FFT_CODE[cfg.size])
                | field(regs, "ZB_STATUS_GUARD", GUARD_CODE[cfg.guard]))
        mask = (regs["ZB_STATUS_LOCK"] | regs["ZB_STATUS_STATE_MASK"] | regs["ZB_STATUS_FFT_MASK"]
                | regs["ZB_STATUS_GUARD_MASK"])
        if commit == "never":
            want |= regs["ZB_STATUS_PARAM_NEEDED"]
            mask |= regs["ZB_STATUS_PARAM_NEEDED"]
        host.read(regs["ZB_REG_STATUS"], want, mask)

    host_events(host, case, frames, tx_out)

    # after the timed reads, which may fall inside the input
    if case_host.get("expect_no_lock", False):
        host.comment("no lock and no lock event over the whole input")
        host.wait_samples(input_samples)
        host.read(regs["ZB_REG_STATUS"], 0, regs["ZB_STATUS_LOCK"])
        host.read(regs["ZB_REG_IRQ_STATUS"], 0, regs["ZB_IRQ_LOCK_GAINED"])
    return host


def first_data_by(host, frame, tx_out, ratio):
    """First data beat before the last symbol of a transmitted frame ends.

    Frames of a FEF interval lie between T2 frames, so the limit is given as
    the end of one transmitted frame rather than as a count of frame lengths.
    """
    first = int(tx_out.frames[0].p1.start * ratio)
    last = tx_out.frames[frame].symbols[-1]
    span = int((last.useful + last.n) * ratio) - first
    host.comment("first data cell before the end of transmitted frame %d" % frame)
    host.lines.append("WAITDATA %d %d 1" % (first, span))


def cell_amplitude(cfg, level_dbfs, power):
    """FFT output LSBs of a unit-amplitude cell under a unit channel."""
    gain = 2048 * 10 ** (level_dbfs / 20) / np.sqrt(power)
    scale = 4 * cfg.n / np.sqrt(cfg.k_total) / 2 ** ((cfg.n.bit_length()) // 2)
    return gain * scale


def noise_var_word(case, cfg):
    """NOISE_VAR in cell LSBs squared; auto derives it from the SNR."""
    value = case["host"]["noise_var"]
    if value != "auto":
        return int(value)
    snr = case.get("channel", {}).get("snr_db")
    if snr is None:
        snr = case["host"].get("snr_for_noise_var", 40.0)
    path_power = channel_power(case)
    amplitude = cell_amplitude(cfg, case.get("downconverter", {}).get("level_dbfs", DEFAULT_LEVEL),
                               tx.data_symbol_power(cfg) * path_power)
    return max(1, int(round(amplitude ** 2 / 10 ** (snr / 10))))


# =============================================================================
# Host events during the run
# =============================================================================


def register_check(regs, reg, fields):
    """Value and mask of a read from header field names and their values."""
    value = 0
    mask = 0
    for name, want in fields.items():
        if name == "VALUE":
            value |= want
            mask |= 0xFFFFFFFF
            continue
        name = "ZB_" + name
        if name + "_MASK" in regs:
            value |= field(regs, name, want)
            mask |= regs[name + "_MASK"]
        else:
            value |= regs[name] if want else 0
            mask |= regs[name]
    return regs["ZB_REG_" + reg], value, mask


def event_sample(tx_out, ratio, point):
    """Input sample at the start of a P1 or symbol, or at the end of the input."""
    if point.get("frame") == "end":
        return None
    frame = tx_out.frames[point["frame"]]
    symbol = point.get("symbol", "p1")
    if symbol == "p1":
        position = frame.p1.start
    else:
        position = frame.symbols[symbol].start
    return int((position + point.get("offset", 0)) * ratio)


def bank_is_reset(host, regs):
    host.comment("shadow bank frame parameters at their reset values")
    for name in ("BANK_MODE", "BANK_LEN", "BANK_CELLS0", "BANK_CELLS1", "BANK_FEF_LEN", "BANK_FEF_INT"):
        host.read(regs["ZB_REG_" + name], 0, 0xFFFFFFFF)


def mode_commit(host, cfg, next_cfg, case_host):
    """Commit for a new mode once its parameters-needed interrupt is seen."""
    regs = host.regs
    host.comment("new mode, parameters needed")
    host.lines.append("WAITIRQ")
    addr, value, mask = register_check(regs, "STATUS", {"STATUS_STATE": 3, "STATUS_PARAM_NEEDED": 1,
                                                        "STATUS_ACTIVE_VALID": 0,
                                                        "STATUS_FFT": FFT_CODE[cfg.size]})
    host.read(addr, value, mask)
    host.write(regs["ZB_REG_IRQ_STATUS"], regs["ZB_IRQ_PARAM_NEEDED"])
    host.lines.append("P2CLEAR")
    host.lines.append("WAITP2 %d" % cfg.n_p2)
    host.wait_clocks(case_host.get("commit_latency_clocks", 5000))
    l1_writes(host, cfg, case_host)
    if next_cfg is not None:
        signal_writes(host, next_cfg, case_host)


def host_events(host, case, frames, tx_out):
    """Mode-change commits, sink stalls and register checks, in that order."""
    regs = host.regs
    case_host = case.get("host", {})
    ratio = case.get("downconverter", {}).get("ratio", 1.4)

    # After each commit the host writes the signal values of the next mode
    # into the new shadow bank, so the P2 symbols after a mode change are
    # usable.
    changes = case_host.get("mode_commits", [])
    if changes and commit_mode(case) == "before_p1":
        signal_writes(host, frames[changes[0]], case_host)
    for index, frame in enumerate(changes):
        following = changes[index + 1] if index + 1 < len(changes) else None
        mode_commit(host, frames[frame], frames[following] if following is not None else None, case_host)

    for stall in case_host.get("stalls", []):
        host.comment("sink stall after %s symbol %d" % (stall["slot"], stall["symbol"]))
        host.lines.append("WAITOUT %d %d" % (SLOT_CODE[stall["slot"]], stall["symbol"]))
        host.lines.append("STALL %d" % stall["clocks"])

    checks = []
    for order, check in enumerate(case_host.get("reads", []) + case_host.get("steps", [])):
        sample = event_sample(tx_out, ratio, check) if tx_out is not None else None
        checks.append((float("inf") if sample is None else sample, order, check))
    for sample, _, check in sorted(checks, key=lambda item: item[:2]):
        what = check.get("reg") or ("table %s" % check["table"] if "table" in check else check.get("op"))
        if check.get("op") in ("log", "irq"):
            what = "irq_o" if check["op"] == "irq" else " ".join(check["regs"])
        host.comment("%s at %s" % (what,
                                   "the end of the input" if sample == float("inf")
                                   else "input sample %d" % sample))
        if sample == float("inf"):
            host.wait_samples(int((len(tx_out.samples) - 1) * ratio))
        else:
            host.wait_samples(sample)
        step_lines(host, check)


def step_lines(host, step):
    """One timed host step: a read checked by fields, a logged or printed read, an
    interrupt level, a wait or a write."""
    regs = host.regs
    op = step.get("op", "read")
    if op in ("log", "irq"):
        status_step(host, step)
        return
    if op == "wait":
        host.wait_clocks(step["clocks"])
        return
    if op == "read":
        # "spec" gives a field that the header does not define yet
        if "spec" in step:
            spec = step["spec"]
            host.read(spec["addr"], spec["value"], spec.get("mask", 0xFFFFFFFF))
        else:
            addr, value, mask = register_check(regs, step["reg"], step["fields"])
            host.read(addr, value, mask)
        return
    if "table" in step:
        addr = (step["table"] << 16) | (step.get("word", 0) << 2)
    else:
        addr = regs["ZB_REG_" + step["reg"]]
    if op == "print":
        host.lines.append("RLOG %05x %s" % (addr, step.get("label", step.get("reg", "reg")).lower()))
    elif op == "write":
        host.write(addr, step["value"])
    elif op == "write_error":
        host.lines.append("WE %05x %08x" % (addr, step["value"] & 0xFFFFFFFF))
    else:
        raise ValueError("step op must be read, log, print, irq, wait, write or write_error")


def status_step(host, step):
    """A read logged for the check after the run, or the level of irq_o."""
    if step["op"] == "irq":
        host.lines.append("IRQ %d" % step["level"])
        return
    for reg in step["regs"]:
        # MER_HIST names the whole history
        if reg == "MER_HIST":
            for index in range(host.regs["ZB_MER_HIST_DEPTH"]):
                host.lines.append("RV %05x" % (host.regs["ZB_REG_MER_HIST0"] + 4 * index))
            continue
        host.lines.append("RV %05x" % host.regs["ZB_REG_" + reg])


# =============================================================================
# Case construction
# =============================================================================


def frame_configs(case):
    tables.select_cp_draw(case.get("tables", {}).get("cp_draw", 0))
    tables.select_p1_map(case.get("tables", {}).get("p1_map", 0))
    base = dict(case.get("frame", {}))
    count = case.get("frames", 1)
    configs = []
    overrides = case.get("frame_overrides", {})
    for index in range(count):
        params = dict(base)
        params.update(overrides.get(index, {}))
        configs.append(tx.FrameConfig(**params))
    return configs


def channel_power(case):
    """Power gain of the channel, summed over both groups in MISO."""
    ch = case.get("channel", {})
    power = sum(abs(gain_of(g)) ** 2 for _, g in ch.get("paths", [[0, 1]]))
    if case.get("frame", {}).get("miso", False):
        power += sum(abs(gain_of(g)) ** 2 for _, g in ch.get("paths2", ch.get("paths", [[0, 1]])))
    return power


def gain_of(value):
    if isinstance(value, (list, tuple)):
        return complex(value[0], value[1])
    return complex(value)


def p1_bursts(samples, case, out):
    """Impulse bursts laid over whole P1 symbols, from their own generator."""
    bursts = case.get("channel", {}).get("p1_bursts", [])
    rng = np.random.default_rng(case.get("seed", 1) + 2000)
    for burst in bursts:
        p1 = out.frames[burst["frame"]].p1
        margin = burst.get("margin", 0)
        power = out.power * 10 ** (burst.get("level_db", 10) / 10)
        samples = channel.burst_at(samples, p1.start - margin, 2048 + 2 * margin, power, rng)
    return samples


def symbol_at(out, point):
    """First guard sample of a symbol, or of a P1 when no symbol is named."""
    frame = out.frames[point["frame"]]
    if point.get("symbol", "p1") == "p1":
        return frame.p1.start
    return frame.symbols[point["symbol"]].start


def blank_signal(samples, out, spans, seed):
    """Signal removed over whole symbols, so only the added noise is left there.

    A span with level_db is filled with noise of that level against the
    signal power instead, from a generator of its own.
    """
    samples = np.array(samples, dtype=complex)
    rng = np.random.default_rng(seed + 3000)
    for span in spans:
        low = symbol_at(out, span["start"])
        high = symbol_at(out, span["end"]) if "end" in span else len(samples)
        samples[low:high] = 0
        if "level_db" in span:
            power = out.power * 10 ** (span["level_db"] / 10)
            samples[low:high] = ((rng.standard_normal(high - low) + 1j * rng.standard_normal(high - low))
                                 * np.sqrt(power / 2))
    return samples


def keep_p1s(samples, out):
    """Every sample outside the P1 symbols set to zero, so only the added
    noise follows each P1."""
    kept = np.zeros(len(samples), dtype=complex)
    for frame in out.frames:
        start = frame.p1.start
        kept[start:start + 2048] = samples[start:start + 2048]
    return kept


def gated_paths(samples, out, paths, doppler, path_from):
    """Paths that start at a given P1 or symbol, the others always on.

    path_from holds per path a frame index (its P1), a frame and symbol, or
    None for a path that is present from the first sample.
    """
    if len(path_from) != len(paths):
        raise ValueError("channel.path_from needs one entry per path")
    total = np.zeros(len(samples), dtype=complex)
    for index, (path, frame) in enumerate(zip(paths, path_from)):
        rate = None if doppler is None else [doppler[index]]
        one = channel.multipath(samples, [path], rate)
        if frame is not None:
            point = frame if isinstance(frame, dict) else {"frame": frame}
            one[:symbol_at(out, point)] = 0
        total += one
    return total


def step_position(out, step):
    """Elementary sample where a channel step starts: a P1 or a symbol's guard."""
    frame = out.frames[step["frame"]]
    symbol = step.get("symbol", "p1")
    if symbol == "p1":
        return frame.p1.start
    return next(s.start for s in frame.symbols if s.sym_idx == symbol)


def path_steps(samples, out, ch):
    """Change the gain of one path for the samples sent from a given P1 on.

    The step acts at the transmitter, so the echo of the last symbol before
    it keeps the old gain and the new gain starts with the P1 itself. A step
    with group 2 changes a path of the second transmitter group of a MISO
    frame.
    """
    steps = ch.get("path_steps", [])
    if not steps:
        return samples
    groups = {1: (out.samples, [(float(d), gain_of(g)) for d, g in ch.get("paths", [[0, 1]])])}
    if out.group2 is not None:
        groups[2] = (out.group2, [(float(d), gain_of(g)) for d, g in ch.get("paths2", ch.get("paths", [[0, 1]]))])
    gains = {group: [g for _, g in paths] for group, (_, paths) in groups.items()}
    for step in sorted(steps, key=lambda st: step_position(out, st)):
        group = step.get("group", 1)
        if group not in groups:
            raise ValueError("channel.path_steps names group %d, which is not sent" % group)
        sent, paths = groups[group]
        index = step["path"]
        start = step_position(out, step)
        source = np.zeros_like(sent)
        source[start:] = sent[start:]
        new = gain_of(step["gain"])
        samples = samples + (new - gains[group][index]) * channel.multipath(source, [(paths[index][0], 1.0)])
        gains[group][index] = new
    return samples


def phase_steps(samples, out, ch, undo=False):
    """Receiver phase hits: every sample from a symbol's guard on turns by a step.

    The floating-point model gets the same samples with the steps removed,
    so its reference equals a receiver that knows the common phase exactly.
    """
    angle = np.zeros(len(samples))
    for step in ch.get("phase_steps", []):
        angle[step_position(out, step):] += np.deg2rad(step["degrees"])
    if not np.any(angle):
        return samples
    return samples * np.exp((-1j if undo else 1j) * angle)


def carrier_steps(samples, out, ch):
    """Carrier offset steps that start at a sample inside a symbol.

    Each step adds a whole or fractional number of carriers of its frame's
    FFT from its first guard sample plus offset, with the phase kept
    continuous. Returns the samples and the steps as (elementary sample,
    cycles per sample), from which the float model removes them again.
    """
    applied = []
    if not ch.get("cfo_steps"):
        return samples, applied
    samples = np.array(samples, dtype=complex)
    for step in ch["cfo_steps"]:
        start = step_position(out, step) + int(step.get("offset", 0))
        freq = step["carriers"] / out.frames[step["frame"]].cfg.n
        samples[start:] *= np.exp(2j * np.pi * freq * np.arange(len(samples) - start))
        applied.append((start, freq))
    return samples, applied


def remove_carrier_steps(samples, times, applied):
    """Carrier steps taken out of input-rate samples at elementary times."""
    if not applied:
        return samples
    angle = np.zeros(len(samples))
    for start, freq in applied:
        angle += freq * np.maximum(times - start, 0.0)
    return samples * np.exp(-2j * np.pi * angle)


def build(case):
    """Transmitter, channel and down-converter for one case."""
    seed = case.get("seed", 1)
    rng = np.random.default_rng(seed + 1000)
    frames = frame_configs(case)
    ch = case.get("channel", {})
    dc = case.get("downconverter", {})

    out = tx.transmit(frames, seed=seed, lead=case.get("lead", 4000), tail=case.get("tail", 4000))
    samples = out.samples
    if case.get("noise_only", False):
        samples = np.zeros_like(samples)

    paths = [(float(d), gain_of(g)) for d, g in ch.get("paths", [[0, 1]])]
    doppler = ch.get("doppler")
    if out.group2 is not None:
        paths2 = [(float(d), gain_of(g)) for d, g in ch.get("paths2", ch.get("paths", [[0, 1]]))]
        samples = channel.two_groups(samples, out.group2, paths, paths2, doppler,
                                     ch.get("doppler2"))
    else:
        if doppler is not None and len(doppler) != len(paths):
            raise ValueError("channel.doppler needs one frequency per path")
        if "path_from" in ch:
            samples = gated_paths(samples, out, paths, doppler, ch["path_from"])
        elif paths != [(0.0, 1 + 0j)] or doppler:
            samples = channel.multipath(samples, paths, doppler)
    samples = path_steps(samples, out, ch)
    cfo = ch.get("cfo_carriers", 0.0) / frames[0].n
    if cfo or ch.get("cfo_ramp", 0.0):
        samples = channel.carrier_offset(samples, cfo, ch.get("cfo_ramp", 0.0))
    samples, stepped = carrier_steps(samples, out, ch)

    samples = blank_signal(samples, out, ch.get("blank", []), seed)
    if case.get("p1_only", False):
        samples = keep_p1s(samples, out)
    samples = phase_steps(samples, out, ch)

    noise_var = 0.0
    if ch.get("snr_db") is not None:
        noise_var = out.power / 10 ** (ch["snr_db"] / 10)
        samples = channel.awgn(samples, ch["snr_db"], out.power, rng)
    samples = p1_bursts(samples, case, out)
    if ch.get("bursts"):
        burst = ch["bursts"]
        samples, _ = channel.impulse_bursts(samples, burst["count"], burst["length"],
                                            out.power * 10 ** (burst.get("level_db", 10) / 10), rng)

    resampled, times = channel.downconvert(samples, dc.get("ratio", 1.4), dc.get("ppm", 0.0))
    level = dc.get("level_dbfs", DEFAULT_LEVEL)
    if case.get("noise_only", False):
        re_q, im_q, gain, clipped = channel.quantize(resampled, level)
    else:
        path_power = channel_power(case)
        re_q, im_q, gain, clipped = channel.quantize(resampled, level, out.power * path_power)
    ratio = dc.get("ratio", 1.4)

    # The float model gets the input without the carrier steps, so it gives
    # the cells of a receiver that removes each slip at once.
    float_input = remove_carrier_steps(resampled, times, stepped)
    front_end = float_rx.farrow_resample(float_input, ratio, len(samples), float_rx.front_start(ratio))
    front_end = phase_steps(front_end, out, ch, undo=True)
    return dict(frames=frames, tx=out, rx=front_end, rx_input=float_input, noise_var=noise_var,
                cfo=cfo, input=channel.pack_input(re_q, im_q), gain=gain, clipped=clipped)


def write_case(case, outdir):
    os.makedirs(outdir, exist_ok=True)
    regs = read_header()
    built = build(case)
    frames = built["frames"]
    tb = case.get("tb", {})

    with open(os.path.join(outdir, "input.hex"), "w") as handle:
        handle.write("".join("%06x\n" % v for v in built["input"]))

    host = host_script(case, frames, regs, len(built["input"]), built["tx"])
    for line in case.get("host_tail", []):
        host.lines.append(line)
    host.lines += flow_lines(case, built, regs)
    with open(os.path.join(outdir, "host.txt"), "w") as handle:
        handle.write(host.text())

    spacing = tb.get("spacing", 5)
    spacing_max = tb.get("spacing_max", spacing)
    samples = len(built["input"])
    cfg_lines = {
        "spacing": spacing,
        "spacing_max": spacing_max,
        "ready_pct": tb.get("ready_pct", 100),
        "seed": case.get("seed", 1),
        "mode": case.get("mode", "metric"),
        "max_cycles": tb.get("max_cycles", int(samples * spacing_max * CYCLE_MARGIN) + 200000),
        "tail_cycles": tb.get("tail_cycles", 200000),
        "open_end": int(any(seg.rotated and seg.fec_cells and seg.cons != "BPSK"
                            for cfg in frames for seg in cfg.segments)),
    }
    with open(os.path.join(outdir, "case.cfg"), "w") as handle:
        for key, value in cfg_lines.items():
            handle.write("%s = %s\n" % (key, value))

    save_model(case, built, outdir)
    if case.get("mode", "metric") == "bittrue":
        result = write_expect(case, built, outdir)
        if case.get("host", {}).get("mer_readback", False):
            host.lines += mer_lines(regs, result["symbols"], len(built["input"]))
            with open(os.path.join(outdir, "host.txt"), "w") as handle:
                handle.write(host.text())
    return built


def mer_lines(regs, symbols, input_samples, settle_clocks=100000):
    """MER_PTR, MER_LAST and the history after the last symbol, from the model."""
    host = HostScript(regs)
    words = [s["mer"] for s in symbols]
    depth = regs["ZB_MER_HIST_DEPTH"]
    history = [0] * depth
    for index, word in enumerate(words):
        history[index % depth] = word
    host.comment("MER registers after %d measured symbols" % len(words))
    host.wait_samples(input_samples)
    host.wait_clocks(settle_clocks)
    host.read(regs["ZB_REG_MER_PTR"], len(words) % depth, 0xFFFFFFFF)
    host.read(regs["ZB_REG_MER_LAST"], words[-1] if words else 0, 0xFFFFFFFF)
    for index, word in enumerate(history):
        host.read(regs["ZB_REG_MER_HIST0"] + 4 * index, word, 0xFFFFFFFF)
    return host.lines


def flow_lines(case, built, regs):
    """Sink stall and the overflow count read after the last sample."""
    host = HostScript(regs)
    ratio = case.get("downconverter", {}).get("ratio", 1.4)
    stall = case.get("host", {}).get("sink_stall")
    if stall:
        frame = built["tx"].frames[stall["frame"]]
        symbol = next(s for s in frame.symbols if s.sym_idx == stall["symbol"])
        host.comment("sink stall from the end of frame %d symbol %d" % (stall["frame"], stall["symbol"]))
        host.wait_samples(int((symbol.useful + symbol.n) * ratio))
        host.lines.append("STALL %d" % stall["clocks"])

    # register reads that must wait for the stall, in the form of host.reads
    for check in case.get("host", {}).get("reads_after_stall", []):
        addr, value, mask = register_check(regs, check["reg"], check["fields"])
        sample = event_sample(built["tx"], ratio, check)
        host.comment("%s after the stall" % check["reg"])
        host.wait_samples(len(built["input"]) if sample is None else sample)
        host.read(addr, value, mask)

    overflows = case.get("host", {}).get("expect_overflows")
    if overflows is not None:
        host.comment("input overflows over the whole input")
        host.wait_samples(len(built["input"]))
        host.read(regs["ZB_REG_CNT_OVERFLOW"], overflows, 0xFFFFFFFF)
        host.read(regs["ZB_REG_IRQ_STATUS"], regs["ZB_IRQ_OVERFLOW"] if overflows else 0,
                  regs["ZB_IRQ_OVERFLOW"])
    return host.lines


def write_expect(case, built, outdir):
    """expect.hex from the bit-true chain."""
    values = np.asarray(built["input"], dtype=np.int64)
    in_re = (values & 0xFFF) - ((values & 0x800) << 1)
    in_im = ((values >> 12) & 0xFFF) - (((values >> 12) & 0x800) << 1)
    dc = case.get("downconverter", {})
    ratio = int(round(dc.get("ratio", 1.4) * (1 << 28)))
    case_host = case.get("host", {})
    regs = read_header()
    noise_var = (noise_var_word(case, built["frames"][0]) if "noise_var" in case_host
                 else regs["ZB_NOISE_VAR_RESET"])
    threshold = case_host.get("p1_thresh", regs["ZB_P1_THRESH_RESET"])
    result = rx_chain.run(in_re, in_im, built["frames"], ratio, case_host.get("nco_freq", 0), noise_var,
                          p1_threshold=threshold & 0xFFFF, s_threshold=threshold >> 16,
                          p1_range=min(case_host.get("p1_range", regs["ZB_P1_RANGE_RESET"]), 32),
                          cell_form=case_host.get("cell_form", False),
                          hold_noise=case_host.get("hold_noise", False),
                          spacing=case.get("tb", {}).get("spacing", 5),
                          advance=case_host.get("win_advance", regs["ZB_WIN_ADVANCE_RESET"]),
                          l1pre_cells=case_host.get("l1pre_cells", regs["ZB_L1PRE_RESET"]))
    if result["note"]:
        raise RuntimeError("bit-true chain: " + result["note"])
    with open(os.path.join(outdir, "expect.hex"), "w") as handle:
        for llr_i, llr_q, user, last in result["beats"]:
            handle.write(eq_demap.beat_line(llr_i, llr_q, user, last) + "\n")
    return result


def save_model(case, built, outdir):
    """Expected symbols and float-model results for the checker."""
    out = built["tx"]
    # A case with no T2 symbol on air (noise, or a FEF alone) expects no beat.
    symbols = out.symbols()
    silent = case.get("noise_only", False) or case.get("p1_only", False) or not symbols
    expect = dict(case=np.array(yaml.safe_dump(case)), noise_only=int(silent))
    table = np.array([[s.frame_idx, SLOT_CODE[s.slot], s.sym_idx, s.cell_base, s.cells] for s in symbols],
                     dtype=np.int64).reshape(-1, 5)
    expect["symbols"] = table
    expect["useful"] = np.array([s.useful for s in symbols], dtype=np.float64)
    expect["guard_len"] = np.array([s.g for s in symbols], dtype=np.int64)
    expect["fft_len"] = np.array([s.n for s in symbols], dtype=np.int64)
    expect["data_carriers"] = (np.concatenate([np.flatnonzero(s.cls == tx.CAR_DATA) for s in symbols])
                               if symbols else np.zeros(0, np.int64))

    if not silent:
        # A receiver held to NOISE_VAR weights its LLRs by that variance, so
        # the float model takes the same one when the channel adds no noise.
        noise_var = built["noise_var"]
        host = case.get("host", {})
        if not noise_var and host.get("hold_noise", False) and "snr_for_noise_var" in host:
            noise_var = out.power / 10 ** (host["snr_for_noise_var"] / 10)
        if out.group2 is not None:
            if float_loops(case, built) is not None:
                raise ValueError("a MISO case must hold the loops")
            result = eq_demap.receive_miso(built["rx"], out, noise_var, cfo=built["cfo"],
                                           window_offset=float_window_offset(case, built["frames"][0]),
                                           remove_slope="float_window_offset" in case,
                                           reference=lambda cfg, grid: miso_reference(case, cfg, grid))
        else:
            result = float_rx.receive(built["rx"], out, noise_var, cfo=built["cfo"],
                                      window_offset=lambda cfg: float_window_offset(case, cfg),
                                      loops=float_loops(case, built),
                                      remove_slope="float_window_offset" in case)
        received = [f for f in out.frames if f.symbols]
        measured = measured_csi(out, result)
        gains = channel_gain(out, result)
        unbiased = getattr(result, "unbiased", [None] * len(received))
        float_csi = getattr(result, "csi", [None] * len(received))
        for frame, cells, llrs, points, weights in zip(received, result.cells, result.llr, unbiased, float_csi):
            index = frame.frame_idx
            if points is not None and weights is not None:
                expect["unb%d" % index] = points
                expect["fcsi%d" % index] = weights
            expect["csi%d" % index] = measured[index]
            expect["gain%d" % index] = gains[index]
            expect["tx%d" % index] = frame.cells
            expect["eq%d" % index] = cells
            flat = np.full((len(frame.cells), 8), np.nan)
            starts = [s.start for s in frame.cfg.segments] + [len(frame.cells)]
            for seg_index, llr in enumerate(llrs):
                if llr is None:
                    continue
                low = min(starts[seg_index], len(frame.cells))
                flat[low:low + llr.shape[0], :llr.shape[1]] = llr
            expect["llr%d" % index] = flat
    np.savez_compressed(os.path.join(outdir, "model.npz"), **expect)


def float_window_offset(case, cfg):
    """Window start against the useful part: the middle of the ISI-free zone.

    The zone comes from the true path delays of the channel (both groups in
    MISO), so the float model is not hurt by ISI from its first symbol on.
    """
    if "float_window_offset" in case:
        return case["float_window_offset"]
    ch = case.get("channel", {})
    delays = [float(d) for d, _ in ch.get("paths", [[0, 1]])]
    delays += [float(d) for d, _ in ch.get("paths2", [])]
    low, high = window.isi_free_zone(cfg.g, delays)
    return int(np.floor(0.5 * (low + high) + 0.5))


def miso_reference(case, cfg, grid):
    """MISO phase reference of the float model, from the delay profile of the
    first P2 symbol of the frame, read about the power-weighted mean delay of
    the paths."""
    if "float_window_offset" in case:
        return 0
    threshold = read_header()["ZB_DP_CFG_RESET"] >> 16
    ch = case.get("channel", {})
    paths = [(float(d), abs(gain_of(g)) ** 2) for d, g in ch.get("paths", [[0, 1]]) + ch.get("paths2", [])]
    mean = sum(d * p for d, p in paths) / max(sum(p for _, p in paths), 1e-30)
    return window.miso_reference(cfg.n, cfg.guard, cfg.g, grid, float_window_offset(case, cfg), threshold,
                                 mean)


def float_loops(case, built):
    """Tracked front end for the float model unless the case holds the loops."""
    if case.get("host", {}).get("hold_loops", False):
        return None
    # A stream cut by noise would steer the float loops away while the
    # design restarts them at its next acquisition, so such a case may hold them.
    dc = case.get("downconverter", {})
    scale = cell_amplitude(built["frames"][0], dc.get("level_dbfs", DEFAULT_LEVEL),
                           built["tx"].power * channel_power(case))
    return dict(input=built["rx_input"], ratio=dc.get("ratio", 1.4), hold=case.get("float_hold_loops", False),
                floor=float_rx.PRODUCT_FLOOR / scale ** 2)


def channel_gain(out, result):
    """Per-cell channel power of the float estimate over its symbol mean, in dB."""
    by_frame = {}
    for sym, fields in zip(out.symbols(), result.symbols):
        power = np.abs(fields["h"][sym.cls == tx.CAR_DATA]) ** 2
        mean = max(float(np.mean(power)), 1e-30)
        by_frame.setdefault(sym.frame_idx, []).append(10 * np.log10(np.maximum(power, 1e-30) / mean))
    return {index: np.concatenate(parts) for index, parts in by_frame.items()}


def decided_cells(cfg, low, high):
    """Frame cells from low to high that enter the error power.

    A cell of a rotated entry (rotated, QPSK to 256QAM, fec_cells not 0) is
    never decided, whatever its output form, and neither is a cell of a
    MISO frame or of an equalized-cell entry.
    """
    mask = np.zeros(max(high - low, 0), dtype=bool)
    if cfg.miso:
        return mask
    for index in range(low, high):
        seg = next((s for s in reversed(cfg.segments) if s.start <= index), None)
        if seg is None or seg.cell_form:
            continue
        mask[index - low] = not (seg.rotated and seg.cons != "BPSK" and seg.fec_cells)
    return mask


def measured_csi(out, result):
    """Per-cell |H|^2 over the error power of the latest earlier symbol with a
    decided cell.

    The equalizer measures its noise variance on the decided cells of that
    symbol against the channel estimate, so estimation error counts as noise.
    The float model does the same with the transmitted points, and a symbol
    with no such symbol before it has no value (NaN).
    """
    symbols = out.symbols()
    by_frame = {}
    previous = None
    for sym, fields in zip(symbols, result.symbols):
        data = sym.cls == tx.CAR_DATA
        h = fields["h"][data]
        error = fields["y"][data] - h * sym.carriers[data]
        if previous is None:
            csi = np.full(int(np.sum(data)), np.nan)
        else:
            csi = np.abs(h) ** 2 / previous
        by_frame.setdefault(sym.frame_idx, []).append(csi)
        counted = decided_cells(out.frames[sym.frame_idx].cfg, sym.cell_base, sym.cell_base + len(h))
        if np.any(counted):
            previous = max(float(np.mean(np.abs(error[counted]) ** 2)), 1e-30)
    return {index: np.concatenate(parts) for index, parts in by_frame.items()}


# =============================================================================
# Sweeps
# =============================================================================
# Input rate of 12.8 MHz (a strobe every 5 clocks) over the elementary rate
# of each channel bandwidth
BANDWIDTH_RATIO = {"1.7": 12.8 * 71 / 131, "5": 2.24, "6": 12.8 * 7 / 48, "7": 1.6, "8": 1.4,
                   "10": 1.12}
SWEEP_COLUMNS = ("name", "seed", "size", "guard", "dx", "dy", "cons", "bandwidth", "l_data")


def rotated_segments(frame, cons, fec_cells):
    """Whole rotated FEC blocks over the data symbols, the rest unrotated.

    P2 is left unrotated and the rotated run ends on a block boundary, so no
    rotated cell waits across a frame end for a partner that never comes.
    """
    cfg = tx.FrameConfig(**dict(frame, segments=[{"start": 0, "cons": cons}]))
    counts = tx.data_cells_per_symbol(cfg)
    p2_cells = int(sum(c for (slot, _), c in zip(cfg.symbol_plan(), counts) if slot == "P2"))
    end = p2_cells + (int(sum(counts)) - p2_cells) // fec_cells * fec_cells
    return [{"start": p2_cells, "cons": cons, "rotated": True, "fec_cells": fec_cells},
            {"start": end, "cons": cons}]


def expand(sweep):
    """Case dicts of a sweep file: a base case and one row per case."""
    cases = []
    for row in sweep["cases"]:
        if len(row) != len(SWEEP_COLUMNS):
            raise ValueError("sweep row %s needs %d columns" % (row, len(SWEEP_COLUMNS)))
        values = dict(zip(SWEEP_COLUMNS, row))
        case = yaml.safe_load(yaml.safe_dump(sweep["base"]))
        case["name"] = values["name"]
        case["seed"] = values["seed"]
        cons = str(values["cons"])
        frame = dict(case.get("frame", {}), size=values["size"], guard=values["guard"],
                     dx=values["dx"], dy=values["dy"], l_data=values["l_data"])
        frame["segments"] = [{"start": 0, "cons": "BPSK"}, {"start": 600, "cons": cons.lstrip("R")}]
        if cons.startswith("R"):
            frame["segments"] += rotated_segments(frame, cons.lstrip("R"), sweep.get("fec_cells", 800))
        case["frame"] = frame

        # The last symbols of the last frame wait for the missing P1 after it,
        # so the tail holds a P1 window and a few symbols of the largest size.
        case["tail"] = max(case.get("tail", 0), 3 * fft_n(values["size"]) + 2048)
        case.setdefault("downconverter", {})["ratio"] = round(BANDWIDTH_RATIO[str(values["bandwidth"])], 9)
        case["bandwidth_mhz"] = values["bandwidth"]
        cases.append(case)
    return cases


def main(argv):
    if len(argv) == 4 and argv[1] == "--expand":
        with open(argv[2]) as handle:
            sweep = yaml.safe_load(handle)
        os.makedirs(argv[3], exist_ok=True)
        for case in expand(sweep):
            with open(os.path.join(argv[3], case["name"] + ".yaml"), "w") as handle:
                handle.write("# generated by zb_model.cases --expand from %s\n" % os.path.basename(argv[2]))
                yaml.safe_dump(case, handle, sort_keys=False)
        return 0
    if len(argv) != 3:
        print("usage: python3 -m zb_model.cases <case.yaml> <outdir>")
        print("       python3 -m zb_model.cases --expand <sweep.yaml> <yaml-dir>")
        return 2
    with open(argv[1]) as handle:
        case = yaml.safe_load(handle)
    built = write_case(case, argv[2])
    print("%s: %d input samples, %d frames, %d clipped" % (
        case.get("name", argv[1]), len(built["input"]), len(built["frames"]), built["clipped"]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
