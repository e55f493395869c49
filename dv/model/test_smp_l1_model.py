"""Self-test of the level-1 readout model on a synthetic run made by a second, cycle-stepped
implementation of the readout rules."""

import copy

import numpy as np

from smp_l1_model import L1Model, ReadoutLog, header_word, record_beats
from smp_model import Build

FIRST_STROBE = 40
BCR_EDGE = 30
LATENCY = 3
WINDOW = 2
THRESHOLD = 3
CFG = LATENCY | (WINDOW << 8) | (THRESHOLD << 12)
COPY_CYCLES = 12
END = FIRST_STROBE + 11 * 200


def readout_log(l1a, beats, end, stored, threshold):
    # busy is high in reset, then while the pipeline fills or the stored events reach the threshold
    busy = []
    level = None
    for cycle in range(1, end):
        filled = cycle - 1 >= FIRST_STROBE + 130 * 11
        value = 1 if cycle <= 6 else int(stored(cycle - 1) >= threshold or not filled)
        if value != level:
            busy.append((cycle, value))
            level = value
    log = ReadoutLog()
    log.resets = [(1, 0), (5, 1)]
    log.l1a = l1a
    log.beats = beats
    log.busy = busy
    log.end = end - 1
    return log


def record(crossing):
    tx0 = [(crossing << 32) | (0xA0 + w) for w in range(11)]
    tx1 = [(crossing << 40) | (0xB0 + w) for w in range(11)]
    return tx0, tx1


def synthetic_run():
    """Readout of a stream that fills the derandomizer under a stall, by the rules of the
    specification, stepped cycle by cycle."""
    build = Build(8, 16)
    crossings = [1, 2, 3] + list(range(20, 40)) + list(range(150, 156))
    l1a = [FIRST_STROBE + 11 * t + (3 * k) % 11 for k, t in enumerate(crossings)]
    stall = set(range(FIRST_STROBE + 11 * 20, FIRST_STROBE + 11 * 60))
    stall |= set(range(FIRST_STROBE + 11 * 150, FIRST_STROBE + 11 * 158))
    events = []
    pending = []
    number = 0
    lost = False
    beats = []
    stored_at = {}
    for cycle in range(1, END):
        stored = sum(1 for e in events if e["cycle"] < cycle and (e["last"] is None or e["last"] >= cycle))
        stored_at[cycle] = stored
        if cycle in l1a:
            t = (cycle - FIRST_STROBE) // 11
            if stored >= 8:
                lost = True
            else:
                words = [header_word(number, t % 40, WINDOW, LATENCY, lost, t - LATENCY < 0)]
                for n in range(t - LATENCY, t - LATENCY + WINDOW):
                    words += [0] * 10 if n < 0 else record_beats(build, *record(n))
                event = {"cycle": cycle, "words": words, "sent": 0, "last": None}
                events.append(event)
                pending.append(event)
                lost = False
            number += 1
        if pending and cycle not in stall and cycle > pending[0]["cycle"] + COPY_CYCLES:
            event = pending[0]
            last = event["sent"] == len(event["words"]) - 1
            beats.append((cycle, event["words"][event["sent"]], int(last)))
            event["sent"] += 1
            if last:
                event["last"] = cycle
                pending.pop(0)
    log = readout_log(l1a, beats, END, lambda cycle: stored_at.get(cycle, 0), THRESHOLD)
    apb = [(12, True, 0x3000, CFG, 0xF, 0), (16, True, 0x3000, 0x0000_1303, 0xF, 1)]
    return build, log, apb


def run_model(build, log, apb):
    return L1Model(build, log, apb, [BCR_EDGE], [FIRST_STROBE], lambda epoch, t: t % 40,
                   lambda epoch, n: record(n)).run()


def test_l1_model(expect):
    build, log, apb = synthetic_run()
    model = run_model(build, log, apb)
    expect(not model.errors, f"clean level-1 run: {model.errors[:3]}")
    expect(model.cover["l1a_refused"] > 0 and model.cover["lost_flag"] == 1, "refusal and LOST in the run")
    expect(model.cover["unwritten_flag"] == 2, "two windows reach before crossing 0")

    def corrupt(change, kind):
        bad_log = copy.deepcopy(log)
        bad_apb = list(apb)
        change(bad_log, bad_apb)
        result = run_model(build, bad_log, bad_apb)
        expect(result.error_count.get(kind, 0) > 0, f"level-1 model misses a fault caught as {kind}")

    def flip_lost(bad, _):
        pos = next(i for i, b in enumerate(bad.beats) if (b[1] >> 48) & 1)
        cycle, data, last = bad.beats[pos]
        bad.beats[pos] = (cycle, data ^ (1 << 48), last)

    def drop_beat(bad, _):
        del bad.beats[40]

    def wrong_word(bad, _):
        cycle, data, last = bad.beats[-3]
        bad.beats[-3] = (cycle, data ^ 1, last)

    def no_last(bad, _):
        pos = next(i for i, b in enumerate(bad.beats) if b[2])
        cycle, data, _ = bad.beats[pos]
        bad.beats[pos] = (cycle, data, 0)

    def late_busy(bad, _):
        pos = next(i for i, b in enumerate(bad.busy) if b[0] > FIRST_STROBE + 11 * 131)
        cycle, value = bad.busy[pos]
        bad.busy[pos] = (cycle + 1, value)

    def cfg_accepted(_, bad_apb):
        bad_apb[1] = bad_apb[1][:5] + (0,)

    def extra_l1a(bad, _):
        bad.l1a = sorted(bad.l1a + [FIRST_STROBE + 11 * 170 + 4])

    test_l1_saturation(expect)

    corrupt(flip_lost, "header")
    corrupt(drop_beat, "tlast")
    corrupt(wrong_word, "record")
    corrupt(no_last, "tlast")
    corrupt(late_busy, "busy")
    corrupt(cfg_accepted, "register")
    corrupt(extra_l1a, "readout")


# OVERFLOW COUNTER SATURATION
SAT_REFUSED = 65540
SAT_CFG = 3 | (1 << 8) | (3 << 12)


def saturation_run():
    """Eight events held by a stalled stream, 65,540 refused L1As, a clear of L1_OVF, then the
    release and one more stored event. Expected values follow the rules directly."""
    build = Build(8, 16)
    latency, window = 3, 1
    l1a = [FIRST_STROBE + 11 * t + 2 for t in range(8 + SAT_REFUSED)]
    apb = [(12, True, 0x3000, SAT_CFG, 0xF, 0)]
    reads = {100: 100, 65534: 65534, 65535: 65535, 65536: 65535, SAT_REFUSED: 65535}
    for refused, value in reads.items():
        apb.append((FIRST_STROBE + 11 * (7 + refused) + 9, False, 0x300C, value, 0, 0))
    crossing = 8 + SAT_REFUSED
    apb.append((FIRST_STROBE + 11 * crossing + 5, True, 0x300C, 0xFFFFFFFF, 0x8, 0))
    apb.append((FIRST_STROBE + 11 * crossing + 10, False, 0x300C, 0, 0, 0))
    release = FIRST_STROBE + 11 * (crossing + 1)
    last_l1a = release + 11 * 20 + 2
    l1a.append(last_l1a)
    beats = []
    cycle = release
    lasts = []
    for number, t in enumerate(list(range(8)) + [(last_l1a - FIRST_STROBE) // 11]):
        lost = number == 8
        store = 8 + SAT_REFUSED if lost else number
        words = [header_word(store, t % 40, window, latency, lost, t - latency < 0)]
        for n in range(t - latency, t - latency + window):
            words += [0] * 10 if n < 0 else record_beats(build, *record(n))
        cycle = max(cycle, l1a[-1] + 20) if lost else cycle
        for pos, word in enumerate(words):
            beats.append((cycle, word, int(pos == len(words) - 1)))
            cycle += 1
        lasts.append(cycle - 1)
    end = cycle + 20
    stored = np.zeros(end + 2, dtype=np.int32)
    for start, last in zip([c for c in l1a[:8]] + [last_l1a], lasts):
        stored[start + 1] += 1
        stored[last + 1] -= 1
    stored = np.cumsum(stored)
    log = readout_log(l1a, beats, end, lambda cycle: stored[cycle], 3)
    return build, log, apb


def test_l1_saturation(expect):
    build, log, apb = saturation_run()
    model = run_model(build, log, apb)
    expect(not model.errors, f"saturation run: {model.errors[:3]}")
    expect(model.cover["ovf_saturated"] == SAT_REFUSED - 65535, "refusals at 65535")
    expect(model.cover["read_300c_max"] == 3, "reads at 65535")
    expect(model.cover["lost_after_saturation"] == 1 and model.cover["ovf_cleared_at_max"] == 1,
           "LOST after saturation and clear at 65535")

    def faulty(change_apb=None, change_beats=None):
        bad_apb = list(apb)
        bad_log = copy.copy(log)
        if change_apb:
            change_apb(bad_apb)
        if change_beats:
            bad_log.beats = list(log.beats)
            change_beats(bad_log.beats)
        return run_model(build, bad_log, bad_apb)

    def wrapped(bad_apb):
        pos = next(i for i, a in enumerate(bad_apb) if a[2] == 0x300C and a[3] == 65535)
        bad_apb[pos + 1] = bad_apb[pos + 1][:3] + (0,) + bad_apb[pos + 1][4:]

    def kept(bad_apb):
        bad_apb[-1] = bad_apb[-1][:3] + (65535,) + bad_apb[-1][4:]

    def number_not_advanced(bad_beats):
        pos = next(i for i, b in enumerate(bad_beats) if (b[1] >> 48) & 1)
        cycle, data, last = bad_beats[pos]
        bad_beats[pos] = (cycle, (data & ~0xFFFFFF) | 8, last)

    expect(faulty(change_apb=wrapped).error_count.get("register", 0) > 0, "model misses a wrapped L1_OVF")
    expect(faulty(change_apb=kept).error_count.get("register", 0) > 0, "model misses an L1_OVF clear ignored")
    expect(faulty(change_beats=number_not_advanced).error_count.get("header", 0) > 0,
           "model misses an event number that skipped the refused L1As")
