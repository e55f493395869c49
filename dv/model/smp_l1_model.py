"""Level-1 pipeline and readout of the reference model, from doc/interface.rst."""

import bisect
import os
from collections import defaultdict

import numpy as np

from smp_model import CYC_PER_XING, TX_WORDS, sys_edge_fs, tx_frames

# REGISTERS
REG_IRQ_STATUS = 0x0038
REG_L1_CFG = 0x3000
REG_L1_STATUS = 0x3004
REG_L1_EVCNT = 0x3008
REG_L1_OVF = 0x300C
REG_L1_STICKY = 0x3010
L1_REGISTERS = {REG_L1_CFG, REG_L1_STATUS, REG_L1_EVCNT, REG_L1_OVF, REG_L1_STICKY}
L1_CFG_RESET = 0x00006164
L1_CFG_MASK = 0x0000737F

# READOUT
DEPTH = 8
FILLED_CROSSING = 130
EVENT_MASK = 0xFFFFFF
OVF_MAX = 0xFFFF
HEADER_FIELDS = (("event", 0, 24), ("bc", 24, 12), ("window", 36, 2), ("latency", 40, 7),
                 ("lost", 48, 1), ("unwritten", 49, 1))
HEADER_USED = sum(((1 << width) - 1) << low for _, low, width in HEADER_FIELDS)
# A register read samples its state somewhere between its setup phase and its last access
# cycle, which the specification does not pin down, so these cycles before the logged edge
# are accepted.
READ_SPAN = (1, 4)
# BUSY_THR takes effect at a cycle the specification does not state, so either threshold
# is accepted from the write until the end of the next crossing.
THR_SPAN = 2 * CYC_PER_XING
MAX_REPORTED = 20


def l1_register(addr):
    return (addr & 0xFFFC) in L1_REGISTERS


def merge(old, data, strb):
    value = old
    for byte in range(4):
        if strb & (1 << byte):
            mask = 0xFF << (8 * byte)
            value = (value & ~mask) | (data & mask)
    return value & 0xFFFFFFFF


def cfg_fields(value):
    return value & 0x7F, (value >> 8) & 3, (value >> 12) & 7


def cfg_legal(value):
    latency, window, threshold = cfg_fields(value)
    return 1 <= window <= 3 and window + 1 <= latency and 1 <= threshold <= 7


def header_word(event, bc, window, latency, lost, unwritten):
    return ((event & EVENT_MASK) | ((bc & 0xFFF) << 24) | (window << 36) | (latency << 40)
            | (int(lost) << 48) | (int(unwritten) << 49))


def record_beats(build, tx0, tx1):
    beats = list(tx0[:8]) + [tx1[0], tx1[1]]
    if build.nl > 64:
        beats.append(tx1[2])
    return beats


def beats_per_record(build):
    return 11 if build.nl > 64 else 10


# READOUT LOG
class ReadoutLog:
    """Port samples of one run: resets, TTC pulses, transferred beats and busy."""

    def __init__(self):
        self.resets = []  # (cycle, level) at every change, first sample included
        self.l1a = []
        self.ecr = []
        self.beats = []  # (cycle, data, last)
        self.busy = []  # (cycle, level) at every change
        self.end = None

    @classmethod
    def load(cls, path):
        log = cls()
        with open(path) as text:
            for line in text:
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "rst":
                    log.resets.append((int(fields[1]), int(fields[2])))
                elif kind == "l1a":
                    log.l1a.append(int(fields[1]))
                elif kind == "ecr":
                    log.ecr.append(int(fields[1]))
                elif kind == "beat":
                    log.beats.append((int(fields[1]), int(fields[2], 16), int(fields[3])))
                elif kind == "busy":
                    log.busy.append((int(fields[1]), int(fields[2])))
                elif kind == "end":
                    log.end = int(fields[1])
                else:
                    raise ValueError(f"unparsed line in ro.log: {line.strip()}")
        if log.end is None:
            raise ValueError("ro.log has no end record")
        if not log.resets or not log.busy:
            raise ValueError("ro.log has no reset or busy sample")
        return log


class Epoch:
    """Time from one release of rst_sys_n to the next assertion."""

    def __init__(self, release, stop):
        self.release = release  # first cycle sampled out of reset
        self.stop = stop  # first cycle sampled in reset again, or the end
        self.run_from = None  # first cycle after the BCR that started the timing unit
        self.first_strobe = None
        self.cut = False
        self.index = 0


class Event:
    __slots__ = ("cycle", "crossing", "number", "latency", "window", "lost", "unwritten", "beats",
                 "known", "first", "last", "header")

    def __init__(self, cycle, crossing, number, latency, window, lost):
        self.cycle = cycle
        self.crossing = crossing
        self.number = number
        self.latency = latency
        self.window = window
        self.lost = lost
        self.unwritten = crossing - latency < 0
        self.beats = None
        self.known = None
        self.first = None
        self.last = None
        self.header = None


# MODEL
class L1Model:
    """Predicts the readout from the TTC samples, L1_CFG, the resets and the model's own TX frames.

    bc_of(epoch, crossing) gives the bunch counter of a crossing, record_of(epoch, crossing) the
    expected (TX0, TX1) words of its record or None where the model cannot predict them.
    apb is a list of (edge, write, addr, data, strb, slverr) in time order.
    """

    def __init__(self, build, log, apb, bcr_edges, strobe_starts, bc_of, record_of):
        self.build = build
        self.log = log
        self.apb = apb
        self.bcr_edges = sorted(bcr_edges)
        self.strobe_starts = sorted(strobe_starts)
        self.bc_of = bc_of
        self.record_of = record_of
        self.rb = beats_per_record(build)
        self.errors = []
        self.error_count = defaultdict(int)
        self.cover = defaultdict(int)
        self.events = []
        self.refused = []

    def error(self, kind, text):
        self.error_count[kind] += 1
        if self.error_count[kind] <= MAX_REPORTED:
            self.errors.append(f"{kind}: {text}")

    # EPOCHS
    def epochs(self):
        log = self.log
        out = []
        level = None
        start = None
        for cycle, value in log.resets:
            if value == 1 and level != 1:
                start = cycle
            elif value == 0 and level == 1:
                out.append(Epoch(start, cycle))
                out[-1].cut = True
            level = value
        if level == 1:
            out.append(Epoch(start, log.end + 1))
        for index, epoch in enumerate(out):
            epoch.index = index
            for edge in self.bcr_edges:
                if epoch.release <= edge < epoch.stop:
                    epoch.run_from = edge + 1
                    break
            for edge in self.strobe_starts:
                if epoch.run_from is not None and epoch.run_from <= edge < epoch.stop:
                    epoch.first_strobe = edge
                    break
        return out

    # CONFIGURATION
    def config_timeline(self):
        """L1_CFG by cycle of effect, register writes by cycle, and the PSLVERR check."""
        self.cfg_changes = []  # (cycle of the write, value before, value after)
        self.ovf_clears = []
        self.sticky_clears = []
        self.reads = []
        value = L1_CFG_RESET
        resets = [cycle for cycle, level in self.log.resets if level == 0]
        reset_pos = 0
        for edge, write, addr, data, strb, slverr in self.apb:
            cycle = edge - 1
            while reset_pos < len(resets) and resets[reset_pos] <= cycle:
                value = L1_CFG_RESET
                self.cfg_changes.append((resets[reset_pos], None, L1_CFG_RESET))
                reset_pos += 1
            word = addr & 0xFFFC
            if not write:
                self.reads.append((edge, word, data))
                continue
            if word == REG_L1_CFG:
                new = merge(value, data, strb) & L1_CFG_MASK
                legal = cfg_legal(new)
                if slverr != (not legal):
                    self.error("register", f"L1_CFG write {data:#010x} strb {strb:x} at edge {edge} over "
                               f"{value:#010x}: PSLVERR {slverr}, expected {int(not legal)}")
                if legal and new != value:
                    self.cfg_changes.append((cycle, value, new))
                    value = new
                self.cover["l1_cfg_refused" if not legal else "l1_cfg_written"] += 1
            else:
                if l1_register(word) and slverr:
                    self.error("register", f"write {word:#06x} at edge {edge} has PSLVERR")
                if word == REG_L1_OVF and strb:
                    self.ovf_clears.append(cycle)
                if word == REG_L1_STICKY and (strb & 1) and (data & 1):
                    self.sticky_clears.append(cycle)
        for cycle in resets[reset_pos:]:
            self.cfg_changes.append((cycle, None, L1_CFG_RESET))

    def cfg_at(self, cycle, epoch):
        """L1_CFG that applies to an L1A in this cycle."""
        value = L1_CFG_RESET
        for write, _, new in self.cfg_changes:
            if write >= cycle:
                break
            if epoch.first_strobe is not None and write >= epoch.first_strobe:
                crossing_end = epoch.first_strobe + CYC_PER_XING * ((write - epoch.first_strobe)
                                                                    // CYC_PER_XING + 1)
                if cycle < crossing_end:
                    break
            value = new
        return value

    def thresholds_at(self, cycle):
        """Accepted BUSY_THR values for busy in the cycle after this one."""
        value = L1_CFG_RESET
        accept = set()
        for write, before, new in self.cfg_changes:
            if write > cycle:
                break
            if before is not None and cycle - write < THR_SPAN:
                accept.add(cfg_fields(before)[2])
            value = new
        accept.add(cfg_fields(value)[2])
        return accept

    # EVENTS
    def run_epoch(self, epoch, beats):
        """Accepts or refuses the L1As of one epoch and maps its beats to events."""
        log = self.log
        first = epoch.first_strobe
        total = []
        cursor = 0
        number = 0
        lost = False
        ovf = 0
        sticky = False
        changes = []  # (cycle, evcnt, ovf, sticky) from this cycle on
        gap = 0  # L1As refused since the last stored event
        previous = None  # crossing and window of the last L1A, stored or refused
        stamps = []
        for cycle in log.ecr:
            if epoch.release <= cycle < epoch.stop:
                stamps.append((cycle, 0, "ecr"))
        for cycle in self.sticky_clears:
            if epoch.release <= cycle < epoch.stop:
                stamps.append((cycle, 1, "sticky"))
        for cycle in log.l1a:
            if epoch.release <= cycle < epoch.stop:
                stamps.append((cycle, 2, "l1a"))
        for cycle in self.ovf_clears:
            if epoch.release <= cycle < epoch.stop:
                stamps.append((cycle, 3, "ovf"))
        stamps.sort()
        for cycle, _, kind in stamps:
            if kind == "ecr":
                number = 0
            elif kind == "sticky":
                sticky = False
            elif kind == "ovf":
                if ovf == OVF_MAX:
                    self.cover["ovf_cleared_at_max"] += 1
                ovf = 0
            else:
                if epoch.run_from is None or cycle < epoch.run_from:
                    self.cover["l1a_ignored_stopped"] += 1
                    continue
                if first is None or cycle < first:
                    self.cover["l1a_ignored_before_crossing_0"] += 1
                    continue
                crossing = (cycle - first) // CYC_PER_XING
                if previous is not None and previous[0] == crossing:
                    self.error("tb", f"second L1A in crossing {crossing} at cycle {cycle}, which the "
                               "specification does not define")
                latency, window, _ = cfg_fields(self.cfg_at(cycle, epoch))
                stored = 0
                for event in reversed(total):
                    if event.last is not None and event.last < cycle:
                        break
                    if event.cycle < cycle:
                        stored += 1
                if stored >= DEPTH:
                    self.refused.append((cycle, crossing, number))
                    self.cover["l1a_refused"] += 1
                    if any(e.last == cycle for e in total):
                        self.cover["l1a_refused_as_last_beat_leaves"] += 1
                    if previous is not None and crossing - previous[0] < previous[1]:
                        self.cover["l1a_refused_inside_previous_window"] += 1
                    if epoch.cut and epoch.stop - cycle <= 2 * CYC_PER_XING:
                        self.cover["l1a_refused_before_reset"] += 1
                        if epoch.stop - cycle == 1:
                            self.cover["l1a_refused_last_cycle_before_reset"] += 1
                    if ovf == OVF_MAX:
                        self.cover["ovf_saturated"] += 1
                    ovf = min(OVF_MAX, ovf + 1)
                    sticky = True
                    lost = True
                    gap += 1
                else:
                    event = Event(cycle, crossing, number, latency, window, lost)
                    if lost:
                        self.cover["lost_flag"] += 1
                        if gap > OVF_MAX:
                            self.cover["lost_after_saturation"] += 1
                    lost = False
                    gap = 0
                    count = 1 + window * self.rb
                    event.first = cursor
                    if cursor + count <= len(beats):
                        event.last = beats[cursor + count - 1][0]
                    cursor += count
                    total.append(event)
                    if stored == DEPTH - 1:
                        self.cover["derandomizer_full"] += 1
                number = (number + 1) & EVENT_MASK
                previous = (crossing, window)
            changes.append((cycle + 1, number, ovf, sticky))
        return total, changes

    # CHECKS
    def expected_beats(self, epoch, event):
        bc = self.bc_of(epoch, event.crossing)
        head = header_word(event.number, bc if bc is not None else 0, event.window, event.latency, event.lost,
                           event.unwritten)
        beats = [head]
        known = [bc is not None]
        for k in range(event.window):
            crossing = event.crossing - event.latency + k
            if crossing < 0:
                beats += [0] * self.rb
                known += [True] * self.rb
                self.cover["unwritten_record"] += 1
                continue
            record = self.record_of(epoch, crossing)
            if record is None:
                beats += [0] * self.rb
                known += [False] * self.rb
                self.cover["record_not_predicted"] += 1
            else:
                beats += record_beats(self.build, *record)
                known += [True] * self.rb
                self.cover["record_compared"] += 1
        return beats, known

    def check_beats(self, epoch, events, beats):
        cursor = 0
        for pos_event, event in enumerate(events):
            want, known = self.expected_beats(epoch, event)
            got = beats[cursor:cursor + len(want)]
            cursor += len(want)
            if not got:
                if epoch.cut:
                    self.cover["event_dropped_by_reset"] += 1
                    continue
                self.error("readout", f"event {event.number} of the L1A at cycle {event.cycle} never sent")
                continue
            if got[0][0] <= event.cycle:
                self.error("readout", f"event {event.number} starts at cycle {got[0][0]}, not after its L1A "
                           f"at cycle {event.cycle}")
            head = got[0][1]
            if known[0]:
                for name, low, width in HEADER_FIELDS:
                    e = (want[0] >> low) & ((1 << width) - 1)
                    g = (head >> low) & ((1 << width) - 1)
                    if e != g:
                        self.error("header", f"event of the L1A at cycle {event.cycle} (crossing "
                                   f"{event.crossing}): {name} {g:#x}, expected {e:#x}")
            if head & ~HEADER_USED:
                self.error("header", f"event of the L1A at cycle {event.cycle}: reserved bits set in "
                           f"{head:#018x}")
            for pos, (cycle, data, last) in enumerate(got):
                if pos and known[pos] and data != want[pos]:
                    record, beat = divmod(pos - 1, self.rb)
                    self.error("record", f"event of the L1A at cycle {event.cycle}, record {record} (crossing "
                               f"{event.crossing - event.latency + record}) beat {beat} at cycle {cycle}: "
                               f"{data:#018x}, expected {want[pos]:#018x}")
                should_end = pos == len(want) - 1
                if last != should_end:
                    self.error("tlast", f"event of the L1A at cycle {event.cycle}: beat {pos} of {len(want)} "
                               f"at cycle {cycle} has TLAST {last}")
            if len(got) < len(want):
                if epoch.cut:
                    self.cover["event_cut_by_reset"] += 1
                else:
                    self.error("readout", f"event {event.number} of the L1A at cycle {event.cycle}: "
                               f"{len(got)} of {len(want)} beats sent by the end")
            else:
                self.cover["event_checked"] += 1
                if pos_event == 0 and epoch.index > 0 and all(known):
                    self.cover["first_event_after_reset"] += 1
                if event.unwritten:
                    self.cover["unwritten_flag"] += 1
        if cursor < len(beats):
            extra = beats[cursor]
            self.error("readout", f"{len(beats) - cursor} beat(s) from cycle {extra[0]} belong to no event")

    def check_busy(self, epochs, event_sets):
        log = self.log
        low = log.resets[0][0]
        high = log.end
        size = high - low + 1
        seen = np.zeros(size, dtype=np.int8)
        for pos, (cycle, value) in enumerate(log.busy):
            stop = log.busy[pos + 1][0] if pos + 1 < len(log.busy) else high + 1
            seen[max(cycle, low) - low:max(stop, low) - low] = value
        reset = np.zeros(size, dtype=bool)
        for pos, (cycle, value) in enumerate(log.resets):
            stop = log.resets[pos + 1][0] if pos + 1 < len(log.resets) else high + 1
            reset[cycle - low:stop - low] = value == 0
        stored = np.zeros(size + 1, dtype=np.int32)
        filled = np.zeros(size, dtype=bool)
        for epoch, events in zip(epochs, event_sets):
            for event in events:
                start = event.cycle + 1
                stop = (event.last + 1) if event.last is not None else epoch.stop
                stop = min(stop, epoch.stop, high + 1)
                if start < stop:
                    stored[start - low] += 1
                    stored[stop - low] -= 1
            if epoch.first_strobe is not None:
                begin = epoch.first_strobe + FILLED_CROSSING * CYC_PER_XING
                if begin < epoch.stop:
                    filled[begin - low:min(epoch.stop, high + 1) - low] = True
        stored = np.cumsum(stored)[:size]
        self.stored = stored
        self.filled = filled
        self.low = low
        if stored.max(initial=0) > DEPTH:
            self.error("model", "more than 8 events stored")

        # threshold now and, shortly after an L1_CFG write, the one before it
        thr_now = np.full(size, cfg_fields(L1_CFG_RESET)[2], dtype=np.int32)
        thr_old = thr_now.copy()
        for write, before, new in self.cfg_changes:
            index = max(write - low, 0)
            if index >= size:
                continue
            thr_now[index:] = cfg_fields(new)[2]
            thr_old[index:] = cfg_fields(new)[2]
            if before is not None:
                thr_old[index:min(index + THR_SPAN, size)] = cfg_fields(before)[2]

        # busy in cycle c follows the state at the end of cycle c - 1
        prev_stored = stored[:-1]
        forced = reset[1:] | reset[:-1] | ~filled[:-1]
        want_a = forced | (prev_stored >= thr_now[:-1])
        want_b = forced | (prev_stored >= thr_old[:-1])
        got = seen[1:].astype(bool)
        bad = np.nonzero((got != want_a) & (got != want_b))[0]
        for index in bad[:MAX_REPORTED]:
            cycle = low + 1 + int(index)
            self.error("busy", f"cycle {cycle}: busy {int(got[index])}, expected {int(want_a[index])} "
                       f"({int(prev_stored[index])} events stored at the end of the cycle before, "
                       f"FILLED {int(filled[index])})")
        if len(bad) > MAX_REPORTED:
            self.error_count["busy"] += len(bad) - MAX_REPORTED
        rule = ~forced & want_a & want_b
        self.cover["busy_from_threshold"] += int(np.count_nonzero(rule))
        self.cover["busy_low"] += int(np.count_nonzero(~got))
        self.cover["busy_before_filled"] += int(np.count_nonzero(~reset[:-1] & ~filled[:-1] & got))
        self.cover["derandomizer_full_cycles"] += int(np.count_nonzero(stored == DEPTH))
        return len(bad)

    @staticmethod
    def state_at(cycle, changes, starts):
        pos = bisect.bisect_right(starts, cycle) - 1
        if pos < 0:
            return 0, 0, False
        return changes[pos][1:]

    def check_reads(self, epochs, change_sets):
        start_sets = [[c for c, *_ in changes] for changes in change_sets]
        for edge, word, data in self.reads:
            if word not in L1_REGISTERS and word != REG_IRQ_STATUS:
                continue
            options = set()
            for cycle in range(edge - READ_SPAN[1], edge - READ_SPAN[0] + 1):
                epoch_pos = None
                for pos, epoch in enumerate(epochs):
                    if epoch.release <= cycle < epoch.stop:
                        epoch_pos = pos
                if epoch_pos is None:
                    continue
                epoch = epochs[epoch_pos]
                number, ovf, sticky = self.state_at(cycle, change_sets[epoch_pos], start_sets[epoch_pos])
                index = cycle - self.low
                if word == REG_L1_CFG:
                    value = L1_CFG_RESET
                    for write, _, new in self.cfg_changes:
                        if write < cycle:
                            value = new
                    options.add(value)
                elif word == REG_L1_STATUS:
                    events = int(self.stored[index]) if 0 <= index < len(self.stored) else 0
                    filled = bool(self.filled[index]) if 0 <= index < len(self.filled) else False
                    for busy in (0, 1):
                        options.add(events | (busy << 4) | (int(filled) << 5))
                elif word == REG_L1_EVCNT:
                    options.add(number)
                elif word == REG_L1_OVF:
                    options.add(ovf)
                elif word == REG_L1_STICKY:
                    options.add(int(sticky))
                elif word == REG_IRQ_STATUS:
                    options.add(int(sticky) << 7)
            if word == REG_IRQ_STATUS:
                data &= 0x80
            if word == REG_L1_STATUS:
                busy = (data >> 4) & 1
                expected_busy = self.busy_at(edge - 2)
                if busy not in expected_busy:
                    self.error("register", f"L1_STATUS.BUSY {busy} at edge {edge}, port shows "
                               f"{sorted(expected_busy)} around the read")
            if options and data not in options:
                want = " or ".join(f"{v:#x}" for v in sorted(options))
                self.error("register", f"read {word:#06x} at edge {edge}: {data:#x}, expected {want}")
            elif options:
                self.cover[f"read_{word:04x}"] += 1
                if word == REG_L1_OVF and data == OVF_MAX:
                    self.cover["read_300c_max"] += 1

    def busy_at(self, cycle):
        values = set()
        for probe in range(cycle - 2, cycle + 2):
            pos = bisect.bisect_right([c for c, _ in self.log.busy], probe) - 1
            values.add(self.log.busy[pos][1] if pos >= 0 else 1)
        return values

    def run(self):
        log = self.log
        self.config_timeline()
        epochs = self.epochs()
        event_sets = []
        change_sets = []
        for epoch in epochs:
            beats = [b for b in log.beats if epoch.release <= b[0] < epoch.stop]
            events, changes = self.run_epoch(epoch, beats)
            self.check_beats(epoch, events, beats)
            event_sets.append(events)
            change_sets.append(changes)
            self.events += events
        outside = [b for b in log.beats if not any(e.release <= b[0] < e.stop for e in epochs)]
        if outside:
            self.error("readout", f"beat transferred in reset at cycle {outside[0][0]}")
        self.check_busy(epochs, event_sets)
        self.check_reads(epochs, change_sets)
        return self


# HOOK FOR THE TX CHECKER
def predict_record(checker, strobe):
    """Expected TX words of one crossing from the model alone, or None where a link's use is open."""
    build = checker.build
    snap = strobe.snap
    if not strobe.check or strobe.transition:
        return None
    strobe_fs = sys_edge_fs(strobe.edge)
    pos = bisect.bisect_right(checker.config_writes, strobe_fs)
    if pos < len(checker.config_writes) and \
            checker.config_writes[pos] <= sys_edge_fs(strobe.edge + build.tx_start + TX_WORDS):
        return None
    used = []
    frames = {}
    for link in range(build.nl):
        if not snap.admitted[link] or link in strobe.busy:
            continue
        if link in strobe.dontcare or link in getattr(strobe, "refill", ()):
            return None
        frame, hazard = checker.expected_frame(link, (strobe.bc - snap.bcid_ofs[link]) % snap.orbit, strobe_fs)
        if hazard:
            return None
        if frame is not None and frame.clean:
            used.append(link)
            frames[link] = frame.cands
    bcid = (strobe.bc - snap.trig_age) % snap.orbit
    return tx_frames(build, bcid, used, frames, snap.table)


def check_readout(checker):
    """Runs the readout model on a loaded and checked TX run and merges its results."""
    path = os.path.join(checker.dir, "ro.log")
    log = ReadoutLog.load(path)
    apb = []
    bcr_edges = []
    for _, _, kind, fields in checker.events:
        if kind == "apb":
            apb.append((int(fields[2]), fields[3] == "w", int(fields[4], 16), int(fields[5], 16),
                        int(fields[6], 16), int(fields[7])))
        elif kind == "bcr":
            bcr_edges.append(int(fields[2]))
    starts = [epoch["start"] for epoch in checker.epochs]
    cache = {}

    def strobe_of(epoch, crossing):
        return checker.strobes.get(epoch.first_strobe + CYC_PER_XING * crossing)

    def bc_of(epoch, crossing):
        strobe = strobe_of(epoch, crossing)
        return None if strobe is None else strobe.bc

    def record_of(epoch, crossing):
        strobe = strobe_of(epoch, crossing)
        if strobe is None:
            return None
        if strobe.edge not in cache:
            cache[strobe.edge] = predict_record(checker, strobe)
        return cache[strobe.edge]

    model = L1Model(checker.build, log, apb, bcr_edges, starts, bc_of, record_of).run()
    for line in model.errors:
        kind, text = line.split(": ", 1)
        checker.error(f"l1-{kind}", text)
    for kind, count in model.error_count.items():
        if count > MAX_REPORTED:
            checker.error_count[f"l1-{kind}"] += count - MAX_REPORTED
    for key, count in model.cover.items():
        checker.cover[key] += count
    checker.notes.append(f"model: {len(model.events)} events stored, {len(model.refused)} L1As refused, "
                         f"{len(log.beats)} beats logged")
    return model
