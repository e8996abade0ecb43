# =============================================================================
# check.py : metric checker for testbench output
# =============================================================================

import os
import sys

import numpy as np
import yaml

from . import SLOT_CODE
from .cases import frame_configs
from .eq_demap import unpack_user
from .float_rx import matching_point, mer_db
from .tx import BITS_PER_CELL

LLR_UNIT = 16.0          # LLR LSBs per nat
DEFAULT_MER_MARGIN = 0.5
DEFAULT_AGREE = 0.999
DEFAULT_LLR_MARGIN = 1.0  # nats; float LLRs closer to zero are not compared
DEFAULT_BPSK_MARGIN = 0.05  # equalized amplitude for cells demapped with the defaults
DEFAULT_L1PRE = 0x730
DEFAULT_CSI_DB = 1.0  # dB, median per symbol against the float model
CSI_UNIT = 16.0  # tuser.csi LSBs per unit
CSI_DEFAULT_BIT = 59

SLOT_NAME = {v: k for k, v in SLOT_CODE.items()}


class Miss(Exception):
    pass


# =============================================================================
# Input
# =============================================================================


def read_cfg(path):
    cfg = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if "=" not in line:
                raise Miss("%s:%d: unparsed line" % (path, number))
            key, value = (part.strip() for part in line.split("=", 1))
            cfg[key] = value
    return cfg


def read_beats(path):
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) != 3 or len(parts[0]) != 8 or len(parts[1]) != 16 or parts[2] not in ("0", "1"):
                raise Miss("%s:%d: unparsed line '%s'" % (path, number, text))
            try:
                data = int(parts[0], 16)
                user = int(parts[1], 16)
            except ValueError:
                raise Miss("%s:%d: unparsed line '%s'" % (path, number, text))
            llr_i = data & 0xFFFF
            llr_q = (data >> 16) & 0xFFFF
            llr_i -= (llr_i & 0x8000) << 1
            llr_q -= (llr_q & 0x8000) << 1
            tags = unpack_user(user)
            tags["csi_default"] = (user >> CSI_DEFAULT_BIT) & 1
            beats.append((llr_i, llr_q, tags, int(parts[2])))
    return beats


def group_symbols(beats, open_end=False):
    """Beats per symbol; with open_end a last symbol without tlast is left out.

    The flow check of check_flow.cell_flow decides whether that open symbol
    is a rotated cell waiting for its partner.
    """
    symbols = []
    current = []
    for beat in beats:
        current.append(beat)
        if beat[3]:
            symbols.append(current)
            current = []
    if current and not open_end:
        raise Miss("%d beats after the last tlast" % len(current))
    return symbols


def rotated_blocks(frames):
    """A stream of these frames may end inside a rotated block."""
    return any(seg.rotated and seg.fec_cells and seg.cons != "BPSK" for cfg in frames for seg in cfg.segments)


def closing_beat(beat, cells):
    user = beat[2]
    return (bool(cells) and user["erased"] and beat[3] and cells[-1][0][2]["car"] == user["car"]
            and user["pair"] <= cells[-1][-1][2]["pair"])


# =============================================================================
# Checks
# =============================================================================


def cell_beats(symbol_beats):
    """Split the beats of one symbol into cells (a list of beat lists)."""
    cells = []
    for beat in symbol_beats:
        user = beat[2]
        if closing_beat(beat, cells):
            continue
        if user["pair"] == 0:
            cells.append([beat])
        else:
            if not cells or cells[-1][-1][2]["pair"] != user["pair"] - 1:
                raise Miss("bit pair %d out of order at carrier %d" % (user["pair"], user["car"]))
            cells[-1].append(beat)
    return cells


class Checker:
    def __init__(self, outdir):
        self.outdir = outdir
        self.model = np.load(os.path.join(outdir, "model.npz"), allow_pickle=False)
        self.case = yaml.safe_load(str(self.model["case"]))
        self.frames = frame_configs(self.case)
        self.check = self.case.get("check", {})
        self.table = self.model["symbols"]
        offsets = np.concatenate([[0], np.cumsum(self.table[:, 4])]) if len(self.table) else [0]
        self.carrier_offsets = offsets
        self.open_end = rotated_blocks(self.frames)
        self.report = []

    def expected_symbol(self, frame, sym_idx):
        rows = np.flatnonzero((self.table[:, 0] == frame) & (self.table[:, 2] == sym_idx))
        if len(rows) != 1:
            return None
        row = rows[0]
        cars = self.model["data_carriers"][self.carrier_offsets[row]:self.carrier_offsets[row + 1]]
        return self.table[row], cars

    def segment(self, frame, cell):
        cfg = self.frames[frame]
        found = cfg.segments[0]
        for seg in cfg.segments:
            if seg.start <= cell:
                found = seg
        return found

    def expected_forms(self, frame, row, count):
        """Constellation or CELL per cell, for the bank and for the defaults."""
        host = self.case.get("host", {})
        forced = host.get("cell_form", False)
        bank = []
        default = []
        l1pre = host.get("l1pre_cells", DEFAULT_L1PRE)
        for index in range(count):
            cell = int(row[3]) + index
            seg = self.segment(frame, cell)
            bank.append("CELL" if forced or seg.cell_form else seg.cons)
            if SLOT_NAME[int(row[1])] == "P2" and cell < l1pre and not forced:
                default.append("BPSK")
            else:
                default.append("CELL")
        forms = {"bank": bank}
        if SLOT_NAME[int(row[1])] == "P2":
            forms["default"] = default
        return forms

    def pick_mode(self, forms, cells, key, slot):
        """Segment set that the beats of a symbol follow."""
        reason = None
        for mode, expected in forms.items():
            problem = None
            for index, (cons, cell) in enumerate(zip(expected, cells)):
                want_form = int(cons == "CELL")
                pairs = 1 if cons == "CELL" else max(1, BITS_PER_CELL[cons] // 2)
                if cell[0][2]["cell_form"] != want_form or len(cell) != pairs:
                    problem = ("frame %d symbol %d carrier %d: %d beats, cell form %d; expected %d, %d (%s)"
                               % (key + (cell[0][2]["car"], len(cell), cell[0][2]["cell_form"], pairs,
                                         want_form, mode)))
                    break
            if problem is None:
                return mode
            reason = reason or problem
        raise Miss(reason)

    def align_frames(self, symbols):
        """TX frame of the first delivered frame, matched on content."""
        # A symbol whose channel estimate had no pilot occurrence leaves with
        # every value 0 and matches any frame, so the first symbol with a
        # value is matched.
        first = next((s for s in symbols if any(beat[0] or beat[1] for beat in s)), symbols[0])
        user = first[0][2]
        best = None
        for frame in range(len(self.frames)):
            expected = self.expected_symbol(frame, user["sym_idx"])
            if expected is None:
                continue
            row, cars = expected
            tx_cells = self.model["tx%d" % frame][row[3]:row[3] + row[4]]
            cells = cell_beats(first)
            count = min(len(cells), len(tx_cells))
            got = np.array([c[0][0] + 1j * c[0][1] for c in cells[:count]], dtype=complex)
            score = np.mean(np.sign(got.real) == np.sign(tx_cells[:count].real)) if count else 0
            if best is None or score > best[0]:
                best = (score, frame)
        if best is None:
            raise Miss("first delivered symbol %d matches no transmitted symbol" % user["sym_idx"])
        if self.check.get("fef_keeps_index", False):
            return self.t2_frames().index(best[1]) - user["frame_idx"]
        return best[1] - user["frame_idx"]

    def t2_frames(self):
        """Transmitted frames that are not FEF intervals."""
        return [index for index, cfg in enumerate(self.frames) if not cfg.fef]

    def tx_frame(self, frame):
        """A FEF takes no frame index, so count only the T2 frames when asked."""
        if not self.check.get("fef_keeps_index", False):
            return frame
        t2 = self.t2_frames()
        return t2[frame] if 0 <= frame < len(t2) else len(self.frames)

    def run(self):
        beats = read_beats(os.path.join(self.outdir, "out.hex"))
        if int(self.model["noise_only"]):
            if beats:
                raise Miss("%d beats delivered without a signal" % len(beats))
            self.report.append("no beat delivered")
            return

        symbols = group_symbols(beats, self.open_end)
        if not symbols:
            raise Miss("no symbol delivered")
        frame_shift = self.align_frames(symbols)
        seen = set()
        mer_rtl = []
        mer_ref = []
        mer_float = []
        mer_symbols = []
        by_symbol = {}
        llr_by_symbol = {}
        by_carrier = {}
        agree = 0
        compared = 0
        skipped = 0
        faded = 0
        early = 0
        mer_from = self.check.get("mer_from_frame", 0)
        erased = 0
        llr_margin = self.check.get("llr_margin", DEFAULT_LLR_MARGIN)
        llr_low = self.check.get("llr_from_frame", 0)
        llr_high = self.check.get("llr_to_frame", len(self.frames) - 1)
        llr_outside = 0
        llr_misses = {}

        beyond = 0
        data_frames = set()
        p2_only = self.check.get("p2_only", False)
        csi_dev = []
        csi_flagged = []
        for order, symbol in enumerate(symbols):
            user = symbol[0][2]
            frame = user["frame_idx"] + frame_shift
            frame -= sum(1 for gap in self.check.get("frame_gaps", []) if frame > gap)
            frame = self.tx_frame(frame)
            key = (frame, user["sym_idx"])

            # The receiver flywheels over the missing P1 after the last frame
            # and may deliver symbols of the tail, which carries no frame.
            if frame >= len(self.frames):
                beyond += 1
                continue
            for beat in symbol:
                tag = beat[2]
                if (tag["frame_idx"], tag["sym_idx"], tag["slot"]) != (user["frame_idx"], user["sym_idx"], user["slot"]):
                    raise Miss("frame %d symbol %d: tags change inside the symbol" % key)
                if tag["aborted"]:
                    raise Miss("frame %d symbol %d: aborted beat" % key)
            if key in seen:
                raise Miss("frame %d symbol %d delivered twice" % key)
            if seen and key < max(seen):
                raise Miss("frame %d symbol %d out of order" % key)
            seen.add(key)
            expected = self.expected_symbol(*key)
            if expected is None:
                raise Miss("frame %d symbol %d was not transmitted" % key)
            row, cars = expected
            if SLOT_NAME[int(row[1])] != SLOT_NAME.get(user["slot"], "?"):
                raise Miss("frame %d symbol %d: slot %d, expected %d" % (key + (user["slot"], row[1])))
            if p2_only and SLOT_NAME[int(row[1])] != "P2":
                raise Miss("frame %d symbol %d: %s symbol delivered without a matching bank"
                           % (key + (SLOT_NAME[int(row[1])],)))

            # Erased cells and a symbol closed early are checked by the flow check.
            cells = cell_beats(symbol)
            got_cars = np.array([c[0][2]["car"] for c in cells])
            if closing_beat(symbol[-1], cell_beats(symbol[:-1])):
                cars = cars[:len(got_cars)]
            if len(got_cars) != len(cars):
                raise Miss("frame %d symbol %d: %d cells, expected %d" % (key + (len(got_cars), len(cars))))
            if np.any(got_cars != cars):
                first = int(np.flatnonzero(got_cars != cars)[0])
                raise Miss("frame %d symbol %d: cell %d on carrier %d, expected %d"
                           % (key + (first, got_cars[first], cars[first])))

            tx_cells = self.model["tx%d" % frame][row[3]:row[3] + row[4]]
            eq_cells = self.model["eq%d" % frame][row[3]:row[3] + row[4]]
            zf_key = "unb%d" % frame
            zf_cells = self.model[zf_key][row[3]:row[3] + row[4]] if zf_key in self.model else eq_cells
            llr_ref = self.model["llr%d" % frame][row[3]:row[3] + row[4]]
            forms = self.expected_forms(frame, row, len(cells))
            mode = self.pick_mode(forms, cells, key, user["slot"])
            gain = None
            if "mer_gain_db" in self.check:
                gain = self.model["gain%d" % frame][row[3]:row[3] + row[4]]
            for index, cell in enumerate(cells):
                cons = forms[mode][index]
                tag = cell[0][2]
                if tag["erased"]:
                    erased += 1
                    continue
                if cons == "CELL":
                    float_point = matching_point(eq_cells[index], zf_cells[index], tag["csi_default"])
                    if gain is not None and gain[index] < self.check["mer_gain_db"]:
                        faded += 1
                        continue
                    got_list, sent_list, float_list = by_symbol.setdefault(key, ([], [], []))
                    got_list.append((cell[0][0] + 1j * cell[0][1]) / 4096.0)
                    sent_list.append(tx_cells[index])
                    float_list.append(float_point)
                    errors = by_carrier.setdefault(tag["car"], [0.0, 0.0, 0.0, 0])
                    errors[0] += abs(got_list[-1] - tx_cells[index]) ** 2
                    errors[1] += abs(float_point - tx_cells[index]) ** 2
                    errors[2] += abs(tx_cells[index]) ** 2
                    errors[3] += 1
                    if frame < mer_from:
                        early += 1
                        continue
                    mer_rtl.append((cell[0][0] + 1j * cell[0][1]) / 4096.0)
                    mer_ref.append(tx_cells[index])
                    mer_float.append(float_point)
                    continue
                if not llr_low <= frame <= llr_high:
                    llr_outside += 1
                    continue
                bits = BITS_PER_CELL[cons]
                got = []
                for beat in cell:
                    got += [beat[0], beat[1]]
                got = np.array(got[:bits], dtype=float) / LLR_UNIT
                if mode == "bank":
                    ref = llr_ref[index, :bits]
                    if np.any(np.isnan(ref)):
                        raise Miss("frame %d symbol %d carrier %d: no model LLR" % (key + (tag["car"],)))
                    sure = np.abs(ref) >= llr_margin
                else:
                    ref = np.array([eq_cells[index].real])
                    sure = np.abs(ref) >= DEFAULT_BPSK_MARGIN
                # A zero LLR agrees with no sure reference, and a cell with no
                # sure bit is left out rather than counted as agreeing.
                if not np.any(sure):
                    skipped += 1
                    continue
                compared += 1
                same = bool(np.all(np.sign(got[sure]) == np.sign(ref[sure])))
                agree += same
                counts = llr_by_symbol.setdefault(key, [0, 0, 0, 0])
                counts[0] += 1
                counts[1] += same
                counts[2] += cons == "BPSK"
                counts[3] += cons == "BPSK" and not same
                if not same:
                    llr_misses[key] = llr_misses.get(key, 0) + 1
            if user["slot"] == SLOT_CODE["DATA"]:
                data_frames.add(frame)
            mer_symbols.append((key, len(mer_rtl)))
            if "csi_db" in self.check:
                self.check_csi(symbol, cells, frame, row, key, order, csi_dev, csi_flagged)

        if "data_by_frame" in self.check:
            if not any(f <= self.check["data_by_frame"] for f in data_frames):
                raise Miss("no data symbol delivered by frame %d" % self.check["data_by_frame"])
            self.report.append("first data symbol in frame %d, target frame %d or earlier: ok"
                               % (min(data_frames), self.check["data_by_frame"]))
        first, last = self.check_complete(seen, frame_shift)
        cells = sum(len(cell_beats(s)) for s in symbols)
        self.report.append("cell order and count: %d symbols, %d cells, %d beats, every symbol of frames "
                           "%d to %d in carrier order, target every cell once: ok"
                           % (len(symbols) - beyond, cells, len(beats), first, last))
        if beyond:
            self.report.append("%d symbols after the last transmitted frame not compared" % beyond)
        if erased:
            self.report.append("%d erased cells left out of the MER and LLR figures" % erased)

        margin = self.check.get("mer_margin", DEFAULT_MER_MARGIN)
        late = []
        if mer_rtl:
            rtl = mer_db(np.array(mer_rtl), np.array(mer_ref))
            ref = mer_db(np.array(mer_float), np.array(mer_ref))
            verdict = "ok" if rtl >= ref - margin else "MISS"
            if faded:
                self.report.append("%d equalized cells with a float channel power below %.1f dB of the "
                                   "symbol mean left out of the MER" % (faded, self.check["mer_gain_db"]))
            if early:
                self.report.append("%d equalized cells of frames before frame %d left out of the MER"
                                   % (early, mer_from))
            self.report.append("MER %.2f dB over %d cells, float model %.2f dB, target %.2f dB or more "
                               "(model - %.2f dB): %s"
                               % (rtl, len(mer_rtl), ref, ref - margin, margin, verdict))
            if verdict != "ok":
                late.append("MER %.2f dB is more than %.2f dB below the float model (%.2f dB)" % (rtl, margin, ref))
        elif "mer_margin" in self.check:
            raise Miss("MER target set but no equalized cell delivered")
        else:
            self.report.append("MER not measured, no equalized cell (target model - %.2f dB)" % margin)

        # The symbol and carrier figures are reported even when the MER of
        # the whole run misses.
        steps = []
        if "mer_symbol_margin" in self.check:
            steps.append(lambda: self.check_symbol_mer(mer_symbols, mer_rtl, mer_ref, mer_float))
        for span in self.check.get("symbol_mer", []):
            steps.append(lambda span=span: self.check_symbol_span(span, by_symbol))
        for span in self.check.get("symbol_llr", []):
            steps.append(lambda span=span: self.check_llr_span(span, llr_by_symbol))
        if "centre_band" in self.check:
            steps.append(lambda: self.check_centre(by_carrier))
        if "csi_db" in self.check:
            steps.append(lambda: self.report_csi(csi_dev, csi_flagged))
        for step in steps:
            try:
                step()
            except Miss as miss:
                late.append(str(miss))
        if late:
            raise Miss("; ".join(late))

        need = self.check.get("llr_agree", DEFAULT_AGREE)
        if llr_outside:
            self.report.append("%d LLR cells outside frames %d to %d left out of the sign agreement"
                               % (llr_outside, llr_low, llr_high))
        if llr_misses and ("llr_from_frame" in self.check or "llr_to_frame" in self.check):
            self.report.append("cells with a wrong LLR sign per symbol: %s"
                               % ", ".join("frame %d symbol %d %d" % (key + (count,))
                                           for key, count in sorted(llr_misses.items())))
        if compared:
            rate = agree / compared
            verdict = "ok" if rate >= need else "MISS"
            self.report.append("LLR signs agree on %.5f of %d cells (float LLRs within %.1f nat of 0 "
                               "skipped, %d cells with none left), target %.5f or more: %s"
                               % (rate, compared, llr_margin, skipped, need, verdict))
            if verdict != "ok":
                raise Miss("LLR sign agreement %.5f below %.5f" % (rate, need))
        elif "llr_agree" in self.check:
            raise Miss("LLR target set but no LLR cell delivered")
        else:
            self.report.append("LLR signs not measured, no LLR cell (target %.5f)" % need)
        if not mer_rtl and not compared:
            raise Miss("no cell compared")

    def check_symbol_mer(self, ends, got, sent, model):
        """MER of every symbol against the float model on the same symbol."""
        margin = self.check["mer_symbol_margin"]
        got, sent, model = np.array(got), np.array(sent), np.array(model)
        worst = None
        low = 0
        for key, high in ends:
            if high > low:
                rtl = mer_db(got[low:high], sent[low:high])
                ref = mer_db(model[low:high], sent[low:high])
                if worst is None or ref - rtl > worst[0]:
                    worst = (ref - rtl, rtl, ref, key)
            low = high
        if worst is None:
            raise Miss("symbol MER target set but no equalized cell delivered")
        verdict = "ok" if worst[0] <= margin else "MISS"
        self.report.append("MER per symbol: worst frame %d symbol %d at %.2f dB against %.2f dB from the "
                           "float model, target within %.2f dB: %s"
                           % (worst[3] + (worst[1], worst[2], margin, verdict)))
        if verdict != "ok":
            raise Miss("frame %d symbol %d: MER %.2f dB is more than %.2f dB below the float model (%.2f dB)"
                       % (worst[3] + (worst[1], margin, worst[2])))

    def check_symbol_span(self, span, by_symbol):
        """MER of every symbol of a span against the float model on the same symbol.

        The span starts at a symbol (from), or at the first window that lies
        at least a share of a guard from the windows before a channel change
        (after_move). It ends at a symbol (to) or after a count of delivered
        symbols, else with the stream.
        """
        margin = span.get("margin", DEFAULT_MER_MARGIN)
        name = span.get("name", "span")
        if "after_move" in span:
            start = self.move_point(span["after_move"])
        else:
            start = (span["from"]["frame"], span["from"].get("symbol", 0))
        stop = (span["to"]["frame"], span["to"].get("symbol", 0)) if "to" in span else None
        keys = [key for key in sorted(by_symbol) if key >= start and (stop is None or key <= stop)]
        keys = keys[:span.get("count", len(keys))]
        if not keys:
            raise Miss("%s: no equalized symbol delivered from frame %d symbol %d" % ((name,) + start))
        rows = []
        for key in keys:
            got, sent, model = (np.array(part) for part in by_symbol[key])
            rtl = mer_db(got, sent)
            ref = mer_db(model, sent)
            rows.append((ref - rtl, rtl, ref, key))
        worst = max(rows)
        verdict = "ok" if worst[0] <= margin else "MISS"
        self.report.append("MER per symbol, %s: %d symbols from frame %d symbol %d to frame %d symbol %d, "
                           "worst frame %d symbol %d at %.2f dB against %.2f dB from the float model, "
                           "target within %.2f dB: %s"
                           % ((name, len(keys)) + keys[0] + keys[-1] + worst[3] + (worst[1], worst[2], margin,
                                                                                  verdict)))
        misses = []
        if verdict != "ok":
            misses.append("%s: frame %d symbol %d MER %.2f dB is more than %.2f dB below the float model (%.2f dB)"
                          % ((name,) + worst[3] + (worst[1], margin, worst[2])))
        if "before_margin" in span and "after_move" in span:
            try:
                self.check_level(span, by_symbol, keys)
            except Miss as miss:
                misses.append(str(miss))
        if misses:
            raise Miss("; ".join(misses))

    def check_llr_span(self, span, llr_by_symbol):
        """LLR sign agreement over the symbols of a span, with the worst symbol
        and the BPSK cells reported apart."""
        name = span.get("name", "span")
        need = span.get("agree", DEFAULT_AGREE)
        start = (span["from"]["frame"], span["from"].get("symbol", 0))
        stop = (span["to"]["frame"], span["to"].get("symbol", 0))
        keys = [key for key in sorted(llr_by_symbol) if start <= key <= stop]
        if not keys:
            raise Miss("%s: no LLR symbol delivered from frame %d symbol %d" % ((name,) + start))
        totals = np.sum([llr_by_symbol[key] for key in keys], axis=0)
        worst = max(keys, key=lambda key: llr_by_symbol[key][0] - llr_by_symbol[key][1])
        wrong = llr_by_symbol[worst][0] - llr_by_symbol[worst][1]
        rate = totals[1] / totals[0] if totals[0] else 0.0
        verdict = "ok" if rate >= need else "MISS"
        self.report.append("LLR signs, %s: %d symbols from frame %d symbol %d to frame %d symbol %d agree on "
                           "%.5f of %d cells, %d BPSK cells of %d differ, worst frame %d symbol %d with %d, "
                           "target %.5f or more: %s"
                           % ((name, len(keys)) + keys[0] + keys[-1] + (rate, totals[0], totals[3], totals[2])
                              + worst + (wrong, need, verdict)))
        if verdict != "ok":
            raise Miss("%s: LLR sign agreement %.5f below %.5f, %d cells differ"
                       % (name, rate, need, totals[0] - totals[1]))

    def check_centre(self, by_carrier):
        """Error of the carriers near the band centre against the rest of the band,
        for the design and for the float model."""
        spec = self.check["centre_band"]
        width = spec.get("carriers", 32)
        margin = spec.get("margin", 1.0)
        centre = (self.frames[0].k_total - 1) / 2.0
        near = np.zeros(4)
        rest = np.zeros(4)
        for car, values in by_carrier.items():
            if abs(car - centre) <= width / 2.0:
                near += values
            else:
                rest += values
        if not near[3] or not rest[3]:
            raise Miss("centre band: no equalized cell near the centre or in the rest of the band")
        lines = []
        misses = []
        for column, name in ((0, "design"), (1, "float model")):
            loss = 10 * np.log10((near[column] / near[2]) / (rest[column] / rest[2]))
            lines.append("%s %+.2f dB" % (name, loss))
            if loss > margin:
                misses.append("%s error %.2f dB above the rest of the band" % (name, loss))
        self.report.append("error power of the %d carriers around the centre (%d cells) against the rest of the "
                           "band (%d cells): %s, target %.2f dB or less: %s"
                           % (width + 1, near[3], rest[3], ", ".join(lines), margin,
                              "ok" if not misses else "MISS"))
        if misses:
            raise Miss("centre band: " + "; ".join(misses))

    def check_level(self, span, by_symbol, keys):
        """Design MER after a move against the float model's level before the
        channel change, so that a loss both receivers share is also found.

        The level is the median over the symbols of the same frame that end
        their time interpolation before the change (Dy symbols or more ahead).
        """
        name = span.get("name", "span")
        move = span["after_move"]
        change = (move["frame"], move.get("symbol", 0))
        lead = self.frames[change[0]].dy
        before = [key for key in by_symbol if key[0] == change[0] and key[1] <= change[1] - lead]
        if not before:
            raise Miss("%s: no equalized symbol of frame %d before the change" % (name, change[0]))
        level = float(np.median([mer_db(np.array(by_symbol[key][2]), np.array(by_symbol[key][1]))
                                 for key in before]))
        margin = span["before_margin"]
        figures = [(mer_db(np.array(by_symbol[key][0]), np.array(by_symbol[key][1])), key) for key in keys]
        low = min(figures)
        verdict = "ok" if low[0] >= level - margin else "MISS"
        self.report.append("MER per symbol, %s: lowest frame %d symbol %d at %.2f dB against %.2f dB from the "
                           "float model before the change, target within %.2f dB: %s"
                           % ((name,) + low[1] + (low[0], level, margin, verdict)))
        if verdict != "ok":
            raise Miss("%s: frame %d symbol %d MER %.2f dB is more than %.2f dB below the level before the change "
                       "(%.2f dB)" % ((name,) + low[1] + (low[0], margin, level)))

    def move_point(self, move):
        """First symbol whose window lies a share of a guard or more from the
        window of the last symbol before a channel change.

        The distance is taken from the lead of each window on its own grid,
        which the loops do not blur.
        """
        from . import check_window
        found = check_window.locate(self.outdir, [])
        if found is None:
            raise Miss("no window command to find a move in")
        results = found[1]
        change = (move["frame"], move.get("symbol", 0))
        before = [r for r in results if (r[0], r[1]) < change]
        if not before:
            raise Miss("no delivered window before frame %d symbol %d" % change)
        base = before[-1][5]
        share = move.get("guards", 0.5)
        frame = self.case.get("frame", {})
        slack = check_window.window.placement_tolerance(1 << check_window.window.FFT_LOG2[frame.get("size", "1K")],
                                                        frame.get("guard", "1/4"), frame.get("dx", 3),
                                                        frame.get("miso", False))
        largest = 0
        for result in results:
            if (result[0], result[1]) < change:
                continue
            shift = base - result[5]
            largest = max(largest, abs(shift))
            if abs(shift) >= share * result[6] - slack:
                self.report.append("window moved by %+d samples (guard %d, target %.2f guard or more, less the "
                                   "placement tolerance of %.1f) at frame %d symbol %d after the channel change at "
                                   "frame %d symbol %d"
                                   % ((shift, result[6], share, slack, result[0], result[1]) + change))
                return (result[0], result[1])
        raise Miss("no window moved by %.2f guard or more after frame %d symbol %d (largest move %d samples)"
                   % ((share,) + change + (largest,)))

    def check_complete(self, seen, frame_shift):
        """Every symbol of the frames after the partial ones leaves."""
        first = min(f for f, _ in seen)
        partial = self.check.get("partial_frames", 1)
        start = max(first + partial, self.check.get("complete_from_frame", 0))
        last = self.check.get("complete_to_frame", len(self.frames) - 1)
        p2_only = self.check.get("p2_only", False)
        for frame in range(start, last + 1):
            rows = self.table[self.table[:, 0] == frame]
            if p2_only:
                rows = rows[rows[:, 1] == SLOT_CODE["P2"]]
            missing = [int(r[2]) for r in rows if (frame, int(r[2])) not in seen]
            if missing:
                raise Miss("frame %d: symbols %s not delivered" % (frame, missing[:8]))
        for frame in self.check.get("whole_p2", []):
            rows = self.table[(self.table[:, 0] == frame) & (self.table[:, 1] == SLOT_CODE["P2"])]
            missing = [int(r[2]) for r in rows if (frame, int(r[2])) not in seen]
            if missing:
                raise Miss("frame %d: P2 symbols %s not delivered" % (frame, missing[:8]))
            self.report.append("frame %d: all %d P2 symbols delivered: ok" % (frame, len(rows)))
        if partial == 1:
            first_rows = self.table[self.table[:, 0] == first]
            delivered = sorted(s for f, s in seen if f == first)
            expected = sorted(int(r[2]) for r in first_rows if int(r[2]) >= delivered[0])
            if p2_only:
                expected = sorted(int(r[2]) for r in first_rows
                                  if int(r[2]) >= delivered[0] and r[1] == SLOT_CODE["P2"])
            if delivered != expected:
                raise Miss("frame %d: gap in delivered symbols" % first)

        # In a partial frame the P2 symbols start late and the data symbols
        # start at the commit, so each group must run to its own end.
        for frame in range(first, start):
            rows = self.table[self.table[:, 0] == frame]
            for group in (rows[rows[:, 1] == SLOT_CODE["P2"]], rows[rows[:, 1] != SLOT_CODE["P2"]]):
                indices = [int(r[2]) for r in group]
                delivered = [i for i in indices if (frame, i) in seen]
                if delivered and delivered != indices[indices.index(delivered[0]):]:
                    raise Miss("frame %d: gap in delivered symbols %s" % (frame, delivered[:8]))
        return start, last

    def check_csi(self, symbol, cells, frame, row, key, order, deviations, flagged):
        """CSI default flag and CSI per symbol against the float model."""
        flags = [beat[2]["csi_default"] for beat in symbol]
        if order == 0:
            if self.check.get("csi_default", False):
                if not all(flags):
                    raise Miss("frame %d symbol %d: first symbol, %d of %d beats without csi_default"
                               % (key + (len(flags) - sum(flags), len(flags))))
                flagged.append(key)
            return
        if any(flags):
            raise Miss("frame %d symbol %d: %d beats with csi_default after the first symbol"
                       % (key + (sum(flags),)))
        ref = self.model["csi%d" % frame][row[3]:row[3] + row[4]]
        got = np.array([cell[0][2]["csi"] for cell in cells], dtype=float) / CSI_UNIT
        usable = (got > 0) & (got < 65535 / CSI_UNIT) & (ref > 0) & np.isfinite(ref)
        if not np.any(usable):
            raise Miss("frame %d symbol %d: no CSI to compare" % key)
        deviation = float(np.median(10 * np.log10(got[usable] / ref[usable])))
        deviations.append((abs(deviation), deviation, key))

    def report_csi(self, deviations, flagged):
        limit = self.check.get("csi_db", DEFAULT_CSI_DB)
        if flagged:
            self.report.append("csi_default on every beat of frame %d symbol %d, clear afterwards: ok"
                               % flagged[0])
        if not deviations:
            raise Miss("no symbol with CSI to compare")
        worst = max(deviations)
        verdict = "ok" if worst[0] <= limit else "MISS"
        self.report.append("CSI median per symbol within %.2f dB of the float model over %d symbols "
                           "(worst %+.2f dB, frame %d symbol %d), target %.2f dB: %s"
                           % ((worst[0], len(deviations), worst[1]) + worst[2] + (limit, verdict)))
        if verdict != "ok":
            raise Miss("CSI of frame %d symbol %d is %+.2f dB from the float model"
                       % (worst[2] + (worst[1],)))


def compare_exact(outdir, report):
    """Beat-for-beat comparison with expect.hex."""
    path = os.path.join(outdir, "expect.hex")
    if not os.path.exists(path):
        raise Miss("bit-true case without expect.hex")
    expected = read_beats(path)
    got = read_beats(os.path.join(outdir, "out.hex"))
    if not expected:
        raise Miss("expect.hex holds no beat")
    raw = []
    for name in (path, os.path.join(outdir, "out.hex")):
        with open(name) as handle:
            raw.append([line.split() for line in handle if line.strip()])
    differ = [i for i, (want, seen) in enumerate(zip(*raw))
              if [v.lower() for v in want] != [v.lower() for v in seen]]
    if differ:
        first = differ[0]
        llr = max(max(abs(expected[i][0] - got[i][0]), abs(expected[i][1] - got[i][1])) for i in differ)
        csi = max(abs(expected[i][2]["csi"] - got[i][2]["csi"]) for i in differ)
        tags = sum(dict(expected[i][2], csi=0) != dict(got[i][2], csi=0) or expected[i][3] != got[i][3]
                   for i in differ)
        report.append("bit-true: %d of %d compared beats differ, largest LLR difference %d, CSI %d, "
                      "%d with other tags, target every beat equal: MISS"
                      % (len(differ), min(len(expected), len(got)), llr, csi, tags))
        user = expected[first][2]
        raise Miss("beat %d (frame %d symbol %d carrier %d) differs from expect.hex"
                   % (first, user["frame_idx"], user["sym_idx"], user["car"]))
    if len(expected) != len(got):
        raise Miss("%d beats, expected %d" % (len(got), len(expected)))
    report.append("bit-true: %d of %d beats equal to expect.hex, target every beat: ok"
                  % (len(expected), len(expected)))


def main(argv):
    if len(argv) != 2:
        print("usage: python3 -m zb_model.check <case-outdir>")
        return 2
    outdir = argv[1]
    checker = None
    try:
        for name in ("model.npz", "out.hex", "case.cfg"):
            if not os.path.exists(os.path.join(outdir, name)):
                raise Miss("missing %s" % name)
        cfg = read_cfg(os.path.join(outdir, "case.cfg"))
        checker = Checker(outdir)
        if cfg.get("mode") == "bittrue":
            compare_exact(outdir, checker.report)
        from . import check_flow
        try:
            check_flow.cell_flow(checker, outdir)
        except check_flow.Miss as miss:
            raise Miss(str(miss))
        # Every check runs, so that one run reports each kind of miss.
        problems = []
        try:
            if not check_flow.run(checker, cfg, Miss):
                checker.run()
        except Miss as miss:
            problems.append(str(miss))
        from . import check_seq
        try:
            check_seq.run(checker, outdir, Miss)
        except Miss as miss:
            problems.append(str(miss))
        if "rotated_join" in checker.check:
            try:
                check_flow.rotated_join(checker, outdir)
            except check_flow.Miss as miss:
                problems.append(str(miss))
        from . import check_track
        try:
            check_track.extra(checker)
        except check_track.Miss as miss:
            problems.append(str(miss))
        if "fade" in checker.check:
            from . import check_fade
            try:
                check_fade.run(checker)
            except check_fade.Miss as miss:
                problems.append(str(miss))
        if problems:
            raise Miss("; ".join(problems))
    except Miss as miss:
        if checker:
            for line in checker.report:
                print("  " + line)
        print("FAIL %s: %s" % (outdir, miss))
        return 1
    for line in checker.report:
        print("  " + line)
    print("PASS %s" % outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
