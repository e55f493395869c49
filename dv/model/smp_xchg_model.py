"""Candidate exchange between neighbouring chips, from doc/interface.rst (Candidate exchange)."""

from smp_model import ISO_PAIRS, OVL_PAIRS, crc8

# EXCHANGE WORD
XCH_W = 63
XCH_A_W = 55
XCH_MASK = (1 << XCH_W) - 1
XCH_A_MASK = (1 << XCH_A_W) - 1
XCH_B_MASK = XCH_MASK ^ XCH_A_MASK
XCH_PT_LSB = 0
XCH_ISO_LSB = 32
XCH_BCID_LSB = 40
XCH_MARK = 52
XCH_END = 53
XCH_PLAYED = 54
XCH_CRC_LSB = 55
XCH_CRC_BYTES = 7
XCH_TAG_MASK = ((1 << 14) - 1) << XCH_BCID_LSB  # BCID, MARK and END

# GEOMETRY
LOWER = 0
UPPER = 1
END_NAMES = ("xl", "xu")
XCH_BOUNDS = 4
XCH_CAND = 12
EDGE_FIRST = (0, 2, 4, 8)

# TABLES
XCH_ENTRIES = 2 * XCH_BOUNDS * OVL_PAIRS
XCH_ISO_ENTRIES = 2 * XCH_BOUNDS * ISO_PAIRS
XCH_ENTRY_MASK = 0x100FF
XCH_ENTRY_EN = 16
XCH_CFG_MASK = 0x3

# TX1 WORD 0
TX1_USED_LSB = 45
TX1_PLAYBACK = 47

# CROSSING STATES OF ONE END
DISABLED = "disabled"
FIRST = "first"
GOOD = "good"
BAD = "bad"
FAULTS = ("mark", "bcid", "capture", "crc")
CNT_MAX = 0xFFFF  # XCH_CNT per end


def edge_links(build):
    """Edge link of boundary k, per end."""
    hb, he = build.nb // 2, build.ne // 2
    lower = (0, hb, build.nb, build.nb + he)
    upper = (hb - 1, build.nb - 1, build.nb + he - 1, build.nl - 1)
    return lower, upper


def edge_candidate(end, bound, slot):
    return XCH_CAND * end + EDGE_FIRST[bound] + slot


def edge_of_index(build):
    """Candidate index -> (end, boundary, slot, edge candidate j) for the 24 edge candidates."""
    out = {}
    for end, links in enumerate(edge_links(build)):
        for bound, link in enumerate(links):
            for slot in range(build.cands_of(link)):
                out[build.cand_index(link, slot)] = (end, bound, slot, edge_candidate(end, bound, slot))
    return out


def xch_crc(group):
    return crc8([(group >> (8 * i)) & 0xFF for i in range(XCH_CRC_BYTES)])


def full_word(group):
    group &= XCH_A_MASK
    return group | (xch_crc(group) << XCH_CRC_LSB)


class XchSettings:
    """XCH_CFG, the cross-chip tables and ISO_PT_MIN as held in cycle 0 of a crossing.

    ovl and iso hold the register values, entry e of edge boundary k of end x at (4x + k) * 2 + e."""

    __slots__ = ("enable", "ovl", "iso", "pt_min")

    def __init__(self, enable=0, ovl=None, iso=None, pt_min=0):
        self.enable = enable & XCH_CFG_MASK
        self.ovl = tuple(ovl) if ovl is not None else (0,) * XCH_ENTRIES
        self.iso = tuple(iso) if iso is not None else (0,) * XCH_ISO_ENTRIES
        self.pt_min = pt_min

    def key(self):
        return self.enable, self.ovl, self.iso, self.pt_min

    def __eq__(self, other):
        return isinstance(other, XchSettings) and self.key() == other.key()

    def __hash__(self):
        return hash(self.key())

    def enabled(self, end):
        return bool((self.enable >> end) & 1)

    def ovl_entry(self, end, bound, entry):
        value = self.ovl[(XCH_BOUNDS * end + bound) * OVL_PAIRS + entry]
        return value & 0xFF, (value >> XCH_ENTRY_EN) & 1

    def iso_entry(self, end, bound, entry):
        value = self.iso[(XCH_BOUNDS * end + bound) * ISO_PAIRS + entry]
        return value & 0xFF, (value >> XCH_ENTRY_EN) & 1


def candidates_of(frames, link):
    """(slot, pt, roi) of the valid candidates of a used link."""
    out = []
    for slot, word in enumerate(frames.get(link, ())):
        pt = (word >> 8) & 0xF
        if pt:
            out.append((slot, pt, word & 0xFF))
    return out


# SENDER
def end_played(build, end, played_group):
    """PLAYED of the word sent at one end: the crossing is played and an edge link of the end is in
    the played group."""
    return played_group is not None and any(link // 8 == played_group for link in edge_links(build)[end])


def send_group(build, settings, end, frames, bcid, played_group=None):
    """Group A sent at one end. frames holds the candidate words of the used links only."""
    group = int(end_played(build, end, played_group)) << XCH_PLAYED
    for bound, link in enumerate(edge_links(build)[end]):
        cands = candidates_of(frames, link)
        for entry in range(OVL_PAIRS):
            roi, enable = settings.ovl_entry(end, bound, entry)
            if enable:
                best = max((pt for _, pt, r in cands if r == roi), default=0)
                group |= best << (XCH_PT_LSB + 4 * (bound * OVL_PAIRS + entry))
        for entry in range(ISO_PAIRS):
            roi, enable = settings.iso_entry(end, bound, entry)
            if enable and any(r == roi and pt >= settings.pt_min for _, pt, r in cands):
                group |= 1 << (XCH_ISO_LSB + bound * ISO_PAIRS + entry)
    group |= (bcid & 0xFFF) << XCH_BCID_LSB
    group |= 1 << XCH_MARK
    group |= end << XCH_END
    return group


def send_word(build, settings, end, frames, bcid, played_group=None):
    """Word sent at one end in a crossing, zero with XCH_EN of the end clear."""
    if not settings.enabled(end):
        return 0
    return full_word(send_group(build, settings, end, frames, bcid, played_group))


# RECEIVER
def word_faults(end, capture3, capture4, bcid):
    """Why a word received at one end is not good, empty when it is."""
    group = capture4 & XCH_A_MASK
    faults = []
    if not (group >> XCH_MARK) & 1 or (group >> XCH_END) & 1 != 1 - end:
        faults.append("mark")
    if (group >> XCH_BCID_LSB) & 0xFFF != bcid:
        faults.append("bcid")
    if capture3 & XCH_A_MASK != group:
        faults.append("capture")
    if (capture4 >> XCH_CRC_LSB) & 0xFF != xch_crc(group):
        faults.append("crc")
    return faults


def receive_state(settings, end, first, capture3, capture4, bcid):
    """State of one end in a crossing and the faults of a bad word."""
    if not settings.enabled(end):
        return DISABLED, []
    if first:
        return FIRST, []
    faults = word_faults(end, capture3, capture4, bcid)
    return (BAD if faults else GOOD), faults


class Exchange:
    """What the exchange does in one crossing: words sent, ends used, and the cross-chip vetoes and
    marks of our edge candidates by candidate index."""

    def __init__(self):
        self.sent = [0, 0]
        self.used = [False, False]
        self.veto = {}  # index -> ends whose word vetoes it
        self.not_iso = {}  # index -> ends whose word marks it
        self.ties = []  # (end, index, kept)
        self.multi = []  # (end, index): DR-22 shape, vetoed by one entry and winning on another
        self.played = False  # the crossing is played on this chip
        self.played_in = [False, False]  # per end, the word used carries PLAYED

    @property
    def playback(self):
        return self.played or any(self.played_in)

    def without(self, end):
        """The same crossing with the vetoes and marks of one end left out."""
        other = Exchange()
        other.sent = list(self.sent)
        other.used = list(self.used)
        other.veto = {i: e - {end} for i, e in self.veto.items() if e - {end}}
        other.not_iso = {i: e - {end} for i, e in self.not_iso.items() if e - {end}}
        other.played = self.played
        other.played_in = list(self.played_in)
        return other


def cross_chip(build, settings, frames, bcid, states, received, played_group=None):
    """Exchange of one crossing.

    states: receive_state per end. received: group A of the edge-3 capture per end. played_group:
    the group played on this chip in the crossing, or None."""
    exchange = Exchange()
    exchange.played = played_group is not None
    for end in (LOWER, UPPER):
        exchange.sent[end] = send_word(build, settings, end, frames, bcid, played_group)
        if states[end] != GOOD:
            continue
        exchange.used[end] = True
        group = received[end]
        exchange.played_in[end] = bool((group >> XCH_PLAYED) & 1)
        for bound, link in enumerate(edge_links(build)[end]):
            for slot, pt, roi in candidates_of(frames, link):
                index = build.cand_index(link, slot)
                matched = []
                for entry in range(OVL_PAIRS):
                    local, enable = settings.ovl_entry(end, bound, entry)
                    if not enable or roi != local:
                        continue
                    theirs = (group >> (XCH_PT_LSB + 4 * (bound * OVL_PAIRS + entry))) & 0xF
                    lose = theirs != 0 and (theirs > pt or (theirs == pt and end == UPPER))
                    matched.append((theirs, lose))
                    if theirs and theirs == pt:
                        exchange.ties.append((end, index, not lose))
                    if lose:
                        exchange.veto.setdefault(index, set()).add(end)
                if len(matched) >= 2 and any(lose for _, lose in matched) and \
                        any(theirs and not lose for theirs, lose in matched):
                    exchange.multi.append((end, index))
                for entry in range(ISO_PAIRS):
                    local, enable = settings.iso_entry(end, bound, entry)
                    if enable and roi == local and (group >> (XCH_ISO_LSB + bound * ISO_PAIRS + entry)) & 1:
                        exchange.not_iso.setdefault(index, set()).add(end)
    return exchange
