"""Transaction-level reference model of Sailor-MTP, written from doc/interface.rst."""

import heapq

import numpy as np

# CONSTANTS
CRC_POLY = 0x07
CRC_INIT = 0x00
K28_5 = 0xBC
K29_7 = 0xFD
D5_6 = 0xC5
PAD_WORD = (D5_6 << 8) | K28_5
CYC_PER_XING = 11
WORDS_PER_FRAME = 8
XING_FS = 25_000_000
WORD_FS = 3_125_000
NUM_OUT = 16
NUM_THR = 15
MULT_MAX = 7
TX_WORDS = 11
OVL_PAIRS = 2
ISO_PAIRS = 2
ISO_SELF = 2
TX_NOT_ISO = 25
TX1_XL_USED = 45
TX1_XU_USED = 46
TX1_PLAYBACK = 47
ORBIT_DEFAULT = 3564
ORBIT_MIN = 16
ID_VALUE = 0x534D0102  # release 1.2
TX_START_LIMIT = 22

# Output-frame start cycle per build (NUM_BARREL, NUM_ENDCAP)
TX_START_TABLE = {(32, 72): 22, (8, 16): 18}
# Cycle of the slice 0 keys per build; the slot is read until the end of cycle SLICE_START + 3
SLICE_START_TABLE = {(32, 72): 1, (8, 16): 2}


def sys_edge_fs(edge):
    """Time of clk_sys rising edge number edge, 25000/11 ps per cycle, in fs."""
    return (edge * 2 * XING_FS + CYC_PER_XING) // (2 * CYC_PER_XING)


T_SYS_FS = sys_edge_fs(1)


# CRC-8
def _crc_table(poly):
    table = []
    for value in range(256):
        crc = value
        for _ in range(8):
            crc = ((crc << 1) ^ poly) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
        table.append(crc)
    return table


_CRC_TABLE = _crc_table(CRC_POLY)


def crc8(data, init=CRC_INIT):
    crc = init
    for byte in data:
        crc = _CRC_TABLE[crc ^ (byte & 0xFF)]
    return crc


def crc8_bitwise(data, poly=CRC_POLY, init=CRC_INIT):
    crc = init
    for byte in data:
        crc ^= byte & 0xFF
        for _ in range(8):
            crc = ((crc << 1) ^ poly) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def word_bytes(words, width_bytes):
    out = []
    for word in words:
        for j in range(width_bytes):
            out.append((word >> (8 * j)) & 0xFF)
    return out


# BUILD
class Build:
    def __init__(self, num_barrel, num_endcap):
        self.nb = num_barrel
        self.ne = num_endcap
        self.nl = num_barrel + num_endcap
        self.ncand = 2 * num_barrel + 4 * num_endcap
        self.nbound = num_barrel + 2 * num_endcap
        self.tx_start = TX_START_TABLE.get((num_barrel, num_endcap))
        self.slice_start = SLICE_START_TABLE.get((num_barrel, num_endcap), 1)
        self.boundaries = self._boundary_list()

    def is_endcap(self, link):
        return link >= self.nb

    def cands_of(self, link):
        return 4 if self.is_endcap(link) else 2

    def eof_pos(self, link):
        return 5 if self.is_endcap(link) else 3

    def cand_index(self, link, slot):
        if link < self.nb:
            return 2 * link + slot
        return 2 * self.nb + 4 * (link - self.nb) + slot

    def _boundary_list(self):
        hb = self.nb // 2
        he = self.ne // 2
        bounds = []
        for link in range(self.nb):
            side, sector = divmod(link, hb)
            bounds.append((link, side * hb + (sector + 1) % hb))
        for e in range(self.ne):
            side, sector = divmod(e, he)
            bounds.append((self.nb + e, self.nb + side * he + (sector + 1) % he))
        for e in range(self.ne):
            side, sector = divmod(e, he)
            barrel = side * hb + (sector * hb) // he
            bounds.append((barrel, self.nb + e))
        return bounds


# LINK FRAME
def link_frame_words(build, link, cands, gflags, bcid):
    """Eight line words (data, charisk) of one frame, cands as (pt, roi, flags)."""
    data = [((f & 0xF) << 12) | ((p & 0xF) << 8) | (r & 0xFF) for p, r, f in cands]
    data.append(((gflags & 0xF) << 12) | (bcid & 0xFFF))
    crc = crc8(word_bytes(data, 2))
    words = [(w, 0) for w in data]
    words.append(((crc << 8) | K29_7, 1))
    while len(words) < WORDS_PER_FRAME:
        words.append((PAD_WORD, 1))
    assert len(words) == WORDS_PER_FRAME and build.eof_pos(link) == len(data)
    return words


def decode_cand_word(word):
    return (word >> 8) & 0xF, word & 0xFF, (word >> 12) & 0xF


# TRIGGER PATH
def valid_candidates(build, frames):
    """frames: {link: list of candidate words} of the links used. Returns arrays."""
    pts, rois, flags, index, links = [], [], [], [], []
    for link in sorted(frames):
        for slot, word in enumerate(frames[link]):
            pt, roi, flg = decode_cand_word(word)
            if pt == 0:
                continue
            pts.append(pt)
            rois.append(roi)
            flags.append(flg)
            index.append(build.cand_index(link, slot))
            links.append(link)
    as_int = lambda v: np.array(v, dtype=np.int64)
    return as_int(pts), as_int(rois), as_int(flags), as_int(index), as_int(links)


def overlap_veto(build, table, pts, rois, index, links, events=None):
    """Veto mask by the boundary list rule. table[b][e] = (roi_a, roi_b, en)."""
    veto = np.zeros(len(pts), dtype=bool)
    if len(pts) == 0:
        return veto
    by_link = {}
    for pos, link in enumerate(links):
        by_link.setdefault(int(link), []).append(pos)
    for b, (link_a, link_b) in enumerate(build.boundaries):
        if link_a not in by_link or link_b not in by_link:
            continue
        for roi_a, roi_b, enable in table[b]:
            if not enable:
                continue
            for i in by_link[link_a]:
                if rois[i] != roi_a:
                    continue
                for j in by_link[link_b]:
                    if rois[j] != roi_b or i == j:
                        continue
                    if pts[i] != pts[j]:
                        loser = i if pts[i] < pts[j] else j
                    else:
                        loser = i if index[i] > index[j] else j
                    veto[loser] = True
                    if events is not None:
                        events.append((b, int(index[i]), int(index[j]), int(pts[i]) == int(pts[j])))
    return veto


def select_top(pts, index):
    """Top 16 by key {pt, ~index}, checked against numpy.lexsort."""
    keys = [(int(p) << 9) | (511 - int(i)) for p, i in zip(pts, index)]
    by_key = [k for k in heapq.nlargest(NUM_OUT, range(len(keys)), key=lambda n: keys[n])]
    by_lexsort = list(np.lexsort((index, -pts))[:NUM_OUT]) if len(pts) else []
    if [int(x) for x in by_lexsort] != by_key:
        raise AssertionError("selection differs from numpy.lexsort")
    return by_key


def multiplicities(pts):
    return [min(MULT_MAX, int(np.count_nonzero(pts >= k))) for k in range(1, NUM_THR + 1)]


def no_isolation(build):
    """Isolation settings after reset: both tables disabled, ISO_PT_MIN 0."""
    bound = tuple(((0, 0, 0),) * ISO_PAIRS for _ in range(build.nbound))
    same = tuple(((0, 0, 0),) * ISO_SELF for _ in range(2))
    return bound, same, 0


def isolation_pairs(build, iso, rois, links):
    """Candidate pairs (i, j, source) named by an enabled isolation entry, each pair once per entry.

    source is the boundary kind (barrel, endcap, barrel_endcap) or self_barrel / self_endcap, with
    _same appended for a same-link entry with ROI_1 == ROI_2."""
    bound, same, _ = iso
    by_link = {}
    for pos, link in enumerate(links):
        by_link.setdefault(int(link), []).append(pos)
    pairs = []
    for b, (link_a, link_b) in enumerate(build.boundaries):
        if link_a not in by_link or link_b not in by_link:
            continue
        kind = "barrel" if b < build.nb else "endcap" if b < build.nb + build.ne else "barrel_endcap"
        for roi_a, roi_b, enable in bound[b]:
            if not enable:
                continue
            for i in by_link[link_a]:
                if rois[i] != roi_a:
                    continue
                for j in by_link[link_b]:
                    if rois[j] == roi_b and i != j:
                        pairs.append((i, j, kind))
    for link, members in by_link.items():
        link_type = 1 if build.is_endcap(link) else 0
        kind = "self_endcap" if link_type else "self_barrel"
        for roi_1, roi_2, enable in same[link_type]:
            if not enable:
                continue
            source = kind + "_same" if roi_1 == roi_2 else kind
            for n, i in enumerate(members):
                for j in members[n + 1:]:
                    if (rois[i] == roi_1 and rois[j] == roi_2) or (rois[i] == roi_2 and rois[j] == roi_1):
                        pairs.append((i, j, source))
    return pairs


def isolation_marks(build, iso, pts, rois, links, events=None):
    """NOT_ISO of every valid candidate. A partner counts when it is valid and has pt >= ISO_PT_MIN,
    whether or not it is vetoed."""
    not_iso = np.zeros(len(pts), dtype=bool)
    pt_min = iso[2]
    for i, j, source in isolation_pairs(build, iso, rois, links):
        for cand, partner in ((i, j), (j, i)):
            counts = int(pts[partner]) >= pt_min
            if counts:
                not_iso[cand] = True
            if events is not None:
                events.append((source, cand, partner, counts))
    return not_iso


def tx_frames(build, bcid, used_links, frames, table, info=None, iso=None, xch=None):
    """Expected TX0 and TX1 words (11 each) of one crossing.

    frames: {link: candidate words} for the links in used_links. iso: (boundary table, same-link
    table, ISO_PT_MIN), disabled when None. xch: the crossing's Exchange (smp_xchg_model), none
    when None.
    """
    if iso is None:
        iso = no_isolation(build)
    pts, rois, flags, index, links = valid_candidates(build, {l: frames[l] for l in used_links})
    events = []
    veto = overlap_veto(build, table, pts, rois, index, links, events)
    local_veto = veto.copy()
    iso_events = []
    not_iso = isolation_marks(build, iso, pts, rois, links, iso_events)
    local_not_iso = not_iso.copy()
    used_bits = (False, False)
    playback = False
    if xch is not None:
        playback = xch.playback
        for pos, cand in enumerate(index):
            veto[pos] |= int(cand) in xch.veto
            not_iso[pos] |= int(cand) in xch.not_iso
        used_bits = xch.used
    keep = ~veto
    pts_k, rois_k, flags_k, index_k = pts[keep], rois[keep], flags[keep], index[keep]
    not_iso_k = not_iso[keep]
    order = select_top(pts_k, index_k)
    fields = []
    for pos in order:
        fields.append(int(rois_k[pos]) | (int(pts_k[pos]) << 8) | (int(flags_k[pos]) << 12)
                      | (int(index_k[pos]) << 16) | (int(not_iso_k[pos]) << TX_NOT_ISO))
    count = len(fields)
    fields += [0] * (NUM_OUT - count)
    tx0 = [fields[2 * w] | (fields[2 * w + 1] << 32) for w in range(8)]
    tx0.append((bcid & 0xFFF) | (count << 12))
    tx0.append(0)
    tx0.append(crc8(word_bytes(tx0, 8)))
    mult = multiplicities(pts_k)
    word = ((bcid & 0xFFF) << 52) | (int(used_bits[0]) << TX1_XL_USED) | (int(used_bits[1]) << TX1_XU_USED)
    word |= int(playback) << TX1_PLAYBACK
    for k, value in enumerate(mult, start=1):
        word |= value << (3 * k - 3)
    link_map = 0
    for link in used_links:
        link_map |= 1 << link
    tx1 = [word, link_map & (2**64 - 1), (link_map >> 64) & (2**64 - 1)]
    tx1 += [0] * 7
    tx1.append(crc8(word_bytes(tx1, 8)))
    if info is not None:
        info.update(valid=len(pts), vetoed=int(np.count_nonzero(veto)), count=count,
                    pts=pts_k, events=events, mult=mult, index=index, links=links, veto=veto,
                    not_iso=not_iso, iso_events=iso_events, pt_min=iso[2], all_pts=pts,
                    local_veto=local_veto, local_not_iso=local_not_iso,
                    sent=set(int(index_k[pos]) for pos in order))
    return tx0, tx1
