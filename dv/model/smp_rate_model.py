"""Reference model of the rate counters (doc/interface.rst, Rate counters)."""

import numpy as np

from smp_model import CYC_PER_XING, NUM_THR, TX1_XL_USED, TX1_XU_USED

# REGISTERS
REG_RATE_CFG = 0x6000
REG_RATE_CMD = 0x6004
REG_RATE_STATUS = 0x6008
REG_RATE_XINGS = 0x600C
REG_RATE_STICKY = 0x6010
RATE_BASE = 0x6000
RATE_CNT_BASE = 0x6400
RATE_END = 0x7000
RATE_CFG_RESET = 0x00010000
RATE_CFG_MASK = 0xFFFF7F03
RATE_CFG_EN = 0
RATE_CFG_HOLD = 1
RATE_CFG_LINK_LSB = 8
RATE_CFG_ORBITS_LSB = 16
RATE_CMD_SNAP = 0
RATE_STATUS_ACTIVE = 16
RATE_STATUS_DRAIN = 17
RATE_STATUS_SNAP_PEND = 18
RATE_STICKY_READY = 0
RATE_STICKY_SKIPPED = 1
IRQ_RATE_READY = 13
IRQ_RATE_SKIPPED = 14
SEQ_MASK = 0xFFFF
CNT_W = 32
CNT_MAX = (1 << CNT_W) - 1

# Crossings from the cycle 0 of an ending boundary within which a boundary is skipped. The drain is
# one pass of 128 words (large) or 50 words (small), one word per cycle, plus the pipeline, under 12
# or 5 crossings, so a boundary fewer crossings later always meets it and one that many crossings
# later never does.
DRAIN_XINGS = {104: 12, 24: 5}
# Publish edge from the cycle-0 edge of the ending boundary: the edge that ends cycle 8 of the 11th
# crossing after it (large) or cycle 7 of the 4th (small).
PUBLISH_EDGES = {104: 11 * CYC_PER_XING + 9, 24: 4 * CYC_PER_XING + 8}


def num_counters(nl):
    return 2 * nl + 51


def counter_names(nl):
    names = [f"USED[{l}]" for l in range(nl)] + [f"REMOVED[{l}]" for l in range(nl)]
    names += [f"MULT1[{k}]" for k in range(1, NUM_THR + 1)] + [f"MULT2[{k}]" for k in range(1, NUM_THR + 1)]
    names += [f"PT[{p}]" for p in range(1, 16)]
    names += ["XINGS", "REMOVED_ONE", "REMOVED_MANY", "NOT_ISO", "XL_USED", "XU_USED"]
    return names


class Layout:
    def __init__(self, nl):
        self.nl = nl
        self.ncnt = num_counters(nl)
        self.used = 0
        self.removed = nl
        self.mult1 = 2 * nl
        self.mult2 = 2 * nl + 15
        self.pt = 2 * nl + 30
        self.xings = 2 * nl + 45
        self.removed_one = 2 * nl + 46
        self.removed_many = 2 * nl + 47
        self.not_iso = 2 * nl + 48
        self.xl_used = 2 * nl + 49
        self.xu_used = 2 * nl + 50


class XingCounts:
    """Increments of one crossing, from the model's own trigger path. The PT counters depend on the
    LINK of the interval, so the used candidates keep their link and pt."""

    __slots__ = ("base", "kept_links", "kept_pts")

    def __init__(self, layout, kept_links, kept_pts, removed_links, mult, not_iso, xl_used, xu_used):
        base = np.zeros(layout.ncnt, dtype=np.int64)
        kept_links = np.asarray(kept_links, dtype=np.int64)
        removed_links = np.asarray(removed_links, dtype=np.int64)
        base[layout.used:layout.used + layout.nl] = np.bincount(kept_links, minlength=layout.nl)[:layout.nl]
        base[layout.removed:layout.removed + layout.nl] = np.bincount(removed_links, minlength=layout.nl)[:layout.nl]
        mult = np.asarray(mult, dtype=np.int64)
        base[layout.mult1:layout.mult1 + NUM_THR] = mult >= 1
        base[layout.mult2:layout.mult2 + NUM_THR] = mult >= 2
        base[layout.xings] = 1
        base[layout.removed_one] = len(removed_links) == 1
        base[layout.removed_many] = len(removed_links) >= 2
        base[layout.not_iso] = int(not_iso)
        base[layout.xl_used] = int(xl_used)
        base[layout.xu_used] = int(xu_used)
        self.base = base
        self.kept_links = kept_links
        self.kept_pts = np.asarray(kept_pts, dtype=np.int64)

    def vector(self, layout, link):
        out = self.base.copy()
        pts = self.kept_pts[self.kept_links == link]
        hist = np.bincount(pts, minlength=16)[:16]
        out[layout.pt:layout.pt + 15] = hist[1:16]
        return out


def counts_from_trigger(layout, info, tx1_word0):
    """Increments of a crossing from the info of smp_model.tx_frames and its expected TX1 word 0."""
    veto = np.asarray(info["veto"], dtype=bool)
    links = np.asarray(info["links"], dtype=np.int64)
    pts = np.asarray(info["all_pts"], dtype=np.int64)
    not_iso = np.asarray(info["not_iso"], dtype=bool)
    keep = ~veto
    return XingCounts(layout, links[keep], pts[keep], links[veto], info["mult"],
                      np.count_nonzero(not_iso[keep]), (tx1_word0 >> TX1_XL_USED) & 1, (tx1_word0 >> TX1_XU_USED) & 1)


def cfg_fields(value):
    return {"en": value & 1, "hold": (value >> RATE_CFG_HOLD) & 1, "link": (value >> RATE_CFG_LINK_LSB) & 0x7F,
            "orbits": (value >> RATE_CFG_ORBITS_LSB) & 0xFFFF}


def cfg_write(nl, old, data, strb):
    """RATE_CFG after a write, and whether the write is refused (LINK at or above NL)."""
    value = old
    for byte in range(4):
        if strb & (1 << byte):
            mask = 0xFF << (8 * byte)
            value = (value & ~mask) | (data & mask)
    value &= RATE_CFG_MASK
    if cfg_fields(value)["link"] >= nl:
        return old, True
    return value, False


class Crossing:
    """One crossing as the unit sees it: cycle-0 edge, bunch counter, BC_LOAD held in cycle 0, and
    its increments (None where the model does not know the crossing's trigger path)."""

    __slots__ = ("edge", "bc", "bc_load", "counts")

    def __init__(self, edge, bc, bc_load, counts):
        self.edge = edge
        self.bc = bc
        self.bc_load = bc_load
        self.counts = counts


class Interval:
    __slots__ = ("start", "orbits", "link", "taken", "xings", "sums", "unknown", "held", "end", "by_snap",
                 "after_cleared_snap")

    def __init__(self, start, orbits, link, ncnt):
        self.start = start  # cycle-0 edge of the starting boundary
        self.orbits = orbits
        self.link = link
        self.taken = 0
        self.xings = 0
        self.sums = np.zeros(ncnt, dtype=np.int64)
        self.unknown = 0  # crossings whose increments the model does not know
        self.held = False  # went on past a boundary that HOLD kept from ending it
        self.end = None
        self.by_snap = False
        self.after_cleared_snap = False  # first interval after a disable that cleared a pending SNAP


class Snapshot:
    """A published snapshot. The publish comes at an edge in (lo, hi], which is the publish edge
    alone where the build has one. known marks the counters the model knows: all of them, or XINGS
    alone where the interval holds a crossing whose trigger path the model did not check."""

    __slots__ = ("seq", "interval", "counters", "known", "lo", "hi")

    def __init__(self, seq, interval, counters, known, lo, hi):
        self.seq = seq
        self.interval = interval
        self.counters = counters
        self.known = known
        self.lo = lo
        self.hi = hi


class RateResult:
    def __init__(self):
        self.snapshots = []  # published, in order
        self.epochs = []  # per system-reset epoch: (start edge, list of snapshots)
        self.skipped = []  # cycle-0 edges of skipped boundaries
        self.taken = []  # cycle-0 edges of taken boundaries
        self.dropped = []  # intervals dropped by a disable
        self.ready_sets = []  # (lo, hi) edges in which READY is set
        self.skipped_sets = []
        self.resets = []  # edges of rst_sys_n assertions
        # (edge, value): the first cycle that shows each change of a status bit
        self.active = []
        self.drain = []
        self.snap_pend = []
        self.cover = {}
        self.merged_snaps = 0
        self.ignored_snaps = 0

    def bump(self, name, n=1):
        self.cover[name] = self.cover.get(name, 0) + n


class RateModel:
    """Intervals, boundaries, snapshots and flags from the crossings and the register writes.

    crossings: Crossing objects in edge order. writes: (edge, kind, value) in order, with edge the
    first cycle that holds the write (its completing cycle) and kind 'cfg' (the new RATE_CFG),
    'snap' or 'reset' (rst_sys_n asserted, the edge of the assertion)."""

    def __init__(self, nl, cnt_w=CNT_W):
        self.layout = Layout(nl)
        self.nl = nl
        self.drain_xings = DRAIN_XINGS.get(nl, 12)
        self.publish_edges = PUBLISH_EDGES.get(nl, PUBLISH_EDGES[104])
        self.cnt_max = (1 << cnt_w) - 1

    def evaluate(self, crossings, writes):
        layout = self.layout
        result = RateResult()
        cfg = RATE_CFG_RESET
        pending = False
        interval = None
        drain_edge = None  # cycle-0 edge of the boundary that started the last drain
        cleared_snap = False
        seq = 0
        active = False
        snaps = []
        result.epochs.append((None, snaps))
        pos = 0

        def set_active(edge, value):
            nonlocal active
            if value != active:
                result.active.append((edge, value))
                active = value

        def set_pending(edge, value):
            nonlocal pending
            if value != pending:
                result.snap_pend.append((edge, value))
            pending = value

        def apply_writes(limit):
            nonlocal pos, cfg, interval, drain_edge, seq, snaps, cleared_snap
            while pos < len(writes) and writes[pos][0] <= limit:
                edge, kind, value = writes[pos]
                pos += 1
                if kind == "reset":
                    cfg = RATE_CFG_RESET
                    set_pending(edge, False)
                    interval = None
                    drain_edge = None
                    cleared_snap = False
                    seq = 0
                    set_active(edge, False)
                    result.drain.append((edge, False))
                    result.resets.append(edge)
                    snaps = []
                    result.epochs.append((edge, snaps))
                elif kind == "cfg":
                    cfg = value
                elif kind == "snap":
                    if not cfg & 1:
                        result.ignored_snaps += 1
                    elif pending:
                        result.merged_snaps += 1
                        result.bump("rate_snap_merged")
                    else:
                        set_pending(edge, True)

        for xing in crossings:
            apply_writes(xing.edge)
            fields = cfg_fields(cfg)
            if not fields["en"]:
                if interval is not None:
                    result.dropped.append(interval)
                    result.bump("rate_disable_drop")
                    interval = None
                if pending:
                    result.bump("rate_disable_snap_cleared")
                    cleared_snap = True
                set_pending(xing.edge + 1, False)
                set_active(xing.edge + 1, False)
                continue
            if xing.bc == xing.bc_load:
                draining = drain_edge is not None and xing.edge - drain_edge < self.drain_xings * CYC_PER_XING
                if draining:
                    result.skipped.append(xing.edge)
                    result.skipped_sets.append((xing.edge + 1, xing.edge + 1))
                    result.bump("rate_boundary_skipped")
                elif interval is None:
                    interval = Interval(xing.edge, fields["orbits"], fields["link"], layout.ncnt)
                    interval.after_cleared_snap = cleared_snap
                    cleared_snap = False
                    result.taken.append(xing.edge)
                    result.bump("rate_boundary_taken")
                    set_active(xing.edge + 1, True)
                else:
                    interval.taken += 1
                    result.taken.append(xing.edge)
                    result.bump("rate_boundary_taken")
                    due = pending or (interval.orbits > 0 and interval.taken >= interval.orbits)
                    if due and fields["hold"]:
                        interval.held = True
                        result.bump("rate_hold_kept")
                        due = False
                    if due:
                        interval.end = xing.edge
                        interval.by_snap = pending and not (interval.orbits > 0 and interval.taken >= interval.orbits)
                        if pending:
                            result.bump("rate_snap_end")
                        if interval.held:
                            result.bump("rate_hold_extension")
                        if interval.orbits == 0:
                            result.bump("rate_orbits_zero")
                        if interval.after_cleared_snap and not interval.by_snap and interval.orbits > 1:
                            result.bump("rate_cleared_snap_full_interval")
                        seq = (seq + 1) & SEQ_MASK
                        counters = np.minimum(interval.sums, self.cnt_max)
                        known = np.ones(layout.ncnt, dtype=bool)
                        if interval.unknown:
                            known[:] = False
                            known[layout.xings] = True
                            counters[layout.xings] = min(interval.xings, self.cnt_max)
                        publish = xing.edge + self.publish_edges
                        snap = Snapshot(seq, interval, counters, known, publish - 1, publish)
                        if result.snapshots and result.snapshots[-1].interval.link != interval.link:
                            result.bump("rate_link_change")
                        result.snapshots.append(snap)
                        snaps.append(snap)
                        result.ready_sets.append((publish, publish))
                        result.drain.append((xing.edge + 1, True))
                        result.drain.append((publish, False))
                        drain_edge = xing.edge
                        set_pending(xing.edge + 1, False)
                        interval = Interval(xing.edge, fields["orbits"], fields["link"], layout.ncnt)
            if interval is not None:
                interval.xings += 1
                if xing.counts is None:
                    interval.unknown += 1
                else:
                    interval.sums += xing.counts.vector(layout, interval.link)
        apply_writes(float("inf"))
        self.result = result
        return result


# POSSIBLE VALUES AT AN EDGE
def flag_values(sets, clears, resets, edge):
    """Values a sticky flag may show in the cycle that starts at edge. sets: (lo, hi) edges within
    which the flag is set, clears: edges of W1C writes, resets: edges of rst_sys_n. A set in the
    cycle of a W1C wins."""
    last_clear = max([c for c in clears if c <= edge] + [r for r in resets if r <= edge] + [-1])
    last_reset = max([r for r in resets if r <= edge] + [-1])
    possible_one = certain_one = False
    for lo, hi in sets:
        if lo > edge or hi < last_reset or lo < last_reset:
            continue
        if hi >= last_clear and lo <= edge:
            possible_one = True
        if lo >= last_clear and hi <= edge:
            certain_one = True
    values = set()
    if possible_one:
        values.add(1)
    if not certain_one:
        values.add(0)
    return values


def step_values(changes, edge):
    """Value of a status bit in the cycle that starts at edge, from its changes (edge, value), each
    shown from the cycle that starts at its edge. Of changes at one edge the last listed wins."""
    value = 0
    for _, new in sorted((c for c in changes if c[0] <= edge), key=lambda c: c[0]):
        value = int(new)
    return {value}
