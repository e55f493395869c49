#!/usr/bin/env python3
"""Self-test of the Sailor-MTP reference model and its log checker."""

import os
import random
import sys
import tempfile

import numpy as np

from smp_check import Checker
from smp_model import (Build, CYC_PER_XING, K29_7, PAD_WORD, T_SYS_FS, XING_FS, crc8, crc8_bitwise,
                       isolation_marks, link_frame_words, multiplicities, no_isolation, overlap_veto,
                       select_top, sys_edge_fs, tx_frames, valid_candidates, word_bytes)
from smp_regs import RegModel
from test_smp_l1_model import test_l1_model

failures = []


def expect(cond, text):
    if not cond:
        failures.append(text)


# CRC
def test_crc():
    expect(crc8(b"123456789") == 0xF4, "CRC-8 of '123456789' is not 0xF4")
    rng = random.Random(1)
    for _ in range(200):
        data = [rng.randrange(256) for _ in range(rng.randrange(1, 90))]
        expect(crc8(data) == crc8_bitwise(data), "table CRC differs from bitwise CRC")


# BOUNDARY LIST
def test_boundaries():
    small = Build(8, 16)
    b = small.boundaries
    expect(len(b) == 40, "small build has 40 boundaries")
    expect(b[3] == (3, 0) and b[7] == (7, 4) and b[0] == (0, 1), "barrel ring of the small build")
    expect(b[8 + 7] == (15, 8) and b[8 + 15] == (23, 16), "endcap ring of the small build")
    expect(b[24] == (0, 8) and b[24 + 7] == (3, 15) and b[24 + 8] == (4, 16) and b[24 + 15] == (7, 23),
           "barrel to endcap boundaries of the small build")
    large = Build(32, 72)
    b = large.boundaries
    expect(len(b) == 176, "large build has 176 boundaries")
    expect(b[104 + 35] == (15, 32 + 35) and b[104 + 36] == (16, 32 + 36), "barrel to endcap of the large build")
    expect(b[32 + 71] == (103, 68), "last endcap ring boundary of the large build")
    expect(large.cand_index(31, 1) == 63 and large.cand_index(32, 0) == 64 and large.cand_index(103, 3) == 351,
           "candidate index")
    expect(large.tx_start == 22 and small.tx_start == 18, "TX_START per build")


# SELECTION
def reference_order(pts, index):
    order = sorted(range(len(pts)), key=lambda n: (-int(pts[n]), int(index[n])))
    return order[:16]


def test_select():
    rng = random.Random(2)
    pts = np.array([5, 5, 7, 5], dtype=np.int64)
    index = np.array([9, 3, 40, 1], dtype=np.int64)
    expect(select_top(pts, index) == [2, 3, 1, 0], "tie goes to the lower index")
    expect(select_top(np.array([], dtype=np.int64), np.array([], dtype=np.int64)) == [], "empty selection")
    for trial in range(400):
        n = rng.choice([0, 1, 5, 16, 17, 40, 80, 352])
        index = np.array(rng.sample(range(352), n), dtype=np.int64)
        mode = trial % 4
        if mode == 0:
            pts = np.array([rng.randrange(1, 16) for _ in range(n)], dtype=np.int64)
        elif mode == 1:
            pts = np.full(n, rng.randrange(1, 16), dtype=np.int64)
        elif mode == 2:
            pts = np.array([rng.choice([7, 8]) for _ in range(n)], dtype=np.int64)
        else:
            pts = np.full(n, 15, dtype=np.int64)
        expect(select_top(pts, index) == reference_order(pts, index), f"selection trial {trial}")


# OVERLAP
def test_overlap():
    build = Build(8, 16)
    table = [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]
    table[0][0] = (1, 2, 1)
    table[1][1] = (2, 3, 1)
    pts = np.array([5, 7, 9], dtype=np.int64)
    rois = np.array([1, 2, 3], dtype=np.int64)
    links = np.array([0, 1, 2], dtype=np.int64)
    index = np.array([0, 2, 4], dtype=np.int64)
    veto = overlap_veto(build, table, pts, rois, index, links)
    expect(list(veto) == [True, True, False], "a vetoed candidate still vetoes")
    pts = np.array([6, 6], dtype=np.int64)
    rois = np.array([1, 2], dtype=np.int64)
    veto = overlap_veto(build, table, pts, rois, np.array([0, 2]), np.array([0, 1]))
    expect(list(veto) == [False, True], "equal pT vetoes the higher index")
    table[0][0] = (1, 2, 0)
    veto = overlap_veto(build, table, pts, rois, np.array([0, 2]), np.array([0, 1]))
    expect(list(veto) == [False, False], "disabled entry has no effect")
    table[24][0] = (5, 9, 1)
    pts = np.array([4, 4], dtype=np.int64)
    veto = overlap_veto(build, table, pts, np.array([5, 9]), np.array([0, 16]), np.array([0, 8]))
    expect(list(veto) == [False, True], "equal pT barrel and endcap: the endcap candidate is vetoed")


# ISOLATION
def iso_settings(build, bound=None, same=None, pt_min=0):
    table = [[(0, 0, 0)] * 2 for _ in range(build.nbound)]
    for (b, e), entry in (bound or {}).items():
        table[b][e] = entry
    self_table = [[(0, 0, 0)] * 2 for _ in range(2)]
    for (t, e), entry in (same or {}).items():
        self_table[t][e] = entry
    return table, self_table, pt_min


def marks_of(build, iso, frames):
    pts, rois, _, index, links = valid_candidates(build, frames)
    return {int(i): bool(m) for i, m in zip(index, isolation_marks(build, iso, pts, rois, links))}


def brute_marks(build, iso, frames):
    """Every ordered pair of valid candidates against every enabled entry."""
    bound, same, pt_min = iso
    cands = []
    for link, words in frames.items():
        for slot, word in enumerate(words):
            if (word >> 8) & 0xF:
                cands.append((build.cand_index(link, slot), link, word & 0xFF, (word >> 8) & 0xF))
    marks = {}
    for index, link, roi, _ in cands:
        marks[index] = False
        for other, link_b, roi_b, pt_b in cands:
            if other == index or pt_b < pt_min:
                continue
            paired = False
            for b, (la, lb) in enumerate(build.boundaries):
                for ra, rb, en in bound[b]:
                    if en and ((link, roi, link_b, roi_b) == (la, ra, lb, rb) or
                               (link_b, roi_b, link, roi) == (la, ra, lb, rb)):
                        paired = True
            if link == link_b:
                for r1, r2, en in same[1 if build.is_endcap(link) else 0]:
                    if en and (roi, roi_b) in ((r1, r2), (r2, r1)):
                        paired = True
            marks[index] = marks[index] or paired
    return marks


def cand(pt, roi, flags=0):
    return (flags << 12) | (pt << 8) | roi


def test_isolation():
    build = Build(8, 16)
    frames = {0: [cand(3, 5), 0], 1: [cand(7, 9), 0]}
    iso = iso_settings(build, {(0, 1): (5, 9, 1)})
    expect(marks_of(build, iso, frames) == {0: True, 2: True}, "barrel ring entry marks both candidates")
    iso = iso_settings(build, {(0, 1): (5, 9, 1)}, pt_min=4)
    expect(marks_of(build, iso, frames) == {0: True, 2: False}, "partner below ISO_PT_MIN does not count")
    iso = iso_settings(build, {(0, 0): (9, 5, 1)})
    expect(marks_of(build, iso, frames) == {0: False, 2: False}, "boundary entry is not symmetric in its links")
    iso = iso_settings(build, {(0, 0): (5, 9, 0)})
    expect(not any(marks_of(build, iso, frames).values()), "disabled entry")

    # same-link entries: two different slots, either order, ROI_1 == ROI_2
    frames = {8: [cand(1, 2), cand(4, 2), cand(6, 3), 0], 2: [cand(5, 6), cand(5, 1)]}
    iso = iso_settings(build, same={(1, 1): (2, 2, 1), (0, 0): (1, 6, 1)})
    expect(marks_of(build, iso, frames) == {4: True, 5: True, 16: True, 17: True, 18: False},
           "same-link entries")
    iso = iso_settings(build, same={(1, 1): (2, 2, 1)}, pt_min=2)
    expect(marks_of(build, iso, frames) == {4: False, 5: False, 16: True, 17: False, 18: False},
           "same-link partner below ISO_PT_MIN")
    frames = {8: [cand(4, 2), cand(4, 7), 0, 0]}
    expect(not any(marks_of(build, iso_settings(build, same={(1, 0): (2, 2, 1)}), frames).values()),
           "one candidate does not pair with itself")
    expect(not any(marks_of(build, iso_settings(build, same={(0, 0): (2, 7, 1)}), frames).values()),
           "barrel entry does not act on an endcap link")

    # barrel to endcap and endcap ring boundaries
    frames = {0: [cand(2, 1), 0], 8: [cand(9, 4), 0, 0, 0], 9: [0, cand(1, 8), 0, 0]}
    iso = iso_settings(build, {(24, 0): (1, 4, 1), (8, 1): (4, 8, 1)}, pt_min=2)
    expect(marks_of(build, iso, frames) == {0: True, 16: True, 21: True}, "barrel-endcap and endcap ring entries")

    # a vetoed partner still marks, a marked candidate can be vetoed, NOT_ISO in bit 25 of TX0
    table = [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]
    table[0][0] = (4, 9, 1)
    frames = {0: [cand(3, 5), cand(10, 4)], 1: [cand(7, 9), cand(0, 9)]}
    iso = iso_settings(build, {(0, 1): (5, 9, 1)})
    tx0, _ = tx_frames(build, 0x10, [0, 1], frames, table, None, iso)
    top = 4 | (10 << 8) | (1 << 16)
    second = 5 | (3 << 8) | (0 << 16) | (1 << 25)
    expect(tx0[0] == top | (second << 32) and tx0[1] == 0, "vetoed partner marks, vetoed candidate not sent")
    tx0_plain, _ = tx_frames(build, 0x10, [0, 1], frames, table)
    expect(tx0_plain[0] == top | ((second & ~(1 << 25)) << 32), "no isolation without tables")
    tx0, _ = tx_frames(build, 0x10, [0], frames, table, None, iso)
    expect(tx0[0] == top | ((second & ~(1 << 25)) << 32), "a partner on a link that is not used does not count")

    # ISO_PT_MIN 0 is the same as 1, and the rule against every pair of candidates
    rng = random.Random(9)
    for trial in range(60):
        frames = {}
        for link in range(build.nl):
            frames[link] = [rng.choice([0, cand(rng.randrange(1, 16), rng.randrange(4))])
                            for _ in range(build.cands_of(link))]
        bound = {(rng.randrange(build.nbound), rng.randrange(2)): (rng.randrange(4), rng.randrange(4), 1)
                 for _ in range(12)}
        same = {(t, e): (rng.randrange(4), rng.randrange(4), rng.randrange(2)) for t in range(2) for e in range(2)}
        pt_min = rng.randrange(16)
        iso = iso_settings(build, bound, same, pt_min)
        expect(marks_of(build, iso, frames) == brute_marks(build, iso, frames), f"isolation trial {trial}")
        if pt_min <= 1:
            other = iso_settings(build, bound, same, 1 - pt_min)
            expect(marks_of(build, iso, frames) == marks_of(build, other, frames), "ISO_PT_MIN 0 and 1 differ")
    expect(no_isolation(build)[2] == 0 and len(no_isolation(build)[0]) == 40, "isolation reset values")


# MULTIPLICITY AND TX FRAMES
def test_tx_frames():
    pts = np.array([1, 15, 15] + [3] * 9, dtype=np.int64)
    mult = multiplicities(pts)
    expect(mult[0] == 7 and mult[2] == 7 and mult[3] == 2 and mult[14] == 2, "multiplicity saturation")
    build = Build(8, 16)
    table = [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]
    frames = {0: [0x5A12, 0x0000], 9: [0x0000, 0x3C34, 0x0000, 0x0000]}
    tx0, tx1 = tx_frames(build, 0x123, [0, 9], frames, table)
    cand_a = 0x12 | (0xA << 8) | (0x5 << 12) | (0 << 16)
    cand_b = 0x34 | (0xC << 8) | (0x3 << 12) | (build.cand_index(9, 1) << 16)
    expect(tx0[0] == cand_b | (cand_a << 32), "TX0 word 0 holds the two highest candidates")
    expect(tx0[1:8] == [0] * 7 and tx0[8] == 0x123 | (2 << 12) and tx0[9] == 0, "TX0 words 1 to 9")
    expect(tx0[10] == crc8(word_bytes(tx0[:10], 8)), "TX0 CRC")
    mult_word = sum((2 if k <= 10 else 1 if k <= 12 else 0) << (3 * k - 3) for k in range(1, 16))
    expect(tx1[0] == (0x123 << 52) | mult_word, "TX1 word 0")
    expect(tx1[1] == (1 << 0) | (1 << 9) and tx1[2] == 0 and tx1[3:10] == [0] * 7, "TX1 used-link map")


def test_link_frame():
    build = Build(8, 16)
    words = link_frame_words(build, 2, [(3, 0x11, 1), (0, 0, 0)], 0x5, 0xABC)
    expect(words[2] == (0x5ABC, 0) and words[3][0] & 0xFF == K29_7 and words[3][1] == 1, "barrel frame layout")
    expect(words[3][0] >> 8 == crc8([0x11, 0x13, 0x00, 0x00, 0xBC, 0x5A]), "barrel frame CRC")
    expect(all(w == (PAD_WORD, 1) for w in words[4:]), "barrel padding")
    words = link_frame_words(build, 8, [(1, 1, 1)] * 4, 0, 7)
    expect(words[5][0] & 0xFF == K29_7 and words[6] == (PAD_WORD, 1), "endcap frame layout")


# REGISTERS
def test_regs():
    regs = RegModel(Build(8, 16))
    expect(regs.write(0x0014, 15, 0xF) == 1 and regs.orbit == 3564, "ORBIT_LEN below 16 refused")
    expect(regs.write(0x001C, 40, 0xF) == 0 and regs.write(0x0014, 40, 0xF) == 1, "ORBIT_LEN not above TRIG_AGE")
    expect(regs.write(0x0014, 41, 0xF) == 0 and regs.write(0x0018, 41, 0xF) == 1, "BC_LOAD not below ORBIT_LEN")
    expect(regs.write(0x0010, 11, 0x1) == 1 and regs.write(0x0010, 0x0B00, 0x2) == 0, "PHASE_ADJ and PSTRB")
    expect(regs.write(0x0020, 0, 0xF) == 1 and regs.read(0x0020) == 4, "LOCK_LOSS zero refused")
    expect(regs.write(0x1000, 0x00290542, 0xF) == 1, "BCID_OFS not below ORBIT_LEN refused")
    expect(regs.write(0x1000, 0x00050543, 0xC) == 0 and regs.read(0x1000) == 0x00050542, "LNK_CFG byte strobes")
    expect(regs.write(0x1000 + 0x20 * 24, 0xFF, 0xF) == 0 and regs.read(0x1000 + 0x20 * 24) == 0,
           "link beyond the build reads zero")
    expect(regs.write(0x4000 + 4 * 79, 0x1FFFF, 0xF) == 0 and regs.read(0x4000 + 4 * 79) == 0x1FFFF,
           "last overlap entry of the small build")
    expect(regs.read(0x4000 + 4 * 80) == 0 and regs.read(0x002C) == 0, "unlisted addresses read zero")
    expect(regs.read(0x0008) == 40 | (18 << 16), "BUILD2 of the small build")
    expect(regs.read(0x0004) == 8 | (16 << 8) | (2 << 16) | (2 << 24) | (2 << 28), "BUILD of the small build")
    expect(regs.write(0x5000 + 4 * 79, 0xFFFFFFFF, 0xF) == 0 and regs.read(0x5000 + 4 * 79) == 0x1FFFF,
           "last isolation entry of the small build")
    expect(regs.write(0x5000 + 4 * 80, 0x1FFFF, 0xF) == 0 and regs.read(0x5000 + 4 * 80) == 0,
           "isolation entry beyond the build reads zero")
    expect(regs.write(0x5800 + 4 * 3, 0x10302, 0x5) == 0 and regs.read(0x580C) == 0x10002, "same-link entry strobes")
    expect(regs.read(0x5810) == 0 and regs.write(0x5810, 1, 0xF) == 0, "same-link table has two link types")
    expect(regs.isolation()[1][1][1] == (2, 0, 1) and regs.isolation()[0][79 // 2][1] == (0xFF, 0xFF, 1),
           "isolation settings from the tables")
    expect(regs.write(0x0068, 0x1F, 0xF) == 0 and regs.read(0x0068) == 0xF, "ISO_PT_MIN is four bits")
    expect(regs.write(0x0034, 0xFFFFFFFF, 0xF) == 0 and regs.read(0x0034) == 0xFFFF, "IRQ_MASK is 16 bits")
    expect(regs.write(0x006C, 0xFFFFFFFF, 0xF) == 0 and regs.read(0x006C) == 3, "XCH_CFG is two bits")
    expect(regs.write(0x0070, 0xFFFFFFFF, 0xF) == 0 and regs.read(0x0070) is None, "XCH_CNT is status")
    expect(regs.write(0x5C00 + 4 * 15, 0xFFFFFFFF, 0xF) == 0 and regs.read(0x5C3C) == 0x100FF,
           "last cross-chip overlap entry")
    expect(regs.write(0x5C80 + 4 * 5, 0x00010203, 0x5) == 0 and regs.read(0x5C94) == 0x10003,
           "cross-chip isolation entry strobes")
    for hole in (0x5C40, 0x5C7C, 0x5CC0, 0x5CFC, 0x5D00, 0x5BFC):
        expect(regs.write(hole, 0x1FFFF, 0xF) == 0 and regs.read(hole) == 0, f"{hole:#06x} reads zero")
    settings = regs.exchange()
    expect(settings.enable == 3 and settings.ovl_entry(1, 3, 1) == (0xFF, 1) and settings.iso_entry(0, 2, 1) == (3, 1)
           and settings.pt_min == 0xF, "exchange settings from the registers")
    expect(regs.read(0x5800 + 4 * 3) == 0x10002 and regs.read(0x5000 + 4 * 79) == 0x1FFFF,
           "cross-chip writes leave the isolation tables")
    regs.reset()
    expect(regs.read(0x0068) == 0 and regs.read(0x5000 + 4 * 79) == 0, "isolation reset values")
    expect(regs.read(0x006C) == 0 and regs.read(0x5C3C) == 0 and regs.read(0x5C94) == 0, "exchange reset values")


# CHECKER ON SYNTHETIC LOGS
def write_logs(directory, stim, tx):
    with open(os.path.join(directory, "stim.log"), "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(os.path.join(directory, "tx.log"), "w") as f:
        f.write("\n".join(tx) + "\n")
    with open(os.path.join(directory, "sim.log"), "w") as f:
        f.write("SIM-PASS: synthetic\n")


def synthetic_run(directory, corrupt):
    """Logs of a clean run of three crossings, written from the model itself."""
    build = Build(8, 16)
    rng = random.Random(5)
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16",
            f"apb {sys_edge_fs(10)} 10 w 0014 00000010 f 0"]
    bcr_edge = 100
    stim.append(f"bcr {sys_edge_fs(bcr_edge)} {bcr_edge}")
    first = bcr_edge + 1
    stim.append(f"chk {sys_edge_fs(first) - 1} 1")
    tx = []
    table = [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]
    for k in range(3):
        strobe = first + CYC_PER_XING * k
        bc = k
        frames = {}
        for link in range(build.nl):
            cands = [rng.choice([0, rng.randrange(0x100, 0x10000)]) for _ in range(build.cands_of(link))]
            eof = sys_edge_fs(strobe) - 5_000_000
            words = " ".join(f"{w:04x}" for w in cands + [bc])
            stim.append(f"frm {eof} {link} {k} {bc} {eof - 9_000_000} 1 {words}")
            frames[link] = cands
        used = list(range(build.nl))
        if corrupt == "drop":
            used.remove(5)
        tx0, tx1 = tx_frames(build, bc, used, frames, table)
        if corrupt == "word" and k == 1:
            tx0[3] ^= 1 << 40
        sof = strobe + build.tx_start
        tx.append("tx {} {} {}".format(sys_edge_fs(sof), sof, " ".join(f"{w:016x}" for w in tx0 + tx1)))
    end = first + CYC_PER_XING * 3 + build.tx_start
    stim.append(f"end {sys_edge_fs(end)} {end}")
    write_logs(directory, stim, tx)


def test_bcr_timeline():
    """A later BCR loads BC_LOAD at the first strobe edge after it is sampled, also in cycle 0."""
    for phase_adj in (0, 3, 10):
        with tempfile.TemporaryDirectory() as directory:
            orbit = 16
            first_bcr = CYC_PER_XING * 10 + 10 - phase_adj
            later_bcr = first_bcr + CYC_PER_XING * orbit
            end = later_bcr + CYC_PER_XING * 3
            stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16",
                    f"apb {sys_edge_fs(2)} 2 w 0014 {orbit:08x} f 0",
                    f"apb {sys_edge_fs(4)} 4 w 0010 {phase_adj:08x} f 0"]
            for edge in (first_bcr, later_bcr):
                stim.append(f"bcr {sys_edge_fs(edge)} {edge}")
            stim.append(f"end {sys_edge_fs(end)} {end}")
            with open(os.path.join(directory, "stim.log"), "w") as f:
                f.write("\n".join(stim) + "\n")
            open(os.path.join(directory, "tx.log"), "w").close()
            checker = Checker(directory, "synthetic", "")
            checker.load()
            checker.timeline()
            first = first_bcr + 1 + phase_adj
            counts = [checker.strobes[edge].bc for edge in sorted(checker.strobes)]
            expect(min(checker.strobes) == first, f"PHASE_ADJ {phase_adj}: first strobe")
            expect(counts == [k % orbit for k in range(len(counts))],
                   f"PHASE_ADJ {phase_adj}: bunch counts {counts}")


def test_bcr_consecutive():
    """With PHASE_ADJ 10 a BCR one crossing after another is logged at the strobe edge that takes the
    load of the first. It loads again at the next strobe, so the bunch counter shows BC_LOAD in two
    crossings in a row."""
    orbit = 16
    first_bcr = CYC_PER_XING * 10
    regular = first_bcr + CYC_PER_XING * orbit
    extra = regular + CYC_PER_XING
    end = extra + CYC_PER_XING * 3
    stim = [f"apb {sys_edge_fs(2)} 2 w 0014 {orbit:08x} f 0", f"apb {sys_edge_fs(4)} 4 w 0018 00000005 f 0",
            f"apb {sys_edge_fs(6)} 6 w 0010 0000000a f 0"]
    stim += [f"bcr {sys_edge_fs(edge)} {edge}" for edge in (first_bcr, regular, extra)]
    stim.append(f"end {sys_edge_fs(end)} {end}")
    checker = timeline_of(stim)
    counts = [checker.strobes[edge].bc for edge in sorted(checker.strobes)]
    want = [(5 + k) % orbit for k in range(orbit)] + [5, 5, 6, 7]
    expect(counts == want[:len(counts)] and len(counts) == len(want), f"bunch counts {counts}, expected {want}")


def timeline_of(stim):
    with tempfile.TemporaryDirectory() as directory:
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write("\n".join(["cfg 0 num_barrel 8", "cfg 0 num_endcap 16"] + stim) + "\n")
        open(os.path.join(directory, "tx.log"), "w").close()
        checker = Checker(directory, "synthetic", "")
        checker.load()
        checker.timeline()
    return checker


def test_bcr_after_release():
    """A BCR is sampled from the cycle that the second edge sampling rst_sys_n high starts."""
    release = 50
    for offset, first in ((1, None), (2, release + 3), (3, release + 4)):
        edge = release + offset
        stim = ["rsys 100 0 0", f"rsys {sys_edge_fs(release) + 700_000} 1 {release}",
                f"bcr {sys_edge_fs(edge)} {edge}", f"end {sys_edge_fs(edge + 40)} {edge + 40}"]
        checker = timeline_of(stim)
        got = min(checker.strobes) if checker.strobes else None
        expect(got == first and not checker.error_count,
               f"BCR {offset} edges after the release: first strobe {got}, expected {first}")


def test_first_access():
    """A transfer counts for its region and direction only with its setup phase at the second edge
    after the release edge, and must then take one wait state, or two for a read of the rate
    counters or the spy window."""
    release = 50
    first = release + 2
    cases = [("w 5c1c 00010033 f 0", "cross_chip", setup, waits, counted, error)
             for setup, waits, counted, error in ((first, 1, 1, False), (first, 2, 0, True), (first - 1, 2, 0, False),
                                                  (first + 1, 1, 0, False))]
    cases += [("r 6400 00000000 0 0", "rate", first, 2, 1, False), ("r 6400 00000000 0 0", "rate", first, 1, 0, True)]
    cases += [("w 7000 00012102 f 0", "spy", first, 1, 1, False), ("r 7000 00000000 0 0", "spy", first, 2, 0, True),
              ("r 88c0 00000000 0 0", "spy_window", first, 2, 1, False),
              ("r 88c0 00000000 0 0", "spy_window", first, 1, 0, True),
              ("w 88c0 a5c396e1 f 0", "spy_window", first, 1, 1, False),
              ("w 88c4 00000000 f 0", "spy_window", first, 2, 0, True)]
    for transfer, region, setup, waits, counted, error in cases:
        done = setup + 2 + waits
        stim = ["rsys 100 0 0", f"rsys {sys_edge_fs(release) + 700_000} 1 {release}",
                f"apb {sys_edge_fs(done)} {done} {transfer} {setup}", f"end {sys_edge_fs(done + 40)} {done + 40}"]
        checker = timeline_of(stim)
        checker.first_access_cover()
        got = checker.cover[f"first_access_after_reset_{region}"]
        direction = checker.cover[f"first_access_after_reset_{region}_{'read' if transfer[0] == 'r' else 'write'}"]
        expect(got == counted and direction == counted and bool(checker.error_count.get("first_access")) == error,
               f"{transfer} set up at edge {setup} with {waits} wait states: counted {got}, "
               f"errors {dict(checker.error_count)}")


def test_count_hold():
    """LNK_COUNT reads the hold register, which a snapshot fills and rst_sys_n clears. A link reset
    leaves it, and a read while a snapshot may still be pending is not checked."""
    count = 0x1000 + 0x20 * 3 + 0x10

    def read(edge, addr, data):
        return f"apb {sys_edge_fs(edge)} {edge} r {addr:04x} {data:08x} 0 0 {edge - 3}"

    for after_reset, bad in ((0x0502, False), (0x0000, True), (0x0503, True)):
        stim = ["rsys 100 0 0", f"rsys {sys_edge_fs(50) + 700_000} 1 50", read(60, count, 0),
                f"apb {sys_edge_fs(70)} 70 w {count - 0xC:04x} 00000002 f 0 67", read(73, count, 0x1234),
                read(80, count - 0x8, 0x80), read(85, count, 0x0502), f"lrst {sys_edge_fs(88)} 3 0",
                read(95, count, after_reset), f"end {sys_edge_fs(200)} 200"]
        checker = timeline_of(stim)
        cover = checker.cover
        expect(cover["count_read_zero_after_system_reset"] == 1 and cover["count_read_held"] == 2
               and cover["count_read_held_across_link_reset"] == 1
               and bool(checker.error_count.get("count")) == bad,
               f"LNK_COUNT {after_reset:#06x} after a link reset: cover {dict(cover)}, errors {dict(checker.error_count)}")
    stim = ["rsys 100 0 0", f"rsys {sys_edge_fs(50) + 700_000} 1 50",
            f"apb {sys_edge_fs(70)} 70 w 0028 00000002 1 0 67", read(80, count - 0x8, 0x100), read(85, count, 0x0502),
            f"rsys {sys_edge_fs(90)} 0 90", f"rsys {sys_edge_fs(100) + 700_000} 1 100", read(110, count, 0x0502),
            f"end {sys_edge_fs(200)} 200"]
    checker = timeline_of(stim)
    expect(checker.error_count.get("count") == 1 and checker.cover["count_read_held"] == 1,
           f"LNK_COUNT not 0 after rst_sys_n: errors {dict(checker.error_count)}")


def test_bc_load_write():
    """A BC_LOAD write applied after a later BCR's cycle and before the loading edge is loaded."""
    orbit = 16
    first_bcr = CYC_PER_XING * 10
    later_bcr = first_bcr + CYC_PER_XING * orbit
    load_edge = later_bcr + CYC_PER_XING
    for cycle in range(12):
        # The log records a write at the edge that ends its completing cycle.
        done = later_bcr + cycle + 1
        stim = [f"apb {sys_edge_fs(2)} 2 w 0014 {orbit:08x} f 0",
                f"apb {sys_edge_fs(4)} 4 w 0010 0000000a f 0",
                f"bcr {sys_edge_fs(first_bcr)} {first_bcr}", f"bcr {sys_edge_fs(later_bcr)} {later_bcr}",
                f"apb {sys_edge_fs(done)} {done} w 0018 00000005 f 0",
                f"end {sys_edge_fs(load_edge + 33)} {load_edge + 33}"]
        checker = timeline_of(stim)
        want = 5 if cycle < 11 else 0
        got = checker.strobes[load_edge].bc
        expect(got == want and checker.strobes[load_edge + CYC_PER_XING].bc == (want + 1) % orbit,
               f"BC_LOAD completing in cycle {cycle % 11}: bunch counter {got} at the loading edge, expected {want}")


def iso_write_run(directory, done_cycle, used_from):
    """Four crossings with an endcap same-link entry written to complete in cycle done_cycle of
    crossing 1, and TX frames that use it from crossing used_from."""
    build = Build(8, 16)
    rng = random.Random(6)
    bcr_edge = 98
    first = bcr_edge + 2
    done = first + CYC_PER_XING + done_cycle + 1
    entry = (1 << 16) | (3 << 8) | 3
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16", f"apb {sys_edge_fs(10)} 10 w 0014 00000010 f 0",
            f"apb {sys_edge_fs(12)} 12 w 0010 00000001 f 0", f"bcr {sys_edge_fs(bcr_edge)} {bcr_edge}",
            f"chk {sys_edge_fs(first) - 1} 1", f"apb {sys_edge_fs(done)} {done} w 5808 {entry:08x} f 0"]
    off = iso_settings(build)
    on = iso_settings(build, same={(1, 0): (3, 3, 1)})
    table = [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]
    tx = []
    for k in range(4):
        strobe = first + CYC_PER_XING * k
        frames = {}
        for link in range(build.nl):
            frames[link] = [rng.choice([0, cand(rng.randrange(1, 16), 3)]) for _ in range(build.cands_of(link))]
            eof = sys_edge_fs(strobe) - 5_000_000
            words = " ".join(f"{w:04x}" for w in frames[link] + [k])
            stim.append(f"frm {eof} {link} {k} {k} {eof - 9_000_000} 1 {words}")
        tx0, tx1 = tx_frames(build, k, list(range(build.nl)), frames, table, None, on if k >= used_from else off)
        sof = strobe + build.tx_start
        tx.append("tx {} {} {}".format(sys_edge_fs(sof), sof, " ".join(f"{w:016x}" for w in tx0 + tx1)))
    end = first + CYC_PER_XING * 4 + build.tx_start
    stim.append(f"end {sys_edge_fs(end)} {end}")
    write_logs(directory, stim, tx)


def quiet_run(checker):
    stdout = sys.stdout
    sys.stdout = open(os.devnull, "w")
    try:
        return checker.run(None)
    finally:
        sys.stdout.close()
        sys.stdout = stdout


def test_iso_write_timing():
    """An isolation write is used from the first cycle 0 at or after its completing cycle."""
    for cycle in (0, 1, 10):
        right = 1 if cycle == 0 else 2
        for used_from in (right, right + 1 if cycle == 0 else right - 1):
            with tempfile.TemporaryDirectory() as directory:
                iso_write_run(directory, cycle, used_from)
                checker = Checker(directory, "synthetic", "")
                reasons = quiet_run(checker)
                if used_from == right:
                    expect(not reasons and checker.cover[f"iso_write_used_cycle_{cycle}"] == 1
                           and checker.cover[f"iso_write_held_cycle_{cycle}"] == 1,
                           f"write completing in cycle {cycle}: {reasons} {dict(checker.cover)}")
                else:
                    expect(checker.error_count.get("data", 0) > 0,
                           f"write completing in cycle {cycle} used from crossing {used_from} not caught")


def test_checker():
    for corrupt, want in ((None, None), ("word", "data"), ("drop", "used-map")):
        with tempfile.TemporaryDirectory() as directory:
            synthetic_run(directory, corrupt)
            checker = Checker(directory, "synthetic", "")
            stdout = sys.stdout
            sys.stdout = open(os.devnull, "w")
            try:
                reasons = checker.run(35.0)
            finally:
                sys.stdout.close()
                sys.stdout = stdout
            if want is None:
                expect(not reasons and checker.checked == 3, f"clean synthetic run: {reasons}")
            else:
                expect(checker.error_count.get(want, 0) > 0, f"synthetic run with {corrupt} not caught")
    expect(abs(T_SYS_FS - 2_272_727) <= 1 and sys_edge_fs(11) == XING_FS, "clk_sys edge times")


# CALIBRATION RUN
# Links 2 and 5 are selected. The engine takes link 2 up in crossing 7 and leaves it in crossing
# 16, then takes link 5 up and leaves it in crossing 26. CAL_STATUS is read in the crossings of
# STATUS_READS and LNK_STATUS of link 2 in those of ADMITTED_READS, two cycles after the strobe
# edge. Link 2 is seen under calibration through ADMITTED and link 5 through STEP only.
RUN_XINGS = 40
RUN_START = 5
STATUS_READS = {6: 0x001, 8: 0x00201, 11: 0x10201, 13: 0x20201, 14: 0x30201, 18: 0x00501, 21: 0x80501,
                24: 0x90501, 28: 0x00500}
ADMITTED_READS = {12: 0x80, 15: 0x80, 17: 0xC0}
ENGINE_TRUTH = {2: (7, 16), 5: (16, 26)}
RUN_BCR_EDGE = 100


def run_strobe(k):
    return RUN_BCR_EDGE + 1 + CYC_PER_XING * k


def engine_run_logs(directory, used_at, stale_selected=False):
    """Logs of a calibration run over links 2 and 5 with traffic on every link. used_at(link, k)
    gives whether the TX frame of crossing k uses the link."""
    build = Build(8, 16)
    rng = random.Random(7)
    orbit = 16
    first = run_strobe(0)
    strobe = [run_strobe(k) for k in range(RUN_XINGS)]
    stim = ["cfg 0 num_barrel 8", "cfg 0 num_endcap 16",
            f"apb {sys_edge_fs(10)} 10 w 0014 {orbit:08x} f 0",
            f"bcr {sys_edge_fs(RUN_BCR_EDGE)} {RUN_BCR_EDGE}",
            f"chk {sys_edge_fs(first) - 1} 1"]
    reads = dict(STATUS_READS)
    if stale_selected:
        # the run before ended on link 5, so the first read may name it before link 2 is taken up
        stim.append(f"apb {sys_edge_fs(first + 3)} {first + 3} r 2008 00000500 0 0")
        reads[6] = 0x00501
    edge = strobe[RUN_START] + 1
    stim.append(f"apb {sys_edge_fs(edge)} {edge} w 2010 00000024 f 0")
    edge += 3
    stim += [f"calrun {sys_edge_fs(edge) - 1} 2", f"calrun {sys_edge_fs(edge) - 1} 5",
             f"apb {sys_edge_fs(edge)} {edge} w 2004 00000001 f 0"]
    for k, data in reads.items():
        edge = strobe[k] + 3
        stim.append(f"apb {sys_edge_fs(edge)} {edge} r 2008 {data:08x} 0 0")
    for k, data in ADMITTED_READS.items():
        edge = strobe[k] + 3
        stim.append(f"apb {sys_edge_fs(edge)} {edge} r 1048 {data:08x} 0 0")
    for link in (2, 5):
        stim.append(f"calcfg {sys_edge_fs(strobe[30] + 4 + link)} {link} 00000542 0fff0773")
    tx = []
    table = [[(0, 0, 0), (0, 0, 0)] for _ in range(build.nbound)]
    for k in range(RUN_XINGS):
        bc = k % orbit
        frames = {}
        for link in range(build.nl):
            cands = [rng.choice([0, rng.randrange(0x100, 0x10000)]) for _ in range(build.cands_of(link))]
            eof = sys_edge_fs(strobe[k]) - 5_000_000
            words = " ".join(f"{w:04x}" for w in cands + [bc])
            stim.append(f"frm {eof} {link} {k} {bc} {eof - 9_000_000} 1 {words}")
            frames[link] = cands
        used = [link for link in range(build.nl) if used_at(link, k)]
        tx0, tx1 = tx_frames(build, bc, used, frames, table)
        sof = strobe[k] + build.tx_start
        tx.append("tx {} {} {}".format(sys_edge_fs(sof), sof, " ".join(f"{w:016x}" for w in tx0 + tx1)))
    end = strobe[-1] + build.tx_start + 12
    stim.append(f"end {sys_edge_fs(end)} {end}")
    stim.sort(key=lambda line: int(line.split()[1]))
    write_logs(directory, stim, tx)


def engine_truth(link, k):
    taken, left = ENGINE_TRUTH.get(link, (RUN_XINGS, RUN_XINGS))
    return k < taken or k >= left


def run_checker(directory, require=""):
    checker = Checker(directory, "synthetic", require)
    stdout = sys.stdout
    sys.stdout = open(os.devnull, "w")
    try:
        reasons = checker.run(None)
    finally:
        sys.stdout.close()
        sys.stdout = stdout
    return checker, reasons


def test_engine_run():
    require = "waiting_link_used,calibrating_link_left_out,calibrated_link_used"
    cases = [
        ("clean", engine_truth, None),
        # crossings between two reads that bound a change may go either way
        ("open crossings", lambda link, k: engine_truth(link, k) != ((link, k) in {(2, 7), (2, 16), (5, 25)}),
         None),
        ("waiting link left out", lambda link, k: engine_truth(link, k) and (link, k) != (5, 11), "used-map"),
        ("link used under calibration", lambda link, k: engine_truth(link, k) or (link, k) == (2, 12), "used-map"),
        ("link used in a scan step", lambda link, k: engine_truth(link, k) or (link, k) == (5, 20), "used-map"),
        ("link left out after the run", lambda link, k: engine_truth(link, k) and (link, k) != (2, 22), "used-map"),
        ("link left out after the run end", lambda link, k: engine_truth(link, k) and (link, k) != (5, 30),
         "used-map"),
        ("link left out after its calcfg record", lambda link, k: engine_truth(link, k) and (link, k) != (5, 33),
         "used-map"),
    ]
    for name, used_at, want in cases:
        with tempfile.TemporaryDirectory() as directory:
            engine_run_logs(directory, used_at)
            checker, reasons = run_checker(directory, require)
            if want is None:
                expect(not reasons, f"engine run, {name}: {reasons}")
            else:
                expect(checker.error_count.get(want, 0) > 0, f"engine run, {name}: not caught")

    # the take-up of link 2 is bounded only by the first read that names link 2 when the
    # link named before the first take-up is selected too
    with tempfile.TemporaryDirectory() as directory:
        engine_run_logs(directory, lambda link, k: engine_truth(link, k) and (link, k) != (2, 6), True)
        checker, reasons = run_checker(directory)
        expect(not reasons, f"engine run after a run that ended on link 5: {reasons}")
        run = checker.runs[-1]
        bounds = run.bounds(run.classify([]), CYC_PER_XING, [])
        expect(bounds[2] == (run_strobe(RUN_START) + 3, run_strobe(8) + 2, run_strobe(15) + 2, run_strobe(17) + 2),
               f"bounds of link 2 after a run that ended on link 5: {bounds[2]}")
        expect(checker.engine_state(2, run_strobe(RUN_START) - CYC_PER_XING) is None, "link 2 before START")
        state = checker.engine_state(2, run_strobe(10))
        expect(state is not None and not state.may_wait and not state.may_back, "link 2 under calibration")
        state = checker.engine_state(2, run_strobe(6))
        expect(state is not None and state.may_wait and not state.certain_wait, "take-up of link 2 open")

    # a CAL_STATUS read that names a lower link than the one before is an engine error
    with tempfile.TemporaryDirectory() as directory:
        engine_run_logs(directory, engine_truth)
        with open(os.path.join(directory, "stim.log")) as f:
            text = f.read().replace("r 2008 00090501", "r 2008 00090201")
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write(text)
        checker, reasons = run_checker(directory)
        expect(checker.error_count.get("engine", 0) > 0, "CAL_STATUS going back to an earlier link not caught")

    # ADMITTED read 1 before the STEP of the same link rises again is an engine error
    with tempfile.TemporaryDirectory() as directory:
        engine_run_logs(directory, engine_truth)
        with open(os.path.join(directory, "stim.log")) as f:
            text = f.read().replace("r 1048 00000080", "r 1048 000000c0", 1)
        with open(os.path.join(directory, "stim.log"), "w") as f:
            f.write(text)
        checker, reasons = run_checker(directory)
        expect(checker.error_count.get("engine", 0) > 0, "ADMITTED under calibration not caught")


def main():
    for test in (test_crc, test_boundaries, test_select, test_overlap, test_isolation, test_tx_frames,
                 test_link_frame,
                 test_regs, test_iso_write_timing, test_bcr_timeline, test_bcr_consecutive, test_bcr_after_release, test_first_access, test_bc_load_write,
                 test_count_hold,
                 test_checker,
                 test_engine_run):
        test()
    test_l1_model(expect)
    for text in failures:
        print(f"self-test: {text}")
    if failures:
        print(f"FAIL: test-top-model {len(failures)} self-test failure(s)")
        return 1
    print("PASS: test-top-model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
