#!/usr/bin/env python3
"""Errored-word counts and time base of the PRBS test, from the sender record in stim.log."""

import argparse
import itertools
import os
import sys
from collections import defaultdict

from smp_model import CYC_PER_XING, WORD_FS, sys_edge_fs

LINK_BASE = 0x1000
LINK_STRIDE = 0x20
OVL_BASE = 0x4000
REG_LINK_CFG = 0x0020
REG_CMD = 0x0028
REG_PRBS_TIME_LO = 0x0060
REG_PRBS_TIME_HI = 0x0064
LNK_CFG = 0x00
LNK_CMD = 0x04
LNK_COUNT = 0x10
LNK_CFG_RESET = 0x00000542

LOCK_WORDS = 8
LOCK_LOSS_DEFAULT = 4
COUNT_MAX = 0xFFFF
TIME_MAX = (1 << 48) - 8

# A command reaches a link domain two to four link cycles after its first access cycle. We take
# every link edge from the start of that cycle to five word periods after its end.
CMD_EDGES = 6
# The mode changes at most five link cycles after the LNK_CFG write reaches the link
# configuration, one system cycle after the write is applied, and one cycle later when the
# link is locked.
MODE_EDGES = 7
# After a link reset the mode crosses again from the release on.
RESET_MODE_EDGES = 9
# A locked link leaves PRBS mode three link edges after the LNK_CFG write reaches the link
# configuration at the earliest: two synchronizer edges, one that drops the lock and one that
# changes the mode. A link reset asserted before that edge meets the link in PRBS mode.
MODE_FIRST_EDGE = 3
# A PRBS15 change is used from the next word on, and that word may see a mix of patterns.
PATTERN_EDGES = 3
MAX_REPORTED = 20


def prbs_words(hist, pattern, count):
    """Clean words of a sender that starts from hist (bit k is sequence bit n-1-k)."""
    taps = (7, 6) if pattern == 7 else (15, 14)
    bits = [(hist >> k) & 1 for k in range(30, -1, -1)]
    words = []
    for _ in range(count):
        word = 0
        for i in range(16):
            b = bits[-taps[0]] ^ bits[-taps[1]]
            bits.append(b)
            word |= b << i
        words.append(word)
        del bits[:-31]
    return words


def predict_slow(history, pattern):
    """Next word predicted from the 16-bit history word by the recurrence of the pattern."""
    a, b = (7, 6) if pattern == 7 else (15, 14)
    bits = [(history >> i) & 1 for i in range(16)]
    for i in range(16):
        n = 16 + i
        bits.append(bits[n - a] ^ bits[n - b])
    return sum(bit << i for i, bit in enumerate(bits[16:]))


# The prediction is linear in the history, so it is the XOR of one table entry per byte.
_TABLES = {p: ([predict_slow(v, p) for v in range(256)], [predict_slow(v << 8, p) for v in range(256)])
           for p in (7, 15)}


def predict(history, pattern):
    low, high = _TABLES[pattern]
    return low[history & 0xFF] ^ high[history >> 8]


def zero_state(history, pattern):
    return (history >> (9 if pattern == 7 else 1)) == 0


def self_check():
    """The sender sequence has the full period, and every word predicts the next."""
    failures = []
    for pattern, period in ((7, 127), (15, 32767)):
        words = prbs_words(1, pattern, period + 2)
        if words[period:] != words[:2] or len(set(words[:period])) != period:
            failures.append(f"PRBS-{pattern} words do not repeat after {period} words")
        if any(predict(a, pattern) != b for a, b in zip(words, words[1:])):
            failures.append(f"PRBS-{pattern} prediction differs from the sequence")
        if any(predict(v, pattern) != predict_slow(v, pattern) for v in range(0, 65536, 257)):
            failures.append(f"PRBS-{pattern} prediction tables differ from the recurrence")
    return failures


class Checker:
    """The checker of one link as the specification describes it."""

    def __init__(self):
        self.locked = False
        self.matches = 0
        self.errors = 0
        self.history = None

    def restart(self, word):
        self.locked = False
        self.matches = 0
        self.errors = 0
        self.history = None if word is None else word[0]

    def check(self, word, pattern, lock_loss):
        """Returns True when the word counts."""
        if self.history is None or word is None:
            errored = True
            predicted = None
        else:
            predicted = predict(self.history, pattern)
            data, charisk, code, disp = word
            errored = bool(data != predicted or charisk or code or disp or zero_state(self.history, pattern))
        counted = bool(errored or not self.locked)
        if self.locked:
            self.history = predicted
            if errored:
                self.errors += 1
                if self.errors >= lock_loss:
                    self.locked = False
                    self.matches = 0
            else:
                self.errors = 0
        else:
            self.history = None if word is None else word[0]
            if errored:
                self.matches = 0
            else:
                self.matches += 1
                if self.matches == LOCK_WORDS:
                    self.locked = True
                    self.errors = 0
        return counted


class Link:
    def __init__(self, link):
        self.link = link
        self.grid = None  # fs of link edge 0
        self.runs = []  # (edge of word 0, pattern, clean words)
        self.overrides = {}  # (run, index) -> word
        self.events = []  # (edge or (lo, hi), kind, value)
        self.end_edge = None

    def edge_at(self, fs):
        """First link edge at or after fs."""
        return -((self.grid - fs) // WORD_FS)


class Model:
    def __init__(self, test_dir, name, require=""):
        self.dir = test_dir
        self.name = name
        self.require = [r for r in require.split(",") if r]
        self.cover = defaultdict(int)
        self.errors = []
        self.error_count = 0
        self.notes = []

    def error(self, text):
        self.error_count += 1
        if self.error_count <= MAX_REPORTED:
            self.errors.append(text)

    # LOGS
    def load(self):
        self.cfg = {}
        self.records = []
        self.links = {}
        runs = defaultdict(list)
        words = []
        end_fs = None
        with open(os.path.join(self.dir, "stim.log")) as stim:
            for seq, line in enumerate(stim):
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "cfg":
                    self.cfg[fields[2]] = fields[3]
                elif kind == "prbs":
                    fs, link = int(fields[1]), int(fields[2])
                    if fields[3] == "on":
                        runs[link].append([fs, int(fields[4]), int(fields[5], 16), None])
                    elif fields[3] == "off":
                        runs[link][-1][3] = int(fields[4])
                    else:
                        raise ValueError(f"unparsed line in stim.log: {line.strip()}")
                elif kind == "prbsw":
                    words.append((int(fields[2]), int(fields[1]), int(fields[3]), int(fields[4], 16),
                                  int(fields[5], 16), int(fields[6], 16), int(fields[7], 16)))
                elif kind in ("apb", "rsys", "lrst", "phase", "lstop", "bcr"):
                    self.records.append((int(fields[1]), seq, kind, fields))
                elif kind == "end":
                    end_fs = int(fields[1])
        if end_fs is None:
            raise ValueError("stim.log has no end record")
        self.end_fs = end_fs
        for link, link_runs in runs.items():
            state = Link(link)
            state.grid = link_runs[0][0]
            for start_fs, pattern, hist, length in link_runs:
                if (start_fs - state.grid) % WORD_FS:
                    raise ValueError(f"link {link}: PRBS run at {start_fs} fs is off the link clock grid")
                start = (start_fs - state.grid) // WORD_FS
                if length is None:
                    length = (end_fs - start_fs) // WORD_FS + 1
                state.runs.append((start, pattern, prbs_words(hist, pattern, length)))
            state.end_edge = state.edge_at(end_fs)
            self.links[link] = state
        for link, fs, index, data, charisk, code, disp in words:
            state = self.links[link]
            run = max(r for r, (start, _, _) in enumerate(state.runs) if start <= state.edge_at(fs))
            if state.runs[run][0] + index != state.edge_at(fs):
                raise ValueError(f"link {link}: errored word {index} at {fs} fs is off its run")
            state.overrides[(run, index)] = (data, charisk, code, disp)
        self.records.sort()

    # REGISTER HISTORY
    def timeline(self):
        """Walks the APB and reset records, and places every event on the link edge grids."""
        nl = int(self.cfg["num_barrel"]) + int(self.cfg["num_endcap"])
        self.nl = nl
        lnk_cfg = [LNK_CFG_RESET] * nl
        lock_loss = LOCK_LOSS_DEFAULT
        self.lock_loss_history = [(-1, LOCK_LOSS_DEFAULT)]
        self.prbs_any = []  # (apply edge, any link in PRBS mode from the next cycle)
        self.time_events = []  # (apply edge, 'clear' | 'snap' | 'reset')
        self.reads = []  # (edge, kind, link, value)
        self.prbs_clears = []  # (link, first link edge at or after the write reaches the link)
        in_reset = False
        for fs, _, kind, fields in self.records:
            if kind == "bcr":
                if not in_reset:
                    self.time_events.append((int(fields[2]) + 1, "bcr"))
                continue
            if kind == "rsys":
                in_reset = fields[2] == "0"
                if fields[2] == "0":
                    lnk_cfg = [LNK_CFG_RESET] * nl
                    lock_loss = LOCK_LOSS_DEFAULT
                    self.lock_loss_history.append((fs, lock_loss))
                    edge = int(fields[3])
                    self.time_events.append((edge, "reset"))
                    self.prbs_any.append((edge, False))
                    for state in self.links.values():
                        lo = state.edge_at(fs)
                        state.events.append(((lo, lo + MODE_EDGES), "mode", (0, 7)))
                        state.events.append((lo, "hold", None))
                continue
            if kind == "lrst":
                link = int(fields[2])
                if link in self.links:
                    state = self.links[link]
                    edge = state.edge_at(fs)
                    if fields[3] == "0":
                        state.events.append((edge, "lreset", None))
                    else:
                        state.events.append((edge + 2, "lrelease", None))
                continue
            if kind in ("phase", "lstop"):
                link = int(fields[2])
                if link in self.links and fs > self.links[link].grid:
                    raise ValueError(f"link {link}: clock phase or stop after PRBS started, not modelled")
                continue
            edge, rw, addr, data, strb, slverr = (int(fields[2]), fields[3], int(fields[4], 16),
                                                  int(fields[5], 16), int(fields[6], 16), int(fields[7]))
            apply_edge = edge - 1
            first_fs = sys_edge_fs(apply_edge - 1)
            addr &= 0xFFFC
            is_link = LINK_BASE <= addr < OVL_BASE
            link, offset = divmod(addr - LINK_BASE, LINK_STRIDE) if is_link else (None, None)
            if rw == "r":
                if addr in (REG_PRBS_TIME_LO, REG_PRBS_TIME_HI):
                    self.reads.append((apply_edge, "time_lo" if addr == REG_PRBS_TIME_LO else "time_hi", None,
                                       data))
                elif is_link and link in self.links and offset == LNK_COUNT:
                    self.reads.append((apply_edge, "count", link, data))
                continue
            if slverr or strb == 0:
                continue
            if addr == REG_LINK_CFG and strb & 1:
                lock_loss = data & 0xF
                self.lock_loss_history.append((sys_edge_fs(apply_edge), lock_loss))
            elif addr == REG_CMD and strb & 1:
                in_mode = [l for l in range(nl) if lnk_cfg[l] & 4]
                if data & 8:
                    self.time_events.append((apply_edge, "snap"))
                for l in in_mode:
                    if l not in self.links:
                        continue
                    state = self.links[l]
                    window = (state.edge_at(first_fs), state.edge_at(first_fs) + CMD_EDGES)
                    if data & 4:
                        state.events.append((window, "clear", None))
                    if data & 8 or data & 2:
                        state.events.append((window, "snap", None))
                if data & 2:
                    for l in self.links:
                        if l not in in_mode:
                            state = self.links[l]
                            state.events.append(((state.edge_at(first_fs), state.edge_at(first_fs) + CMD_EDGES),
                                                 "snap", None))
                if data & 4:
                    self.time_events.append((apply_edge, "clear"))
            elif is_link and link < nl:
                state = self.links.get(link)
                window = None if state is None else (state.edge_at(first_fs), state.edge_at(first_fs) + CMD_EDGES)
                if offset == LNK_CFG:
                    old = lnk_cfg[link]
                    new = old
                    for byte in range(4):
                        if strb & (1 << byte):
                            mask = 0xFF << (8 * byte)
                            new = (new & ~mask) | (data & mask)
                    lnk_cfg[link] = new
                    if (new ^ old) & 0xC and state is not None:
                        reach = state.edge_at(sys_edge_fs(apply_edge + 1))
                        pattern = 15 if new & 8 else 7
                        if (new ^ old) & 4:
                            state.events.append(((reach, reach + MODE_EDGES), "mode", (new & 4, pattern)))
                            if not new & 4:
                                self.prbs_clears.append((link, reach))
                        else:
                            state.events.append(((reach, reach + PATTERN_EDGES), "pattern", pattern))
                    any_mode = any(c & 4 for c in lnk_cfg)
                    self.prbs_any.append((apply_edge, any_mode))
                elif offset == LNK_CMD and data & 2 and state is not None:
                    state.events.append((window, "snap", None))
                elif offset == LNK_COUNT and state is not None:
                    state.events.append((window, "clear", None))
        for state in self.links.values():
            state.events.sort(key=lambda e: e[0][0] if isinstance(e[0], tuple) else e[0])

    def lock_loss_at(self, fs):
        value = LOCK_LOSS_DEFAULT
        for when, loss in self.lock_loss_history:
            if when <= fs:
                value = loss
        return value

    # LINK DOMAIN
    def word_at(self, state, edge):
        """Word entering the input register at link edge edge, None for a frame word."""
        driven = edge - 1
        for run in range(len(state.runs) - 1, -1, -1):
            start, _, words = state.runs[run]
            if start <= driven:
                index = driven - start
                if index >= len(words):
                    return None
                if (run, index) in state.overrides:
                    return state.overrides[(run, index)]
                return (words[index], 0, 0, 0)
        return None

    def simulate(self, state, choice):
        """One history of the link for one choice of the uncertain mode and pattern edges.
        Returns the prefix sums of counted words, the edges at which the count was zeroed, the
        edges spent in PRBS mode, and the edges after which the checker is locked."""
        timed = []
        for n, (when, kind, value) in enumerate(state.events):
            if kind in ("clear", "snap", "hold"):
                continue
            edge = choice.get(n, when[0] if isinstance(when, tuple) else when)
            timed.append((edge, n, kind, value))
        timed.sort()
        first = state.runs[0][0]
        checker = Checker()
        mode = False
        pattern = 7
        in_reset = False
        pending = None
        pos = 0
        total = 0
        prefix = {}
        zeros = []
        in_mode = set()
        locked = set()
        for edge in range(first, state.end_edge + 1):
            while pos < len(timed) and timed[pos][0] <= edge:
                _, _, kind, value = timed[pos]
                pos += 1
                if kind == "lreset":
                    in_reset = True
                    mode = False
                    pending = None
                    zeros.append(edge)
                elif kind == "lrelease":
                    in_reset = False
                elif kind in ("mode", "remode"):
                    pending = value
                elif kind == "pattern":
                    pattern = value
            counted = False
            if not in_reset:
                word = self.word_at(state, edge)
                if pending is not None:
                    on, pattern = pending
                    pending = None
                    if on or mode:
                        mode = bool(on)
                        zeros.append(edge)
                        checker.restart(word)
                elif mode:
                    counted = checker.check(word, pattern, self.lock_loss_at(state.grid + edge * WORD_FS))
            if mode:
                in_mode.add(edge)
                if checker.locked:
                    locked.add(edge)
            total += counted
            prefix[edge] = total
        return prefix, zeros, in_mode, locked

    def link_takes(self, state):
        """Range of every snapshot of one link over the uncertain edges."""
        extra = []
        mode_on = False
        pattern = 7
        for when, kind, value in list(state.events):
            if kind == "mode":
                mode_on = bool(value[0])
                pattern = value[1]
            if kind == "pattern":
                pattern = value
            if kind == "lrelease" and mode_on:
                extra.append(((when, when + RESET_MODE_EDGES), "remode", (4, pattern)))
        state.events.extend(extra)
        state.events.sort(key=lambda e: e[0][0] if isinstance(e[0], tuple) else e[0])

        # State events far apart do not interact, because the checker synchronizes again in
        # between, so each is varied over its window with the others at their first edge.
        varied = [n for n, (when, kind, _) in enumerate(state.events)
                  if isinstance(when, tuple) and kind in ("mode", "remode", "pattern")]
        choices = [{}]
        for n in varied:
            lo, hi = state.events[n][0]
            choices.extend({n: e} for e in range(lo + 1, hi + 1))
        histories = [self.simulate(state, choice) for choice in choices]
        self.locked[state.link] = set.intersection(*[h[3] for h in histories])

        result = {}
        zero_windows = [(when if isinstance(when, tuple) else (when, when))
                        for when, kind, _ in state.events if kind == "clear"]
        # Only rst_sys_n clears the hold register. A link reset clears the count, and the hold
        # register keeps the last snapshot until the next one completes.
        for n, (when, kind, _) in enumerate(state.events):
            if kind == "hold":
                edge = when[0] if isinstance(when, tuple) else when
                result[n] = (0, 0, {"reset"}, edge)
                continue
            if kind != "snap":
                continue
            s_lo, s_hi = when
            lo = hi = None
            kinds = set()
            for prefix, zeros, in_mode, _ in histories:
                windows = [w for w in zero_windows if w[0] <= s_hi] + [(z, z) for z in zeros if z <= s_hi]
                windows.sort()
                near = windows[-3:]
                for s in (s_lo, s_hi):
                    kinds.add("mode" if s in in_mode else "frames")
                    for picks in itertools.product(*[(w[0], w[1]) for w in near]):
                        before = [z for z in picks if z < s]
                        z = max(before) if before else None
                        if z is None:
                            continue
                        value = min(prefix.get(s - 1, 0) - prefix.get(z, 0), COUNT_MAX)
                        lo = value if lo is None else min(lo, value)
                        hi = value if hi is None else max(hi, value)
            if lo is None:
                lo = hi = 0
            result[n] = (lo, hi, kinds, s_hi)
        return result

    # CHECKS
    def check(self):
        latest = {}
        self.locked = {}
        for link, state in self.links.items():
            takes = self.link_takes(state)
            ordered = [(state.grid + edge * WORD_FS, (lo, hi, kinds)) for lo, hi, kinds, edge in takes.values()]
            ordered.sort(key=lambda t: t[0])
            latest[link] = ordered
        self.checked_counts = 0
        self.exact_counts = 0
        self.frame_reads = 0
        for edge, kind, link, value in self.reads:
            if kind != "count":
                continue
            read_fs = sys_edge_fs(edge)
            before = [t for t in latest[link] if t[0] <= read_fs]
            lo, hi, kinds = before[-1][1] if before else (0, 0, {"reset"})
            # Event counts of frame mode are checked by the testbench, not here.
            if kinds == {"frames"}:
                self.frame_reads += 1
                continue
            # A snapshot that can fall on either side of a mode change is predicted with the
            # frame counters at zero, which holds for a line without code or disparity errors.
            if "frames" in kinds:
                self.notes.append(f"prbs-model: link {link} snapshot before the read at edge {edge} may be "
                                  "taken in frame mode")
            got = value & 0xFFFF
            self.checked_counts += 1
            if lo == hi:
                self.exact_counts += 1
            status = "ok" if lo <= got <= hi else "MISMATCH"
            self.notes.append(f"prbs-model: link {link} LNK_COUNT at edge {edge}: {got}, expected "
                              f"{lo if lo == hi else f'{lo} to {hi}'} {status}")
            if not lo <= got <= hi:
                self.error(f"link {link}: LNK_COUNT read at edge {edge} gives {got}, the model expects "
                           f"{lo if lo == hi else f'{lo} to {hi}'}")
        self.check_time_base()
        self.reset_cover()

    def reset_cover(self):
        """Link resets in the first link cycles after a PRBS clear of a locked checker, placed by
        the bounds of the mode change: before its earliest edge, after its latest, or in between."""
        for link, reach in self.prbs_clears:
            state = self.links[link]
            resets = [when for when, kind, _ in state.events
                      if kind == "lreset" and reach <= when <= reach + MODE_EDGES + RESET_MODE_EDGES]
            if not resets:
                continue
            distance = resets[0] - reach
            if reach - 1 not in self.locked[link]:
                place = "unlocked_at_clear"
            elif distance <= MODE_FIRST_EDGE:
                place = "before_mode_change"
            elif distance > MODE_EDGES:
                place = "after_mode_change"
            else:
                place = "mode_change_open"
            self.cover[f"prbs_reset_{place}"] += 1
            self.notes.append(f"prbs-model: link {link} reset {distance} link edges after the PRBS clear "
                              f"reaches it: {place.replace('_', ' ')}")

    def prbs_any_at(self, edge):
        """Any link in PRBS mode in the cycle that starts at edge."""
        value = False
        for when, any_mode in self.prbs_any:
            if when <= edge:
                value = any_mode
        return value

    def check_time_base(self):
        """The time base gains 8 at the end of every strobe cycle with a link in PRBS mode. A clear
        wins over the increment of its edge, and a snapshot takes the value before it. Strobe edges
        are the multiples of 11 in this testbench once a BCR has started the timing unit."""
        self.checked_times = 0
        value = None
        snap = None
        running = False
        events = sorted(self.time_events)
        reads = sorted((e, k, v) for e, k, _, v in self.reads if k in ("time_lo", "time_hi"))
        pos = 0
        rpos = 0
        last_edge = max([e for e, _ in events] + [e for e, _, _ in reads] + [0])
        for edge in range(0, last_edge + 1):
            strobe_end = running and (edge - 1) % CYC_PER_XING == 0
            if value is not None and strobe_end and self.prbs_any_at(edge - 1):
                incremented = min(value + 8, TIME_MAX)
            else:
                incremented = value
            while pos < len(events) and events[pos][0] == edge:
                kind = events[pos][1]
                pos += 1
                if kind == "reset":
                    running = False
                    snap = 0
                    incremented = None
                elif kind == "bcr":
                    running = True
                elif kind == "snap":
                    snap = value
                elif kind == "clear":
                    incremented = 0 if running else None
            value = incremented
            while rpos < len(reads) and reads[rpos][0] <= edge:
                read_edge, kind, got = reads[rpos]
                rpos += 1
                if snap is None:
                    self.error(f"PRBS_TIME read at edge {read_edge} is not predicted: no clear while the "
                               "timing unit ran since the last reset")
                    continue
                want = snap & 0xFFFFFFFF if kind == "time_lo" else (snap >> 32) & 0xFFFF
                self.checked_times += 1
                if kind == "time_lo":
                    self.notes.append(f"prbs-model: PRBS_TIME_LO at edge {read_edge}: {got}, expected {want}")
                if got != want:
                    self.error(f"{kind.upper()} read at edge {read_edge} gives {got:#x}, the model expects {want:#x}")

    def run(self):
        failures = self_check()
        if failures:
            return [f"model self-check: {text}" for text in failures]
        self.load()
        self.timeline()
        self.check()
        for line in self.notes:
            print(line)
        for key in sorted(self.cover):
            print(f"cover: {key} {self.cover[key]}")
        for line in self.errors:
            print(f"mismatch: {line}")
        print(f"prbs-model: {self.checked_counts} counts checked, {self.exact_counts} of them exact, "
              f"{self.checked_times} time base reads checked, {self.frame_reads} reads of frame-mode "
              "snapshots left to the testbench")
        reasons = []
        if self.error_count:
            reasons.append(f"{self.error_count} PRBS mismatches")
        if self.checked_counts == 0:
            reasons.append("no PRBS count checked")
        if self.checked_times == 0:
            reasons.append("no time base read checked")
        missing = [r for r in self.require if self.cover[r] == 0]
        if missing:
            reasons.append("cover points not hit: " + " ".join(missing))
        return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_dir")
    parser.add_argument("--name", required=True)
    parser.add_argument("--require", default="", help="comma-separated cover points that must be hit")
    args = parser.parse_args()
    model = Model(args.test_dir, args.name, args.require)
    try:
        reasons = model.run()
    except (OSError, ValueError, KeyError) as exc:
        reasons = [f"log error: {exc}"]
    if reasons:
        print(f"FAIL: {args.name} {'; '.join(reasons)}")
        return 1
    print(f"PASS: {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
