"""Checks the exchange ports, the exchange registers and the exchange cover points of one run."""

import bisect

from smp_model import CYC_PER_XING, sys_edge_fs, tx_frames
from smp_regs import (IRQ_MASK_BITS, IRQ_XCH_LSB, REG_IRQ_MASK, REG_IRQ_STATUS, REG_STICKY, REG_TRIG_AGE,
                      REG_XCH_CFG, REG_XCH_CNT, STICKY_XCH_LSB, XCH_OVL_BASE, XCH_TABLE_END, merge)
from smp_xchg_model import (BAD, CNT_MAX, DISABLED, END_NAMES, FIRST, GOOD, LOWER, UPPER, XCH_A_MASK,
                            XCH_B_MASK, XCH_BCID_LSB, XCH_CRC_LSB, XCH_END, XCH_MARK, XCH_PLAYED, XCH_TAG_MASK,
                            XCH_W, end_played,
                            cross_chip, receive_state, send_word, word_faults, xch_crc)

# xirq carries the irq pin, sampled at the falling edge of each cycle in which it changes, as
# index 0 and level 0 or 1.
PORT_KINDS = ("xtx", "xrx", "xirq")
XCH_REGISTERS = (REG_STICKY, REG_IRQ_STATUS, REG_XCH_CNT, REG_IRQ_MASK)
IRQ_XCH_BITS = 3 << IRQ_XCH_LSB
# A point label "irq <cause> ..." names the cause of the bad crossings counted under it.
IRQ_LABEL = "irq"
# Log edge of a transfer whose setup phase is the first cycle after the release, counted from the
# edge before the release, which the testbench logs: two edges to the release, one setup cycle,
# one wait state and the completing cycle.
FIRST_CYCLE_LOG_EDGES = 5
# A port change is placed at the latest clk_sys edge at or before its time, within this margin.
EDGE_MARGIN_FS = 10


def parse_port_line(fields, line):
    """xtx or xrx line: time in fs, end and the 63-bit word. xirq line: time in fs, 0 and the level."""
    try:
        if len(fields) != 4 or fields[2] not in ("0", "1"):
            raise ValueError
        fs, value = int(fields[1]), int(fields[3], 16)
        if fs < 0 or value >> XCH_W:
            raise ValueError
        if fields[0] == "xirq" and (fields[2] != "0" or value > 1):
            raise ValueError
    except ValueError:
        raise ValueError(f"unparsed line in stim.log: {line.strip()}") from None
    return fs, int(fields[2]), value


def edge_at(fs):
    """Latest clk_sys edge at or before fs."""
    edge = max(0, (fs + EDGE_MARGIN_FS) * 2 * CYC_PER_XING // (2 * sys_edge_fs(CYC_PER_XING)))
    while sys_edge_fs(edge + 1) <= fs + EDGE_MARGIN_FS:
        edge += 1
    while edge > 0 and sys_edge_fs(edge) > fs + EDGE_MARGIN_FS:
        edge -= 1
    return edge


class PortTrace:
    """Value of one port from its logged changes, zero before the first."""

    def __init__(self, changes):
        self.changes = changes
        self.times = [fs for fs, _ in changes]

    def before(self, fs):
        """Value of the last change strictly before fs, as a register clocked at fs takes it."""
        pos = bisect.bisect_left(self.times, fs) - 1
        return self.changes[pos][1] if pos >= 0 else 0


def frame_bcid(checker, strobe):
    """The frame BCID takes the TRIG_AGE held in cycle 9 of the crossing before, against which the
    crossing's admission is sampled, so a write completing in cycle 10 acts a crossing later than
    the snapshot of the strobe edge."""
    return (strobe.bc - checker.frame_ages.get(strobe.edge, strobe.snap.trig_age)) % strobe.snap.orbit


def place_frame_ages(checker):
    """TRIG_AGE of the frame BCID of every crossing. A write logged at edge E is applied at edge E - 1
    and so held in cycle 9 of the crossings whose strobe edge is E + 1 or later."""
    changes = [(-1, 0)]
    for fs, _, kind, fields in checker.events:
        if kind == "rsys" and fields[2] == "0":
            changes.append((edge_at(fs) + 1, 0))
        elif (kind == "apb" and fields[3] == "w" and int(fields[4], 16) & 0xFFFC == REG_TRIG_AGE
              and fields[7] == "0"):
            value = merge(changes[-1][1], int(fields[5], 16), int(fields[6], 16)) & 0xFFF
            changes.append((int(fields[2]) + 1, value))
    starts = [edge for edge, _ in changes]
    checker.frame_ages = {edge: changes[bisect.bisect_right(starts, edge) - 1][1] for edge in checker.strobes}


def reset_between(checker, low_fs, high_fs):
    return any(low_fs < start <= high_fs for start, _ in checker.sys_resets)


# SETTINGS AND RECEIVED WORDS OF EVERY CROSSING
def place_exchange(checker):
    """Exchange settings held in cycle 0, the captures of edges 3 and 4 and the state of each end,
    for every crossing, and for each XCH_CFG or table write the crossing that uses it first."""
    place_frame_ages(checker)
    starts = [edge for edge, _ in checker.xch_history]
    traces = [PortTrace(checker.ports.get(("xrx", end), [])) for end in (LOWER, UPPER)]
    first_edges = {epoch["strobes"][0] for epoch in checker.epochs if epoch["strobes"]}
    for edge, strobe in checker.strobes.items():
        strobe.xch = checker.xch_history[bisect.bisect_right(starts, edge) - 1][1]
        strobe.first = edge in first_edges
        bcid = frame_bcid(checker, strobe)
        strobe.captures = []
        strobe.states = []
        strobe.faults = []
        for end in (LOWER, UPPER):
            captures = (traces[end].before(sys_edge_fs(edge + 3)), traces[end].before(sys_edge_fs(edge + 4)))
            state, faults = receive_state(strobe.xch, end, strobe.first, *captures, bcid)
            strobe.captures.append(captures)
            strobe.states.append(state)
            strobe.faults.append(faults)
    checker.xch_first_use = {}
    ordered = sorted(checker.strobes)
    for cycle in checker.xch_writes:
        pos = bisect.bisect_left(ordered, cycle)
        if pos < len(ordered) and ordered[pos] - cycle < CYC_PER_XING:
            checker.xch_first_use[ordered[pos]] = (CYC_PER_XING - (ordered[pos] - cycle)) % CYC_PER_XING


def exchange_of(checker, strobe, frames, settings=None):
    """Exchange of a crossing with the candidate words of the links it uses, under the settings it
    held or under others."""
    settings = strobe.xch if settings is None else settings
    bcid = frame_bcid(checker, strobe)
    states = strobe.states
    if settings is not strobe.xch:
        states = [receive_state(settings, end, strobe.first, *strobe.captures[end], bcid)[0]
                  for end in (LOWER, UPPER)]
    received = [capture3 & XCH_A_MASK for capture3, _ in strobe.captures]
    return cross_chip(checker.build, settings, frames, bcid, states, received, played_group(checker, strobe))


def played_group(checker, strobe):
    played = checker.spy_played.get(strobe.edge)
    return None if played is None else played.group


# COVER POINTS OF ONE CHECKED CROSSING
def exchange_cover(checker, strobe, bcid, used, frames, exchange, info, expected):
    build = checker.build
    cover = checker.cover
    table = strobe.snap.table
    position = {int(index): pos for pos, index in enumerate(info["index"])}
    for end, name in enumerate(END_NAMES):
        state = strobe.states[end]
        if state == DISABLED:
            cover[f"xch_{name}_disabled"] += 1
        elif state == FIRST:
            cover[f"xch_{name}_first_crossing"] += 1
        elif state == GOOD:
            cover[f"xch_{name}_used"] += 1
        else:
            for fault in strobe.faults[end]:
                cover[f"xch_{name}_bad_{fault}"] += 1
        vetoed = [index for index, ends in exchange.veto.items()
                  if end in ends and not info["local_veto"][position[index]]]
        if vetoed and tx_frames(build, bcid, used, frames, table, None, strobe.iso,
                                exchange.without(end)) != expected:
            cover[f"xch_{name}_veto"] += 1
    for end, _, kept in exchange.ties:
        cover[f"xch_{END_NAMES[end]}_tie_{'kept' if kept else 'lost'}"] += 1
    for index, ends in exchange.not_iso.items():
        if index in info["sent"] and not info["local_not_iso"][position[index]]:
            for end in ends:
                cover[f"xch_{END_NAMES[end]}_not_iso"] += 1
    for end, _ in exchange.multi:
        cover[f"xch_{END_NAMES[end]}_multi_entry"] += 1

    # A write is shown used on time when the crossing that uses it first would differ with the
    # settings before it, and not used early when the crossing before would differ with it.
    for edge, name in ((strobe.edge, "used"), (strobe.edge + CYC_PER_XING, "held")):
        cycle = checker.xch_first_use.get(edge)
        other = checker.strobes.get(edge - CYC_PER_XING if name == "used" else edge)
        if cycle is None or other is None or other.xch == strobe.xch:
            continue
        changed = exchange_of(checker, strobe, frames, other.xch)
        outcome = tx_frames(build, bcid, used, frames, table, None, strobe.iso, changed)
        if outcome != expected or changed.sent != exchange.sent:
            cover[f"xch_write_{name}_cycle_{cycle}"] += 1


# EXCHANGE PORTS
def check_ports(checker):
    """Every word sent, at every change: group A changes only at edge 1 and group B only at edge 2
    of a crossing, and each holds the model's value. Zero in reset and before the first crossing."""
    strobes = checker.strobes
    end_fs = sys_edge_fs(checker.end_edge)
    first_reset = checker.sys_resets[0][0] if checker.sys_resets else None
    full = part = 0

    def in_reset(fs):
        return any(start <= fs and (release is None or fs < release) for start, release in checker.sys_resets)

    for end, name in enumerate(END_NAMES):
        changes = checker.ports.get(("xtx", end), [])
        trace = PortTrace(changes)

        # placement of every change
        previous = 0
        for fs, value in changes:
            diff = previous ^ value
            previous = value
            if not diff or (first_reset is not None and fs < first_reset):
                continue
            if in_reset(fs):
                if value:
                    checker.error("xch-port", f"{name}_tx_data {value:#018x} at {fs} fs in reset")
                continue
            edge = edge_at(fs)
            if edge - 1 in strobes:
                allowed, group = XCH_A_MASK, "A"
            elif edge - 2 in strobes:
                allowed, group = XCH_B_MASK, "B"
            else:
                checker.error("xch-port", f"{name}_tx_data changes at edge {edge}, not a launch edge")
                continue
            if diff & ~allowed:
                checker.error("xch-port", f"{name}_tx_data bits {diff & ~allowed:#018x} change at edge {edge}, "
                              f"the launch edge of group {group}")

        # zero in reset and until the first launch after it
        for start, release in checker.sys_resets:
            for probe in (sys_edge_fs(edge_at(start) + 2), release if release is not None else end_fs):
                if probe <= end_fs and trace.before(probe):
                    checker.error("xch-port", f"{name}_tx_data {trace.before(probe):#018x} at {probe} fs, "
                                  "expected zero in reset")
        for epoch in checker.epochs:
            if epoch["strobes"]:
                probe = sys_edge_fs(epoch["strobes"][0] + 1)
                if trace.before(probe):
                    checker.error("xch-port", f"{name}_tx_data {trace.before(probe):#018x} before the first "
                                  f"launch edge {epoch['strobes'][0] + 1}")
                elif trace.before(sys_edge_fs(epoch["strobes"][0] + 2)):
                    checker.cover[f"xch_{name}_tx_first_launch"] += 1

        # value of each crossing
        for edge in sorted(strobes):
            strobe = strobes[edge]
            sample_a, sample_b = sys_edge_fs(edge + 2), sys_edge_fs(edge + 3)
            if sample_b > end_fs or reset_between(checker, sys_edge_fs(edge), sample_b):
                continue
            group = trace.before(sample_a) & XCH_A_MASK
            crc = trace.before(sample_b) >> XCH_CRC_LSB
            want = None
            if not strobe.xch.enabled(end):
                want = 0
            elif strobe.sent is not None:
                want = strobe.sent[end]
            else:
                use = checker.model_use(strobe)
                if use is not None:
                    want = send_word(checker.build, strobe.xch, end, use[1], frame_bcid(checker, strobe),
                                     played_group(checker, strobe))
            if want is not None:
                full += 1
                if group != want & XCH_A_MASK or crc != want >> XCH_CRC_LSB:
                    checker.error("xch-port", f"{name}_tx_data of the crossing at edge {edge}: group A {group:#016x} "
                                  f"CRC {crc:#04x}, expected {want & XCH_A_MASK:#016x} CRC {want >> XCH_CRC_LSB:#04x}")
                continue
            # the candidate fields are open, the rest is known
            part += 1
            tag = (1 << XCH_MARK) | (end << XCH_END)
            tag |= int(end_played(checker.build, end, played_group(checker, strobe))) << XCH_PLAYED
            mask = (1 << XCH_MARK) | (1 << XCH_END) | (1 << XCH_PLAYED)
            if strobe.check and not checker.written_in_flight(strobe):
                tag |= frame_bcid(checker, strobe) << XCH_BCID_LSB
                mask = XCH_TAG_MASK
            if group & mask != tag or crc != xch_crc(group):
                checker.error("xch-port", f"{name}_tx_data of the crossing at edge {edge}: group A {group:#016x} "
                              f"CRC {crc:#04x}, expected BCID, MARK and END {tag >> XCH_BCID_LSB:#06x} "
                              "and the CRC of group A")
        checker.cover[f"xch_{name}_tx_changes"] += sum(1 for _ in changes)
    checker.notes.append(f"xch: {full} sent words checked in full, {part} with open candidate fields")


# EXCHANGE REGISTERS
def irq_cause(label):
    """Cause named by a point label of the form "irq <cause> ...", else "other"."""
    words = label.split()
    return words[1] if len(words) > 1 and words[0] == IRQ_LABEL else "other"


def register_events(checker):
    """Resets, counts of bad crossings, XCH_CNT clears, W1C writes of the two flags, IRQ_MASK writes
    and reads, each at the edge that acts on the register, in the order in which they act there.

    A bad crossing is counted at the edge that ends its cycle 4. A read samples at the edge that
    ends its first access cycle, two edges before its log edge, and a write is applied there too.
    An XCH_CNT clear acts before a count at the same edge, so a count in the first access or the
    completing cycle of the write is counted after the clear, and one in its setup cycle is cleared
    with the count. A STICKY set at the edge of a W1C wins."""
    events = []
    for start, _ in checker.sys_resets:
        events.append((start, 0, "reset", None))
    for edge, strobe in checker.strobes.items():
        count_fs = sys_edge_fs(edge + 5)
        if count_fs > sys_edge_fs(checker.end_edge) or reset_between(checker, sys_edge_fs(edge), count_fs):
            continue
        for end in (LOWER, UPPER):
            if strobe.states[end] == BAD:
                events.append((count_fs, 2, "count", (end, irq_cause(strobe.label))))
            elif strobe.states[end] == FIRST and word_faults(end, *strobe.captures[end], frame_bcid(checker, strobe)):
                checker.cover[f"xch_{END_NAMES[end]}_first_ignored"] += 1
    for edge, rw, addr, data, strb, slverr in checker.xch_access:
        if rw == "w" and not slverr:
            if addr == REG_XCH_CNT and strb:
                events.append((sys_edge_fs(edge - 1), 1, "clear", edge))
            elif addr == REG_STICKY and strb & 1 and (data >> STICKY_XCH_LSB) & 3:
                events.append((sys_edge_fs(edge - 1), 1, "w1c", (data >> STICKY_XCH_LSB) & 3))
            elif addr == REG_IRQ_MASK:
                events.append((sys_edge_fs(edge - 1), 1, "mask", (data, strb)))
        elif rw == "r" and addr != REG_IRQ_MASK:
            events.append((sys_edge_fs(edge - 2), 4, "read", (edge, addr, data)))
    events.sort(key=lambda event: event[:2])
    return events


def check_counts(checker):
    """XCH_CNT, STICKY.XL_ERR and XU_ERR and their IRQ_STATUS bits at every read. Returns the flags
    and IRQ_MASK after every event, with the flags that each event set or cleared, for the irq
    check."""
    meets = {}  # fs of a count -> cycle of the XCH_CNT write that it meets
    for edge, rw, addr, _, strb, slverr in checker.xch_access:
        if rw == "w" and not slverr and addr == REG_XCH_CNT and strb:
            for offset, cycle in ((2, "setup"), (1, "access"), (0, "completing")):
                meets[sys_edge_fs(edge - offset)] = cycle
    counts = [0, 0]
    sticky = 0
    mask = 0
    w1c_edges = set()
    timeline = []  # (fs, flags, IRQ_MASK, {end: cause} of the flags set, ends cleared by a W1C)
    cover = checker.cover
    for fs, _, kind, payload in register_events(checker):
        raised = {}
        cleared = 0
        if kind == "reset":
            counts = [0, 0]
            sticky = 0
            mask = 0
        elif kind == "count":
            end, cause = payload
            counts[end] = min(CNT_MAX, counts[end] + 1)
            if not (sticky >> end) & 1:
                raised[end] = cause
            sticky |= 1 << end
            if fs in w1c_edges:
                cover["xch_sticky_w1c_meets_set"] += 1
            if fs in meets:
                cover[f"xch_{END_NAMES[end]}_cnt_clear_meets_{meets[fs]}"] += 1
                if meets[fs] != "setup":
                    cover["xch_cnt_clear_meets_count"] += 1
        elif kind == "w1c":
            cleared = sticky & payload
            sticky &= ~payload
            w1c_edges.update((fs, sys_edge_fs(edge_at(fs) + 1)))
        elif kind == "clear":
            counts = [0, 0]
        elif kind == "mask":
            mask = merge(mask, *payload) & IRQ_MASK_BITS
        else:
            edge, addr, data = payload
            if addr == REG_XCH_CNT:
                got = (data & CNT_MAX, data >> 16)
                if list(got) != counts:
                    checker.error("xch-reg", f"XCH_CNT read at edge {edge}: {got[0]} and {got[1]}, "
                                  f"expected {counts[0]} and {counts[1]}")
                for value, name in zip(got, END_NAMES):
                    if value:
                        cover[f"xch_cnt_{name}_read_nonzero"] += 1
                    if value == CNT_MAX:
                        cover[f"xch_cnt_{name}_read_saturated"] += 1
            else:
                lsb = STICKY_XCH_LSB if addr == REG_STICKY else IRQ_XCH_LSB
                register = "STICKY" if addr == REG_STICKY else "IRQ_STATUS"
                got = (data >> lsb) & 3
                if got != sticky:
                    checker.error("xch-reg", f"{register} read at edge {edge}: exchange bits {got:02b}, "
                                  f"expected {sticky:02b}")
                if got:
                    cover[f"xch_{register.lower()}_read_set"] += 1
            continue
        timeline.append((fs, sticky, mask, raised, cleared))
    return timeline


# IRQ PIN
def check_irq(checker, timeline):
    """irq in every cycle from the first logged sample, as the registered OR of IRQ_STATUS and
    IRQ_MASK. The model holds only the exchange flags of IRQ_STATUS, so a cycle whose IRQ_MASK in
    the cycle before has other bits set is only checked to be high where an exchange flag makes it
    so. irq is low from the assertion of rst_sys_n."""
    samples = checker.ports.get(("xirq", 0), [])
    if not samples:
        return
    levels = {}
    for fs, level in samples:
        levels[edge_at(fs)] = level
    first = min(levels)
    starts = sorted(start for start, _ in checker.sys_resets)
    cover = checker.cover
    pos = 0
    sticky = mask = 0
    level = levels[first]
    expected = None
    full = part = wrong = 0
    for cycle in range(first + 1, checker.end_edge):
        # state during the cycle before, after the events of the edge that starts it
        before_fs = sys_edge_fs(cycle - 1)
        raised = {}
        cleared = 0
        while pos < len(timeline) and timeline[pos][0] <= before_fs:
            fs, sticky, mask, now_raised, now_cleared = timeline[pos]
            if fs == before_fs:
                raised.update(now_raised)
                cleared |= now_cleared
            pos += 1
        level = levels.get(cycle, level)
        sample_fs = sys_edge_fs(cycle) + (sys_edge_fs(cycle + 1) - sys_edge_fs(cycle)) // 2
        in_reset = bisect.bisect_right(starts, sample_fs) > bisect.bisect_right(starts, before_fs)
        enabled = 0 if in_reset else (sticky << IRQ_XCH_LSB) & mask
        want = int(bool(enabled))
        strict = in_reset or not mask & ~IRQ_XCH_BITS
        if strict:
            full += 1
        else:
            part += 1
        if (level != want) if strict else (want and not level):
            wrong += 1
            if wrong <= 8:
                checker.error("xch-irq", f"cycle {cycle}: irq {level}, expected {want} (exchange flags "
                              f"{sticky:02b}, IRQ_MASK {mask:#06x} in the cycle before)")
            else:
                checker.error_count["xch-irq"] += 1
        elif strict and expected is not None:
            for end, name in enumerate(END_NAMES):
                bit = 1 << (IRQ_XCH_LSB + end)
                if end in raised and mask & bit and want and not expected:
                    cover[f"xch_{name}_irq_rise_{raised[end]}"] += 1
                elif end in raised and not mask & bit and not want:
                    cover[f"xch_{name}_irq_masked_{raised[end]}"] += 1
                if (cleared >> end) & 1 and mask & bit and expected and not want:
                    cover[f"xch_{name}_irq_fall"] += 1
        expected = want
    cover["xch_irq_cycles"] += full
    checker.notes.append(f"xch: irq checked in {full} cycles in full and in {part} for the exchange flags alone")


# ACCESSES IN THE FIRST CYCLE AFTER A RELEASE
def first_cycle_cover(checker):
    """Transfers to XCH_CFG, XCH_CNT or a cross-chip table entry whose setup phase is the first
    cycle after a release of rst_sys_n, taken with one wait state. Their values are checked with
    every other access."""
    log_edges = {edge_at(release) + FIRST_CYCLE_LOG_EDGES for _, release in checker.sys_resets
                 if release is not None}
    for _, _, kind, fields in checker.events:
        if kind != "apb" or int(fields[2]) not in log_edges:
            continue
        addr = int(fields[4], 16) & 0xFFFC
        if addr == REG_XCH_CFG:
            checker.cover["xch_first_cycle_cfg"] += 1
        elif addr == REG_XCH_CNT:
            checker.cover["xch_first_cycle_cnt"] += 1
        elif XCH_OVL_BASE <= addr < XCH_TABLE_END:
            checker.cover["xch_first_cycle_table"] += 1


def check_registers(checker):
    """Exchange registers at every read, the irq pin in every cycle where it is logged, and the
    accesses in the first cycle after a release."""
    check_irq(checker, check_counts(checker))
    first_cycle_cover(checker)
