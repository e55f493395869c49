#!/usr/bin/env python3
"""Self-test of the rate-counter model."""

import sys

import numpy as np

from smp_model import Build, CYC_PER_XING, tx_frames
from smp_rate_model import (PUBLISH_EDGES, RATE_CFG_RESET, Crossing, Layout, RateModel, XingCounts, cfg_write,
                            counter_names, counts_from_trigger, flag_values, num_counters, step_values)

failures = []
ORBIT = 20
BC_LOAD = 3
FIRST_EDGE = 1000


def expect(cond, text):
    if not cond:
        failures.append(text)


def cfg(en=1, hold=0, link=0, orbits=1):
    return en | (hold << 1) | (link << 8) | (orbits << 16)


def word(pt, roi, flags=0):
    return (flags << 12) | (pt << 8) | roi


# LAYOUT AND REGISTER
def test_layout():
    expect(num_counters(104) == 259 and num_counters(24) == 99, "counter count per build")
    names = counter_names(24)
    layout = Layout(24)
    expect(len(names) == 99 and names[layout.xings] == "XINGS" and names[layout.xu_used] == "XU_USED",
           "counter names follow the index order")
    expect(names[2 * 24] == "MULT1[1]" and names[2 * 24 + 15] == "MULT2[1]" and names[2 * 24 + 30] == "PT[1]",
           "threshold and pt counters")
    value, refused = cfg_write(24, RATE_CFG_RESET, cfg(link=23, orbits=5), 0xF)
    expect(not refused and value == cfg(link=23, orbits=5), "LINK 23 accepted in the small build")
    value, refused = cfg_write(24, value, cfg(link=24), 0xF)
    expect(refused and value == cfg(link=23, orbits=5), "LINK 24 refused in the small build, nothing changed")
    value, refused = cfg_write(104, RATE_CFG_RESET, 0xFFFFFFFF, 0x3)
    expect(refused, "LINK 127 refused")
    value, refused = cfg_write(104, RATE_CFG_RESET, 0x0000_6703, 0x3)
    expect(not refused and value == 0x0001_6703, "byte strobes keep ORBITS, unused bits read 0")


# INCREMENTS FROM THE TRIGGER PATH
def test_counts():
    build = Build(8, 16)
    layout = Layout(build.nl)
    table = [[(0, 0, 0)] * 2 for _ in range(build.nbound)]
    # boundary 8: endcap links 8 and 9; link 9 idle, entry RoI 17 on link 8 and RoI 0 on link 9
    table[8][0] = (17, 0, 1)
    # boundary 9: links 9 and 10, entry RoI 0 on both sides, both idle
    table[9][0] = (0, 0, 1)
    # boundary 0: barrel links 0 and 1, a real overlap pair
    table[0][1] = (5, 6, 1)
    frames = {0: [word(7, 5), word(3, 1)], 1: [word(9, 6), 0], 8: [word(4, 17), 0, word(2, 17), 0],
              9: [0, 0, 0, 0], 10: [0, 0, 0, 0], 11: [word(15, 2), word(15, 3), word(1, 9), 0]}
    info = {}
    _, tx1 = tx_frames(build, 12, sorted(frames), frames, table, info)
    counts = counts_from_trigger(layout, info, tx1[0])
    vec = counts.vector(layout, 11)
    expect(vec[layout.used + 0] == 1 and vec[layout.removed + 0] == 1, "link 0: one used, one removed")
    expect(vec[layout.used + 1] == 1 and vec[layout.removed + 1] == 0, "link 1: the winner of the pair")
    expect(vec[layout.removed + 9] == 0 and vec[layout.removed + 10] == 0 and vec[layout.removed + 8] == 0,
           "empty slots of idle links matched by an entry are no removal")
    expect(vec[layout.used + 8] == 2 and vec[layout.used + 11] == 3, "used counts of endcap links")
    expect(vec[layout.removed_one] == 1 and vec[layout.removed_many] == 0, "exactly one removal")
    expect(vec[layout.pt + 14] == 2 and vec[layout.pt + 0] == 1 and sum(vec[layout.pt:layout.pt + 15]) == 3,
           "PT counters of link 11")
    used = [7, 3, 9, 4, 2, 15, 15, 1]
    for k in range(1, 16):
        n = sum(1 for p in used if p >= k)
        expect(vec[layout.mult1 + k - 1] == (n >= 1) and vec[layout.mult2 + k - 1] == (n >= 2),
               f"multiplicity counters at threshold {k}")
    expect(vec[layout.xings] == 1 and vec[layout.not_iso] == 0, "XINGS and NOT_ISO")
    vec0 = counts.vector(layout, 0)
    expect(vec0[layout.pt + 2] == 1 and sum(vec0[layout.pt:layout.pt + 15]) == 1, "PT follows LINK")


# INTERVALS
def unit_counts(layout, seed):
    """Distinct increments per crossing, so a crossing counted twice or lost shows."""
    rng = np.random.default_rng(seed)
    links = rng.integers(0, layout.nl, 6)
    pts = rng.integers(1, 16, 6)
    removed = rng.integers(0, layout.nl, rng.integers(0, 3))
    mult = [min(7, int(np.count_nonzero(pts >= k))) for k in range(1, 16)]
    return XingCounts(layout, links, pts, removed, mult, int(rng.integers(0, 3)), rng.integers(0, 2), rng.integers(0, 2))


def crossings(nl, count, extra_loads=(), seed=1):
    """count crossings of ORBIT_LEN 20 from bc 0, with a BCR load of BC_LOAD after each crossing in
    extra_loads (crossing numbers)."""
    layout = Layout(nl)
    out = []
    bc = 0
    for n in range(count):
        edge = FIRST_EDGE + n * CYC_PER_XING
        out.append(Crossing(edge, bc, BC_LOAD, unit_counts(layout, seed * 100000 + n)))
        bc = BC_LOAD if n in extra_loads else (bc + 1) % ORBIT
    return out


def edge_of(n):
    return FIRST_EDGE + n * CYC_PER_XING


def boundaries(xings):
    return [n for n, x in enumerate(xings) if x.bc == x.bc_load]


def brute_sum(layout, xings, first, last, link):
    total = np.zeros(layout.ncnt, dtype=np.int64)
    for x in xings[first:last]:
        total += x.counts.vector(layout, link)
    return total


def test_one_orbit():
    nl = 24
    layout = Layout(nl)
    xings = crossings(nl, 130)
    b = boundaries(xings)
    expect(b[:3] == [3, 23, 43], "boundaries of the test orbit")
    model = RateModel(nl)
    # EN written in cycle 1 of boundary 3 is seen only by boundary 23
    result = model.evaluate(xings, [(edge_of(3) + 1, "cfg", cfg(link=5))])
    snaps = result.snapshots
    expect([s.interval.start for s in snaps] == [edge_of(n) for n in (23, 43, 63, 83, 103)],
           "one-orbit intervals from the first boundary that sees EN")
    expect(all(s.interval.xings == ORBIT for s in snaps), "XINGS of a one-orbit interval")
    expect(np.array_equal(snaps[0].counters, brute_sum(layout, xings, 23, 43, 5)), "counters of the first interval")
    expect(np.array_equal(snaps[2].counters, brute_sum(layout, xings, 63, 83, 5)), "counters of the third interval")
    expect([s.seq for s in snaps] == [1, 2, 3, 4, 5], "SEQ counts publishes")
    expect(snaps[0].hi == edge_of(43) + 4 * CYC_PER_XING + 8 and snaps[0].lo == snaps[0].hi - 1,
           "small build: publish at the end of cycle 7 of the 4th crossing after the ending boundary")
    result = model.evaluate(xings, [(edge_of(3), "cfg", cfg(link=5))])
    expect(result.snapshots[0].interval.start == edge_of(3), "EN written in cycle 0 of a boundary is seen there")


def test_two_orbits_and_link():
    nl = 104
    layout = Layout(nl)
    xings = crossings(nl, 200)
    model = RateModel(nl)
    # ORBITS 2 from boundary 3; LINK changes while the first interval runs and takes effect at its end
    writes = [(edge_of(2), "cfg", cfg(link=40, orbits=2)), (edge_of(30) + 4, "cfg", cfg(link=77, orbits=1))]
    result = model.evaluate(xings, writes)
    snaps = result.snapshots
    expect(snaps[0].interval.xings == 40 and snaps[0].interval.link == 40, "two-orbit interval keeps its LINK")
    expect(np.array_equal(snaps[0].counters, brute_sum(layout, xings, 3, 43, 40)), "two-orbit counters")
    expect(snaps[1].interval.link == 77 and snaps[1].interval.xings == 20, "next interval takes the new fields")
    expect(np.array_equal(snaps[1].counters, brute_sum(layout, xings, 43, 63, 77)), "counters after the change")
    expect(result.cover.get("rate_link_change", 0) >= 1, "LINK change cover")


def test_meet_cycles():
    """A write completing in cycle k of the crossing before a boundary, or in its cycle 0, is seen by the
    boundary; one completing in cycles 1 to 10 of the boundary is seen by the next one."""
    nl = 24
    xings = crossings(nl, 140)
    model = RateModel(nl)
    for k in range(-10, 11):
        writes = [(edge_of(1), "cfg", cfg(orbits=1)), (edge_of(23) + k, "cfg", cfg(orbits=2))]
        snaps = model.evaluate(xings, writes).snapshots
        lengths = [s.interval.xings for s in snaps[:3]]
        want = [20, 40, 40] if k <= 0 else [20, 20, 40]
        expect(lengths == want, f"ORBITS write at offset {k} from the boundary: intervals {lengths}, expected {want}")


def test_skipped():
    nl = 24
    layout = Layout(nl)
    # BCR one crossing late after crossing 23: boundaries 23 and 24 a crossing apart
    xings = crossings(nl, 120, extra_loads=(23,))
    b = boundaries(xings)
    expect(b[:4] == [3, 23, 24, 44], "boundaries a crossing apart")
    result = RateModel(nl).evaluate(xings, [(edge_of(0), "cfg", cfg(link=3))])
    snaps = result.snapshots
    expect(result.skipped[:1] == [edge_of(24)], "second boundary skipped")
    expect(snaps[0].interval.xings == 20 and snaps[1].interval.xings == 21, "skipped boundary counted in the interval")
    expect(np.array_equal(snaps[1].counters, brute_sum(layout, xings, 23, 44, 3)), "no crossing lost at a skip")
    flags = flag_values(result.skipped_sets, [], [], edge_of(25))
    expect(flags == {1}, "SKIPPED set after the skip")
    flags = flag_values(result.skipped_sets, [edge_of(30)], [], edge_of(31))
    expect(flags == {0}, "SKIPPED cleared by a W1C")
    # the first boundary only starts an interval, so the next one is taken as an orbit
    result = RateModel(nl).evaluate(xings, [(edge_of(20), "cfg", cfg(link=3, orbits=2))])
    expect(not result.skipped[:1] or result.skipped[0] != edge_of(24), "a boundary after a start is not skipped")
    expect(result.snapshots[0].interval.xings == 21, "second boundary counts as an orbit when nothing drains")


def test_snap():
    nl = 24
    layout = Layout(nl)
    xings = crossings(nl, 160)
    model = RateModel(nl)
    writes = [(edge_of(0), "cfg", cfg(orbits=0, link=2)), (edge_of(30), "snap", 0), (edge_of(31), "snap", 0),
              (edge_of(70), "snap", 0)]
    result = model.evaluate(xings, writes)
    snaps = result.snapshots
    expect(len(snaps) == 2 and snaps[0].interval.xings == 40 and snaps[1].interval.xings == 40,
           "ORBITS 0: SNAP ends at the next boundary, a second SNAP while pending is merged")
    expect(result.merged_snaps == 1, "merged SNAP")
    expect(np.array_equal(snaps[1].counters, brute_sum(layout, xings, 43, 83, 2)), "SNAP interval counters")
    # SNAP in the crossing before a boundary and one in the boundary crossing itself
    writes = [(edge_of(0), "cfg", cfg(orbits=0)), (edge_of(22) + 3, "snap", 0), (edge_of(23) + 3, "snap", 0)]
    snaps = model.evaluate(xings, writes).snapshots
    expect([s.interval.xings for s in snaps[:2]] == [20, 20], "SNAP after the boundary that took the first one")
    writes = [(edge_of(40), "snap", 0), (edge_of(41), "cfg", cfg(orbits=0))]
    result = model.evaluate(xings, writes)
    expect(result.ignored_snaps == 1 and not result.snapshots, "SNAP while EN is clear is ignored")
    pend = step_values(model.evaluate(xings, [(edge_of(0), "cfg", cfg(orbits=0)), (edge_of(30), "snap", 0)]).snap_pend,
                       edge_of(35))
    expect(pend == {1}, "SNAP_PEND while pending")


def test_hold_and_disable():
    nl = 24
    layout = Layout(nl)
    xings = crossings(nl, 200)
    model = RateModel(nl)
    writes = [(edge_of(0), "cfg", cfg()), (edge_of(30), "cfg", cfg(hold=1)), (edge_of(75), "cfg", cfg())]
    result = model.evaluate(xings, writes)
    snaps = result.snapshots
    expect(snaps[0].interval.xings == 20 and snaps[1].interval.xings == 60, "HOLD extends the interval to 3 orbits")
    expect(np.array_equal(snaps[1].counters, brute_sum(layout, xings, 23, 83, 0)), "held interval counters")
    expect(result.cover.get("rate_hold_extension", 0) == 1, "HOLD extension cover")
    writes = [(edge_of(0), "cfg", cfg()), (edge_of(50), "cfg", cfg(en=0)), (edge_of(52), "cfg", cfg())]
    result = model.evaluate(xings, writes)
    snaps = result.snapshots
    expect(len(result.dropped) == 1 and result.dropped[0].start == edge_of(43), "disable drops the running interval")
    expect(snaps[2].interval.start == edge_of(63), "enabling again waits for the next boundary")
    active = step_values(result.active, edge_of(58))
    expect(active == {0}, "ACTIVE clear while disabled")
    expect(step_values(result.drain, edge_of(43) + 2) == {1}, "DRAIN after an ending boundary")


def test_disable_clears_snap():
    nl = 24
    xings = crossings(nl, 220)
    model = RateModel(nl)
    # ORBITS 4 from boundary 3, SNAP in crossing 30, EN clear in crossing 31 only
    writes = [(edge_of(0), "cfg", cfg(orbits=4)), (edge_of(30) + 2, "snap", 0), (edge_of(31) + 2, "cfg", cfg(en=0, orbits=4)),
              (edge_of(32) + 2, "cfg", cfg(orbits=4))]
    result = model.evaluate(xings, writes)
    snaps = result.snapshots
    expect(len(result.dropped) == 1 and result.dropped[0].start == edge_of(3), "disable drops the interval of the SNAP")
    expect(snaps and snaps[0].interval.start == edge_of(43) and snaps[0].interval.xings == 80,
           "the pending SNAP is cleared, and the next interval runs its four orbits")
    expect(snaps and not snaps[0].interval.by_snap, "the next interval is not ended by SNAP")
    expect(step_values(result.snap_pend, edge_of(36)) == {0}, "SNAP_PEND clear after the disable")
    expect(result.cover.get("rate_disable_snap_cleared", 0) == 1, "cleared SNAP cover")
    expect(result.cover.get("rate_cleared_snap_full_interval", 0) == 1, "full interval after a cleared SNAP cover")
    # EN clear in cycle 1 of the boundary: that boundary ends the interval by SNAP first
    writes = [(edge_of(0), "cfg", cfg(orbits=4)), (edge_of(30), "snap", 0), (edge_of(43) + 1, "cfg", cfg(en=0, orbits=4)),
              (edge_of(45), "cfg", cfg(orbits=4))]
    result = model.evaluate(xings, writes)
    expect(result.snapshots and result.snapshots[0].interval.by_snap and result.snapshots[0].interval.xings == 40,
           "a SNAP taken before the disable still ends its interval")
    expect(result.cover.get("rate_disable_snap_cleared", 0) == 0, "nothing pending at the disable")


def test_reset():
    nl = 24
    xings = crossings(nl, 120)
    model = RateModel(nl)
    writes = [(edge_of(0), "cfg", cfg()), (edge_of(50), "reset", 0), (edge_of(60), "cfg", cfg())]
    result = model.evaluate(xings, writes)
    expect([s.seq for s in result.snapshots] == [1, 2, 1, 2], "SEQ restarts after rst_sys_n")
    expect(len(result.epochs) == 2 and len(result.epochs[1][1]) == 2, "snapshots per reset epoch")
    ready = flag_values(result.ready_sets, [], result.resets, edge_of(55))
    expect(ready == {0}, "READY cleared by rst_sys_n")


def test_saturation():
    nl = 24
    layout = Layout(nl)
    xings = crossings(nl, 60)
    model = RateModel(nl, cnt_w=3)
    snaps = model.evaluate(xings, [(edge_of(0), "cfg", cfg())]).snapshots
    expect(snaps[0].counters[layout.xings] == 7, "counters saturate at the counter width")


def test_flags():
    sets = [(100, 140)]
    expect(flag_values(sets, [], [], 99) == {0}, "flag before its set window")
    expect(flag_values(sets, [], [], 120) == {0, 1}, "flag inside its set window")
    expect(flag_values(sets, [], [], 140) == {1}, "flag after its set window")
    expect(flag_values(sets, [150], [], 150) == {0}, "flag after a W1C")
    expect(flag_values(sets, [120], [], 150) == {0, 1}, "W1C inside the set window")
    expect(flag_values([(150, 150)], [150], [], 150) == {1}, "set in the W1C cycle wins")
    expect(step_values([(100, True)], 99) == {0} and step_values([(100, True)], 100) == {1}, "status bit at its change")
    expect(step_values([(100, True), (200, False), (150, False)], 160) == {0}, "changes taken in edge order")
    expect(step_values([(100, True), (100, False)], 100) == {0}, "the last change at one edge wins")


def test_status_edges():
    """Every status bit and flag changes at the edge that the specification gives, in both builds."""
    for nl, publish in ((24, 4 * CYC_PER_XING + 8), (104, 11 * CYC_PER_XING + 9)):
        expect(PUBLISH_EDGES[nl] == publish, f"publish edge of the {nl}-link build")
        xings = crossings(nl, 140, extra_loads=(43,))
        model = RateModel(nl)
        writes = [(edge_of(0), "cfg", cfg()), (edge_of(30) + 6, "snap", 0)]
        result = model.evaluate(xings, writes)
        start, end = edge_of(3), edge_of(23)
        for edge, want in ((start, 0), (start + 1, 1)):
            expect(step_values(result.active, edge) == {want}, f"{nl} links: ACTIVE at edge {edge - start} of the start")
        for edge, want in ((end, 0), (end + 1, 1), (end + publish - 1, 1), (end + publish, 0)):
            expect(step_values(result.drain, edge) == {want}, f"{nl} links: DRAIN at edge {edge - end} of the end")
        snap = result.snapshots[0]
        expect(snap.hi == end + publish and snap.lo == end + publish - 1, f"{nl} links: publish edge")
        for edge, want in ((end + publish - 1, {0}), (end + publish, {1})):
            expect(flag_values(result.ready_sets, [], [], edge) == want, f"{nl} links: READY at edge {edge - end}")
        pend = edge_of(30) + 6
        for edge, want in ((pend - 1, 0), (pend, 1), (edge_of(43), 1), (edge_of(43) + 1, 0)):
            expect(step_values(result.snap_pend, edge) == {want}, f"{nl} links: SNAP_PEND at edge {edge}")
        skipped = edge_of(44)
        expect(result.skipped[:1] == [skipped], f"{nl} links: boundary a crossing after the end skipped")
        for edge, want in ((skipped, {0}), (skipped + 1, {1})):
            expect(flag_values(result.skipped_sets, [], [], edge) == want, f"{nl} links: SKIPPED at edge {edge}")
        writes = [(edge_of(0), "cfg", cfg()), (edge_of(50) + 3, "cfg", cfg(en=0))]
        result = model.evaluate(xings, writes)
        for edge, want in ((edge_of(51), 1), (edge_of(51) + 1, 0)):
            expect(step_values(result.active, edge) == {want}, f"{nl} links: ACTIVE at the drop, edge {edge}")


def main():
    for test in (test_layout, test_counts, test_one_orbit, test_two_orbits_and_link, test_meet_cycles, test_skipped,
                 test_snap, test_hold_and_disable, test_disable_clears_snap, test_reset, test_saturation, test_flags,
                 test_status_edges):
        test()
    for text in failures:
        print(f"self-test: {text}")
    if failures:
        print(f"FAIL: test-rate-model {len(failures)} self-test failure(s)")
        return 1
    print("PASS: test-rate-model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
