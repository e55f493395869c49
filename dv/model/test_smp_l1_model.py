"""Self-test of the level-1 readout model on a synthetic run made by a second, cycle-stepped
implementation of the readout rules."""

import copy

import numpy as np

from smp_l1_model import (CLEAN, CORRECTED, UNCORRECTABLE, L1Model, PinsLog, ReadoutLog, RecordLayout, header_word,
                          record_beats, secded_decode, secded_encode)
from smp_model import TX1_PLAYBACK, Build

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
                window = range(t - LATENCY, t - LATENCY + WINDOW)
                played = any(n >= 0 and (record(n)[1][0] >> TX1_PLAYBACK) & 1 for n in window)
                words = [header_word(number, t % 40, WINDOW, LATENCY, lost, t - LATENCY < 0, playback=played)]
                for n in window:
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
    test_record_hand(expect)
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
    test_secded(expect)
    test_layout(expect)
    test_l1_ecc(expect)
    test_l1_meet(expect)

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


# SEC-DED CODE AGAINST A MATRIX FORM
def matrix_code():
    """Parity-check matrix over positions 1..255 and the data positions, built directly."""
    positions = np.arange(1, 256)
    data_pos = positions[(positions & (positions - 1)) != 0]
    check = np.array([[(p >> i) & 1 for p in positions] for i in range(8)], dtype=np.int64)
    return data_pos, check


def matrix_encode(data_bits, data_pos, check):
    word = np.zeros(256, dtype=np.int64)  # index = position, 0 holds P
    word[data_pos] = data_bits
    h = check[:, data_pos - 1] @ data_bits % 2
    word[1 << np.arange(8)] = h
    word[0] = word[1:].sum() % 2
    column = 0
    for j, pos in enumerate(data_pos):
        column |= int(word[pos]) << j
    for i in range(8):
        column |= int(word[1 << i]) << (247 + i)
    return column | (int(word[0]) << 255)


def column_positions(data_pos):
    """Codeword position of each column bit, 0 for P."""
    return list(int(p) for p in data_pos) + [1 << i for i in range(8)] + [0]


def matrix_decode(column, data_pos, check):
    pos_of = column_positions(data_pos)
    word = np.zeros(256, dtype=np.int64)
    for bit in range(256):
        word[pos_of[bit]] = (column >> bit) & 1
    syndrome = int(sum(int(v) << i for i, v in enumerate(check @ word[1:] % 2)))
    overall = int(word.sum() % 2)
    if overall == 0:
        return (column & ((1 << 247) - 1)), ("clean" if syndrome == 0 else "double")
    if syndrome:
        word[syndrome] ^= 1
    return sum(int(word[p]) << j for j, p in enumerate(data_pos)), "single"


def test_secded(expect):
    rng = np.random.default_rng(7)
    data_pos, check = matrix_code()
    expect(len(data_pos) == 247 and list(data_pos[:5]) == [3, 5, 6, 7, 9], "data positions 3, 5, 6, 7, 9, ...")
    for _ in range(20):
        bits = rng.integers(0, 2, 247)
        data = sum(int(b) << j for j, b in enumerate(bits))
        column = secded_encode(data)
        expect(column == matrix_encode(bits, data_pos, check), "encoder differs from the matrix form")
        expect(secded_decode(column) == (data, CLEAN), "clean codeword not passed")
    bits = rng.integers(0, 2, 247)
    data = sum(int(b) << j for j, b in enumerate(bits))
    column = secded_encode(data)
    for bit in range(256):
        got = secded_decode(column ^ (1 << bit))
        want = matrix_decode(column ^ (1 << bit), data_pos, check)
        expect(got == (data, CORRECTED) and want == (data, "single"), f"single flip of bit {bit} not corrected")
    missed = 0
    for first in range(256):
        for second in range(first + 1, 256):
            decoded, outcome = secded_decode(column ^ (1 << first) ^ (1 << second))
            flipped = column ^ (1 << first) ^ (1 << second)
            if outcome != UNCORRECTABLE or decoded != flipped & ((1 << 247) - 1):
                missed += 1
    expect(missed == 0, f"{missed} double flips not detected or not passed as read")
    for first, second in ((0, 246), (3, 250), (247, 255), (100, 255)):
        flipped = column ^ (1 << first) ^ (1 << second)
        expect(matrix_decode(flipped, data_pos, check)[1] == "double", f"matrix form misses {first}, {second}")


# RECORD LAYOUT
def cand_field(rng, ncand):
    if rng.random() < 0.2:
        return 0
    return (int(rng.integers(0, 256)) | (int(rng.integers(1, 16)) << 8) | (int(rng.integers(0, 16)) << 12)
            | (int(rng.integers(0, ncand)) << 16) | (int(rng.integers(0, 2)) << 25))


def random_record(rng, build, played=True):
    tx0 = [cand_field(rng, build.ncand) | (cand_field(rng, build.ncand) << 32) for _ in range(8)]
    tx0 += [0, 0, 0]
    link_map = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 62)
    link_map &= (1 << build.nl) - 1
    mult = int(rng.integers(0, 1 << 45)) | (int(rng.integers(0, 8 if played else 4)) << 45)
    tx1 = [mult | (int(rng.integers(0, 4096)) << 52), link_map & (2**64 - 1), link_map >> 64] + [0] * 8
    return tx0, tx1


def test_layout(expect):
    rng = np.random.default_rng(11)
    for build, bits, columns in ((Build(8, 16), (228, 240), ((0,), (0,))),
                                 (Build(32, 72), (476, 104), ((0, 1), (0,)))):
        layout = RecordLayout(build)
        expect(layout.word_bits == bits, f"record word sizes {layout.word_bits}, expected {bits}")
        expect(layout.columns == columns, f"codeword columns {layout.columns}")
        for _ in range(50):
            tx0, tx1 = random_record(rng, build)
            words = layout.words_of(tx0, tx1)
            expect(all(w >> b == 0 for w, b in zip(words, bits)), "record word wider than its data")
            expect(layout.beats_of(*words) == record_beats(build, tx0, tx1), "record beats differ after the layout")

        # a double flip of the pt bits of candidate 0 empties or changes its field only
        tx0, tx1 = random_record(rng, build)
        tx0[0] = (5 << 8) | 0x33 | (2 << 16)
        words = list(layout.words_of(tx0, tx1))
        pt_lsb = 13 + layout.idx_w
        read, outcomes = layout.read_word(0, words[0], {0: {pt_lsb, pt_lsb + 2}})
        beats = layout.beats_of(read, words[1])
        expect(outcomes[0] == UNCORRECTABLE, "double flip not uncorrectable")
        expect(beats[0] & 0xFFFFFFFF == 0, f"pt 5 with bits 0 and 2 flipped gives an empty field, got {beats[0]:#x}")
        read, outcomes = layout.read_word(0, words[0], {0: {0, 1}})
        beats = layout.beats_of(read, words[1])
        expect(beats[0] & 0xFFFFFFFF == ((5 << 8) | 0x30 | (2 << 16)), "roi bits 0 and 1 flipped in the field")
        read, outcomes = layout.read_word(0, words[0], {0: {17}})
        expect(read == words[0] and outcomes[0] == CORRECTED, "single flip corrected")


def test_record_hand(expect):
    small = RecordLayout(Build(8, 16))
    field = 0x5A | (9 << 8) | (3 << 12) | (17 << 16) | (1 << 25)
    expect(small.cand_record(field) == 0x9DD35A, f"small record of a marked candidate {small.cand_record(field):#x}")
    expect(small.cand_field(0x9DD35A) == field, "small record back to its field")
    expect(small.cand_record(field & ~(1 << 25)) == 0x9DC35A, "small record of an isolated candidate")
    tx0 = [0] * 11
    tx0[2] = field << 32
    tx0[3] = field
    tx1 = [(0x7FF << 52) | 1, 0x00A5_0003, 0] + [0] * 8
    word0, word1 = small.words_of(tx0, tx1)
    expect((word0 >> 120) & 0xFFFFFF == 0x9DD35A and word1 & 0xFFFFFF == 0x9DD35A, "small pairs 2 and 3")
    expect((word0 >> 144) & 1 == 1 and (word0 >> 189) == 0x7FF | (0x00A5_0003 << 12), "small word 0 tail")
    tx1[0] |= 1 << 46
    word0, word1 = small.words_of(tx0, tx1)
    expect(word0 >> 189 == 0x7FF | (0x00A5_0003 << 12) | (2 << 36), "small exchange-used bits after the map")
    expect(small.beats_of(word0, word1)[8] == tx1[0], "small beat 8 with the exchange-used bits")
    expect(small.first_beat == (0, 3) and small.beat_word == (0, 0, 0, 1, 1, 1, 1, 1, 0, 0), "small beat words")
    large = RecordLayout(Build(32, 72))
    field = 0x01 | (15 << 8) | (351 << 16) | (1 << 25)
    record = 0x01 | (1 << 12) | (160 << 13) | (15 << 22)
    expect(large.rec_w == 26 and large.cand_record(field) == record, "large record of candidate 351")
    tx0 = [0] * 11
    tx0[7] = field << 32
    tx1 = [0x123 << 52, 1 << 63, 0xFF] + [0] * 8
    word0, word1 = large.words_of(tx0, tx1)
    expect(word0 >> (7 * 52 + 26) == record | (0x123 << 71), "large pair 7, multiplicities and BCID")
    tx1[0] |= 1 << 45
    word0, word1 = large.words_of(tx0, tx1)
    expect(word0 >> 473 == 1 and large.beats_of(word0, word1)[8] == tx1[0], "large exchange-used bit of the lower end")
    expect(word1 == (1 << 63) | (0xFF << 64), "large word 1 holds the used-link map from bit 0")
    expect(large.first_beat == (0, 9) and large.beat_word[8:] == (0, 1, 1), "large beat words")


# INJECTION RUN
def ecc_run(inject_at, command, upsets=(), reads=(), l1a_xings=(10, 14, 18)):
    """Three events of window 2 with ro_tready high and the flags set by the rules directly."""
    build = Build(8, 16)
    rng = np.random.default_rng(5)
    records = {n: random_record(rng, build, played=False) for n in range(0, 40)}
    latency, window = 4, 2
    l1a = [FIRST_STROBE + 11 * t + 1 for t in l1a_xings]
    apb = [(12, True, 0x3000, latency | (window << 8) | (3 << 12), 0xF, 0)]
    apb.append((inject_at - 3, True, 0x3020, command[0], 0xF, 0))
    apb.append((inject_at, True, 0x3024, command[1], 0xF, 0))
    apb += list(reads)
    beats = []
    cycle = 0
    for number, t in enumerate(l1a_xings):
        cycle = max(cycle, FIRST_STROBE + 11 * (t + 1) + 9)
        words = [header_word(number, t % 40, window, latency, False, False)]
        for n in range(t - latency, t - latency + window):
            words += record_beats(build, *records[n])
        for pos, word in enumerate(words):
            beats.append((cycle, word, int(pos == len(words) - 1)))
            cycle += 1
    end = cycle + 200
    log = readout_log(l1a, beats, end, lambda cycle: 0, 7)
    return build, log, apb, records, upsets


def run_ecc(build, log, apb, records, upsets):
    return L1Model(build, log, apb, [BCR_EDGE], [FIRST_STROBE], lambda epoch, t: t % 40,
                   lambda epoch, n: records[n], upsets).run()


def test_l1_ecc(expect):
    # single flip of word 1 bit 9 armed before the second L1A: its first record's word 1
    # is read in cycle 3 of crossing 15
    inject = FIRST_STROBE + 11 * 13
    addr_read = FIRST_STROBE + 11 * 16
    reads = [(addr_read, False, 0x3014, 1, 0, 0), (addr_read + 5, False, 0x301C, (14 - 4) | (1 << 8), 0, 0),
             (addr_read + 10, False, 0x3010, 0x2, 0, 0)]
    build, log, apb, records, upsets = ecc_run(inject, (9 | (1 << 17), 1), reads=reads)
    second = next(i for i, b in enumerate(log.beats) if (b[1] & 0xFFFFFF) == 1 and i > 0 and log.beats[i - 1][2])
    cycle, data, last = log.beats[second]
    log.beats[second] = (cycle, data | (1 << 50), last)
    model = run_ecc(build, log, apb, records, upsets)
    expect(not model.errors, f"single injection run: {model.errors[:3]}")
    expect(model.cover["ecc_injected_corrected"] == 1, "one injected corrected error")

    bad = copy.deepcopy(log)
    bad.beats[second] = (cycle, data, last)
    expect(run_ecc(build, bad, apb, records, upsets).error_count.get("header", 0) > 0, "missing CORRECTED flag")
    bad_reads = list(reads)
    bad_reads[0] = bad_reads[0][:3] + (0,) + bad_reads[0][4:]
    _, log2, apb2, _, _ = ecc_run(inject, (9 | (1 << 17), 1), reads=bad_reads)
    log2.beats = log.beats
    expect(run_ecc(build, log2, apb2, records, upsets).error_count.get("register", 0) > 0, "uncounted error")

    # double flip of data bits 0 and 1 of word 0: the first record of the second event is sent as read
    build, log, apb, records, upsets = ecc_run(inject, (0 | (1 << 8) | (1 << 18), 1))
    layout = RecordLayout(build)
    pos = second
    cycle, data, last = log.beats[pos]
    log.beats[pos] = (cycle, data | (1 << 51), last)
    cycle, data, last = log.beats[pos + 1]
    field = data & 0xFFFFFFFF
    if field:
        log.beats[pos + 1] = (cycle, data ^ 3, last)
    model = run_ecc(build, log, apb, records, upsets)
    expect(not model.errors, f"double injection run: {model.errors[:3]}")
    expect(model.cover["ecc_injected_uncorrectable"] == 1 and layout.large is False, "one uncorrectable error")

    # a macro upset of record 7 word 0 read by the first and second events, one count each
    upsets = [(FIRST_STROBE + 11 * 10 + 1, 2 * 7, 0, 30)]
    reads = [(FIRST_STROBE + 11 * 30, False, 0x3014, 2, 0, 0)]
    build, log, apb, records, _ = ecc_run(FIRST_STROBE + 11 * 2, (0, 0), reads=reads, l1a_xings=(10, 11, 18))
    for number in (0, 1):
        pos = next(i for i, b in enumerate(log.beats) if (b[1] & 0xFFFFFF) == number and (i == 0 or log.beats[i - 1][2]))
        cycle, data, last = log.beats[pos]
        log.beats[pos] = (cycle, data | (1 << 50), last)
    model = run_ecc(build, log, apb, records, upsets)
    expect(not model.errors, f"upset run: {model.errors[:3]}")
    expect(model.cover["ecc_upset_read_again"] == 1, "upset read twice")


# COUNTER CLEARS AND W1C WRITES MEETING AN EVENT
def stepped(end, counts, clears, w1cs, clear_first=True):
    """Counter and flag seen in each cycle, stepped cycle by cycle. A clear or W1C applies at
    the end of its first access cycle, ahead of the events counted in that cycle."""
    value = flag = 0
    seen = []
    for cycle in range(end):
        seen.append((value, flag))
        if clear_first and cycle in clears:
            value = 0
        if cycle in w1cs:
            flag = 0
        if counts.get(cycle):
            value += counts[cycle]
            flag = 1
        if not clear_first and cycle in clears:
            value = 0
    return seen


def pins_of(seen, mask_from, ready, keep=None):
    """irq follows the flag of the cycle before once IRQ_MASK enables it. In cycle keep the
    flag shows its value from before the W1C instead."""
    pins = PinsLog()
    level = None
    for cycle in range(1, len(seen)):
        flag = seen[cycle - 2][1] if cycle - 1 == keep else seen[cycle - 1][1]
        irq = int(cycle - 1 >= mask_from and bool(flag))
        if irq != level:
            pins.irq.append((cycle, irq))
            level = irq
    pins.ready = ready
    pins.ready_starts = [cycle for cycle, _ in ready]
    return pins


def write_entry(count, phase, addr, data):
    """APB log entry of a write whose setup (-1), first access (0) or completing (1) cycle
    is the counting cycle, and its first access cycle."""
    access = count - phase
    return (access + 2, True, addr, data, 0xF, 0), access


def ovf_meet_run(phase, w1c, both=False):
    """Eight events held by a stalled stream, a refused L1A to set the flag and one whose
    counting cycle meets an L1_OVF clear or a W1C of OVERFLOW, then the release."""
    build = Build(8, 16)
    latency, window = 3, 1
    stored_l1a = [FIRST_STROBE + 11 * t + 2 for t in range(8)]
    refusals = [FIRST_STROBE + 11 * 10 + 2]
    # counted in cycle 5 of crossing 20, or with both in cycle 0 and 1 from L1As in two crossings
    count = FIRST_STROBE + 11 * 20 + (1 if both else 5)
    refusals += [count - 2, count - 1] if both else [count - 1]
    apb = [(12, True, 0x3000, SAT_CFG, 0xF, 0), (20, True, 0x0034, 0x80, 0xF, 0)]
    entry, access = write_entry(count - int(both), phase, 0x3010 if w1c else 0x300C, 1 if w1c else 0)
    apb.append(entry)
    release = FIRST_STROBE + 11 * 40
    beats = []
    cycle = release
    lasts = []
    for number, t in enumerate(range(8)):
        words = [header_word(number, t % 40, window, latency, False, t - latency < 0)]
        for n in range(t - latency, t - latency + window):
            words += [0] * 10 if n < 0 else record_beats(build, *record(n))
        for pos, word in enumerate(words):
            beats.append((cycle, word, int(pos == len(words) - 1)))
            cycle += 1
        lasts.append(cycle - 1)
    end = cycle + 30
    stored = np.zeros(end + 2, dtype=np.int32)
    for start, last in zip(stored_l1a, lasts):
        stored[start + 1] += 1
        stored[last + 1] -= 1
    stored = np.cumsum(stored)
    log = readout_log(sorted(stored_l1a + refusals), beats, end, lambda c: stored[c], 3)
    counts = {c + 1: 1 for c in refusals}
    clears = set() if w1c else {access}
    w1cs = {access} if w1c else set()
    return build, log, apb, counts, clears, w1cs, end, [(1, 0), (release, 1)]


def ecc_meet_run(kind, phase, w1c):
    """A corrected, uncorrectable or parity error of the second event of ecc_run counted in
    the setup, first access or completing cycle of a clear of its counter or a W1C of its flag."""
    inject = FIRST_STROBE + 11 * 13
    double = kind == "uncorrectable"
    if kind == "parity":
        command = (0, 2)
        count = FIRST_STROBE + 11 * 15 + 10  # record beat 0, after the header of cycle 9
        counter, flag_bit = 0x3018, 3
    else:
        command = (9 | (1 << 17) | ((10 << 8) | (1 << 18) if double else 0), 1)
        count = FIRST_STROBE + 11 * 15 + 6  # record 0 word 1 read in cycle 3, counted in 6
        counter, flag_bit = 0x3014, 2 if double else 1
    entry, access = write_entry(count, phase, 0x3010 if w1c else counter, (1 << flag_bit) if w1c else 0)
    build, log, apb, records, upsets = ecc_run(inject, command)
    apb += [entry, (20, True, 0x0034, 1 << (7 + flag_bit), 0xF, 0)]
    if kind != "parity":
        second = next(i for i, b in enumerate(log.beats) if (b[1] & 0xFFFFFF) == 1 and log.beats[i - 1][2])
        cycle, data, last = log.beats[second]
        log.beats[second] = (cycle, data | (1 << (51 if double else 50)), last)
        if double:
            layout = RecordLayout(build)
            words = list(layout.words_of(*records[10]))
            flipped, _ = layout.read_word(1, words[1], {0: {9, 10}})
            for pos, beat in enumerate(layout.beats_of(words[0], flipped)):
                cycle, data, last = log.beats[second + 1 + pos]
                log.beats[second + 1 + pos] = (cycle, beat, last)
    clears = set() if w1c else {access}
    w1cs = {access} if w1c else set()
    shift = 16 if double else 0
    return build, log, apb, records, upsets, {count: 1}, clears, w1cs, counter, flag_bit, shift


def run_meet(build, log, apb, records, upsets, pins):
    return L1Model(build, log, sorted(apb), [BCR_EDGE], [FIRST_STROBE], lambda epoch, t: t % 40,
                   lambda epoch, n: records(n), upsets, pins).run()


def test_l1_meet(expect):
    mask_from = 19
    phases = ("setup", "first_access", "completing")
    for phase in (-1, 0, 1):
        for w1c in (False, True):
            write = "w1c" if w1c else "clear"

            # refused L1As
            build, log, apb, counts, clears, w1cs, end, ready = ovf_meet_run(phase, w1c)
            seen = stepped(end, counts, clears, w1cs)
            read_at = FIRST_STROBE + 11 * 30
            reads = [(read_at + 2, False, 0x300C, seen[read_at][0], 0, 0),
                     (read_at + 7, False, 0x3010, seen[read_at + 5][1], 0, 0)]
            expect(seen[read_at][0] == (2 if w1c else int(phase >= 0)), f"stepped L1_OVF, {write} phase {phase}")
            model = run_meet(build, log, apb + reads, record, (), pins_of(seen, mask_from, ready))
            expect(not model.errors, f"overflow meets {write} in phase {phase}: {model.errors[:3]}")
            if w1c and phase == 1:
                # the flag reads 0 in the completing cycle, so irq held high there is an error
                kept = run_meet(build, log, apb + reads, record, (),
                                pins_of(seen, mask_from, ready, min(w1cs) + 1))
                expect(kept.error_count.get("irq", 0) > 0, "model misses irq held through a W1C")
            name = f"meet_ovf_{write}_{phases[phase + 1]}"
            expect(model.cover[name] == 1, f"cover point {name}")
            if not w1c and phase == 0:
                # the rule of the release before: a refusal of the first access cycle is lost
                old = stepped(end, counts, clears, w1cs, clear_first=False)
                bad = [(read_at + 2, False, 0x300C, old[read_at][0], 0, 0)]
                model = run_meet(build, log, apb + bad, record, (), pins_of(seen, mask_from, ready))
                expect(model.error_count.get("register", 0) > 0, "model misses a refusal lost with the clear")
            if w1c and phase == -1:
                late = pins_of(seen, mask_from, ready)
                late.irq = [(late.irq[0][0], late.irq[0][1])] + [(c + 1, v) for c, v in late.irq[1:]]
                model = run_meet(build, log, apb, record, (), late)
                expect(model.error_count.get("irq", 0) > 0, "model misses irq one cycle late")

            # codeword and parity errors
            for kind in ("corrected", "uncorrectable", "parity"):
                (build, log, apb, records, upsets, counts, clears, w1cs, counter, flag_bit,
                 shift) = ecc_meet_run(kind, phase, w1c)
                seen = stepped(log.end + 1, counts, clears, w1cs)
                read_at = FIRST_STROBE + 11 * 20
                reads = [(read_at + 2, False, counter, seen[read_at][0] << shift, 0, 0),
                         (read_at + 7, False, 0x3010, seen[read_at + 5][1] << flag_bit, 0, 0)]
                pins = pins_of(seen, mask_from, [(1, 1)])
                model = run_meet(build, log, apb + reads, records.get, upsets, pins)
                expect(not model.errors, f"{kind} meets {write} in phase {phase}: {model.errors[:3]}")
                name = f"meet_{kind}_{write}_{phases[phase + 1]}"
                expect(model.cover[name] == 1, f"cover point {name}")
                if not w1c:
                    bad = [(read_at + 2, False, counter, (1 - seen[read_at][0]) << shift, 0, 0)]
                    model = run_meet(build, log, apb + bad, records.get, upsets, pins)
                    expect(model.error_count.get("register", 0) > 0, f"model misses a wrong {kind} count")

    # two refusals, counted in the first access and the completing cycle
    build, log, apb, counts, clears, w1cs, end, ready = ovf_meet_run(0, False, both=True)
    seen = stepped(end, counts, clears, w1cs)
    read_at = FIRST_STROBE + 11 * 30
    model = run_meet(build, log, apb + [(read_at + 2, False, 0x300C, 2, 0, 0)], record, (),
                     pins_of(seen, mask_from, ready))
    expect(not model.errors and seen[read_at][0] == 2, f"two refusals after the clear: {model.errors[:3]}")
    expect(model.cover["meet_ovf_clear_both"] == 1, "cover point meet_ovf_clear_both")
