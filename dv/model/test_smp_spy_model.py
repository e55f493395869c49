#!/usr/bin/env python3
"""Self-tests of the snapshot and playback model, each against a case worked by hand from the
specification."""

import sys

from smp_model import TX1_PLAYBACK, Build, tx_frames
from smp_spy_check import PLAY_END_EDGES, RECORD_END_EDGES, SpyRun
from smp_spy_model import (DEPTH, IDLE, PLAYING, RECORDING, SRC_BCID, SRC_CMD, SRC_ERR, WAITING, SpyUnit,
                           pattern_cands, record_word)
from smp_xchg_model import (GOOD, LOWER, UPPER, XCH_A_MASK, XCH_PLAYED, XchSettings, cross_chip, send_word,
                            word_faults)

FAILURES = []
SMALL = Build(8, 16)
LARGE = Build(32, 72)


def expect(cond, text):
    if not cond:
        FAILURES.append(text)
        print(f"self-test: {text}")


def nothing(link):
    return (None, None, None) if link != "error" else False


def run(unit, bcs, bc_load=0, sample=nothing):
    out = []
    for bc in bcs:
        out.append(unit.crossing(bc, bc_load, sample))
    return out


# WINDOW AND STAGING
def test_window():
    unit = SpyUnit(SMALL)
    expect(unit.read(0x8000)[1] == 0, "memory undefined after power-up")
    expect(unit.write(0x8000 + 128 * 5 + 8 * 3, 0x11223344, 0xF) == 0, "cand-low write")
    expect(unit.mem[5][3].care == 0, "cand-low write leaves the memory alone")
    unit.write(0x8004 + 128 * 5 + 8 * 3, 0xAABBCCDD, 0x5)
    expect(unit.mem[5][3].value == 0x00BB00DD_11223344, "cand-high commits staging with PSTRB")
    unit.write(0x8004 + 128 * 6 + 8 * 0, 0x01020304, 0xF)
    expect(unit.mem[6][0].value == 0x01020304_11223344, "staging low kept after a commit")
    unit.write(0x8040 + 128 * 7, 0xFFFFFFFF, 0x3)
    expect(unit.flags[7].value == 0x0122FFFF and unit.flags[7].care == 0x0FFFFFFF,
           "flags commit staging 27:0 with PSTRB")
    expect(unit.read(0x8044 + 128 * 7)[:2] == (0, 0xFFFFFFFF), "addresses past the flags read zero")
    expect(unit.write(0x8044, 0x5, 0xF) == 0 and unit.staging & 0xFFFFFFFF == 0x1122FFFF,
           "writes past the flags are ignored")
    unit.reset()
    expect(unit.staging == 0 and unit.mem[5][3].value == 0x00BB00DD_11223344,
           "system reset clears staging, not the memory")
    unit.write(0x8004, 0xCAFE0000, 0xF)
    expect(unit.mem[0][0].value == 0xCAFE0000_00000000, "commit after reset takes a zero low half")


# REGISTERS
def test_registers():
    unit = SpyUnit(SMALL)
    expect(unit.read(0x7008)[0] == 0x20, "SPY_LEN reset value")
    expect(unit.write(0x7000, 3, 0xF) == 1 and unit.cfg == 0, "GROUP beyond the small build refused")
    expect(SpyUnit(LARGE).write(0x7000, 12, 0xF) == 0, "GROUP 12 in the large build")
    expect(unit.write(0x7008, 0, 0xF) == 1 and unit.write(0x7008, 33, 0xF) == 1, "LEN out of 1..32 refused")
    expect(unit.write(0x7008, 32, 0xF) == 0 and unit.length == 32, "LEN 32")
    expect(unit.write(0x700C, 5, 0xF) == 1 and unit.state == IDLE, "ARM and PLAY together refused")
    expect(unit.write(0x700C, 2, 0xF) == 0 and unit.write(0x700C, 8, 0xF) == 0, "TRIG and STOP in idle ignored")
    expect(unit.write(0x700C, 1, 0xF) == 0 and unit.state == RECORDING, "ARM")
    expect(unit.write(0x700C, 1, 0xF) == 1 and unit.write(0x700C, 4, 0xF) == 1, "ARM or PLAY while running")
    expect(unit.write(0x7000, 0, 0xF) == 1 and unit.write(0x7004, 1, 0xF) == 1, "CFG and BCID while running")
    expect(unit.read(0x8000) == (0, 0, 1) or unit.read(0x8000)[2] == 1, "window read refused while running")
    expect(unit.write(0x8004, 1, 0xF) == 1, "window write refused while running")
    expect(unit.read(0x700C)[0] == 0, "SPY_CMD reads 0")


# SNAPSHOT
def test_snapshot():
    unit = SpyUnit(SMALL)
    unit.write(0x7000, 1 | (0 << 16), 0xF)
    unit.write(0x700C, 1, 0xF)
    run(unit, range(5))
    unit.write(0x700C, 2, 0xF)
    run(unit, [5])
    expect(unit.state == IDLE and unit.done, "POST 0 stops after the trigger crossing")
    expect(unit.trig_entry == 5 and unit.last_entry == 5 and unit.trig_src == SRC_CMD and not unit.wrapped,
           f"command trigger status {unit.status():#x}")
    expect(unit.flags[5].value >> 16 == 5 and unit.flags[5].care >> 16 == 0xFFF, "bunch counter recorded")

    unit.write(0x7014, 1, 0xF)
    unit.write(0x7000, (31 << 16) | (1 << 8), 0xF)
    unit.write(0x7004, 7, 0xF)
    unit.write(0x700C, 1, 0xF)
    expect(not unit.triggered and unit.trig_src == 0, "re-arm clears TRIGGERED and TRIG_SRC")
    run(unit, [(bc + 1) % 40 for bc in range(6 + 1 + 31)])
    expect(unit.state == IDLE and unit.trig_entry == 6 and unit.last_entry == (6 + 31) % DEPTH and unit.wrapped
           and unit.trig_src == SRC_BCID, f"BCID trigger with POST 31: {unit.status():#x}")

    words = [0x1234, 0x5678]
    cands = lambda link: ([0x100 + link, 0x200 + link] if link < 8 else None, True, True) \
        if link != "error" else False
    unit.write(0x7000, (2 << 16) | (1 << 9), 0xF)
    unit.write(0x700C, 1, 0xF)
    run(unit, [0, 1], sample=cands)
    expect(unit.mem[1][3].value == record_word(SMALL, 3, [0x103, 0x203]) and unit.mem[1][3].care == (1 << 64) - 1,
           "barrel words recorded, bits 63:32 zero")
    expect(unit.flags[1].value & 0xFFFF == 0xFFFF, "FRAME_GOOD and ADMITTED recorded")
    run(unit, [2, 3], sample=lambda link: True if link == "error" else cands(link))
    expect(unit.state == RECORDING and unit.trig_src == SRC_ERR and unit.trig_entry == 2, "error trigger")
    run(unit, [4])
    expect(unit.state == IDLE and unit.last_entry == 4, "error trigger with POST 2")
    expect(record_word(SMALL, 3, words) == 0x56781234 and pattern_cands(SMALL, 3, 0xFFFF_FFFF_5678_1234) == words,
           "barrel playback ignores bits 63:32")


# PLAYBACK
def test_playback():
    unit = SpyUnit(SMALL)
    for entry in range(3):
        for link in range(8):
            unit.write(0x8000 + 128 * entry + 8 * link, entry * 16 + link, 0xF)
            unit.write(0x8004 + 128 * entry + 8 * link, 0, 0xF)
        unit.write(0x8040 + 128 * entry, 0xA0 | entry, 0xF)
    unit.write(0x7008, 3, 0xF)
    unit.write(0x7000, 1, 0xF)
    unit.write(0x700C, 4, 0xF)
    expect(unit.state == WAITING, "PLAY waits for its start")
    out = run(unit, [37, 38, 39, 0, 1, 2, 3, 4, 5], bc_load=0)
    played = [record.entry if record else None for record, _ in out]
    expect(played == [None, None, None, None, 0, 1, 2, None, None], f"single pass from the orbit boundary: {played}")
    expect(unit.state == IDLE and unit.done, "single pass ends with DONE")
    record = out[4][0]
    expect(record.group == 1 and record.valid == 0xA0 and record.words[2] == 2, "pattern of entry 0")

    unit.write(0x7014, 1, 0xF)
    unit.write(0x7000, 1 | (1 << 12) | (1 << 13), 0xF)
    unit.write(0x7004, 20, 0xF)
    unit.write(0x700C, 4, 0xF)
    out = run(unit, range(19, 27))
    played = [record.entry if record else None for record, _ in out]
    expect(played == [None, None, 0, 1, 2, 0, 1, 2], f"loop from a BCID: {played}")
    expect(unit.state == PLAYING, "loop plays on")
    unit.write(0x700C, 8, 0xF)
    out = run(unit, [27, 28])
    expect(all(record is None for record, _ in out) and unit.state == IDLE and not unit.done,
           "STOP ends the loop without DONE")


# EXCHANGE AND TX1
def test_exchange():
    settings = XchSettings(3)
    for build, group, ends in ((SMALL, 0, (True, True)), (LARGE, 0, (True, False)), (LARGE, 12, (False, True)),
                               (LARGE, 5, (False, False))):
        for end in (LOWER, UPPER):
            word = send_word(build, settings, end, {}, 7, group)
            expect(bool((word >> XCH_PLAYED) & 1) == ends[end], f"PLAYED of group {group} at end {end}")
            expect(not word_faults(1 - end, word, word, 7) or word_faults(1 - end, word, word, 7) == ["mark"],
                   "PLAYED is covered by the CRC")
    expect(send_word(SMALL, XchSettings(0), LOWER, {}, 7, 0) == 0, "disabled end sends zero")
    played_word = send_word(SMALL, settings, UPPER, {}, 3, 0) & XCH_A_MASK
    exchange = cross_chip(SMALL, settings, {}, 3, [GOOD, GOOD], [played_word, 0])
    expect(exchange.played_in == [True, False] and exchange.playback and not exchange.played,
           "a used played word sets the playback bit")
    exchange = cross_chip(SMALL, settings, {}, 3, ["bad", GOOD], [played_word, 0])
    expect(not exchange.playback, "a word that is not used does not")
    _, tx1 = tx_frames(SMALL, 3, [], {}, SMALL.boundaries and [[(0, 0, 0)] * 2] * SMALL.nbound, None, None,
                       cross_chip(SMALL, settings, {}, 3, ["bad", "bad"], [0, 0], 1))
    expect((tx1[0] >> TX1_PLAYBACK) & 1 == 1, "TX1 bit 47 of a played crossing")


# STATE AND DONE TIMELINE
def test_state_edges():
    expect(RECORD_END_EDGES == 9 and PLAY_END_EDGES == 11, "a recording ends after cycle 8, a pass after cycle 10")
    strobe = 200
    changes = [(100, 100, RECORDING), (strobe + RECORD_END_EDGES, strobe + RECORD_END_EDGES, IDLE),
               (300, 300, WAITING), (400, 401, PLAYING), (500, 511, IDLE)]
    for edge, want in ((99, {IDLE}), (100, {RECORDING}), (208, {RECORDING}), (209, {IDLE}), (299, {IDLE}),
                       (300, {WAITING}), (400, {WAITING, PLAYING}), (401, {PLAYING}), (500, {PLAYING, IDLE}),
                       (510, {PLAYING, IDLE}), (511, {IDLE})):
        got = SpyRun.values_at(changes, edge)
        expect(got == want, f"STATE in the cycle of edge {edge}: {sorted(got)}, expected {sorted(want)}")
    done = [(209, 209, True), (150, 150, False), (250, 250, False)]
    expect(SpyRun.values_at(done, 209) == {1} and SpyRun.values_at(done, 250) == {0},
           "DONE placed in edge order")


def main():
    test_state_edges()
    test_window()
    test_registers()
    test_snapshot()
    test_playback()
    test_exchange()
    if FAILURES:
        print(f"FAIL: test-top-spy-model {len(FAILURES)} self-test failure(s)")
        return 1
    print("PASS: test-top-spy-model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
