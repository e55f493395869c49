"""Runs the snapshot and playback unit of the model over a checked run, and checks its registers,
its memory window and the refusals of both."""

import bisect

from smp_model import CYC_PER_XING, sys_edge_fs
from smp_regs import merge
from smp_spy_model import (CFG_LOOP, CFG_START, CFG_TRIG_ERR, CMD_ARM, CMD_PLAY, CMD_STOP, CMD_TRIG, DEPTH,
                           GROUP_LINKS, IDLE, PLAYING, RECORDING, WAITING, REG_SPY_BCID, REG_SPY_CFG, REG_SPY_CMD,
                           REG_SPY_LEN, REG_SPY_STATUS, REG_SPY_STICKY, SRC_BCID, SRC_CMD, SRC_ERR, Cell, SpyUnit,
                           group_links, pattern_cands, window_address, window_decode)

# A register read samples in its first access cycle, two edges before its log edge, and a window
# read in its second. A write is applied at the edge before its log edge.
READ_EDGES = 2
WRITE_EDGES = 1
# The specification leaves open the cycle in which TRIGGERED, WRAPPED, TRIG_ENTRY, LAST_ENTRY and
# TRIG_SRC change, and the model places them at the strobe of their crossing, so a read of one of
# them within this many cycles of a change may show either side of it. STATE and DONE are checked
# at their own edges.
CHANGE_MARGIN = 2 * CYC_PER_XING
# Edges from cycle 0 of a crossing to the end of a recording (end of cycle 8) and to the end of a
# playback crossing (end of cycle 10).
RECORD_END_EDGES = 9
PLAY_END_EDGES = CYC_PER_XING
# Log edge of a transfer whose setup phase is the first cycle after the release, counted from the
# edge before the release: two edges to the release, one setup cycle, the wait states and the
# completing cycle.
FIRST_CYCLE_LOG_EDGES = {"reg": 5, "window_read": 6, "window_write": 5}
MODE_NAMES = ("idle", "recording", "waiting", "playing")
STATUS_FIELDS = (0x3, 0x4, 0x8, 0x1F00, 0x1F0000, 0x3000000)
SRC_NAMES = {SRC_CMD: "cmd", SRC_BCID: "bcid", SRC_ERR: "err"}
REGISTER_NAMES = {REG_SPY_CFG: "cfg", REG_SPY_BCID: "bcid", REG_SPY_LEN: "len", REG_SPY_CMD: "cmd",
                  REG_SPY_STATUS: "status", REG_SPY_STICKY: "sticky"}


def tri_and(a, b):
    if a is False or b is False:
        return False
    if a is None or b is None:
        return None
    return True


def tri_or(a, b):
    if a is True or b is True:
        return True
    if a is None or b is None:
        return None
    return False


def tri_not(a):
    return None if a is None else not a


class Capture:
    """What the snapshot of one crossing takes from a group link."""

    def __init__(self, checker, strobe):
        self.checker = checker
        self.strobe = strobe

    def link(self, link):
        """(candidate words, frame_good, admitted), each None where the logs leave it open."""
        checker = self.checker
        strobe = self.strobe
        snap = strobe.snap
        if link in strobe.transition or link in strobe.dontcare:
            return None, None, None
        if checker.engine_state(link, strobe.edge) is not None:
            return None, None, None
        frame, hazard = self.frame(link, 0)
        admitted = bool(snap.admitted[link]) and link not in strobe.busy
        if frame is None or hazard:
            return None, None, (False if not snap.admitted[link] else None)
        if not frame.clean:
            # A link loses its frame lock only after LOCK_LOSS damaged frames in a row.
            run = 1
            while run < snap.lock_loss:
                before, _ = self.frame(link, run)
                if before is None or not before.clean:
                    break
                run += 1
            return None, False, (admitted if run == snap.lock_loss or not snap.admitted[link] else None)
        return frame.cands, True, admitted

    def frame(self, link, back):
        """Frame and hazard of the link for the crossing back crossings before this one."""
        snap = self.strobe.snap
        bcid = (self.strobe.bc - back - snap.bcid_ofs[link]) % snap.orbit
        return self.checker.expected_frame(link, bcid, sys_edge_fs(self.strobe.edge - back * CYC_PER_XING))


class SpyRun:
    """The unit over one run: the crossings played and recorded and the expected register and
    window contents at every access."""

    def __init__(self, checker):
        self.checker = checker
        self.unit = SpyUnit(checker.build)
        self.history = []  # (edge, STATUS, DONE, STATE) after every change
        # (lo, hi, value): a change of STATE or DONE that lands at an edge in [lo, hi], shown from
        # the cycle that starts there
        self.state_changes = []
        self.done_changes = []
        self.reads = []  # (log edge, addr, data, slverr, expected, care, expected PSLVERR, sample edge)
        self.runs = []  # (ARM edge, group, [strobe edge of each recorded crossing])
        self.hints = []  # (edge, TRIG_ENTRY) of STATUS reads with TRIGGERED set
        self.runs_since_reset = 0
        self.start_seen = False  # the start crossing of a playback has passed
        self.deferred_stop = None  # edge of a STOP applied at the strobe edge of a played crossing

    def events(self):
        checker = self.checker
        items = []
        for edge, rw, addr, data, strb, slverr in checker.spy_access:
            if rw == "w":
                items.append((edge - WRITE_EDGES, 0, "w", (edge, addr, data, strb, slverr)))
            else:
                sample = edge - READ_EDGES - int(window_address(addr))
                items.append((sample, 2, "r", (edge, addr, data, slverr)))
                if addr & 0xFFFC == REG_SPY_STATUS and (data >> 2) & 1:
                    self.hints.append((edge, (data >> 8) & 0x1F))
        for start, _ in checker.sys_resets:
            items.append((edge_before(start), 3, "reset", None))
        for edge in checker.strobes:
            items.append((edge, 1, "x", edge))
        items.sort(key=lambda item: item[:2])
        return items

    def note(self, edge):
        unit = self.unit
        entry = (edge, unit.status(), unit.done, unit.state)
        if not self.history or self.history[-1][1:] != entry[1:]:
            self.history.append(entry)

    def error_trigger(self, previous, capture, group):
        """Error trigger of a crossing, None where the logs leave it open, its certain causes and the
        admission of the group links."""
        fire = False
        causes = set()
        admitted_now = {}
        for link in group_links(group):
            _, good, admitted = capture.link(link)
            admitted_now[link] = admitted
            bad_frame = tri_and(admitted, tri_not(good))
            left = tri_and(previous.get(link, False), tri_not(admitted))
            fire = tri_or(tri_or(fire, bad_frame), left)
            causes |= {name for name, term in (("bad_frame", bad_frame), ("link_left", left)) if term is True}
        return fire, causes, admitted_now

    def hint_entry(self, after_edge):
        pos = bisect.bisect_right([edge for edge, _ in self.hints], after_edge)
        return self.hints[pos][1] if pos < len(self.hints) else None

    def place_write(self, edge, state, done, stop, last_strobe):
        """STATE and DONE after a write applied at edge. A STOP while recording ends the mode after
        the crossing being written, at an edge that the specification leaves open. A STOP while
        playing ends it at the end of the crossing being played, and one in the start crossing at
        the latest there."""
        unit = self.unit
        if unit.done != done:
            self.done_changes.append((edge, edge, unit.done))
        if unit.state == state:
            return
        end = None if last_strobe is None else last_strobe + PLAY_END_EDGES
        if stop and state == RECORDING and end is not None:
            self.state_changes.append((edge, end, unit.state))
            self.checker.cover["spy_stop_recording_open"] += 1
        elif stop and state == PLAYING and end is not None:
            self.state_changes.append((end, end, unit.state))
        elif stop and state == WAITING and self.start_seen and end is not None:
            self.state_changes.append((edge, end, unit.state))
        else:
            self.state_changes.append((edge, edge, unit.state))

    def run(self):
        checker = self.checker
        unit = self.unit
        played = {}
        previous = {}
        arm_edge = None
        open_trigger = False
        last_written = None
        last_strobe = None
        for edge, _, kind, payload in self.events():
            if kind == "reset":
                self.state_changes.append((edge, edge, IDLE))
                self.done_changes.append((edge, edge, False))
                self.start_seen = False
                checker.cover[f"spy_reset_{MODE_NAMES[unit.state]}"] += 1
                if unit.state == RECORDING and last_written is not None and edge < last_written[0] + CYC_PER_XING:
                    # The reset can cut the write of this entry, which then holds any mix of old and new.
                    unit.mem[last_written[1]] = [Cell() for _ in range(GROUP_LINKS)]
                    unit.flags[last_written[1]] = Cell()
                    checker.cover["spy_reset_cut_entry"] += 1
                self.runs_since_reset = 0
                unit.reset()
                previous = {}
            elif kind == "w":
                log_edge, addr, data, strb, slverr = payload
                state = unit.state
                done = unit.done
                # A write is refused on the STATE of its first access cycle, which the model must
                # hold where the timeline of the specification is certain.
                running = {known != IDLE for known in self.values_at(self.state_changes, edge - 1)}
                if (state != IDLE) not in running:
                    checker.error("spy-reg", f"write {addr:#06x} at edge {log_edge} meets a change of STATE that "
                                  f"the model places at the strobe of its crossing")
                # A STOP applied at the strobe edge of a crossing comes after that crossing was
                # admitted, so the crossing is played whole and the mode ends after it.
                command = merge(0, data, strb) if addr & 0xFFFC == REG_SPY_CMD else 0
                if state == PLAYING and (command >> CMD_STOP) & 1 and edge in checker.strobes:
                    self.deferred_stop = edge
                    data, strb = command & ~(1 << CMD_STOP), 0xF
                self.command_cover(edge, command, state, last_strobe)
                expect = unit.write(addr, data, strb)
                if expect != slverr and len(running) == 1:
                    checker.error("spy-reg", f"write {addr:#06x} data {data:#010x} strb {strb:x} at edge {log_edge}: "
                                  f"PSLVERR {slverr}, expected {expect}")
                elif expect != slverr:
                    checker.cover["spy_write_refusal_open"] += 1
                stop = addr & 0xFFFC == REG_SPY_CMD and not slverr and (merge(0, data, strb) >> CMD_STOP) & 1
                self.place_write(edge, state, done, stop, last_strobe)
                if unit.state == IDLE:
                    self.start_seen = False
                self.write_cover(addr, data, slverr, state)
                if addr & 0xFFFC == REG_SPY_CMD and not slverr and (data >> CMD_ARM) & 1:
                    if self.runs_since_reset:
                        checker.cover["spy_rearm"] += 1
                    self.runs_since_reset += 1
                    arm_edge = log_edge
                    open_trigger = False
                    self.runs.append((log_edge, unit.group_run, []))
            elif kind == "r":
                log_edge, addr, data, slverr = payload
                value, care, refused = unit.read(addr)
                self.reads.append((log_edge, addr & 0xFFFC, data, slverr, value, care, refused, edge, unit.state))
            else:
                last_strobe = edge
                state_before = unit.state
                waiting_before = unit.state == WAITING and unit.play_next is None
                strobe = checker.strobes[payload]
                capture = Capture(checker, strobe)
                trig = {}
                group = unit.group_run if unit.state == RECORDING else unit.group()
                fire, causes, previous = self.error_trigger(previous, capture, group)
                if unit.state == RECORDING:
                    if fire is None and not unit.triggered and (unit.cfg >> CFG_TRIG_ERR) & 1:
                        # The crossing is taken as the trigger where the first STATUS read after the
                        # ARM that shows TRIGGERED names its entry.
                        open_trigger = True
                        fire = self.hint_entry(arm_edge) == unit.count % DEPTH
                        checker.cover["spy_err_trigger_open"] += 1
                    trig["error"] = fire
                was_recording = unit.state == RECORDING
                was_triggered = unit.triggered
                done_before = unit.done
                record, written = unit.crossing(strobe.bc, strobe.snap.bc_load,
                                                lambda link: trig[link] if link == "error" else capture.link(link))
                if record is not None:
                    played[payload] = record
                    if unit.state == IDLE:
                        # The last crossing of a pass is itself played, so STATE reads PLAYING in
                        # it even when the pass began in this crossing (LEN 1).
                        self.history.append((edge, (unit.status() & ~3) | PLAYING, done_before, PLAYING))
                if state_before == RECORDING and unit.state == IDLE:
                    self.state_changes.append((edge + RECORD_END_EDGES, edge + RECORD_END_EDGES, IDLE))
                    self.done_changes.append((edge + RECORD_END_EDGES, edge + RECORD_END_EDGES, True))
                elif record is not None and unit.state == IDLE:
                    self.state_changes.append((edge + PLAY_END_EDGES, edge + PLAY_END_EDGES, IDLE))
                    self.done_changes.append((edge + PLAY_END_EDGES, edge + PLAY_END_EDGES, True))
                    self.start_seen = False
                elif waiting_before and unit.play_next is not None:
                    # STATE is 3 from the start crossing on, which the decision of its cycle 0 can show
                    # from that cycle or the next.
                    self.state_changes.append((edge, edge + 1, PLAYING))
                    self.start_seen = True
                if self.deferred_stop == edge:
                    self.deferred_stop = None
                    if unit.state != IDLE:
                        unit.state = IDLE
                        unit.play_next = None
                        self.state_changes.append((edge + PLAY_END_EDGES, edge + PLAY_END_EDGES, IDLE))
                        self.start_seen = False
                if written is not None:
                    self.runs[-1][2].append(payload)
                    last_written = (payload, written)
                if was_recording and not was_triggered and unit.trig_src == SRC_ERR:
                    for cause in causes if fire is True and causes else ("open",):
                        checker.cover[f"spy_err_{cause}"] += 1
                if was_recording and unit.state == IDLE:
                    checker.cover[f"spy_done_{SRC_NAMES[unit.trig_src]}"] += 1
                    checker.cover[f"spy_post_{unit.post()}" if unit.post() in (0, DEPTH - 1) else "spy_post_mid"] += 1
                    if unit.wrapped:
                        checker.cover["spy_wrapped"] += 1
                    if open_trigger:
                        checker.cover["spy_trigger_from_status"] += 1
            self.note(edge)
        checker.spy_played = played
        return self

    @staticmethod
    def values_at(changes, edge):
        """Values that a register placed by changes (lo, hi, value) may show in the cycle that
        starts at edge."""
        value = 0
        open_values = set()
        for lo, hi, new in sorted(changes, key=lambda change: change[1]):
            if hi <= edge:
                value = int(new)
                open_values = set()
            elif lo <= edge:
                open_values.add(int(new))
        return {value} | open_values

    def states_near(self, edge):
        edges = [e for e, *_ in self.history]
        low = bisect.bisect_left(edges, edge - CHANGE_MARGIN)
        high = bisect.bisect_right(edges, edge + CHANGE_MARGIN)
        return self.history[max(0, low - 1):high]

    def command_cover(self, edge, command, state, last_strobe):
        """TRIG and STOP by the cycle of the crossing that holds their first access cycle."""
        if last_strobe is None or not command & ((1 << CMD_TRIG) | (1 << CMD_STOP)):
            return
        cycle = (edge - 1 - last_strobe) % CYC_PER_XING
        if (command >> CMD_TRIG) & 1:
            self.checker.cover[f"spy_cmd_trig_{MODE_NAMES[state]}_cycle_{cycle}"] += 1
        if (command >> CMD_STOP) & 1:
            self.checker.cover[f"spy_cmd_stop_{MODE_NAMES[state]}_cycle_{cycle}"] += 1

    def write_cover(self, addr, data, slverr, state):
        cover = self.checker.cover
        addr &= 0xFFFC
        mode = MODE_NAMES[state]
        if window_address(addr):
            cover[f"spy_window_write_{mode}{'_refused' if slverr else ''}"] += 1
        elif addr == REG_SPY_CMD and not slverr:
            for bit, name in ((CMD_ARM, "arm"), (CMD_TRIG, "trig"), (CMD_PLAY, "play"), (CMD_STOP, "stop")):
                if (data >> bit) & 1:
                    cover[f"spy_cmd_{name}_{mode}"] += 1
            if (data >> CMD_PLAY) & 1:
                unit = self.unit
                cover["spy_play_loop" if (unit.cfg >> CFG_LOOP) & 1 else "spy_play_once"] += 1
                cover["spy_start_bcid" if (unit.cfg >> CFG_START) & 1 else "spy_start_orbit"] += 1
        elif slverr:
            cover[f"spy_{REGISTER_NAMES.get(addr, 'other')}_refused"] += 1

    # READS
    def check_reads(self):
        checker = self.checker
        for log_edge, addr, data, slverr, value, care, refused, sample, state in self.reads:
            name = f"{addr:#06x}"
            if window_address(addr):
                # The specification does not say whether the first or the second access cycle of a
                # window read decides its refusal, so STATE in either counts.
                running = {known != IDLE for cycle in (sample - 1, sample) for known in
                           self.values_at(self.state_changes, cycle)}
                if bool(refused) not in running:
                    checker.error("spy-window", f"read {name} at edge {log_edge} meets a change of STATE that the "
                                  f"model places at the strobe of its crossing")
                    continue
                if slverr != refused:
                    if bool(slverr) not in running:
                        checker.error("spy-window", f"read {name} at edge {log_edge}: PSLVERR {slverr}, "
                                      f"expected {refused}")
                    continue
                mode = "refused" if slverr else "idle"
                checker.cover[f"spy_window_read_{mode}"] += 1
                if slverr and state != IDLE:
                    checker.cover[f"spy_window_read_{MODE_NAMES[state]}_refused"] += 1
                if slverr:
                    if data:
                        checker.error("spy-window", f"refused read {name} at edge {log_edge} returns {data:#010x}")
                    continue
                if (data ^ value) & care:
                    kind, entry, link = window_decode(addr)
                    checker.error("spy-window", f"read {name} (entry {entry}, {kind} {'' if link is None else link}) "
                                  f"at edge {log_edge}: {data:#010x}, expected {value:#010x} on bits {care:#010x}")
                else:
                    checker.cover["spy_window_read_checked"] += 1
                    if care == 0xFFFFFFFF:
                        checker.cover["spy_window_read_exact"] += 1
                continue
            if slverr:
                checker.error("spy-reg", f"read {name} at edge {log_edge} has PSLVERR")
            if addr in (REG_SPY_STATUS, REG_SPY_STICKY):
                near = self.states_near(sample)
                if addr == REG_SPY_STATUS:
                    values = {status for _, status, _, _ in near} | {value}
                    states = self.values_at(self.state_changes, sample)
                    values = {(v & ~3) | state for v in values for state in states}
                else:
                    values = self.values_at(self.done_changes, sample)
                # The other fields change in cycles of their own, so each is taken from any nearby state.
                fields = STATUS_FIELDS if addr == REG_SPY_STATUS else (1,)
                wrong = [mask for mask in fields if data & mask not in {v & mask for v in values}]
                reserved = data & ~sum(fields) & 0xFFFFFFFF
                if wrong or reserved:
                    checker.error("spy-reg", f"read {name} at edge {log_edge}: {data:#010x}, expected "
                                  f"{' or '.join(f'{v:#010x}' for v in sorted(values))} field by field")
                elif addr == REG_SPY_STATUS and (data >> 2) & 1 and len(values) == 1:
                    checker.cover["spy_status_exact"] += 1
                if not wrong and len({v & 3 for v in values}) == 1 and addr == REG_SPY_STATUS:
                    checker.cover["spy_state_read_exact"] += 1
            elif (data ^ value) & care:
                checker.error("spy-reg", f"read {name} at edge {log_edge}: {data:#010x}, expected {value:#010x}")

    def first_cycle_cover(self):
        checker = self.checker
        releases = [edge_before(release) for _, release in checker.sys_resets if release is not None]
        for edge, rw, addr, _, _, _ in checker.spy_access:
            if window_address(addr):
                kind = "window_read" if rw == "r" else "window_write"
                name = f"spy_first_cycle_{'window' if rw == 'r' else 'window_write'}"
            else:
                kind = "reg"
                name = f"spy_first_cycle_{REGISTER_NAMES.get(addr & 0xFFFC, 'other')}"
            if any(edge == release + FIRST_CYCLE_LOG_EDGES[kind] for release in releases):
                checker.cover[name] += 1


def edge_before(fs):
    """Latest clk_sys edge at or before fs."""
    edge = fs * CYC_PER_XING // (CYC_PER_XING * sys_edge_fs(1)) if fs > 0 else 0
    while sys_edge_fs(edge + 1) <= fs:
        edge += 1
    while edge > 0 and sys_edge_fs(edge) > fs:
        edge -= 1
    return edge


def place_spy(checker):
    """Crossings played, before the TX frames are checked."""
    checker.spy = SpyRun(checker).run()


def check_spy(checker):
    spy = checker.spy
    spy.check_reads()
    spy.first_cycle_cover()
    played = checker.spy_played
    if played:
        groups = {record.group for record in played.values()}
        for group in groups:
            checker.cover[f"spy_played_group_{group}"] += 1
        checker.notes.append(f"spy: {len(played)} crossings played, groups {sorted(groups)}")
    for arm_edge, group, edges in spy.runs:
        if edges:
            checker.notes.append(f"spy: snapshot of group {group} armed at edge {arm_edge} recorded "
                                 f"{len(edges)} crossings")
            checker.cover[f"spy_snapshot_group_{group}"] += 1


def played_links(checker, strobe):
    """The played record of a crossing and its group links, or (None, ())."""
    record = checker.spy_played.get(strobe.edge)
    if record is None:
        return None, ()
    return record, group_links(record.group)


def played_use(checker, record, link):
    """Whether a played link is used and its candidate words."""
    if record.valid is None or record.words[link % 8] is None:
        raise AssertionError(f"entry {record.entry} of the played pattern was never written")
    if not record.link_valid(link):
        return False, None
    return True, pattern_cands(checker.build, link, record.link_word(link))

