# =============================================================================
# rx_chain.py : bit-true receiver chain for steady single-mode cases
# =============================================================================
"""Bit-true receiver chain built from the unit models.

It covers the case of the top-level bit-true test: one FFT size and guard,
a bank committed before the first P1, no FEF, loops and noise held, and no
backpressure effects on content. The frame plan follows the Interface
Specification, section 9 (symbols from first_sym of the guard search in the
acquisition frame, then every symbol, P1 slots between frames).

Pilot tracking adds to the NCO word only the fraction of the P1 result that
starts acquisition (Interface Specification, 9.1). The input strobe at which
that load takes effect follows from the latencies of the documents: the TD
sample leaves input conditioning 23 clocks after its strobe (Input
Conditioning, 6), reaches the peak search 38 clocks later (P1 Detector, 4.1),
the result leaves RESULT_CLOCKS after the decision (P1 Detector, 4.1), the
NCO is loaded one clock after that (Pilot Tracking, 6.1), and the new word is
used from the first strobe on a later clock (Input Conditioning, 5). The
integer offset is loaded at the first tick, two clocks after the boundary
sample (Window Control, 6.2).
"""

import numpy as np

from . import FFT_LOG2, GUARD_CODE, carriers
from . import chan_est, eq_demap, frame, input_cond, p1, pilot_track, window
from . import fft
from .tx import data_cells_per_symbol

TD_LATENCY = 23
SEARCH_LATENCY = 38
RESULT_CLOCKS = p1.WINDOW_CLOCKS + 1
TICK_LATENCY = 2
FIRST_FRAME_INDEX = 0
RESULT_MARGIN = 1000
P1_TOLERANCE = 32

# =============================================================================
# Time-domain stream with the NCO loads of acquisition
# =============================================================================


def later_strobe(source, sample, clocks, spacing):
    """Input strobe of the first strobe after a load made clocks after sample."""
    return int(source[sample]) + clocks // spacing + 1


def td_stream(in_re, in_im, ratio, host_freq, loads):
    """TD samples; loads maps an input strobe to an NCO word."""
    cond = input_cond.InputCond(ratio=ratio, freq=host_freq)
    return cond.run(in_re, in_im, {n: (None, word) for n, word in loads.items()})


def search_mask(count, acq_end, plan_slots, size, guard_code, advance, first_sym):
    """search_en per TD sample: SEARCH up to acquisition, then P1 windows."""
    mask = np.zeros(count, dtype=bool)
    if acq_end is None:
        mask[:] = True
        return mask
    mask[:acq_end + p1.HOLD + 1] = True
    g = window.guard_len(size, guard_code)
    starts = window.window_starts(acq_end, size, guard_code, [s[0] for s in plan_slots], advance,
                                  first_sym)
    for index, (slot, boundary, _) in enumerate(starts):
        if slot != "P1" or index == 0:
            continue
        stop = min(count, boundary + 2048 + g + P1_TOLERANCE + p1.HOLD + RESULT_MARGIN)
        mask[starts[index - 1][1]:stop] = True
    return mask


def acquire(in_re, in_im, ratio, host_freq, spacing, p1_threshold, s_threshold, p1_range,
            frames, advance, max_rounds=12):
    """TD stream after the NCO loads of acquisition, with the P1 results."""
    tables = p1.team_tables()
    cfg = frames[0]
    guard_code = GUARD_CODE[cfg.guard]
    loads = {}
    for _ in range(max_rounds):
        td_re, td_im, source, _ = td_stream(in_re, in_im, ratio, host_freq, loads)
        corr = p1.correlate(td_re, td_im)

        # acquisition P1 with the search always enabled
        strobes = np.arange(len(td_re)) * (spacing * ratio / (1 << 28))
        mask = search_mask(len(td_re), None, [], cfg.size, 0, advance, 2)
        decided = p1.decisions(corr, p1_threshold, mask, strobes)
        results = [p1.decode(corr, pk, tables, p1_range, s_threshold)
                   for pk, abandoned in decided if not abandoned]
        acq = next((r for r in results if r["ok"] and r["s1"] in (0, 1)), None)
        first_sym = 2
        if acq is not None:
            first_sym = window.first_symbol_for(acq["s2"], guard_code)
            slots = frame.symbol_plan(frames, first_sym)
            mask = search_mask(len(td_re), acq["end_idx"], slots, cfg.size, guard_code, advance,
                               first_sym)
            decided = p1.decisions(corr, p1_threshold, mask, strobes)
            results = [p1.decode(corr, pk, tables, p1_range, s_threshold)
                       for pk, abandoned in decided if not abandoned]

        # fraction of the acquisition result
        new_loads = {}
        if acq is not None and acq["peak"] + p1.HOLD < len(source):
            word = (host_freq + (acq["frac_off"] << 6)) & 0xFFFFFFFF
            clocks = TD_LATENCY + SEARCH_LATENCY + RESULT_CLOCKS + 1
            new_loads[later_strobe(source, acq["peak"] + p1.HOLD, clocks, spacing)] = word
        if acq is not None and acq["int_off"]:
            n = 1 << FFT_LOG2[cfg.size]
            first_boundary = acq["end_idx"] + first_sym * (n + window.guard_len(cfg.size, guard_code))
            strobe = later_strobe(source, first_boundary, TD_LATENCY + TICK_LATENCY + 1, spacing)
            base = [w for s, w in sorted(new_loads.items()) if s < strobe]
            int_word = (acq["int_off"] << 22) & 0xFFFFFFFF
            new_loads = {s: ((w + int_word) & 0xFFFFFFFF if s >= strobe else w)
                         for s, w in new_loads.items()}
            new_loads[strobe] = ((base[-1] if base else host_freq) + int_word) & 0xFFFFFFFF
        if new_loads == loads:
            return dict(td_re=td_re, td_im=td_im, source=source, acq=acq, results=results, loads=loads)
        loads = new_loads
    raise RuntimeError("NCO loads did not settle")


# =============================================================================
# Chain
# =============================================================================


def run(in_re, in_im, frames, ratio, host_freq=0, noise_var=1, p1_threshold=0x4000,
        s_threshold=0x8000, p1_range=8, banks=None, cell_form=False, hold_noise=True,
        spacing=5, advance=4, l1pre_cells=0x730):
    """Expected output beats for the input samples and frame configs."""
    cfg = frames[0]
    got = acquire(in_re, in_im, ratio, host_freq, spacing, p1_threshold, s_threshold, p1_range,
                  frames, advance)
    first = got["acq"]
    if first is None:
        return dict(beats=[], note="no P1 decoded")
    td_re = got["td_re"]
    td_im = got["td_im"]

    end = first["end_idx"]
    guard = window.search(td_re, td_im, end, first["s2"], 500)
    if not guard["found"]:
        return dict(beats=[], note="guard not found")
    if guard["guard"] != GUARD_CODE[cfg.guard]:
        return dict(beats=[], note="guard %d found, %s sent" % (guard["guard"], cfg.guard))

    slots = frame.symbol_plan(frames, guard["first_sym"])
    place = window.placement(td_re, td_im, end, first["s2"], guard["guard"])
    placed = window.window_starts(end, cfg.size, GUARD_CODE[cfg.guard], [s[0] for s in slots],
                                  place["advance"], guard["first_sym"], place["ready"])

    # every expected P1 must end within G + 32 samples of its predicted end
    reach = window.guard_len(cfg.size, GUARD_CODE[cfg.guard]) + P1_TOLERANCE
    for (slot, _, _), (_, boundary, _) in zip(slots, placed):
        if slot != "P1":
            continue
        ends = [r["end_idx"] for r in got["results"]
                if r["ok"] and abs(r["end_idx"] - boundary - 2048) <= reach]
        if boundary + 2048 + reach < len(td_re) and not ends:
            return dict(beats=[], note="P1 expected to end at %d not found" % (boundary + 2048))

    if banks is None:
        banks = {0: chan_est.bank_from_tables(cfg.size, cfg.guard, cfg.dx, cfg.dy, cfg.ext,
                                              cfg.boost_sp, cfg.boost_p2)}
    log2n = FFT_LOG2[cfg.size]
    n = 1 << log2n
    k_total = carriers(cfg.size, cfg.ext)
    entries = []
    seq = 0
    for (slot, frame_index, l), (_, _, start) in zip(slots, placed):
        if slot == "P1" or start is None:
            continue
        if start + n > len(td_re):
            break
        frame_cfg = frames[frame_index]
        re, im, _, _ = fft.transform(td_re[start:start + n], td_im[start:start + n], log2n, k_total)
        last = l == frame_cfg.symbol_plan()[-1][1]
        symbol = dict(slot=slot, sym_idx=l, frame_idx=FIRST_FRAME_INDEX + frame_index, bank=0,
                      size=cfg.size, ext=cfg.ext, dx=cfg.dx, dy=cfg.dy, seq=seq % 256, last=last,
                      re=re, im=im, tx_frame=frame_index, start=start)
        entries.append(chan_est.write_symbol(symbol, banks[0]))
        seq += 1

    sums = chan_est.diff_sums(entries)
    tracker = pilot_track.PilotTrack(banks)
    phases = {}
    for entry in entries:
        phases[entry["seq"]], _ = tracker.symbol(entry, sums.get(entry["seq"]))

    reader = chan_est.ChanEst(banks)
    cells = reader.read(entries, phases)

    demap = eq_demap.EqDemap(hold_noise=hold_noise, noise_var=noise_var, cell_form=cell_form,
                             l1pre_cells=l1pre_cells)
    beats = []
    symbols = []
    for entry, cell in zip(entries, cells):
        frame_cfg = frames[entry["tx_frame"]]
        base = cell_base(frame_cfg, entry["sym_idx"])
        segments = [(seg.start, "CELL" if seg.cell_form else seg.cons) for seg in frame_cfg.segments]
        desc = dict(slot=entry["slot"], sym_idx=entry["sym_idx"], frame_idx=entry["frame_idx"],
                    cell_base=base, bank_valid=True)
        symbol_beats, err = demap.symbol(cell["re"], cell["im"], cell["h_re"], cell["h_im"],
                                         np.full(len(cell["car"]), cell["phase"]), cell["car"],
                                         desc, segments)
        beats += symbol_beats
        mer = frame.mer_register(err["sig"], err["err"], err["sym_idx"], err["frame_idx"])
        symbols.append(dict(entry=entry, cell=cell, err=err, base=base, mer=mer))
    return dict(beats=beats, symbols=symbols, p1=got["results"], guard=guard, loads=got["loads"],
                td_re=td_re, td_im=td_im, note="")


def bank_cells(cfg):
    """BANK_CELLS0 counts (P2, DATA) that the host writes for a frame."""
    plan = cfg.symbol_plan()
    counts = data_cells_per_symbol(cfg)
    c_p2 = next((c for (slot, _), c in zip(plan, counts) if slot == "P2"), 0)
    c_data = max((c for (slot, _), c in zip(plan, counts) if slot == "DATA"), default=0)
    return c_p2, c_data


def cell_base(frame_cfg, sym_idx):
    """Frame-cell index of the first data cell of symbol sym_idx."""
    c_p2, c_data = bank_cells(frame_cfg)
    return min(sym_idx, frame_cfg.n_p2) * c_p2 + max(sym_idx - frame_cfg.n_p2, 0) * c_data
