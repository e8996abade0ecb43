# =============================================================================
# rx_chain.py : bit-true receiver chain for steady single-mode cases
# =============================================================================
"""Bit-true receiver chain built from the unit models.

It covers the case of the top-level bit-true test: one FFT size and guard,
a bank committed before the first P1, no FEF, loops and noise held, no
backpressure effects on content. The frame plan follows the architecture
(symbols from index 2 of the acquisition frame, then every symbol, P1 slots
between frames). Two points are not given bit for bit by the unit documents
and are assumptions of this model:

- the input strobe at which the P1 fractional correction reaches the NCO
  (NCO_DELAY_STROBES after the strobe of the deciding sample),
- the frame index that the frame controller gives the acquisition frame
  (FIRST_FRAME_INDEX).
"""

import numpy as np

from . import FFT_LOG2, carriers
from . import chan_est, eq_demap, fft, frame, input_cond, p1, pilot_track, window
from .tx import CAR_DATA

NCO_DELAY_STROBES = 14
FIRST_FRAME_INDEX = 0
GUARD_CODES = {"1/128": 0, "1/32": 1, "1/16": 2, "19/256": 3, "1/8": 4, "19/128": 5, "1/4": 6}


def td_stream(in_re, in_im, ratio, host_freq, frac=None, decide_strobe=None):
    cond = input_cond.InputCond(ratio=ratio, freq=host_freq)
    loads = {}
    if frac:
        loads[decide_strobe + NCO_DELAY_STROBES] = (None, (host_freq + (frac << 6)) & 0xFFFFFFFF)
    return cond.run(in_re, in_im, loads)


def run(in_re, in_im, frames, ratio, host_freq=0, noise_var=1, p1_threshold=0x8000,
        s_threshold=0x4000, p1_range=8, banks=None, cell_form=False, hold_noise=True,
        backoff=0):
    """Expected output beats for the input samples and frame configs."""
    td_re, td_im, source, _ = td_stream(in_re, in_im, ratio, host_freq)
    corr = p1.correlate(td_re, td_im)
    found = p1.peaks(corr, p1_threshold)
    tables = p1.team_tables()
    results = [p1.decode(corr, pk, tables, p1_range, s_threshold) for pk in found]
    results = [r for r in results if r["ok"] and r["s1"] in (0, 1)]
    if not results:
        return dict(beats=[], note="no P1 decoded")

    first = results[0]
    frac = first["frac_off"]
    if frac:
        decide = int(source[first["end_idx"] - 1 + p1.HOLD])
        td_re, td_im, source, _ = td_stream(in_re, in_im, ratio, host_freq, frac, decide)
    int_off = first["int_off"]
    if int_off:
        return dict(beats=[], note="integer offset not modelled in the chain")

    cfg = frames[0]
    end = first["end_idx"]
    guard = window.search(td_re, td_im, end, first["s2"], 500)
    if not guard["found"]:
        return dict(beats=[], note="guard not found")
    if guard["guard"] != GUARD_CODES[cfg.guard]:
        return dict(beats=[], note="guard %d found, %s sent" % (guard["guard"], cfg.guard))

    slots = frame.symbol_plan(frames)
    placed = window.window_starts(end - backoff, cfg.size, GUARD_CODES[cfg.guard], [s[0] for s in slots])

    if banks is None:
        banks = {0: chan_est.bank_from_tables(cfg.size, cfg.guard, cfg.dx, cfg.dy, cfg.ext,
                                              cfg.boost_sp, cfg.boost_p2)}
    log2n = FFT_LOG2[cfg.size]
    n = 1 << log2n
    k_total = carriers(cfg.size, cfg.ext)
    entries = []
    seq = 0
    for (slot, frame_index, l), (_, _, start) in zip(slots, placed):
        if slot == "P1":
            continue
        if start + n > len(td_re):
            break
        frame_cfg = frames[frame_index]
        re, im, _, _ = fft.transform(td_re[start:start + n], td_im[start:start + n], log2n, k_total)
        last = l == frame_cfg.symbol_plan()[-1][1]
        symbol = dict(slot=slot, sym_idx=l, frame_idx=FIRST_FRAME_INDEX + frame_index, bank=0,
                      size=cfg.size, ext=cfg.ext, dx=cfg.dx, dy=cfg.dy, seq=seq % 256, last=last,
                      re=re, im=im, tx_frame=frame_index)
        entries.append(chan_est.write_symbol(symbol, banks[0]))
        seq += 1

    sums = chan_est.diff_sums(entries)
    tracker = pilot_track.PilotTrack(banks)
    phases = {}
    for entry in entries:
        phases[entry["seq"]], _ = tracker.symbol(entry, sums.get(entry["seq"]))

    reader = chan_est.ChanEst(banks)
    cells = reader.read(entries, phases)

    demap = eq_demap.EqDemap(hold_noise=hold_noise, noise_var=noise_var, cell_form=cell_form)
    beats = []
    symbols = []
    for entry, cell in zip(entries, cells):
        frame_cfg = frames[entry["tx_frame"]]
        plan = frame_cfg.symbol_plan()
        base = 0
        for s, x in plan:
            if x == entry["sym_idx"]:
                break
            base += int(np.sum(chan_est.classify(dict(entry, slot=s, sym_idx=x), banks[0]) == CAR_DATA))
        segments = [(seg.start, "CELL" if seg.cell_form else seg.cons) for seg in frame_cfg.segments]
        desc = dict(slot=entry["slot"], sym_idx=entry["sym_idx"], frame_idx=entry["frame_idx"],
                    cell_base=base, bank_valid=True)
        symbol_beats, err = demap.symbol(cell["re"], cell["im"], cell["h_re"], cell["h_im"],
                                         np.full(len(cell["car"]), cell["phase"]), cell["car"],
                                         desc, segments)
        beats += symbol_beats
        mer = frame.mer_register(err["sig"], err["err"], err["sym_idx"], err["frame_idx"])
        symbols.append(dict(entry=entry, cell=cell, err=err, base=base, mer=mer))
    return dict(beats=beats, symbols=symbols, p1=results, guard=guard, frac=frac, note="")
