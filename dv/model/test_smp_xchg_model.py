#!/usr/bin/env python3
"""Self-test of the candidate exchange in the reference model and its log checker."""

import os
import random
import sys
import tempfile

from smp_model import CYC_PER_XING, T_SYS_FS, Build, sys_edge_fs, tx_frames
from smp_check import Checker
from test_smp_model import run_checker
from smp_xchg_check import check_registers
from smp_xchg_model import (BAD, DISABLED, FIRST, GOOD, LOWER, UPPER, XCH_A_MASK, XCH_BCID_LSB, XCH_CRC_LSB, XCH_END,
                            XCH_MARK, XchSettings, cross_chip, edge_links, full_word, receive_state, send_word,
                            word_faults, xch_crc)

SMALL = Build(8, 16)


# HELPERS
def settings_of(ovl=None, iso=None, enable=3, pt_min=0):
    """ovl and iso: {(end, boundary, entry): ROI_LOCAL} of the enabled entries."""
    ovl_regs = [0] * 16
    iso_regs = [0] * 16
    for (end, bound, entry), roi in (ovl or {}).items():
        ovl_regs[(4 * end + bound) * 2 + entry] = (1 << 16) | roi
    for (end, bound, entry), roi in (iso or {}).items():
        iso_regs[(4 * end + bound) * 2 + entry] = (1 << 16) | roi
    return XchSettings(enable, ovl_regs, iso_regs, pt_min)


def cand(pt, roi):
    return (pt << 8) | roi


def ring(build, chips, bcid):
    """Exchange of two chips, each with its upper end facing the lower end of the other. chips:
    (settings, frames) of each chip, frames holding the used links only."""
    words = [[send_word(build, settings, end, frames, bcid) for end in (LOWER, UPPER)] for settings, frames in chips]
    out = []
    for number, (settings, frames) in enumerate(chips):
        other = words[1 - number]
        received = (other[UPPER], other[LOWER])
        states = [receive_state(settings, end, False, received[end], received[end], bcid)[0] for end in (LOWER, UPPER)]
        out.append(cross_chip(build, settings, frames, bcid, states, [w & XCH_A_MASK for w in received]))
    return out


def crc_bitwise(group):
    """Bit-serial CRC-8 (x^8+x^2+x+1) over bits 55:0, byte 0 first and each byte from bit 7 down."""
    crc = 0
    for byte in range(7):
        for bit in range(7, -1, -1):
            feedback = ((crc >> 7) & 1) ^ ((group >> (8 * byte + bit)) & 1)
            crc = (crc << 1) & 0xFF
            if feedback:
                crc ^= 0x07
    return crc


def pairwise_veto(build, ours, theirs, our_end):
    """Vetoes of our candidates by every pair of valid candidates across one end, from both
    chips' tables. The neighbour faces us with its other end."""
    settings, frames = ours
    their_settings, their_frames = theirs
    their_end = 1 - our_end
    vetoed = set()
    for bound in range(4):
        link = edge_links(build)[our_end][bound]
        their_link = edge_links(build)[their_end][bound]
        for entry in range(2):
            roi, enable = settings.ovl_entry(our_end, bound, entry)
            their_roi, their_enable = their_settings.ovl_entry(their_end, bound, entry)
            if not (enable and their_enable):
                continue
            for slot, word in enumerate(frames.get(link, ())):
                pt = (word >> 8) & 0xF
                if not pt or word & 0xFF != roi:
                    continue
                for their_word in their_frames.get(their_link, ()):
                    their_pt = (their_word >> 8) & 0xF
                    if not their_pt or their_word & 0xFF != their_roi:
                        continue
                    if their_pt > pt or (their_pt == pt and our_end == UPPER):
                        vetoed.add(build.cand_index(link, slot))
    return vetoed


def empty_table(build):
    return [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]


# GEOMETRY AND WORD
def test_edge_links():
    assert edge_links(SMALL) == ((0, 4, 8, 16), (3, 7, 15, 23))
    assert edge_links(Build(32, 72)) == ((0, 16, 32, 68), (15, 31, 67, 103))


def test_crc_known_word():
    group = 0x2A_5F3C_9E01_7B64 & XCH_A_MASK
    word = full_word(group)
    assert word >> XCH_CRC_LSB == crc_bitwise(group)
    assert xch_crc(0) == 0 and crc_bitwise(0) == 0
    # the bytes of "1234567" as group A
    ascii_group = int.from_bytes(b"1234567", "little") & XCH_A_MASK
    assert xch_crc(ascii_group) == crc_bitwise(ascii_group)
    rng = random.Random(3)
    for _ in range(200):
        group = rng.getrandbits(54)
        assert xch_crc(group) == crc_bitwise(group)


def test_sent_word():
    ours = settings_of(ovl={(UPPER, 2, 0): 0x21, (UPPER, 2, 1): 0x22}, iso={(UPPER, 2, 1): 0x21}, pt_min=6)
    frames = {15: [cand(8, 0x21), cand(5, 0x21), cand(9, 0x23), 0]}
    word = send_word(SMALL, ours, UPPER, frames, 0x9AB)
    assert (word >> 16) & 0xF == 8, "highest pt of the entry"
    assert (word >> 20) & 0xF == 0, "no candidate matches entry 1"
    assert (word >> (32 + 5)) & 1 == 1, "a candidate at or above ISO_PT_MIN matches the isolation entry"
    assert (word >> XCH_BCID_LSB) & 0xFFF == 0x9AB and (word >> XCH_MARK) & 1 and (word >> XCH_END) & 1
    assert word & ~((0xF << 16) | (1 << 37) | (0x3FFF << 40) | (0xFF << XCH_CRC_LSB)) == 0
    high = settings_of(ovl={(UPPER, 2, 0): 0x21}, iso={(UPPER, 2, 1): 0x21}, pt_min=9)
    assert (send_word(SMALL, high, UPPER, frames, 0) >> 37) & 1 == 0, "partner below ISO_PT_MIN"
    assert send_word(SMALL, ours, UPPER, {}, 0x9AB) & XCH_A_MASK == (0x9AB << 40) | (3 << 52), \
        "a link that is not used sends nothing"


# CROSS-CHIP RULE
def test_dr22_several_entries():
    """c (pt 8) matches entries 0 and 1; the neighbour's d0 (pt 12) matches entry 0 and d1 (pt 3)
    entry 1: c and d1 are both vetoed."""
    c_index = SMALL.cand_index(15, 0)
    chip0 = (settings_of(ovl={(UPPER, 2, 0): 0x21, (UPPER, 2, 1): 0x21}), {15: [cand(8, 0x21), 0, 0, 0]})
    chip1 = (settings_of(ovl={(LOWER, 2, 0): 0x31, (LOWER, 2, 1): 0x32}),
             {8: [cand(12, 0x31), cand(3, 0x32), 0, 0]})
    first, second = ring(SMALL, [chip0, chip1], 0x10)
    assert set(first.veto) == {c_index}
    assert set(second.veto) == {SMALL.cand_index(8, 1)}
    assert first.multi == [(UPPER, c_index)] and second.multi == []
    assert set(first.veto) == pairwise_veto(SMALL, chip0, chip1, UPPER)
    assert set(second.veto) == pairwise_veto(SMALL, chip1, chip0, LOWER)
    tx0, tx1 = tx_frames(SMALL, 0x10, [15], chip0[1], empty_table(SMALL), None, None, first)
    assert tx0[0] == 0 and tx0[8] == 0x10 and (tx1[0] >> 45) & 3 == 3, "c vetoed, both ends used"
    tx0, _ = tx_frames(SMALL, 0x10, [8], chip1[1], empty_table(SMALL), None, None, second)
    assert tx0[0] & 0xFFFFFFFF == 0x31 | (12 << 8) | (SMALL.cand_index(8, 0) << 16) and tx0[0] >> 32 == 0


def test_ties():
    """An equal pt across an end is lost by the chip below in phi, at either end."""
    for our_end in (LOWER, UPPER):
        bound = 1
        link = edge_links(SMALL)[our_end][bound]
        their_link = edge_links(SMALL)[1 - our_end][bound]
        ours = (settings_of(ovl={(our_end, bound, 1): 0x05}), {link: [0, cand(6, 0x05)]})
        theirs = (settings_of(ovl={(1 - our_end, bound, 1): 0x07}), {their_link: [cand(6, 0x07), 0]})
        mine, other = ring(SMALL, [ours, theirs], 0x200)
        index = SMALL.cand_index(link, 1)
        their_index = SMALL.cand_index(their_link, 0)
        if our_end == UPPER:
            assert set(mine.veto) == {index} and not other.veto
            assert mine.ties == [(UPPER, index, False)] and other.ties == [(LOWER, their_index, True)]
        else:
            assert not mine.veto and set(other.veto) == {their_index}
            assert mine.ties == [(LOWER, index, True)] and other.ties == [(UPPER, their_index, False)]


def test_isolation_marks():
    ours = settings_of(iso={(UPPER, 3, 0): 0x44}, pt_min=5)
    theirs = settings_of(iso={(LOWER, 3, 0): 0x66}, pt_min=5)
    for their_pt, marked in ((5, True), (4, False)):
        chips = [(ours, {23: [cand(2, 0x44), cand(9, 0x45), 0, 0]}), (theirs, {16: [0, 0, cand(their_pt, 0x66), 0]})]
        mine, _ = ring(SMALL, chips, 7)
        assert bool(mine.not_iso) == marked and not mine.veto
        if marked:
            assert set(mine.not_iso) == {SMALL.cand_index(23, 0)}
            tx0, _ = tx_frames(SMALL, 7, [23], chips[0][1], empty_table(SMALL), None, None, mine)
            assert (tx0[0] >> 32) >> 25 & 1 == 1 and (tx0[0] >> 25) & 1 == 0, "NOT_ISO of the marked candidate"


def test_pairwise_rule():
    """Against every pair: each chip's veto is the pairwise rule, and every enabled pair of valid
    candidates has at least one member vetoed."""
    rng = random.Random(8)
    rois = (1, 2, 3)
    for _ in range(300):
        chips = []
        for _ in range(2):
            ovl = {(end, bound, entry): rng.choice(rois) for end in (0, 1) for bound in range(4) for entry in range(2)
                   if rng.random() < 0.6}
            frames = {}
            for links in edge_links(SMALL):
                for link in links:
                    frames[link] = [rng.choice([0, cand(rng.randrange(1, 16), rng.choice(rois))])
                                    for _ in range(SMALL.cands_of(link))]
            chips.append((settings_of(ovl=ovl), frames))
        results = ring(SMALL, chips, 1)
        for number in (0, 1):
            ours, theirs = chips[number], chips[1 - number]
            expected = pairwise_veto(SMALL, ours, theirs, LOWER) | pairwise_veto(SMALL, ours, theirs, UPPER)
            assert set(results[number].veto) == expected
        # every pair across chip 0's upper end
        for bound in range(4):
            link, their_link = edge_links(SMALL)[UPPER][bound], edge_links(SMALL)[LOWER][bound]
            for entry in range(2):
                roi, enable = chips[0][0].ovl_entry(UPPER, bound, entry)
                their_roi, their_enable = chips[1][0].ovl_entry(LOWER, bound, entry)
                if not (enable and their_enable):
                    continue
                for slot, word in enumerate(chips[0][1][link]):
                    for their_slot, their_word in enumerate(chips[1][1][their_link]):
                        if word >> 8 and their_word >> 8 and word & 0xFF == roi and their_word & 0xFF == their_roi:
                            assert (SMALL.cand_index(link, slot) in results[0].veto
                                    or SMALL.cand_index(their_link, their_slot) in results[1].veto)


# RECEIVED WORD
def test_bad_words():
    neighbour = settings_of(ovl={(UPPER, 0, 0): 0x10})
    good = send_word(SMALL, neighbour, UPPER, {3: [cand(15, 0x10), 0]}, 0x123)
    assert word_faults(LOWER, good, good, 0x123) == []
    no_mark = full_word(good & ~(1 << XCH_MARK))
    wrong_end = full_word(good & ~(1 << XCH_END))
    other_bcid = full_word((good & ~(0xFFF << XCH_BCID_LSB)) | (0x124 << XCH_BCID_LSB))
    moved = full_word(good ^ (1 << 2))
    bad_crc = good ^ (1 << (XCH_CRC_LSB + 3))
    cases = [(no_mark, no_mark, ["mark"]), (wrong_end, wrong_end, ["mark"]), (other_bcid, other_bcid, ["bcid"]),
             (moved, good, ["capture"]), (bad_crc, bad_crc, ["crc"]), (0, 0, ["mark", "bcid"])]
    for capture3, capture4, faults in cases:
        assert word_faults(LOWER, capture3, capture4, 0x123) == faults
        assert receive_state(settings_of(ovl={(LOWER, 0, 0): 0x11}), LOWER, False, capture3, capture4, 0x123) == \
            (BAD, faults)
    assert word_faults(UPPER, good, good, 0x123) == ["mark"], "a word from an upper end at our upper end"

    # a bad word is not used, though it would veto
    ours = settings_of(ovl={(LOWER, 0, 0): 0x11})
    frames = {0: [cand(9, 0x11), 0]}
    for capture3, capture4, faults in cases:
        state = receive_state(ours, LOWER, False, capture3, capture4, 0x123)[0]
        exchange = cross_chip(SMALL, ours, frames, 0x123, [state, DISABLED], [capture3 & XCH_A_MASK, 0])
        assert not exchange.veto and exchange.used == [False, False]
    exchange = cross_chip(SMALL, ours, frames, 0x123, [GOOD, DISABLED], [good & XCH_A_MASK, 0])
    assert set(exchange.veto) == {0} and exchange.used == [True, False]


def test_xch_en_clear():
    ours = settings_of(ovl={(LOWER, 0, 0): 0x11, (UPPER, 0, 0): 0x12}, enable=1)
    frames = {0: [cand(9, 0x11), 0], 3: [cand(4, 0x12), 0]}
    assert send_word(SMALL, ours, UPPER, frames, 5) == 0 and send_word(SMALL, ours, LOWER, frames, 5) != 0
    good = send_word(SMALL, settings_of(ovl={(LOWER, 0, 0): 0x13}), LOWER, {0: [cand(15, 0x13), 0]}, 5)
    assert receive_state(ours, UPPER, False, good, good, 5) == (DISABLED, [])
    exchange = cross_chip(SMALL, ours, frames, 5, [DISABLED, DISABLED], [0, good & XCH_A_MASK])
    assert not exchange.veto and exchange.sent[UPPER] == 0
    _, tx1 = tx_frames(SMALL, 5, [0, 3], frames, empty_table(SMALL), None, None, exchange)
    assert (tx1[0] >> 45) & 3 == 0


def test_first_crossing():
    ours = settings_of(ovl={(LOWER, 0, 0): 0x11})
    good = send_word(SMALL, settings_of(ovl={(UPPER, 0, 0): 0x13}), UPPER, {3: [cand(15, 0x13), 0]}, 5)
    assert receive_state(ours, LOWER, True, good, good, 5) == (FIRST, [])
    assert receive_state(ours, LOWER, False, good, good, 5) == (GOOD, [])
    # every epoch's first strobe is the first crossing after the release
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16", "rsys 100 0 0", f"rsys {sys_edge_fs(5) + 700_000} 1 5",
            f"bcr {sys_edge_fs(40)} 40", f"rsys {sys_edge_fs(100)} 0 100", f"rsys {sys_edge_fs(110) + 700_000} 1 110",
            f"bcr {sys_edge_fs(150)} 150", f"end {sys_edge_fs(220)} 220"]
    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write("\n".join(stim) + "\n")
        open(os.path.join(directory, "tx.log"), "w").close()
        checker = Checker(directory, "synthetic", "")
        checker.load()
        checker.timeline()
    firsts = sorted(edge for edge, strobe in checker.strobes.items() if strobe.first)
    assert firsts == [41, 151], firsts


# CHECKER ON SYNTHETIC LOGS
XINGS = 10
BCR_EDGE = 100
OURS = settings_of(ovl={(LOWER, 0, 0): 0x10, (LOWER, 0, 1): 0x11, (UPPER, 2, 0): 0x21, (UPPER, 2, 1): 0x21},
                   iso={(LOWER, 0, 0): 0x12, (UPPER, 2, 1): 0x22})
BELOW = settings_of(ovl={(UPPER, 0, 0): 0x40, (UPPER, 0, 1): 0x41}, iso={(UPPER, 0, 0): 0x42})  # faces our lower end
ABOVE = settings_of(ovl={(LOWER, 2, 0): 0x50, (LOWER, 2, 1): 0x51}, iso={(LOWER, 2, 1): 0x52})  # faces our upper end


def register_writes(settings):
    writes = []
    for base, values in ((0x5C00, settings.ovl), (0x5C80, settings.iso)):
        for index, value in enumerate(values):
            if value:
                writes.append((base + 4 * index, value))
    writes.append((0x006C, settings.enable))
    return writes


def port_lines(kind, end, old, new, launch):
    """Group A changes at edge launch, group B at the edge after."""
    lines = []
    middle = (old & ~XCH_A_MASK) | (new & XCH_A_MASK)
    for edge, value in ((launch, middle), (launch + 1, new)):
        if value != old:
            lines.append(f"{kind} {sys_edge_fs(edge)} {end} {value:016x}")
            old = value
    return lines


def exchange_run(directory, corrupt=None, clear_offset=None, irq_mask=None, first_bad=False):
    """Ten crossings with both ends enabled. Crossing 0 is the first after the release, the lower
    end's word has a bad CRC in crossing 2 and the upper end's a wrong BCID in crossing 3. With
    clear_offset, XCH_CNT is cleared by a write logged that many edges after the count of crossing 2.
    With irq_mask, IRQ_MASK is written before the BCR and the irq pin is logged as the specification
    has it. With first_bad, the lower end's word has a wrong BCID in crossing 0 too."""
    build = SMALL
    rng = random.Random(21)
    first = BCR_EDGE + 1
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16", f"apb {sys_edge_fs(10)} 10 w 0014 00000010 f 0"]
    edge = 13
    for addr, value in register_writes(OURS):
        stim.append(f"apb {sys_edge_fs(edge)} {edge} w {addr:04x} {value:08x} f 0")
        edge += 3
    stim += [f"bcr {sys_edge_fs(BCR_EDGE)} {BCR_EDGE}", f"chk {sys_edge_fs(first) - 1} 1"]
    table = empty_table(build)
    tx = []
    sent = [0, 0]
    got = [0, 0]
    for k in range(XINGS):
        strobe = first + CYC_PER_XING * k
        bc = k
        frames = {}
        for link in range(build.nl):
            frames[link] = [rng.choice([0, 0, 0, cand(rng.randrange(1, 16), rng.randrange(0x80, 0x100))])
                            for _ in range(build.cands_of(link))]
        frames[0] = [cand(rng.randrange(1, 16), 0x10), cand(rng.randrange(1, 16), 0x12)]
        frames[15] = [cand(8, 0x21), cand(5, 0x22), 0, 0]
        below = {3: [cand(rng.randrange(1, 16), 0x40), cand(rng.randrange(1, 16), 0x42)]}
        above = {8: [cand(rng.randrange(10, 16), 0x50), cand(rng.randrange(1, 8), 0x51), cand(3, 0x52), 0]}
        received = [send_word(build, BELOW, UPPER, below, bc), send_word(build, ABOVE, LOWER, above, bc)]
        if k == 2:
            received[LOWER] ^= 1 << (XCH_CRC_LSB + 1)
        if k == 3:
            received[UPPER] = send_word(build, ABOVE, LOWER, above, bc + 1)
        if k == 0 and first_bad:
            received[LOWER] = send_word(build, BELOW, UPPER, below, bc + 1)
        for end in (LOWER, UPPER):
            stim += port_lines("xrx", end, got[end], received[end], strobe + 2)
            got[end] = received[end]
        for link in range(build.nl):
            eof = sys_edge_fs(strobe) - 5_000_000
            words = " ".join(f"{w:04x}" for w in frames[link] + [bc])
            stim.append(f"frm {eof} {link} {k} {bc} {eof - 9_000_000} 1 {words}")
        states = [receive_state(OURS, end, k == 0, received[end], received[end], bc)[0] for end in (LOWER, UPPER)]
        exchange = cross_chip(build, OURS, frames, bc, states, [w & XCH_A_MASK for w in received])
        words = list(exchange.sent)
        if corrupt == "value" and k == 3:
            words[UPPER] = full_word(words[UPPER] ^ (1 << 17))
        for end in (LOWER, UPPER):
            lines = port_lines("xtx", end, sent[end], words[end], strobe + 1)
            if corrupt == "late" and k == 1 and end == LOWER:
                lines = [f"xtx {sys_edge_fs(strobe + 2)} {end} {words[end]:016x}"]
            stim += lines
            sent[end] = words[end]
        tx0, tx1 = tx_frames(build, bc, list(range(build.nl)), frames, table, None, None, exchange)
        if corrupt == "used" and k == 1:
            tx1[0] ^= 1 << 45
            tx1[10] = 0
        sof = strobe + build.tx_start
        tx.append("tx {} {} {}".format(sys_edge_fs(sof), sof, " ".join(f"{w:016x}" for w in tx0 + tx1)))

    # counts of crossings 2 and 3, then a W1C of STICKY and a clear of XCH_CNT
    reads = first + CYC_PER_XING * 6 + 4
    count = 0x00010001 if corrupt != "count" else 0x00010002
    if clear_offset is not None:
        clear = first + CYC_PER_XING * 2 + 5 + clear_offset
        stim.append(f"apb {sys_edge_fs(clear)} {clear} w 0070 00000000 2 0")
        count = 0x00010000 if clear_offset == 2 else 0x00010001
    stim += [f"apb {sys_edge_fs(reads)} {reads} r 0070 {count:08x} 0 0",
             f"apb {sys_edge_fs(reads + 3)} {reads + 3} r 0030 {0xC if corrupt != 'sticky' else 0x4:08x} 0 0",
             f"apb {sys_edge_fs(reads + 6)} {reads + 6} r 0038 00001800 0 0",
             f"apb {sys_edge_fs(reads + 9)} {reads + 9} w 0030 00000004 1 0",
             f"apb {sys_edge_fs(reads + 12)} {reads + 12} w 0070 00000000 8 0",
             f"apb {sys_edge_fs(reads + 15)} {reads + 15} r 0030 00000008 0 0",
             f"apb {sys_edge_fs(reads + 18)} {reads + 18} r 0070 00000000 0 0"]
    if corrupt == "parse":
        stim.append(f"xtx {sys_edge_fs(reads)} 2 0")
    if irq_mask is not None:
        # rises in the cycle after the count of the crossing whose flag is unmasked, falls in the
        # cycle after the W1C of XL_ERR is applied
        stim.append(f"apb {sys_edge_fs(BCR_EDGE - 20)} {BCR_EDGE - 20} w 0034 {irq_mask:08x} f 0")
        stim.append(f"point {sys_edge_fs(first + CYC_PER_XING) + 1} irq flip of one word")
        rise = first + CYC_PER_XING * (2 if irq_mask & 0x800 else 3) + 6 + (corrupt == "irq_late")
        lines = [(BCR_EDGE - 30, 0), (rise, 1)]
        if irq_mask & 0x800:
            lines.append((reads + 9, 0))
        for edge, level in lines:
            stim.append(f"xirq {sys_edge_fs(edge) + T_SYS_FS // 2} 0 {level}")
    end = first + CYC_PER_XING * XINGS - 1
    stim.append(f"end {sys_edge_fs(end)} {end}")
    stim.sort(key=lambda line: int(line.split()[1]))
    with open(os.path.join(directory, "stim.log"), "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(os.path.join(directory, "tx.log"), "w") as f:
        f.write("\n".join(tx) + "\n")
    with open(os.path.join(directory, "sim.log"), "w") as f:
        f.write("SIM-PASS: synthetic\n")


def test_checker_clean():
    require = ("xch_xl_used,xch_xu_used,xch_xl_first_crossing,xch_xu_first_crossing,xch_xl_bad_crc,xch_xu_bad_bcid,"
               "xch_xu_multi_entry,xch_xu_not_iso,xch_cnt_xl_read_nonzero,xch_sticky_read_set")
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory)
        checker, reasons = run_checker(directory, require)
    assert not reasons, reasons
    assert checker.checked == XINGS
    assert checker.cover["xch_xl_used"] == XINGS - 2 and checker.cover["xch_xu_used"] == XINGS - 2


def test_count_meets_clear():
    """XCH_CNT is cleared at the edge that ends the first access cycle of the write. A count in the
    first access or the completing cycle is counted after the clear, and one in the setup cycle is
    cleared with the count."""
    cycles = {0: "completing", 1: "access", 2: "setup"}
    for offset in (-1, 0, 1, 2):
        with tempfile.TemporaryDirectory() as directory:
            exchange_run(directory, clear_offset=offset)
            checker, reasons = run_checker(directory)
        assert not reasons, (offset, reasons)
        assert checker.cover["xch_cnt_clear_meets_count"] == (offset in (0, 1)), offset
        for cycle in cycles.values():
            assert checker.cover[f"xch_xl_cnt_clear_meets_{cycle}"] == (cycles.get(offset) == cycle), (offset, cycle)
    # the old rule, a count in the completing cycle lost, is a mismatch
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory, clear_offset=0)
        path = os.path.join(directory, "stim.log")
        with open(path) as f:
            text = f.read()
        with open(path, "w") as f:
            f.write(text.replace(" r 0070 00010001 ", " r 0070 00010000 "))
        checker, reasons = run_checker(directory)
    assert checker.error_count.get("xch-reg", 0) == 1, dict(checker.error_count)


def test_irq_pin():
    """irq rises in the cycle after the edge that sets an unmasked flag, stays low for a masked one
    and falls in the cycle after the edge that applies the W1C."""
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory, irq_mask=0x800)
        checker, reasons = run_checker(directory, "xch_irq_cycles")
    assert not reasons, reasons
    assert checker.cover["xch_xl_irq_rise_flip"] == 1 and checker.cover["xch_xu_irq_masked_flip"] == 0
    assert checker.cover["xch_xl_irq_fall"] == 1, dict(checker.cover)
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory, irq_mask=0x1000)
        checker, reasons = run_checker(directory)
    assert not reasons, reasons
    assert checker.cover["xch_xu_irq_rise_flip"] == 1 and checker.cover["xch_xl_irq_masked_flip"] == 1
    for mask in (0x800, 0x1000):
        with tempfile.TemporaryDirectory() as directory:
            exchange_run(directory, corrupt="irq_late", irq_mask=mask)
            checker, reasons = run_checker(directory)
        assert checker.error_count.get("xch-irq", 0) == 1, (mask, dict(checker.error_count))
    # other mask bits: only a high irq that the exchange flags call for is checked
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory, irq_mask=0x801)
        path = os.path.join(directory, "stim.log")
        with open(path) as f:
            text = f.read()
        with open(path, "w") as f:
            f.write(text + f"xirq {sys_edge_fs(BCR_EDGE + 5) + T_SYS_FS // 2} 0 1\n")
        checker, reasons = run_checker(directory)
    assert not reasons, reasons


def test_first_crossing_ignored():
    """A bad word in the first crossing after the release is neither counted nor flagged."""
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory, first_bad=True)
        checker, reasons = run_checker(directory, "xch_xl_first_ignored")
    assert not reasons, reasons


def test_trig_age_of_frame_bcid():
    """The frame BCID takes the TRIG_AGE held in cycle 9 of the crossing before: a write completing in
    cycle 10 acts a crossing later than one completing in cycle 9."""
    first = BCR_EDGE + 1
    late, early = first + CYC_PER_XING, first + CYC_PER_XING * 3 - 1
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16", f"apb {sys_edge_fs(10)} 10 w 0014 00000010 f 0",
            f"bcr {sys_edge_fs(BCR_EDGE)} {BCR_EDGE}", f"apb {sys_edge_fs(late)} {late} w 001c 00000005 f 0",
            f"apb {sys_edge_fs(early)} {early} w 001c 00000007 f 0", f"end {sys_edge_fs(first + 60)} {first + 60}"]
    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write("\n".join(stim) + "\n")
        open(os.path.join(directory, "tx.log"), "w").close()
        checker = Checker(directory, "synthetic", "")
        checker.load()
        checker.timeline()
    ages = [checker.frame_ages[first + CYC_PER_XING * k] for k in range(5)]
    assert ages == [0, 0, 5, 7, 7], ages


def test_first_cycle_access():
    """Transfers logged at the edge of a setup phase in the first cycle after the release."""
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16", "rsys 100 0 0", f"rsys {sys_edge_fs(5) + 700_000} 1 5",
            f"apb {sys_edge_fs(10)} 10 w 006c 00000003 f 0", f"apb {sys_edge_fs(13)} 13 r 0070 00000000 0 0",
            f"rsys {sys_edge_fs(20)} 0 20", f"rsys {sys_edge_fs(25) + 700_000} 1 25",
            f"apb {sys_edge_fs(30)} 30 w 5c84 0000005a f 0", f"end {sys_edge_fs(60)} 60"]
    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write("\n".join(stim) + "\n")
        open(os.path.join(directory, "tx.log"), "w").close()
        checker = Checker(directory, "synthetic", "")
        checker.load()
        checker.timeline()
        check_registers(checker)
    assert checker.cover["xch_first_cycle_cfg"] == 1 and checker.cover["xch_first_cycle_table"] == 1
    assert checker.cover["xch_first_cycle_cnt"] == 0, dict(checker.cover)


def test_checker_faults():
    for corrupt, kind in (("late", "xch-port"), ("value", "xch-port"), ("used", "data"), ("count", "xch-reg"),
                          ("sticky", "xch-reg")):
        with tempfile.TemporaryDirectory() as directory:
            exchange_run(directory, corrupt)
            checker, reasons = run_checker(directory)
        assert reasons and checker.error_count.get(kind, 0) > 0, (corrupt, dict(checker.error_count))
    with tempfile.TemporaryDirectory() as directory:
        exchange_run(directory, "parse")
        try:
            run_checker(directory)
            raised = ""
        except ValueError as exc:
            raised = str(exc)
    assert "unparsed line" in raised, "a malformed xtx line is not an error"


def enable_run(directory, done_cycle, used_from):
    """Four crossings with XCH_CFG written to enable both ends, completing in cycle done_cycle of
    crossing 1, and words sent from crossing used_from. Nothing is received."""
    build = SMALL
    rng = random.Random(22)
    first = BCR_EDGE + 1
    done = first + CYC_PER_XING + done_cycle + 1
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16", f"apb {sys_edge_fs(10)} 10 w 0014 00000010 f 0",
            f"bcr {sys_edge_fs(BCR_EDGE)} {BCR_EDGE}", f"chk {sys_edge_fs(first) - 1} 1",
            f"apb {sys_edge_fs(done)} {done} w 006c 00000003 1 0"]
    table = empty_table(build)
    tx = []
    sent = [0, 0]
    for k in range(4):
        strobe = first + CYC_PER_XING * k
        frames = {}
        for link in range(build.nl):
            frames[link] = [rng.choice([0, cand(rng.randrange(1, 16), 3)]) for _ in range(build.cands_of(link))]
            eof = sys_edge_fs(strobe) - 5_000_000
            words = " ".join(f"{w:04x}" for w in frames[link] + [k])
            stim.append(f"frm {eof} {link} {k} {k} {eof - 9_000_000} 1 {words}")
        settings = settings_of(enable=3 if k >= used_from else 0)
        states = [BAD if settings.enabled(end) else DISABLED for end in (LOWER, UPPER)]
        exchange = cross_chip(build, settings, frames, k, states, [0, 0])
        for end in (LOWER, UPPER):
            stim += port_lines("xtx", end, sent[end], exchange.sent[end], strobe + 1)
            sent[end] = exchange.sent[end]
        tx0, tx1 = tx_frames(build, k, list(range(build.nl)), frames, table, None, None, exchange)
        sof = strobe + build.tx_start
        tx.append("tx {} {} {}".format(sys_edge_fs(sof), sof, " ".join(f"{w:016x}" for w in tx0 + tx1)))
    end = first + CYC_PER_XING * 4 - 1
    stim.append(f"end {sys_edge_fs(end)} {end}")
    stim.sort(key=lambda line: int(line.split()[1]))
    with open(os.path.join(directory, "stim.log"), "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(os.path.join(directory, "tx.log"), "w") as f:
        f.write("\n".join(tx) + "\n")
    with open(os.path.join(directory, "sim.log"), "w") as f:
        f.write("SIM-PASS: synthetic\n")


def test_enable_write_timing():
    """An XCH_CFG write is used from the first cycle 0 at or after its completing cycle."""
    for cycle in (0, 1, 10):
        right = 1 if cycle == 0 else 2
        for used_from in (right, right + 1 if cycle == 0 else right - 1):
            with tempfile.TemporaryDirectory() as directory:
                enable_run(directory, cycle, used_from)
                checker, reasons = run_checker(directory)
            if used_from == right:
                assert not reasons, (cycle, reasons)
                assert checker.cover[f"xch_write_used_cycle_{cycle}"] == 1, cycle
                assert checker.cover[f"xch_write_held_cycle_{cycle}"] == 1, cycle
            else:
                assert checker.error_count.get("xch-port", 0) > 0, (cycle, used_from)


def main():
    failures = []
    tests = [(name, test) for name, test in globals().items() if name.startswith("test_") and callable(test)]
    for name, test in tests:
        try:
            test()
        except Exception as exc:  # every failure is reported, not only the first
            failures.append(f"{name}: {type(exc).__name__} {exc}")
    for text in failures:
        print(f"self-test: {text}")
    if failures:
        print(f"FAIL: test-top-xchg-model {len(failures)} of {len(tests)} self-test(s) failed")
        return 1
    print(f"PASS: test-top-xchg-model {len(tests)} self-tests")
    return 0


if __name__ == "__main__":
    sys.exit(main())
