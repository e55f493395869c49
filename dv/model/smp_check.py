#!/usr/bin/env python3
"""Checks the TX frames of one top-level test run against the reference model."""

import argparse
import bisect
import os
import sys
from collections import defaultdict

from smp_model import (Build, T_SYS_FS, TX1_PLAYBACK, TX_START_LIMIT, TX_WORDS, XING_FS, CYC_PER_XING,
                       crc8, isolation_marks, valid_candidates, word_bytes, sys_edge_fs, tx_frames)
from smp_regs import (CMD_PRBS_SNAP, CMD_SNAP_ALL, LNK_CFG, LNK_CFG_MASK, LNK_CMD, LNK_CMD_SNAP, LNK_COUNT,
                      LNK_STATUS, REG_CAL_AGES, REG_CAL_CMD, REG_CAL_SEL, REG_CAL_STATUS, REG_CMD, REG_LINK_UP,
                      REG_TRIG_AGE, CountHold, RegModel)
from smp_l1_model import check_readout, l1_register
from smp_rate_check import check_rate
from smp_rate_model import Layout as RateLayout, RATE_CNT_BASE, RATE_END, counts_from_trigger
from smp_spy_check import check_spy, place_spy, played_links, played_use
from smp_spy_model import spy_address, window_address
from smp_xchg_model import XCH_PLAYED
from smp_xchg_check import (PORT_KINDS, XCH_REGISTERS, check_ports, check_registers, exchange_cover,
                            exchange_of, parse_port_line, place_exchange)

MAX_FRAME_AGE_FS = 8 * XING_FS
# A link reset, a stopped clock or an alignment request changes UP from the cycle in which it is
# seen, so the crossings around it may use the link or not. Admission is sampled once per
# crossing, so a link that is used is used whole and the TX frames are checked exactly.
# Reset synchronizer: 3 cycles.
TRANSITION_BEFORE_CYCLES = 3
TRANSITION_AFTER_CYCLES = 6
SLOT_IN_USE_AFTER_SLICES = 4  # cycles from the strobe edge past the first slice cycle
MAX_REPORTED = 20
# The second clk_sys edge that samples rst_sys_n high starts the first cycle after the release,
# the first in which a TTC pulse is sampled. The testbench releases the reset between two edges
# and logs the edge before.
RESET_FIRST_CYCLE_EDGES = 2
# Regions of the register map for the cover points of an access in the first cycle after a
# release. A unit with a region of its own adds it here.
FIRST_ACCESS_REGIONS = (
    (0x0000, 0x1000, "global"),
    (0x1000, 0x2000, "link"),
    (0x2000, 0x3000, "calib"),
    (0x3000, 0x4000, "l1"),
    (0x4000, 0x5000, "overlap"),
    (0x5000, 0x5C00, "isolation"),
    (0x5C00, 0x6000, "cross_chip"),
    (0x6000, 0x7000, "rate"),
    (0x7000, 0x8000, "spy"),
    (0x8000, 0x9000, "spy_window"),
)
# A CAL_STATUS read samples the register at the edge before its log edge. Neither the lag of that
# register behind the engine nor that of the admission sample behind it is specified, so a read
# bounds the moment a link is taken up or left only to within one crossing either way.
ENGINE_MARGIN_CYCLES = CYC_PER_XING

# CALIBRATION RESULTS
REG_CAL_LAST = 0x2020
REG_CAL_RESULT = 0x2100
CAL_LAST_RESTORED = 24
RES_NONE = 0
RES_DONE = 1
RES_PENDING = 7
# LNK_CFG fields that the engine copies at take-up and writes back on a restore
RESTORE_FIELDS = 0x0FFF0771
ST_UP = 7
LNK_CFG_AUTO = 1
# Strobes searched back from START for the link in the used-link map
UP_SEARCH_STROBES = 64
# Four crossings to the watchdog tick, the synchronizer and one crossing of margin
STOP_DOWN_XINGS = 6


def isolation_marks_by_index(build, iso, frames):
    """NOT_ISO by candidate index over the valid candidates of the given frames."""
    pts, rois, _, index, links = valid_candidates(build, frames)
    marks = isolation_marks(build, iso, pts, rois, links)
    return {int(i): bool(m) for i, m in zip(index, marks)}


class Frame:
    __slots__ = ("link", "bunch", "bcid", "first_fs", "eof_fs", "clean", "cands")

    def __init__(self, fields):
        self.eof_fs = int(fields[1])
        self.link = int(fields[2])
        self.bunch = int(fields[3])
        self.bcid = int(fields[4])
        self.first_fs = int(fields[5])
        self.clean = fields[6] == "1"
        self.cands = [int(w, 16) for w in fields[7:-1]]


class Strobe:
    __slots__ = ("edge", "bc", "snap", "check", "dontcare", "label", "phases", "cut", "busy", "transition",
                 "refill", "iso", "xch", "first", "captures", "states", "faults", "sent", "rate")

    def __init__(self, edge, bc, snap, check, dontcare, label, phases, busy):
        self.edge = edge
        self.bc = bc
        self.snap = snap
        self.check = check
        self.dontcare = dontcare
        self.label = label
        self.phases = phases
        self.cut = False
        self.busy = busy
        self.transition = set()
        self.refill = set()  # links whose use the level-1 record takes from the TX check
        self.iso = None  # isolation tables and ISO_PT_MIN held in cycle 0
        self.xch = None  # exchange settings held in cycle 0
        self.first = False  # first crossing after the release of rst_sys_n
        self.captures = None  # per end, the words received at edges 3 and 4
        self.states = None  # per end, disabled, first, good or bad
        self.faults = None  # per end, what makes the word bad
        self.sent = None  # per end, the word the model sends, once the frames used are known
        self.rate = None  # rate-counter increments, once the frames are checked


class Snapshot:
    """Frozen configuration seen by one crossing."""

    def __init__(self, regs):
        self.orbit = regs.orbit
        self.bc_load = regs.bc_load
        self.trig_age = regs.trig_age
        self.phase_adj = regs.phase_adj
        # A link in PRBS mode is out of the trigger, but the mode is not part of the key, because
        # the mode changes in traffic and the crossings around a change are open.
        self.prbs = [regs.prbs(l) for l in range(regs.build.nl)]
        self.admitted_cfg = [regs.admitted(l) for l in range(regs.build.nl)]
        self.admitted = [a and not p for a, p in zip(self.admitted_cfg, self.prbs)]
        self.bcid_ofs = [regs.bcid_ofs(l) for l in range(regs.build.nl)]
        self.rd_offset = [(regs.lnk_cfg[l] >> 8) & 7 for l in range(regs.build.nl)]
        self.lock_loss = regs.lock_loss
        self.table = regs.table()

    def key(self):
        """Configuration that a crossing in flight depends on. BC_LOAD acts only through the bunch
        count taken at a strobe edge, so a write of it does not reach the frames in flight."""
        return (self.orbit, self.trig_age, tuple(self.admitted_cfg), tuple(self.bcid_ofs),
                tuple(tuple(t) for t in self.table))


class EngineRun:
    """One calibration run as the START write and the status reads show it. Edges are the sample
    edges of the reads.

    A read with BUSY set that names a selected link shows that link taken up, the links before it
    left and the links after it still waiting. It does not show that the link named is still under
    calibration, because LINK keeps naming the last link until the engine takes up the next one.
    That is shown by a later read of the same link with a higher STEP, and, for a link whose result
    admits it, by ADMITTED reading 0 after the take-up. ADMITTED reading 1 after the take-up shows
    the link left."""

    def __init__(self, start_edge, links, stale):
        self.start_edge = start_edge
        self.links = sorted(links)
        self.stale = stale  # LINK shown until the first link is taken up
        self.reads = []  # CAL_STATUS: (edge, BUSY, LINK, STEP)
        self.status = defaultdict(list)  # link -> LNK_STATUS: (edge, ADMITTED, TRIG_AGE)
        self.end_edge = None  # BUSY read 0, or the run was over at this edge
        self.reset_edge = None
        self.outcome = {}  # link -> (fs of its calcfg record, MASK, BCID_OFS)
        # The copy the engine keeps at take-up, taken from the registers at START. A write of the
        # link's LNK_CFG or of TRIG_AGE during the run leaves the copy open.
        self.before = {}  # link -> (LNK_CFG, admitted)
        self.open_copy = set()
        # UP at take-up is known from the logs only in part. At START: link -> (held in reset, fs of
        # the last event that can change UP, fs of the last UP 1 read, fs of the last UP 0 read).
        self.up_before = {}
        self.disturbed = set()  # links with an event that can change UP during the run
        self.codes = {}  # link -> final CAL_RESULT read after the run
        self.restore = {}  # link -> LNK_CFG that the restore must write back

    def admitted_at_takeup(self, link):
        """True or False where the copy is known, None where the run left it open."""
        if link in self.open_copy or link not in self.before:
            return None
        return self.before[link][1]

    def in_use_at_takeup(self, link, up_at_start):
        """In use means up and admitted at take-up. None where the logs do not decide it, and
        up_at_start is True, False or None in the same way."""
        admitted = self.admitted_at_takeup(link)
        if not admitted:
            return admitted
        if link not in self.up_before or link in self.disturbed:
            return None
        if self.up_before[link][0]:
            return False
        return up_at_start

    def classify(self, errors):
        """CAL_STATUS reads as 'end', 'stale' (no link taken yet), 'unsure' (the stale link, also
        selected, before any other link was named) or 'real'."""
        selected = set(self.links)
        real = None
        out = []
        for edge, busy, link, step in self.reads:
            if not busy:
                out.append((edge, "end", link, step))
                break
            if real is not None and (link not in selected or link < real):
                errors.append(f"CAL_STATUS at edge {edge + 1} names link {link} after link {real}")
                continue
            if link not in selected:
                out.append((edge, "stale", link, step))
            elif real is None and link == self.stale:
                out.append((edge, "unsure", link, step))
            else:
                real = link
                out.append((edge, "real", link, step))
        return out

    def bounds(self, classified, margin, errors):
        """Per link: still waiting at lo, taken up by hi, still under calibration at busy, left by
        left (None where the reads do not say)."""
        result = {}
        for link in self.links:
            lo, hi, busy, left = self.start_edge, None, None, None
            steps = []
            for edge, kind, value, step in classified:
                if kind == "end":
                    hi = edge if hi is None else hi
                    left = edge if left is None else left
                    break
                if kind == "stale" or link > value:
                    lo = edge
                elif kind == "real":
                    hi = edge if hi is None else hi
                    if value == link:
                        steps.append((edge, step))
                    elif left is None:
                        left = edge
            if left is None and self.end_edge is not None and self.reset_edge is None:
                hi = self.end_edge if hi is None else hi
                left = self.end_edge
            for (edge, step), (_, later) in zip(steps, steps[1:]):
                if later > step:
                    busy = edge
            outcome = self.outcome.get(link)
            if hi is not None:
                for edge, admitted, trig_age in self.status.get(link, ()):
                    if edge < hi + margin or (left is not None and edge >= left):
                        continue
                    if admitted:
                        if busy is not None and busy >= edge:
                            errors.append(f"link {link} reads ADMITTED at edge {edge + 1} and its STEP rises "
                                          f"after edge {busy + 1}")
                        left = edge
                        break
                    if outcome is not None and not outcome[1] and outcome[2] == trig_age:
                        busy = edge if busy is None else max(busy, edge)
            result[link] = (lo, hi, busy, left)
        return result


class EngineState:
    """What a run allows for one link at one admission sample."""
    __slots__ = ("run", "may_wait", "may_back", "certain_wait", "certain_back", "result")

    def __init__(self, run, bounds, edge, margin):
        lo, hi, busy, left = bounds
        self.run = run
        self.certain_wait = edge <= lo - margin
        self.may_wait = hi is None or edge < hi + margin
        self.certain_back = left is not None and edge >= left + margin
        self.may_back = edge > (lo if busy is None else busy) - margin
        self.result = None  # MASK and BCID_OFS of the calcfg record


class Checker:
    def __init__(self, test_dir, name, require, latency_label="", constant_age=False):
        self.dir = test_dir
        self.name = name
        self.require = [r for r in require.split(",") if r]
        self.latency_label = latency_label
        self.constant_age = constant_age
        self.ages = defaultdict(set)
        self.errors = []
        self.error_count = defaultdict(int)
        self.cover = defaultdict(int)
        self.notes = []
        self.readout = False
        self.rate = None
        self.first_cycle_transfers = set()  # log edges of transfers set up in the first cycle after a release

    # REPORTING
    def error(self, kind, text):
        self.error_count[kind] += 1
        if self.error_count[kind] <= MAX_REPORTED:
            self.errors.append(f"{kind}: {text}")

    # LOGS
    def load(self):
        self.cfg = {}
        self.events = []
        self.frames_by_bcid = defaultdict(list)
        self.frames_by_bunch = {}
        self.end_edge = None
        self.ports = defaultdict(list)  # (kind, end) -> [(fs, value)] at every change
        seq = 0
        with open(os.path.join(self.dir, "stim.log")) as stim:
            for line in stim:
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "cfg":
                    self.cfg[fields[2]] = fields[3]
                elif kind == "frm":
                    frame = Frame(fields)
                    self.frames_by_bcid[(frame.link, frame.bcid)].append(frame)
                    self.frames_by_bunch[(frame.link, frame.bunch)] = frame
                elif kind == "end":
                    self.end_edge = int(fields[2])
                elif kind in ("prbs", "prbsw"):
                    continue  # PRBS sender record, checked by smp_prbs_model.py
                elif kind in PORT_KINDS:
                    fs, end, value = parse_port_line(fields, line)
                    self.ports[(kind, end)].append((fs, value))
                elif kind in ("apb", "bcr", "rsys", "chk", "dc", "point", "phase", "lrst", "lstop", "pulse", "calcfg",
                              "calrun"):
                    self.events.append((int(fields[1]), seq, kind, fields))
                    seq += 1
                else:
                    raise ValueError(f"unparsed line in stim.log: {line.strip()}")
        self.events.sort()
        for changes in self.ports.values():
            changes.sort(key=lambda change: change[0])
        for frames in self.frames_by_bcid.values():
            frames.sort(key=lambda f: f.eof_fs)
        self.eof_index = {key: [f.eof_fs for f in frames] for key, frames in self.frames_by_bcid.items()}
        self.tx = []
        with open(os.path.join(self.dir, "tx.log")) as txlog:
            for line in txlog:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "tx":
                    words = [int(w, 16) for w in fields[3:]]
                    if len(words) != 2 * TX_WORDS:
                        raise ValueError(f"unparsed line in tx.log: {line.strip()}")
                    self.tx.append((int(fields[2]), words[:TX_WORDS], words[TX_WORDS:]))
                elif fields[0] == "txcut":
                    continue
                else:
                    raise ValueError(f"unparsed line in tx.log: {line.strip()}")
        self.build = Build(int(self.cfg["num_barrel"]), int(self.cfg["num_endcap"]))
        self.rate_layout = RateLayout(self.build.nl)
        if self.build.tx_start is None:
            raise ValueError("build has no TX_START in the specification table")
        if self.end_edge is None:
            raise ValueError("stim.log has no end record")

    # TIMING AND CONFIGURATION
    def timeline(self):
        build = self.build
        regs = RegModel(build)
        snap = Snapshot(regs)
        self.strobes = {}
        self.epochs = []
        self.config_writes = []
        self.prbs_changes = []
        self.runs = []
        self.restored = {}  # link -> [[fs of the restore, fs of the next START that selects it], ...]
        self.map_edges = [sof_edge - build.tx_start for sof_edge, _, _ in self.tx]
        self.map_bits = [tx1[1] | (tx1[2] << 64) for _, _, tx1 in self.tx]
        # Isolation settings from the cycle that holds them, so that a write in traffic is used
        # from the first cycle 0 at or after its completing cycle.
        self.iso_history = [(-1, regs.isolation())]
        self.iso_writes = []  # completing cycles of the writes that change the settings
        # Exchange settings in the same way, with the completing cycles of XCH_CFG and cross-chip table
        # writes, the exchange registers' accesses and the edges of the system resets.
        self.xch_history = [(-1, regs.exchange())]
        self.xch_writes = []
        self.xch_access = []  # (edge, rw, addr, data, strb, slverr)
        self.sys_resets = []  # (fs of the assertion, fs of the release or None)
        self.spy_access = []  # (edge, rw, addr, data, strb, slverr) of the snapshot and playback unit
        self.hold = CountHold(build.nl)
        held = [False] * build.nl
        disturbed_fs = [0] * build.nl
        up_read = [0] * build.nl
        down_read = [0] * build.nl

        def disturb(links, fs):
            for link in links:
                disturbed_fs[link] = fs
                if engine_run is not None and link in engine_run.links:
                    engine_run.disturbed.add(link)

        engine_run = None
        cal_sel = [0] * 4
        stale_link = 0
        announced = set()
        running = False
        in_reset = False
        release_edge = None
        next_strobe = None
        bc = 0
        bcr_loads = []  # load edges of BCRs whose strobe has not come
        check = False
        dontcare = frozenset()
        label = ""
        phases = {}
        epoch = None
        pulses = []
        cal_ages = None

        def emit_until(limit_fs):
            nonlocal next_strobe, bc, bcr_loads
            while running and sys_edge_fs(next_strobe) <= limit_fs:
                if bcr_loads and next_strobe >= bcr_loads[0]:
                    bc = snap.bc_load
                    bcr_loads = [load for load in bcr_loads if load > next_strobe]
                else:
                    bc = 0 if bc + 1 == snap.orbit else (bc + 1) & 0xFFF
                # Alignment is busy until the read pointer advances onto slot 0 in crossing
                # 2 + (6 - RD_OFFSET) mod 8, the first such advance at least two crossings
                # after the pulse, and admission is sampled at the strobe edge, so the link
                # is first used in the crossing after that.
                busy = set()
                for first, links in pulses:
                    crossing = (next_strobe - first) // CYC_PER_XING
                    for link in links:
                        if 0 <= crossing <= 2 + (6 - snap.rd_offset[link]) % 8:
                            busy.add(link)
                self.strobes[next_strobe] = Strobe(next_strobe, bc, snap, check, dontcare, label, phases, busy)
                epoch["strobes"].append(next_strobe)
                next_strobe += CYC_PER_XING

        for fs, _, kind, fields in self.events:
            emit_until(fs - 1)
            if kind == "apb":
                edge, rw, addr, data, strb, slverr = (int(fields[2]), fields[3], int(fields[4], 16),
                                                      int(fields[5], 16), int(fields[6], 16), int(fields[7]))
                if spy_address(addr):
                    self.spy_access.append((edge, rw, addr, data, strb, slverr))
                    continue
                if l1_register(addr):
                    continue
                word = (addr & 0xFFFC) - REG_CAL_SEL
                if rw == "w" and not slverr and 0 <= word < 16 and word % 4 == 0:
                    for byte in range(4):
                        if strb & (1 << byte):
                            mask = 0xFF << (8 * byte)
                            cal_sel[word // 4] = (cal_sel[word // 4] & ~mask) | (data & mask)
                elif rw == "w" and not slverr and addr & 0xFFFC == REG_CAL_CMD and strb & data & 1:
                    links = {l for l in range(build.nl) if (cal_sel[l // 32] >> (l % 32)) & 1}
                    if links != announced:
                        self.error("tb", f"START at edge {edge}: CAL_SEL selects {sorted(links)}, "
                                   f"calrun records {sorted(announced)}")
                    announced = set()
                    if engine_run is not None:
                        engine_run.end_edge = edge - 1
                        stale_link = max(engine_run.links)
                    engine_run = EngineRun(edge - 1, links, stale_link)
                    engine_run.before = {l: (regs.lnk_cfg[l], regs.admitted(l)) for l in links}
                    engine_run.up_before = {l: (held[l], disturbed_fs[l], up_read[l], down_read[l]) for l in links}
                    for link in links:
                        if link in self.restored and self.restored[link][-1][1] is None:
                            self.restored[link][-1][1] = fs
                    self.runs.append(engine_run)
                    if not links:
                        engine_run.end_edge = edge - 1
                        engine_run = None
                elif rw == "r" and addr & 0xFFFC == REG_CAL_STATUS:
                    busy, shown = data & 1, (data >> 8) & 0x7F
                    if engine_run is not None:
                        engine_run.reads.append((edge - 1, busy, shown, (data >> 16) & 0xF))
                        if not busy:
                            engine_run.end_edge = edge - 1
                            engine_run = None
                    elif busy:
                        self.error("engine", f"CAL_STATUS {data:#010x} at edge {edge} shows BUSY without a START")
                    if not busy:
                        stale_link = shown
                space, status_link, offset = regs.decode(addr)
                if space == "link" and status_link < build.nl and not slverr:
                    if rw == "r" and offset == LNK_STATUS:
                        self.hold.status_read(status_link, data)
                    elif rw == "r" and offset == LNK_COUNT:
                        self.count_read(status_link, data, edge)
                    elif rw == "w" and offset == LNK_CMD and strb & 1 and data & LNK_CMD_SNAP:
                        self.hold.request([status_link])
                elif space == "global" and status_link == REG_CMD and rw == "w" and not slverr and strb & 1:
                    if data & CMD_SNAP_ALL:
                        self.hold.request(range(build.nl))
                    elif data & CMD_PRBS_SNAP:
                        self.hold.request([link for link in range(build.nl) if regs.prbs(link)])
                if (rw == "r" and space == "link" and offset == LNK_STATUS and engine_run is not None
                        and status_link in engine_run.links):
                    engine_run.status[status_link].append((edge - 1, (data >> 6) & 1, regs.trig_age))
                if rw == "r" and space == "link" and offset == LNK_STATUS and status_link < build.nl:
                    if (data >> ST_UP) & 1:
                        up_read[status_link] = fs
                    else:
                        down_read[status_link] = fs
                elif rw == "r" and space == "global" and REG_LINK_UP <= status_link < REG_LINK_UP + 16:
                    word = (status_link - REG_LINK_UP) // 4
                    for bit in range(32):
                        if 32 * word + bit < build.nl:
                            (up_read if (data >> bit) & 1 else down_read)[32 * word + bit] = fs
                if rw == "w" and not slverr and strb & data & 1:
                    if space == "link" and offset == LNK_CMD and status_link < build.nl:
                        disturb([status_link], fs)
                    elif space == "global" and status_link == REG_CMD:
                        disturb(range(build.nl), fs)
                if rw == "w" and not slverr and engine_run is not None:
                    if space == "link" and offset == LNK_CFG and status_link in engine_run.links:
                        engine_run.open_copy.add(status_link)
                    elif space == "global" and status_link == REG_TRIG_AGE:
                        engine_run.open_copy.update(engine_run.links)
                if rw == "r" and REG_CAL_RESULT <= addr & 0xFFFC < REG_CAL_RESULT + 4 * build.nl:
                    self.result_read((addr - REG_CAL_RESULT) // 4, data & 7, engine_run, edge, regs)
                elif rw == "r" and addr & 0xFFFC == REG_CAL_LAST:
                    self.last_read(data, engine_run, edge)
                if addr & 0xFFFC in XCH_REGISTERS:
                    self.xch_access.append((edge, rw, addr & 0xFFFC, data, strb, slverr))
                if rw == "w":
                    before = snap
                    was_prbs = space == "link" and status_link < build.nl and regs.prbs(status_link)
                    auto = [(regs.lnk_cfg[l] >> LNK_CFG_AUTO) & 1 for l in range(build.nl)]
                    iso_before = regs.isolation()
                    xch_before = regs.exchange()
                    expect = regs.write(addr, data, strb)
                    if regs.isolation() != iso_before:
                        self.iso_history.append((edge - 1, regs.isolation()))
                        self.iso_writes.append(edge - 1)
                    if regs.exchange() != xch_before:
                        self.xch_history.append((edge - 1, regs.exchange()))
                        if regs.exchange().pt_min == xch_before.pt_min:
                            self.xch_writes.append(edge - 1)
                    if space == "link" and status_link < build.nl and regs.prbs(status_link) != was_prbs:
                        self.prbs_changes.append((fs, status_link))
                    # auto-realign pulses are not logged, so a change of AUTO counts as an event that can
                    # change UP
                    disturb([l for l in range(build.nl) if auto[l] != (regs.lnk_cfg[l] >> LNK_CFG_AUTO) & 1], fs)
                    if isinstance(expect, tuple):
                        if not slverr:
                            regs.apply_busy_write(expect[1], expect[2])
                        else:
                            self.cover["wr_delay_refused_busy"] += 1
                    elif expect is not None and expect != slverr:
                        self.error("register", f"write {addr:#06x} data {data:#010x} strb {strb:x} "
                                   f"at edge {edge}: PSLVERR {slverr}, expected {expect}")
                    snap = Snapshot(regs)
                    if snap.key() != before.key():
                        self.config_writes.append(fs)
                else:
                    if slverr:
                        self.error("register", f"read {addr:#06x} at edge {edge} has PSLVERR")
                    expect = regs.read(addr)
                    if expect is not None and (expect ^ data) & regs.care(addr):
                        self.error("register", f"read {addr:#06x} at edge {edge}: {data:#010x}, "
                                   f"expected {expect:#010x}")
                    # An oldest error-free age below the minimum age means that the scan went on
                    # across the wrap of the age.
                    if addr == REG_CAL_AGES and data != cal_ages:
                        cal_ages = data
                        if (data >> 16) & 0xFFF < data & 0xFFF:
                            self.cover["scan_age_wrap"] += 1
            elif kind == "bcr":
                edge = int(fields[2])
                if in_reset:
                    continue
                if release_edge is not None and edge < release_edge + RESET_FIRST_CYCLE_EDGES:
                    continue
                # The BCR is driven after edge and sampled at edge + 1, so it loads BC_LOAD at the
                # first strobe edge from edge + 1 on. The strobe at edge itself, which the log
                # orders after the BCR when 10 - PHASE_ADJ is 0, keeps its count.
                if not running:
                    running = True
                    next_strobe = edge + 1 + snap.phase_adj
                    epoch = {"start": next_strobe, "end_fs": None, "strobes": []}
                    self.epochs.append(epoch)
                # A BCR logged at the strobe edge that takes the load of the BCR before it loads
                # again at the next strobe, so every pending load is kept.
                bcr_loads.append(edge + 1)
            elif kind == "rsys":
                if fields[2] == "0":
                    in_reset = True
                    running = False
                    self.hold.system_reset(fs)
                    bcr_loads = []
                    if epoch is not None and epoch["end_fs"] is None:
                        epoch["end_fs"] = fs
                    regs.reset()
                    snap = Snapshot(regs)
                    self.iso_history.append((int(fields[3]), regs.isolation()))
                    self.xch_history.append((int(fields[3]), regs.exchange()))
                    if not self.sys_resets or self.sys_resets[-1][1] is not None:
                        self.sys_resets.append([fs, None])
                    disturb(range(build.nl), fs)
                    if engine_run is not None:
                        engine_run.reset_edge = int(fields[3])
                        engine_run = None
                    cal_sel = [0] * 4
                    stale_link = 0
                else:
                    in_reset = False
                    release_edge = int(fields[3])
                    if self.sys_resets and self.sys_resets[-1][1] is None:
                        self.sys_resets[-1][1] = fs
            elif kind == "pulse":
                links = set(range(build.nl)) if fields[3] == "all" else {int(fields[3])}
                pulses = [p for p in pulses if p[0] + CYC_PER_XING * 10 > int(fields[2]) - 100]
                pulses.append((int(fields[2]), links))
                disturb(links, fs)
            elif kind == "lrst":
                held[int(fields[2])] = fields[3] == "0"
                disturb([int(fields[2])], fs)
                if fields[3] == "0":
                    self.hold.link_reset(int(fields[2]), fs)
            elif kind == "lstop":
                # A stopped link stays up until a watchdog tick, so an UP 1 seen within that time proves
                # nothing.
                disturb([int(fields[2])], fs + STOP_DOWN_XINGS * XING_FS)
            elif kind == "phase":
                disturb([int(fields[2])], fs)
            elif kind == "calcfg":
                link = int(fields[2])
                value, care = int(fields[3], 16), int(fields[4], 16)
                run = next((r for r in reversed(self.runs) if link in r.links), None)
                if care != 0 and run is not None:
                    value, care = self.engine_outcome(run, link, value, care, regs, fs)
                regs.engine_write(link, value, care)
                snap = Snapshot(regs)
                # A record with nothing in care only stands for the first read of an unsure prediction.
                if care != 0 and run is not None and link not in run.outcome:
                    run.outcome[link] = (fs, regs.mask(link), regs.bcid_ofs(link))
            elif kind == "calrun":
                announced.add(int(fields[2]))
            elif kind == "chk":
                check = fields[2] == "1"
            elif kind == "dc":
                link = int(fields[2])
                dontcare = dontcare | {link} if fields[3] == "1" else dontcare - {link}
            elif kind == "point":
                label = " ".join(fields[2:])
            elif kind == "phase":
                phases = dict(phases)
                phases[int(fields[2])] = int(fields[3])
        emit_until(sys_edge_fs(self.end_edge))
        self.engine_bounds()
        self.mark_transitions()
        self.place_isolation()
        place_exchange(self)
        place_spy(self)

    def place_isolation(self):
        """Isolation settings of every crossing, and for each write that changes them the crossing
        that uses it first and the cycle of the crossing before in which it completes."""
        starts = [edge for edge, _ in self.iso_history]
        for edge, strobe in self.strobes.items():
            strobe.iso = self.iso_history[bisect.bisect_right(starts, edge) - 1][1]
        self.iso_first_use = {}
        ordered = sorted(self.strobes)
        for cycle in self.iso_writes:
            pos = bisect.bisect_left(ordered, cycle)
            if pos < len(ordered) and ordered[pos] - cycle < CYC_PER_XING:
                distance = ordered[pos] - cycle
                self.iso_first_use[ordered[pos]] = (CYC_PER_XING - distance) % CYC_PER_XING

    def count_read(self, link, data, edge):
        """An LNK_COUNT read against the hold register. The read is sampled at the edge before its
        log edge."""
        expect = self.hold.count_read(link, data, sys_edge_fs(edge - 1))
        if expect is None:
            return
        value, after_link_reset = expect
        self.cover["count_read_held"] += 1
        if after_link_reset:
            self.cover["count_read_held_across_link_reset"] += 1
        if self.hold.zeroed[link]:
            self.cover["count_read_zero_after_system_reset"] += 1
        if data & 0xFFFF != value:
            self.error("count", f"LNK_COUNT of link {link} at edge {edge}: {data & 0xFFFF:#06x}, the hold register "
                       f"holds {value:#06x} from {'the system reset' if self.hold.zeroed[link] else 'its last snapshot'}"
                       f"{', with a link reset since' if after_link_reset else ''}")

    def mark_transitions(self):
        """Crossings in which a link reset, a stopped clock or an alignment request is seen."""
        events = []
        for fs, _, kind, fields in self.events:
            if kind == "lrst" and fields[3] == "0":
                events.append((fs, {int(fields[2])}))
            elif kind == "lstop":
                events.append((fs, {int(fields[2])}))
            elif kind == "apb":
                events.extend((when, {link}) for when, link in self.prbs_changes if when == fs)
            elif kind == "pulse":
                links = set(range(self.build.nl)) if fields[3] == "all" else {int(fields[3])}
                events.append((fs, links))
        for fs, links in events:
            edge = int(fs * 2 * CYC_PER_XING // (2 * XING_FS))
            first = edge - TRANSITION_AFTER_CYCLES - CYC_PER_XING
            for strobe_edge in range(first, edge + TRANSITION_BEFORE_CYCLES + 2):
                strobe = self.strobes.get(strobe_edge)
                if strobe is None:
                    continue
                start = sys_edge_fs(strobe_edge) - TRANSITION_BEFORE_CYCLES * T_SYS_FS
                if start <= fs <= sys_edge_fs(strobe_edge + TRANSITION_AFTER_CYCLES):
                    strobe.transition |= links

    # CALIBRATION RESULTS AND THE RESTORE RULE
    def up_at_start(self, run, link):
        """True after an UP 1 read, or the link in the used-link map, that follows the last event
        before START that can change UP and the last UP 0 read. False after an UP 0 read that
        follows both, with AUTO clear, because only a pulse brings the link up. Else None."""
        _, disturbed_fs, up_fs, down_fs = run.up_before[link]
        since = max(disturbed_fs, down_fs)
        if up_fs > since:
            return True
        pos = bisect.bisect_right(self.map_edges, run.start_edge) - 1
        for index in range(pos, max(pos - UP_SEARCH_STROBES, -1), -1):
            edge = self.map_edges[index]
            if sys_edge_fs(edge - 1) <= since:
                break
            if (self.map_bits[index] >> link) & 1:
                return True
        if down_fs > max(disturbed_fs, up_fs) and not (run.before[link][0] >> LNK_CFG_AUTO) & 1:
            return False
        return None

    def in_use(self, run, link):
        if link not in run.up_before:
            return None
        return run.in_use_at_takeup(link, self.up_at_start(run, link))

    def result_read(self, link, code, engine_run, edge, regs):
        """A CAL_RESULT read after the run that selected the link fixes its code. A link admitted at
        take-up that ends with any code but DONE gets its copy back."""
        run = next((r for r in reversed(self.runs) if link in r.links), None)
        if run is None or run is engine_run or code in (RES_NONE, RES_PENDING):
            return
        if link in run.codes and run.codes[link] != code:
            self.error("engine", f"CAL_RESULT of link {link} at edge {edge} reads {code}, "
                       f"earlier {run.codes[link]}")
            return
        run.codes[link] = code
        if code != RES_DONE and self.in_use(run, link):
            run.restore[link] = run.before[link][0]

    def last_read(self, data, engine_run, edge):
        """CAL_LAST of the link finished last: RESTORED reads 1 exactly when the restore rule applied."""
        link, code, restored = data & 0x7F, (data >> 8) & 7, (data >> CAL_LAST_RESTORED) & 1
        run = self.runs[-1] if self.runs else None
        if run is None or run is engine_run or not run.links or link != max(run.links):
            return
        if link in run.codes and run.codes[link] != code:
            self.error("engine", f"CAL_LAST {data:#010x} at edge {edge}: result {code}, CAL_RESULT read "
                       f"{run.codes[link]}")
        in_use = self.in_use(run, link)
        if in_use is None:
            if code != RES_DONE:
                self.cover["cal_last_restore_open"] += 1
            return
        expect = int(code != RES_DONE and in_use)
        if restored != expect:
            self.error("engine", f"CAL_LAST {data:#010x} at edge {edge}: RESTORED {restored}, expected {expect} "
                       f"(link {link} {'in use' if in_use else 'not in use'} at take-up, result {code})")
        elif code != RES_DONE:
            self.cover["cal_last_restored" if restored else "cal_last_failed_unrestored"] += 1

    def engine_outcome(self, run, link, value, care, regs, fs):
        """LNK_CFG that the model expects after the run, from the testbench record and the restore
        rule. The restore is the model's own prediction, and a record that disagrees is an error."""
        code = run.codes.get(link)
        if code is None:
            return value, care
        if code == RES_DONE:
            admitted = run.admitted_at_takeup(link)
            if admitted is not None:
                self.cover["done_admitted_at_takeup" if admitted else "done_not_admitted_at_takeup"] += 1
            return value, care
        in_use = self.in_use(run, link)
        if in_use is None:
            # Either outcome of the rule is accepted, and the record names the one the testbench checked.
            copy = run.before[link][0] if run.admitted_at_takeup(link) else None
            want = None if copy is None else (regs.lnk_cfg[link] & ~RESTORE_FIELDS) | (copy & RESTORE_FIELDS)
            if not care & 1:
                self.cover["restore_open_unchecked"] += 1
            elif want is not None and not (value ^ want) & care & RESTORE_FIELDS:
                self.cover["restore_open_restored"] += 1
            elif value & 1:
                self.cover["restore_open_masked"] += 1
            else:
                self.error("restore", f"link {link} ends with code {code}, UP at take-up open: the testbench "
                           f"expects LNK_CFG {value:#010x} on bits {care:#010x}, neither the copy nor MASK set")
            return value, care
        if link in run.restore:
            want = (regs.lnk_cfg[link] & ~RESTORE_FIELDS) | (run.restore[link] & RESTORE_FIELDS)
            if (value ^ want) & care & RESTORE_FIELDS:
                self.error("restore", f"link {link}: testbench expects LNK_CFG {value:#010x} on bits {care:#010x}, "
                           f"the restore rule gives {want:#010x}")
            self.cover["restore_predicted"] += 1
            self.restored.setdefault(link, []).append([fs, None])
            return want, LNK_CFG_MASK
        if not care & 1:
            self.cover["failed_unchecked"] += 1
        elif not value & 1:
            self.error("restore", f"link {link} not in use at take-up ends with code {code}, but the testbench "
                       f"expects MASK clear ({value:#010x} on bits {care:#010x})")
        else:
            self.cover["failed_not_admitted_masked"] += 1
        return value, care

    # CALIBRATION RUNS
    def engine_bounds(self):
        """A selected link waits for its turn in the trigger until the engine takes it up, is out
        of the trigger while under calibration, and is back with its result when the engine has
        left it. The status reads of the test bound both moments, and only the crossings between a
        bound and the next are open."""
        self.engine_links = defaultdict(list)
        for run in self.runs:
            errors = []
            bounds = run.bounds(run.classify(errors), ENGINE_MARGIN_CYCLES, errors)
            for text in errors:
                self.error("engine", text)
            for link in run.links:
                self.engine_links[link].append((run, bounds[link]))

    def engine_state(self, link, edge):
        """None where no run bears on the link at this admission sample, else an EngineState."""
        margin = ENGINE_MARGIN_CYCLES
        latest = None
        for run, bounds in self.engine_links.get(link, ()):
            if edge > run.start_edge - margin:
                latest = (run, bounds)
        if latest is None:
            return None
        run, bounds = latest
        if run.reset_edge is not None and edge > run.reset_edge:
            return None
        outcome = run.outcome.get(link)
        if outcome is not None and sys_edge_fs(edge) >= outcome[0]:
            return None
        state = EngineState(run, bounds, edge, margin)
        state.result = None if outcome is None else outcome[1:]
        return state

    def exchange(self, strobe, frames):
        return exchange_of(self, strobe, frames)

    def written_in_flight(self, strobe):
        """A configuration write between the strobe and the end of the crossing's TX frames."""
        pos = bisect.bisect_right(self.config_writes, sys_edge_fs(strobe.edge))
        return pos < len(self.config_writes) and \
            self.config_writes[pos] <= sys_edge_fs(strobe.edge + self.build.tx_start + TX_WORDS)

    def model_use(self, strobe):
        """Links used and their candidate words from the model alone, or None where a link's use is
        open."""
        build = self.build
        snap = strobe.snap
        if not strobe.check or strobe.transition or self.written_in_flight(strobe):
            return None
        strobe_fs = sys_edge_fs(strobe.edge)
        used = []
        frames = {}
        record, group = played_links(self, strobe)
        for link in range(build.nl):
            if link in group:
                valid, words = played_use(self, record, link)
                if valid:
                    used.append(link)
                    frames[link] = words
                continue
            if not snap.admitted[link] or link in strobe.busy:
                continue
            if link in strobe.dontcare or link in strobe.refill:
                return None
            frame, hazard = self.expected_frame(link, (strobe.bc - snap.bcid_ofs[link]) % snap.orbit, strobe_fs)
            if hazard:
                return None
            if frame is not None and frame.clean:
                used.append(link)
                frames[link] = frame.cands
        return used, frames

    # FRAMES OF ONE LINK
    def expected_frame(self, link, bcid, strobe_fs):
        key = (link, bcid)
        if key not in self.eof_index:
            return None, False
        read_fs = strobe_fs + T_SYS_FS
        pos = bisect.bisect_right(self.eof_index[key], read_fs) - 1
        if pos < 0:
            return None, False
        frame = self.frames_by_bcid[key][pos]
        if frame.eof_fs <= read_fs - MAX_FRAME_AGE_FS:
            return None, False
        successor = self.frames_by_bunch.get((link, frame.bunch + 8))
        hazard = (successor is not None and successor.first_fs >= 0
                  and successor.first_fs <= strobe_fs + (self.build.slice_start + SLOT_IN_USE_AFTER_SLICES) * T_SYS_FS)
        return frame, hazard

    # TX FRAMES
    def check_tx(self):
        build = self.build
        tx_start = build.tx_start
        seen = set()
        self.checked = 0
        self.latency = []
        self.trig_latency = set()
        self.used_count = defaultdict(int)
        for sof_edge, tx0, tx1 in self.tx:
            for name, words in (("TX0", tx0), ("TX1", tx1)):
                if crc8(word_bytes(words[:10], 8)) != words[10]:
                    self.error("crc", f"{name} frame at edge {sof_edge} has a wrong CRC")
            strobe_edge = sof_edge - tx_start
            strobe = self.strobes.get(strobe_edge)
            if strobe is None:
                self.error("timing", f"TX frame at edge {sof_edge} is not {tx_start} cycles after a strobe")
                continue
            seen.add(strobe_edge)
            self.trig_latency.add(sof_edge - strobe_edge)
            if strobe.check:
                self.check_frame(strobe, sof_edge, tx0, tx1)
        for epoch in self.epochs:
            for edge in epoch["strobes"]:
                last_fs = sys_edge_fs(edge + tx_start + TX_WORDS)
                if epoch["end_fs"] is not None and last_fs >= epoch["end_fs"]:
                    continue
                if edge + tx_start + TX_WORDS > self.end_edge:
                    continue
                if edge not in seen:
                    self.error("timing", f"no TX frame for the strobe at edge {edge}")

    def check_frame(self, strobe, sof_edge, tx0, tx1):
        build = self.build
        snap = strobe.snap
        strobe_fs = sys_edge_fs(strobe.edge)
        pos = bisect.bisect_right(self.config_writes, strobe_fs)
        if pos < len(self.config_writes) and self.config_writes[pos] <= sys_edge_fs(sof_edge + TX_WORDS):
            self.error("tb", f"configuration written while the frame of TX edge {sof_edge} was in flight")
        bcid = (strobe.bc - snap.trig_age) % snap.orbit
        used_map = tx1[1] | (tx1[2] << 64)
        used = []
        frames = {}
        bad = False
        record, group = played_links(self, strobe)
        for link in range(build.nl):
            seen = (used_map >> link) & 1
            # A played link is used exactly when its VALID bit is set, whatever the real link does.
            if link in group:
                valid, words = played_use(self, record, link)
                if seen != valid:
                    self.error("spy-play", f"edge {sof_edge}: played link {link} (entry {record.entry}) "
                               f"{'used' if seen else 'not used'}, VALID {int(valid)}")
                    bad = True
                if valid:
                    used.append(link)
                    frames[link] = words
                self.cover[f"spy_played_link_{'valid' if valid else 'invalid'}"] += 1
                if valid and snap.prbs[link]:
                    self.cover["spy_played_link_prbs"] += 1
                if valid and self.engine_state(link, strobe.edge) is not None:
                    self.cover["spy_played_link_calibrating"] += 1
                if valid and link in strobe.dontcare:
                    self.cover["spy_played_link_dontcare"] += 1
                continue
            # A waiting link runs on the settings it had. A link back from the engine runs on those of
            # its calcfg record, and before that record any use must carry the frame of TRIG_AGE.
            engine = self.engine_state(link, strobe.edge)
            offsets = []
            if (engine is None or engine.may_wait) and snap.admitted[link]:
                offsets.append(snap.bcid_ofs[link])
            if engine is not None and engine.may_back and (
                    engine.result is None or (not engine.result[0] and engine.result[1] == snap.trig_age)):
                offsets.append(snap.trig_age)
            if not offsets:
                if snap.prbs[link] and link in strobe.transition:
                    self.cover["prbs_change_crossing"] += 1
                    continue
                if snap.prbs[link] and not seen:
                    self.cover["prbs_link_left_out"] += 1
                if engine is not None and snap.admitted[link]:
                    strobe.busy.add(link)
                if seen:
                    why = "in PRBS mode" if snap.prbs[link] else "but not admitted"
                    if engine is not None and not engine.may_wait:
                        why = "under calibration" if not engine.may_back else "after a run that leaves it out"
                    self.error("used-map", f"edge {sof_edge}: link {link} used {why}")
                    bad = True
                elif engine is not None and not engine.may_wait and not engine.may_back:
                    self.cover["calibrating_link_left_out"] += 1
                continue
            choices = []
            for offset in dict.fromkeys(offsets):
                choices.append(((strobe.bc - offset) % snap.orbit,
                                *self.expected_frame(link, (strobe.bc - offset) % snap.orbit, strobe_fs)))
            link_bcid, frame, hazard = next((c for c in choices if c[1] is not None and c[1].clean), choices[0])
            certain = engine is None or engine.certain_wait or engine.certain_back
            optional = link in strobe.dontcare or link in strobe.transition or not certain
            if engine is not None and engine.certain_back and engine.result is None:
                optional = True
            legit = frame is not None and frame.clean
            if link in strobe.busy:
                if seen:
                    self.error("used-map", f"edge {sof_edge}: link {link} used while its alignment is busy")
                    bad = True
                continue
            if legit and hazard and (seen or not optional):
                self.error("hazard", f"edge {sof_edge}: link {link} frame of bunch {frame.bunch} is rewritten "
                           f"before the end of cycle {self.build.slice_start + 3}")
                bad = True
                continue
            if hazard:
                continue
            if seen and not legit:
                why = "no frame with that BCID" if frame is None else "damaged frame"
                self.error("used-map", f"edge {sof_edge}: link {link} used, {why} (BCID {link_bcid})")
                bad = True
                continue
            if legit and not seen and not optional:
                self.error("used-map", f"edge {sof_edge}: link {link} not used, frame of bunch {frame.bunch} "
                           f"BCID {link_bcid} is good")
                bad = True
            if frame is not None and not frame.clean and not optional:
                self.cover["damaged_frame_dropped"] += 1
            if engine is not None and not engine.may_wait and seen:
                self.cover["calibrated_link_used"] += 1
            if (engine is not None and engine.certain_wait and strobe.edge > engine.run.start_edge and seen
                    and legit and not optional):
                self.cover["waiting_link_used"] += 1
            if optional:
                self.cover["dontcare_link_used" if seen else "dontcare_link_unused"] += 1
            if engine is not None:
                self.record_use(strobe, link, legit and (seen or not optional), link_bcid)
            if seen and link in self.restored and any(start <= strobe_fs and (end is None or strobe_fs < end)
                                                      for start, end in self.restored[link]):
                self.cover["restored_link_used"] += 1
            if legit and (seen or not optional):
                used.append(link)
                frames[link] = frame.cands
                if strobe.label.startswith(self.latency_label):
                    self.latency.append((strobe_fs + T_SYS_FS - frame.eof_fs, link, strobe.phases.get(link),
                                         strobe.label, sof_edge))
                self.ages[link].add(strobe.edge // CYC_PER_XING - frame.bunch)
                self.used_count[link] += 1
        self.checked += 1
        running = {link for run in self.runs if run.start_edge < strobe.edge
                   and (run.end_edge is None or strobe.edge <= run.end_edge) for link in run.links}
        if running and not bad:
            others = [link for link in range(build.nl) if link not in running]
            if all((used_map >> link) & 1 for link in others):
                self.cover["others_used_during_run"] += 1
        if strobe.transition:
            self.cover["transition_crossing"] += 1
        info = {}
        exchange = exchange_of(self, strobe, frames)
        strobe.sent = exchange.sent
        exp0, exp1 = tx_frames(build, bcid, used, frames, snap.table, info, strobe.iso, exchange)
        strobe.rate = counts_from_trigger(self.rate_layout, info, exp1[0])
        self.idle_cover(used, frames, snap.table)
        for name, exp, got in (("TX0", exp0, tx0), ("TX1", exp1, tx1)):
            for word, (e, g) in enumerate(zip(exp, got)):
                if e != g:
                    self.error("data", f"edge {sof_edge} {name} word {word}: {g:#018x}, expected {e:#018x}")
                    bad = True
        if bad:
            self.cover["bad_frames"] += 1
        self.count_cover(info)
        self.spy_cover(record, group, used, info, exchange, tx1)
        self.isolation_cover(strobe, bcid, used, frames, exp0, exchange)
        exchange_cover(self, strobe, bcid, used, frames, exchange, info, (exp0, exp1))

    def first_access_cover(self):
        """Transfers whose setup phase is the first cycle after a release of rst_sys_n, which the
        specification serves normally: one wait state, and two for a read of the rate counter or
        the spy window. The log names the edge that starts the setup phase."""
        first_cycle = None
        for _, _, kind, fields in self.events:
            if kind == "rsys":
                first_cycle = int(fields[3]) + RESET_FIRST_CYCLE_EDGES if fields[2] == "1" else None
                continue
            if kind != "apb" or first_cycle is None or len(fields) < 9 or int(fields[8]) != first_cycle:
                continue
            self.first_cycle_transfers.add(int(fields[2]))
            addr = int(fields[4], 16) & 0xFFFC
            waits = int(fields[2]) - first_cycle - 2
            window = fields[3] == "r" and (RATE_CNT_BASE <= addr < RATE_END or window_address(addr))
            if waits != 1 + int(window):
                self.error("first_access", f"transfer to {addr:04x} with its setup phase at edge {first_cycle}, "
                                           f"the first cycle after the release, took {waits} wait states")
                continue
            for low, high, region in FIRST_ACCESS_REGIONS:
                if low <= addr < high:
                    self.cover[f"first_access_after_reset_{region}"] += 1
                    self.cover[f"first_access_after_reset_{region}_{'read' if fields[3] == 'r' else 'write'}"] += 1

    def spy_cover(self, record, group, used, info, exchange, tx1):
        """Played crossings whose patterns reach overlap removal, isolation and the exchange, and the
        playback bit as sent."""
        cover = self.cover
        if (tx1[0] >> TX1_PLAYBACK) & 1:
            cover["spy_tx1_playback"] += 1
        if exchange.played_in[0] or exchange.played_in[1]:
            cover["spy_playback_from_neighbour"] += 1
            if any(exchange.veto) or any(exchange.not_iso):
                cover["spy_neighbour_played_veto_or_mark"] += 1
            for kind, marks in (("veto", exchange.veto), ("mark", exchange.not_iso)):
                if any(exchange.played_in[end] for ends in marks.values() for end in ends):
                    cover[f"spy_neighbour_played_{kind}"] += 1
        if record is None:
            return
        links = info["links"]
        played = {pos for pos, link in enumerate(links) if int(link) in group}
        if any(int(link) not in group for link in used):
            cover["spy_outside_group_used"] += 1
        indices = {int(info["index"][pos]) for pos in played}
        for _, index_a, index_b, equal in info["events"]:
            if index_a in indices or index_b in indices:
                cover["spy_played_overlap"] += 1
                if equal:
                    cover["spy_played_equal_pt"] += 1
                if (index_a in indices) != (index_b in indices):
                    cover["spy_played_overlap_across_group"] += 1
                    if equal:
                        cover["spy_played_equal_pt_across_group"] += 1
        if any(counts and (cand in played or partner in played) for _, cand, partner, counts in info["iso_events"]):
            cover["spy_played_iso"] += 1
        if any(end for end in exchange.sent if (end >> XCH_PLAYED) & 1):
            cover["spy_played_sent"] += 1

    def isolation_cover(self, strobe, bcid, used, frames, exp0, exchange):
        """Crossings whose frames tell a write in traffic used one crossing early or late from one used
        on time, and partners that only a dropped link would give."""
        build = self.build
        snap = strobe.snap
        for edge, name in ((strobe.edge, "used"), (strobe.edge + CYC_PER_XING, "held")):
            cycle = self.iso_first_use.get(edge)
            other = self.strobes.get(edge - CYC_PER_XING if name == "used" else edge)
            if cycle is None or other is None or other.iso == strobe.iso:
                continue
            if tx_frames(build, bcid, used, frames, snap.table, None, other.iso, exchange)[0] != exp0:
                self.cover[f"iso_write_{name}_cycle_{cycle}"] += 1
        bound, same, _ = strobe.iso
        if not any(e[2] for entries in bound for e in entries) and not any(e[2] for entries in same for e in entries):
            return
        strobe_fs = sys_edge_fs(strobe.edge)
        dropped = {}
        for link in range(build.nl):
            if link in frames:
                continue
            frame, _ = self.expected_frame(link, (strobe.bc - snap.bcid_ofs[link]) % snap.orbit, strobe_fs)
            if frame is not None:
                dropped[link] = frame.cands
        if not dropped:
            return
        every = dict(frames)
        every.update(dropped)
        both = isolation_marks_by_index(build, strobe.iso, every)
        alone = isolation_marks_by_index(build, strobe.iso, frames)
        if any(both[index] and not alone[index] for index in alone):
            self.cover["iso_partner_dropped"] += 1

    def idle_cover(self, used, frames, table):
        """An enabled overlap entry whose RoI on one side matches the empty slots of an idle link that
        is used (every candidate word zero)."""
        idle = {link for link in used if not any(frames[link])}
        if not idle:
            return
        for b, (link_a, link_b) in enumerate(self.build.boundaries):
            for roi_a, roi_b, enable in table[b]:
                if enable and ((link_a in idle and roi_a == 0) or (link_b in idle and roi_b == 0)):
                    partner = link_b if link_a in idle and roi_a == 0 else link_a
                    self.cover["rate_idle_entry_matched"] += 1
                    self.cover[f"rate_idle_entry_side_{'a' if partner == link_b else 'b'}"] += 1
                    if partner in used and partner not in idle:
                        self.cover["rate_idle_entry_beside_traffic"] += 1

    def record_use(self, strobe, link, used, link_bcid):
        """The level-1 record of a crossing holds what its TX frames hold. Where a calibration run
        leaves a link's use open, the record model takes the use that the TX check accepted."""
        snap = strobe.snap
        if not used:
            if snap.admitted[link]:
                strobe.busy.add(link)
        elif not snap.admitted[link] or link_bcid != (strobe.bc - snap.bcid_ofs[link]) % snap.orbit:
            strobe.refill.add(link)

    def count_cover(self, info):
        pts = info["pts"]
        build = self.build
        if info["valid"] == 0:
            self.cover["empty_crossing"] += 1
        if info["valid"] > 16:
            self.cover["over_16_candidates"] += 1
        if info["count"] == 16:
            self.cover["full_output"] += 1
        kept = [int(p) for p in pts]
        if len(kept) >= 2 and len(set(kept)) == 1:
            self.cover["all_equal_pt"] += 1
        if len(kept) > 16:
            ordered = sorted(kept, reverse=True)
            if ordered[15] == ordered[16]:
                self.cover["tie_at_cut"] += 1
        if len(set(kept)) < len(kept):
            self.cover["equal_pt"] += 1
        if info["vetoed"]:
            self.cover["overlap_veto"] += 1
        for bound, index_a, index_b, equal in info["events"]:
            if equal:
                self.cover["overlap_equal_pt"] += 1
                if bound >= build.nb + build.ne:
                    self.cover["overlap_equal_pt_barrel_endcap"] += 1
        self.count_isolation(info)
        if max(info["mult"]) == 7:
            self.cover["multiplicity_saturated"] += 1
        if 15 in kept:
            self.cover["pt_15"] += 1

    def count_isolation(self, info):
        not_iso = info["not_iso"]
        veto = info["veto"]
        index = info["index"]
        sent = info["sent"]
        counted = defaultdict(list)
        for source, cand, partner, counts in info["iso_events"]:
            shown = int(index[cand]) in sent
            if counts:
                counted[cand].append(partner)
                if shown:
                    kind = source[:-5] if source.endswith("_same") else source
                    self.cover[f"iso_{kind}" if kind.startswith("self") else f"iso_boundary_{kind}"] += 1
                    if source.endswith("_same"):
                        self.cover[f"iso_{source}"] += 1
            elif shown and not not_iso[cand]:
                self.cover["iso_partner_below_min"] += 1
        for cand, partners in counted.items():
            if veto[cand]:
                self.cover["iso_flag_on_vetoed"] += 1
            elif int(index[cand]) in sent:
                self.cover["iso_not_iso_sent"] += 1
                if all(veto[p] for p in partners):
                    self.cover["iso_partner_vetoed"] += 1
                if info["pt_min"] == 0 and any(int(info["all_pts"][p]) == 1 for p in partners):
                    self.cover["iso_pt_min_zero"] += 1

    # SIMULATION RESULT
    def sim_result(self):
        path = os.path.join(self.dir, "sim.log")
        if not os.path.exists(path):
            return "no simulation log"
        verdict = None
        with open(path, errors="replace") as log:
            for line in log:
                if line.startswith("SIM-PASS:"):
                    verdict = "pass"
                elif line.startswith("SIM-FAIL:"):
                    verdict = line.split(None, 2)[2].strip() if len(line.split(None, 2)) > 2 else "failed"
        if verdict is None:
            return "simulation ended without a result line"
        return None if verdict == "pass" else verdict

    def report(self):
        print(f"model: {self.checked} crossings checked, {len(self.tx)} TX frames logged")
        if self.trig_latency:
            cycles = sorted(self.trig_latency)
            print(f"model: trigger-path latency {cycles} cycles "
                  f"({max(cycles) * T_SYS_FS / 1e6:.2f} ns), limit {TX_START_LIMIT}")
        if self.latency:
            worst = max(self.latency)
            best = min(self.latency)
            for tag, entry in (("max", worst), ("min", best)):
                lat, link, phase, label, edge = entry
                kind = "endcap" if self.build.is_endcap(link) else "barrel"
                print(f"model: sync latency {tag} {lat / 1e6:.3f} ns at link {link} ({kind}), "
                      f"phase {phase} UI, point '{label}', TX edge {edge}")
        for key in sorted(self.cover):
            print(f"cover: {key} {self.cover[key]}")
        for line in self.notes:
            print(line)
        for line in self.errors:
            print(f"mismatch: {line}")
        for kind, count in sorted(self.error_count.items()):
            print(f"model: {count} {kind} error(s)")

    def run(self, max_latency_ns):
        self.load()
        self.timeline()
        self.check_tx()
        check_ports(self)
        check_registers(self)
        self.first_access_cover()
        check_rate(self)
        check_spy(self)
        if self.readout:
            check_readout(self)
        if max_latency_ns is not None and self.latency:
            worst = max(self.latency)[0]
            if worst > max_latency_ns * 1e6:
                self.error("latency", f"sync latency {worst / 1e6:.3f} ns above {max_latency_ns} ns")
        if self.constant_age:
            for link, ages in sorted(self.ages.items()):
                if len(ages) > 1:
                    self.error("age", f"link {link} frames used at ages {sorted(ages)} crossings")
        if any(c > TX_START_LIMIT for c in self.trig_latency):
            self.error("latency", f"trigger-path latency above {TX_START_LIMIT} cycles")
        self.report()
        reasons = []
        sim = self.sim_result()
        if sim:
            reasons.append(f"simulation: {sim}")
        if self.error_count:
            reasons.append(f"{sum(self.error_count.values())} model mismatches")
        if self.checked == 0:
            reasons.append("no frame checked")
        missing = [r for r in self.require if self.cover[r] == 0]
        if missing:
            reasons.append("cover points not hit: " + " ".join(missing))
        return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("test_dir")
    parser.add_argument("--name", required=True)
    parser.add_argument("--require", default="", help="comma-separated cover points that must be hit")
    parser.add_argument("--max-latency-ns", type=float, default=None)
    parser.add_argument("--latency-label", default="", help="measure latency at points with this label prefix")
    parser.add_argument("--constant-age", action="store_true", help="every link keeps one frame age")
    parser.add_argument("--readout", action="store_true", help="check the level-1 readout against ro.log")
    args = parser.parse_args()
    checker = Checker(args.test_dir, args.name, args.require, args.latency_label, args.constant_age)
    checker.readout = args.readout
    try:
        reasons = checker.run(args.max_latency_ns)
    except (OSError, ValueError, KeyError) as exc:
        reasons = [f"log error: {exc}"]
    except AssertionError as exc:
        reasons = [f"model error: {exc}"]
    if reasons:
        print(f"FAIL: {args.name} {'; '.join(reasons)}")
        return 1
    print(f"PASS: {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
