"""Checks the rate-counter registers, flags and irq of one top-level run against smp_rate_model."""

import bisect

from smp_model import CYC_PER_XING, NUM_THR, sys_edge_fs
from smp_rate_model import (IRQ_RATE_READY, IRQ_RATE_SKIPPED, RATE_CFG_RESET, RATE_CNT_BASE, RATE_END,
                            REG_RATE_CFG, REG_RATE_CMD, REG_RATE_STATUS, REG_RATE_STICKY, REG_RATE_XINGS,
                            RATE_STATUS_ACTIVE, RATE_STATUS_DRAIN, RATE_STATUS_SNAP_PEND, SEQ_MASK, Crossing,
                            Layout, RateModel, cfg_fields, cfg_write, counter_names, flag_values, step_values)
from smp_regs import REG_BC_LOAD, REG_IRQ_MASK, REG_IRQ_STATUS, REG_ORBIT_LEN, merge

RATE_IRQ_BITS = (1 << IRQ_RATE_READY) | (1 << IRQ_RATE_SKIPPED)
CFG_FIELDS = ("orbits", "link", "hold", "en")
# Edges from the log edge of a transfer back to the edge that starts its first access cycle.
REG_FIRST_ACCESS = 2
CNT_FIRST_ACCESS = 3


class RateLog:
    """Register traffic of the rate unit and the settings it depends on, from stim.log."""

    def __init__(self, checker):
        build = checker.build
        self.writes = []  # (edge, kind, value) for RateModel
        self.reads = []  # (log edge, addr, data)
        self.clears = {0: [], 1: []}  # W1C edges per flag
        self.masks = [(-1, 0)]  # IRQ_MASK from an edge on
        self.bc_load = [(-1, 0)]
        self.resets = []
        self.cfg_events = []  # (edge, old, new) of RATE_CFG writes that change it
        self.snap_edges = []
        cfg = RATE_CFG_RESET
        bc_load, orbit, mask = 0, 3564, 0
        for _, _, kind, fields in checker.events:
            if kind == "rsys" and fields[2] == "0":
                edge = int(fields[3]) + 1
                self.writes.append((edge, "reset", 0))
                self.resets.append(edge)
                cfg, bc_load, orbit, mask = RATE_CFG_RESET, 0, 3564, 0
                self.bc_load.append((edge, 0))
                self.masks.append((edge, 0))
                continue
            if kind != "apb":
                continue
            edge, rw, addr, data, strb, slverr = (int(fields[2]), fields[3], int(fields[4], 16) & 0xFFFC,
                                                  int(fields[5], 16), int(fields[6], 16), int(fields[7]))
            held = edge - 1  # first cycle that holds a write, its completing cycle
            if rw == "r":
                if REG_RATE_CFG <= addr < RATE_END or addr == REG_IRQ_STATUS:
                    self.reads.append((edge, addr, data))
                continue
            if addr == REG_RATE_CFG:
                new, refused = cfg_write(build.nl, cfg, data, strb)
                if refused != bool(slverr):
                    checker.error("rate-reg", f"RATE_CFG write {data:#010x} strb {strb:x} at edge {edge}: "
                                  f"PSLVERR {slverr}, expected {int(refused)}")
                if refused:
                    checker.cover["rate_cfg_refused"] += 1
                if not slverr and new != cfg:
                    self.cfg_events.append((held, cfg, new))
                    cfg = new
                    self.writes.append((held, "cfg", cfg))
            elif addr == REG_RATE_CMD and not slverr and strb & 1 and data & 1:
                self.writes.append((held, "snap", 0))
                self.snap_edges.append(held)
            elif addr == REG_RATE_STICKY and not slverr and strb & 1:
                for bit in (0, 1):
                    if (data >> bit) & 1:
                        self.clears[bit].append(held)
            elif addr == REG_IRQ_MASK and not slverr:
                mask = merge(mask, data, strb)
                self.masks.append((held, mask))
            elif addr == REG_ORBIT_LEN and not slverr:
                orbit = merge(orbit, data, strb) & 0xFFF
            elif addr == REG_BC_LOAD and not slverr:
                bc_load = merge(bc_load, data, strb) & 0xFFF
                self.bc_load.append((held, bc_load))
        self.bc_load_edges = [edge for edge, _ in self.bc_load]
        self.mask_edges = [edge for edge, _ in self.masks]

    def bc_load_at(self, edge):
        return self.bc_load[bisect.bisect_right(self.bc_load_edges, edge) - 1][1]

    def mask_at(self, edge):
        return self.masks[bisect.bisect_right(self.mask_edges, edge) - 1][1]


class RateCheck:
    def __init__(self, checker):
        self.checker = checker
        self.nl = checker.build.nl
        self.layout = Layout(self.nl)
        self.names = counter_names(self.nl)
        self.log = RateLog(checker)
        crossings = []
        for edge in sorted(checker.strobes):
            strobe = checker.strobes[edge]
            crossings.append(Crossing(edge, strobe.bc, self.log.bc_load_at(edge), getattr(strobe, "rate", None)))
        self.crossings = crossings
        self.model = RateModel(self.nl)
        self.result = self.model.evaluate(crossings, self.log.writes)
        self.epoch_starts = [start if start is not None else -1 for start, _ in self.result.epochs]
        self.nonzero = set()
        self.unknown_reads = set()
        self.bcrs = []  # (edge, in phase with the first BCR after the last release)
        first = None
        for _, _, kind, fields in checker.events:
            if kind == "rsys":
                first = None
            elif kind == "bcr":
                edge = int(fields[2])
                first = edge if first is None else first
                self.bcrs.append((edge, (edge - first) % CYC_PER_XING == 0))
        self.bcr_edges = [edge for edge, _ in self.bcrs]

    def bcrs_between(self, lo, hi):
        """BCRs logged at edges in [lo, hi)."""
        return self.bcrs[bisect.bisect_left(self.bcr_edges, lo):bisect.bisect_left(self.bcr_edges, hi)]

    def full_every_crossing(self, snap):
        """Every slot of every link used in every crossing of the snapshot."""
        build = self.checker.build
        xings = snap.interval.xings
        return xings > 0 and all(snap.counters[self.layout.used + l] == (4 if build.is_endcap(l) else 2) * xings
                                 for l in range(self.nl))

    # SNAPSHOTS VISIBLE TO A READ
    def visible(self, edge):
        """Snapshots a read whose first access cycle starts at edge may return: the last certainly
        published and, inside a publish window, the next. None stands for no snapshot (reads 0)."""
        epoch = self.result.epochs[bisect.bisect_right(self.epoch_starts, edge) - 1][1]
        done = None
        candidates = []
        for snap in epoch:
            if snap.hi <= edge:
                done = snap
            elif snap.lo < edge:
                candidates.append(snap)
        return [done] + candidates

    def snapshot_value(self, snap, index):
        if snap is None:
            return 0
        if not snap.known[index]:
            self.unknown_reads.add(snap.seq)
            return None
        return int(snap.counters[index])

    # READS
    def check_reads(self):
        checker = self.checker
        group_seq = None
        group = []  # (edge, index, data) of counter reads since the last RATE_STATUS read
        for edge, addr, data in self.log.reads:
            if RATE_CNT_BASE <= addr < RATE_END:
                index = (addr - RATE_CNT_BASE) // 4
                if index >= self.layout.ncnt:
                    continue
                self.check_counter(edge, index, data)
                group.append((edge, index, data))
                continue
            first = edge - REG_FIRST_ACCESS
            if addr == REG_RATE_STATUS:
                seq = data & SEQ_MASK
                self.check_status(edge, first, data)
                if group_seq is not None and group:
                    self.check_group(group_seq, seq, group, edge)
                group_seq = seq
                group = []
            elif addr == REG_RATE_XINGS:
                snaps = self.visible(first)
                want = {0 if s is None else s.interval.xings for s in snaps}
                if data not in want:
                    checker.error("rate-reg", f"RATE_XINGS read at edge {edge}: {data}, expected {sorted(want)}")
                elif data:
                    checker.cover["rate_xings_read"] += 1
            elif addr == REG_RATE_STICKY:
                self.check_flags(edge, first, data, 0, "RATE_STICKY")
                if data & 0xFFFFFFFC:
                    checker.error("rate-reg", f"RATE_STICKY read at edge {edge}: {data:#010x} has bits above 1")
            elif addr == REG_IRQ_STATUS:
                self.check_flags(edge, first, data, IRQ_RATE_READY, "IRQ_STATUS")

    def check_counter(self, edge, index, data):
        checker = self.checker
        snaps = self.visible(edge - CNT_FIRST_ACCESS)
        want = [self.snapshot_value(s, index) for s in snaps]
        if None in want:
            return
        if data not in want:
            seqs = ["none" if s is None else str(s.seq) for s in snaps]
            checker.error("rate-cnt", f"{self.names[index]} (counter {index}) read at edge {edge}: {data}, "
                          f"expected {' or '.join(str(w) for w in want)} (snapshot {' or '.join(seqs)})")
            return
        checker.cover["rate_cnt_compared"] += 1
        if data:
            self.nonzero.add(index)

    def check_group(self, seq_before, seq_after, group, edge):
        """Counters read between two RATE_STATUS reads: from one snapshot when SEQ agrees, else each from
        a snapshot published between the two, both included. A long group can span several publishes."""
        checker = self.checker
        epoch = self.result.epochs[bisect.bisect_right(self.epoch_starts, group[0][0]) - 1][1]
        by_seq = {s.seq: s for s in epoch}
        span = (seq_after - seq_before) & SEQ_MASK
        seqs = {(seq_before + step) & SEQ_MASK for step in range(span + 1)}
        if seq_before == seq_after:
            checker.cover["rate_group_one_snapshot"] += 1
            if len({index for _, index, _ in group}) == self.layout.ncnt:
                checker.cover["rate_snapshot_read_whole"] += 1
                snap = by_seq.get(seq_before)
                if snap is not None and snap.known.all():
                    checker.cover["rate_snapshot_exact"] += 1
                    if not self.bcrs_between(snap.interval.start, snap.interval.end):
                        checker.cover["rate_snapshot_exact_no_bcr"] += 1
                    if self.full_every_crossing(snap):
                        checker.cover["rate_snapshot_exact_full"] += 1
        else:
            checker.cover["rate_read_spans_publish"] += 1
        for read_edge, index, data in group:
            want = []
            for seq in seqs:
                snap = by_seq.get(seq)
                want.append(self.snapshot_value(snap, index) if snap is not None or seq == 0 else None)
            if None in want:
                continue
            if data not in want:
                checker.error("rate-cnt", f"{self.names[index]} read at edge {read_edge} between RATE_STATUS reads "
                              f"of SEQ {seq_before} and {seq_after} (edge {edge}): {data}, expected "
                              f"{' or '.join(str(w) for w in want)}")

    def check_status(self, edge, first, data):
        checker = self.checker
        result = self.result
        snaps = self.visible(first)
        want_seq = {0 if s is None else s.seq for s in snaps}
        fields = (("SEQ", data & SEQ_MASK, want_seq),
                  ("ACTIVE", (data >> RATE_STATUS_ACTIVE) & 1, step_values(result.active, first)),
                  ("DRAIN", (data >> RATE_STATUS_DRAIN) & 1, step_values(result.drain, first)),
                  ("SNAP_PEND", (data >> RATE_STATUS_SNAP_PEND) & 1, step_values(result.snap_pend, first)))
        for name, got, want in fields:
            if got not in want:
                checker.error("rate-reg", f"RATE_STATUS read at edge {edge}: {name} {got}, expected "
                              f"{' or '.join(str(w) for w in sorted(want))}")
            elif len(want) == 1 and got and name != "SEQ":
                checker.cover[f"rate_status_{name.lower()}_read_set"] += 1
        if data & ~0x7FFFF:
            checker.error("rate-reg", f"RATE_STATUS read at edge {edge}: {data:#010x} has bits above 18")
        if len(want_seq) > 1:
            checker.cover["rate_status_read_in_publish"] += 1

    def flag_possible(self, bit, edge):
        sets = self.result.ready_sets if bit == 0 else self.result.skipped_sets
        return flag_values(sets, self.log.clears[bit], self.log.resets, edge)

    def check_flags(self, edge, first, data, lsb, register):
        checker = self.checker
        for bit, name in ((0, "READY"), (1, "SKIPPED")):
            got = (data >> (lsb + bit)) & 1
            want = self.flag_possible(bit, first)
            if got not in want:
                checker.error("rate-reg", f"{register} read at edge {edge}: {name} {got}, expected "
                              f"{' or '.join(str(w) for w in sorted(want))}")
            elif want == {1}:
                short = "sticky" if register == "RATE_STICKY" else "irq_status"
                checker.cover[f"rate_{short}_{name.lower()}_read_set"] += 1

    # IRQ PIN
    def check_irq(self):
        """irq at every change logged and once per crossing, where IRQ_MASK holds only the rate bits:
        the registered OR of IRQ_STATUS and IRQ_MASK, one cycle either way."""
        checker = self.checker
        samples = checker.ports.get(("xirq", 0), [])
        if not samples:
            return
        from smp_xchg_check import edge_at
        changes = [(edge_at(fs), level) for fs, level in samples]
        edges = [edge for edge, _ in changes]
        points = set(edges)
        points.update(range(edges[0] + 1, checker.end_edge, CYC_PER_XING))
        checked = 0
        for cycle in sorted(points):
            pos = bisect.bisect_right(edges, cycle) - 1
            if pos < 0 or cycle >= checker.end_edge:
                continue
            level = changes[pos][1]
            possible = set()
            strict = True
            for before in (cycle - 2, cycle - 1, cycle):
                mask = self.log.mask_at(before)
                if mask & ~RATE_IRQ_BITS:
                    strict = False
                ready = self.flag_possible(0, before)
                skipped = self.flag_possible(1, before)
                for r in ready:
                    for s in skipped:
                        possible.add(int(bool(((r << IRQ_RATE_READY) | (s << IRQ_RATE_SKIPPED)) & mask)))
                if any(r <= before < r + 3 for r in self.log.resets):
                    possible.add(0)
            if not strict or not self.log.mask_at(cycle - 1) & RATE_IRQ_BITS:
                continue
            checked += 1
            if level not in possible:
                checker.error("rate-irq", f"cycle {cycle}: irq {level}, expected {sorted(possible)}")
            elif possible == {1}:
                checker.cover["rate_irq_high"] += 1
            elif possible == {0} and level == 0:
                checker.cover["rate_irq_low"] += 1
        checker.notes.append(f"rate: irq checked at {checked} cycles")

    # COVER
    def cover(self):
        checker = self.checker
        layout = self.layout
        result = self.result
        for name, count in result.cover.items():
            checker.cover[name] += count
        if result.ignored_snaps:
            checker.cover["rate_snap_ignored"] += result.ignored_snaps
        nonzero = self.nonzero
        if all(layout.mult1 + k in nonzero and layout.mult2 + k in nonzero for k in range(NUM_THR)):
            checker.cover["rate_thresholds_all"] += 1
        for name, index in (("removed_one", layout.removed_one), ("removed_many", layout.removed_many),
                            ("not_iso", layout.not_iso), ("xl_used", layout.xl_used), ("xu_used", layout.xu_used)):
            if index in nonzero:
                checker.cover[f"rate_{name}_read_nonzero"] += 1
        if any(layout.removed + l in nonzero for l in range(self.nl)):
            checker.cover["rate_removed_read_nonzero"] += 1
        if any(layout.pt + p in nonzero for p in range(15)):
            checker.cover["rate_pt_read_nonzero"] += 1
        # A boundary is skipped after a BCR in phase one crossing late, one out of phase, or with
        # none where BC_LOAD moved.
        for edge in result.skipped:
            loads = self.bcrs_between(edge - CYC_PER_XING, edge)
            if not loads:
                checker.cover["rate_skipped_no_bcr"] += 1
            elif all(phase for _, phase in loads):
                checker.cover["rate_skipped_bcr_in_phase"] += 1
            else:
                checker.cover["rate_skipped_bcr_out_of_phase"] += 1
        boundaries = [x.edge for x in self.crossings if x.bc == x.bc_load]
        for held, old, new in self.log.cfg_events:
            before, after = cfg_fields(old), cfg_fields(new)
            for field in CFG_FIELDS:
                if before[field] != after[field]:
                    self.meet_cover(f"rate_meet_{field}", held, boundaries)
        for held in self.log.snap_edges:
            self.meet_cover("rate_meet_snap", held, boundaries)
        for snap in result.snapshots:
            if snap.interval.orbits == 2 and not snap.interval.held and not snap.interval.by_snap:
                checker.cover["rate_interval_two_orbits"] += 1
            elif snap.interval.orbits == 1 and not snap.interval.held and not snap.interval.by_snap:
                checker.cover["rate_interval_one_orbit"] += 1
        if self.unknown_reads:
            checker.notes.append(f"rate: snapshots {sorted(self.unknown_reads)} hold crossings whose trigger path "
                                 f"the model did not check, and only their XINGS counters were compared")
        unknown = sum(1 for s in result.snapshots if not s.known.all())
        checker.notes.append(f"rate: {len(result.snapshots)} snapshots published, {unknown} with unchecked crossings, "
                             f"{len(result.skipped)} boundaries skipped, {len(result.dropped)} intervals dropped")

    def reset_cover(self):
        """The first access after each release of rst_sys_n, by register, where its setup phase is the
        first cycle after the release, with the edges from the edge before the release to its log
        edge."""
        checker = self.checker
        waiting = None
        for _, _, kind, fields in checker.events:
            if kind == "rsys":
                waiting = int(fields[3]) if fields[2] == "1" else None
            elif kind == "apb" and waiting is not None:
                addr = int(fields[4], 16) & 0xFFFC
                if REG_RATE_CFG <= addr < RATE_END and int(fields[2]) in checker.first_cycle_transfers:
                    name = "cnt" if addr >= RATE_CNT_BASE else f"{addr:04x}"
                    checker.cover[f"rate_reset_access_{fields[3]}_{name}"] += 1
                    checker.notes.append(f"rate: first access after the release at edge {waiting}: {fields[3]} "
                                         f"{addr:04x}, log edge {int(fields[2]) - waiting} edges later")
                waiting = None

    def meet_cover(self, name, held, boundaries):
        pos = bisect.bisect_left(boundaries, held)
        if pos < len(boundaries) and boundaries[pos] - held <= CYC_PER_XING - 1:
            self.checker.cover[f"{name}_cycle_{(held - boundaries[pos]) % CYC_PER_XING}"] += 1
        if pos > 0 and 0 < held - boundaries[pos - 1] < CYC_PER_XING:
            self.checker.cover[f"{name}_late_cycle_{held - boundaries[pos - 1]}"] += 1


def check_rate(checker):
    """Rate registers, counters, flags and irq, where the run touches the rate unit."""
    if not any(kind == "apb" and REG_RATE_CFG <= int(fields[4], 16) < RATE_END
               for _, _, kind, fields in checker.events):
        return
    check = RateCheck(checker)
    check.check_reads()
    check.check_irq()
    check.cover()
    check.reset_cover()
    checker.rate = check
