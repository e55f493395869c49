"""Level-1 pipeline and readout of the reference model, from doc/interface.rst."""

import bisect
import heapq
import os
from collections import defaultdict

import numpy as np

from smp_model import CYC_PER_XING, TX1_PLAYBACK, TX1_XL_USED, TX_NOT_ISO, tx_frames
from smp_regs import IRQ_MASK_BITS, REG_IRQ_MASK, inj_refused

# REGISTERS
REG_IRQ_STATUS = 0x0038
REG_L1_CFG = 0x3000
REG_L1_STATUS = 0x3004
REG_L1_EVCNT = 0x3008
REG_L1_OVF = 0x300C
REG_L1_STICKY = 0x3010
REG_L1_ECC_CNT = 0x3014
REG_L1_PAR_CNT = 0x3018
REG_L1_ECC_ADDR = 0x301C
REG_L1_INJ = 0x3020
REG_L1_CMD = 0x3024
L1_REGISTERS = {REG_L1_CFG, REG_L1_STATUS, REG_L1_EVCNT, REG_L1_OVF, REG_L1_STICKY, REG_L1_ECC_CNT,
                REG_L1_PAR_CNT, REG_L1_ECC_ADDR, REG_L1_INJ, REG_L1_CMD}
L1_INJ_MASK = 0x0007FFFF  # BIT, BIT2, COL, WORD, DOUBLE
IRQ_L1_BITS = 0x780
L1_CFG_RESET = 0x00006164
L1_CFG_MASK = 0x0000737F

# READOUT
DEPTH = 8
FILLED_CROSSING = 130
EVENT_MASK = 0xFFFFFF
OVF_MAX = 0xFFFF
HEADER_FIELDS = (("event", 0, 24), ("bc", 24, 12), ("window", 36, 2), ("latency", 40, 7),
                 ("lost", 48, 1), ("unwritten", 49, 1), ("corrected", 50, 1), ("uncorrectable", 51, 1))
HEADER_PLAYBACK = 52  # OR of the playback bits of the records of the window
HEADER_USED = sum(((1 << width) - 1) << low for _, low, width in HEADER_FIELDS) | (1 << HEADER_PLAYBACK)
# A register read samples its state somewhere between its setup phase and its last access
# cycle, which the specification does not pin down, so these cycles before the logged edge
# are accepted.
READ_SPAN = (1, 4)
# BUSY_THR takes effect at a cycle the specification does not state, so either threshold
# is accepted from the write until the end of the next crossing.
THR_SPAN = 2 * CYC_PER_XING
MAX_REPORTED = 20

# An APB transfer logged at edge e has its setup cycle at e - 3, its first access cycle at
# e - 2 and its completing cycle at e - 1. A counter clear or W1C is applied at the end of
# the first access cycle, ahead of the events counted in that cycle.
FIRST_ACCESS = 2
COMPLETING = 1
MEET_PHASES = {-1: "setup", 0: "first_access", 1: "completing"}
IRQ_FLAG_LSB = 7  # L1_STICKY bit n drives IRQ_STATUS bit 7 + n


def l1_register(addr):
    return (addr & 0xFFFC) in L1_REGISTERS


def merge(old, data, strb):
    value = old
    for byte in range(4):
        if strb & (1 << byte):
            mask = 0xFF << (8 * byte)
            value = (value & ~mask) | (data & mask)
    return value & 0xFFFFFFFF


def cfg_fields(value):
    return value & 0x7F, (value >> 8) & 3, (value >> 12) & 7


def cfg_legal(value):
    latency, window, threshold = cfg_fields(value)
    return 1 <= window <= 3 and window + 1 <= latency and 1 <= threshold <= 7


def header_word(event, bc, window, latency, lost, unwritten, corrected=False, uncorrectable=False, playback=False):
    return ((event & EVENT_MASK) | ((bc & 0xFFF) << 24) | (window << 36) | (latency << 40)
            | (int(lost) << 48) | (int(unwritten) << 49) | (int(corrected) << 50) | (int(uncorrectable) << 51)
            | (int(playback) << HEADER_PLAYBACK))


def record_beats(build, tx0, tx1):
    beats = list(tx0[:8]) + [tx1[0], tx1[1]]
    if build.nl > 64:
        beats.append(tx1[2])
    return beats


def beats_per_record(build):
    return 11 if build.nl > 64 else 10


# SEC-DED CODE
DATA_W = 247
CHECK_W = 8
COL_W = 256
CHECK_LSB = DATA_W
PARITY_BIT = COL_W - 1
DATA_MASK = (1 << DATA_W) - 1
CNT_MAX = 0xFFFF
CLEAN, CORRECTED, UNCORRECTABLE = 0, 1, 2
ECC_NAMES = {CORRECTED: "corrected", UNCORRECTABLE: "uncorrectable"}  # L1_STICKY bit = outcome

# data bit j sits at the j-th codeword position that is not a power of two
POSITIONS = [p for p in range(1, DATA_W + CHECK_W + 1) if p & (p - 1)]
POSITION_BIT = {p: j for j, p in enumerate(POSITIONS)}
assert len(POSITIONS) == DATA_W

# XOR of the positions of the set data bits, by byte of the data
_SYNDROME_TABLE = []
for _byte in range((DATA_W + 7) // 8):
    _row = []
    for _value in range(256):
        acc = 0
        for _b in range(8):
            j = 8 * _byte + _b
            if j < DATA_W and (_value >> _b) & 1:
                acc ^= POSITIONS[j]
        _row.append(acc)
    _SYNDROME_TABLE.append(_row)


def data_syndrome(data):
    acc = 0
    for row in _SYNDROME_TABLE:
        acc ^= row[data & 0xFF]
        data >>= 8
    return acc


def secded_encode(data):
    """Column of 256 bits: data 246:0, h 254:247, P 255."""
    data &= DATA_MASK
    column = data | (data_syndrome(data) << CHECK_LSB)
    return column | ((column.bit_count() & 1) << PARITY_BIT)


def secded_decode(column):
    """Data as passed on and the outcome of one codeword read."""
    data = column & DATA_MASK
    syndrome = ((column >> CHECK_LSB) & 0xFF) ^ data_syndrome(data)
    overall = column.bit_count() & 1
    if not overall:
        return data, (CLEAN if syndrome == 0 else UNCORRECTABLE)
    if syndrome == 0 or not syndrome & (syndrome - 1):
        return data, CORRECTED
    if syndrome not in POSITION_BIT:
        return data, UNCORRECTABLE
    return data ^ (1 << POSITION_BIT[syndrome]), CORRECTED


def flip_mask(bits):
    mask = 0
    for bit in bits:
        mask ^= 1 << bit
    return mask


# RECORD LAYOUT IN THE PIPELINE MEMORY
class RecordLayout:
    """Record words, codeword columns and record beats of one build."""

    def __init__(self, build):
        self.build = build
        self.large = build.nl > 64
        ncand = build.ncand
        self.idx_w = 9 if ncand > 256 else 8 if ncand > 128 else 7 if ncand > 64 else 6 if ncand > 32 else 5
        self.rec_w = 17 + self.idx_w
        self.idxn_lsb = 13
        self.pairs0 = 8 if self.large else 3
        self.pair_w = 2 * self.rec_w
        self.mult_lsb = self.pair_w * self.pairs0
        self.bcid_lsb = self.mult_lsb + 45
        # The used-link map follows the BCID in word 0 of the small build, and starts word 1 of the
        # large build after its pairs, of which there are none.
        map_word = 1 if self.large else 0
        self.map_at = (map_word, self.pair_w * (8 - self.pairs0) if self.large else self.bcid_lsb + 12)
        # The exchange-used bits, lower end first, and the playback bit close word 0.
        self.used_lsb = self.bcid_lsb + 12 if self.large else self.map_at[1] + build.nl
        self.playback_at = self.used_lsb + 2
        if self.large:
            self.word_bits = (self.playback_at + 1, self.map_at[1] + build.nl)
        else:
            self.word_bits = (self.playback_at + 1, self.pair_w * (8 - self.pairs0))
        # codeword columns of each record word, large word 1 column 1 holds no data
        self.columns = tuple(tuple(range((bits + DATA_W - 1) // DATA_W)) for bits in self.word_bits)
        # record word of each beat, and the first beat of each word, where its parity is checked
        self.beat_word = tuple([0 if pair < self.pairs0 else 1 for pair in range(8)] + [0, map_word]
                               + ([map_word] if self.large else []))
        self.first_beat = tuple(self.beat_word.index(word) for word in (0, 1))

    def cand_record(self, field):
        pt = (field >> 8) & 0xF
        if pt == 0:
            return 0
        index = (field >> 16) & 0x1FF
        not_iso = (field >> TX_NOT_ISO) & 1
        return ((field & 0xFF) | (((field >> 12) & 0xF) << 8) | (not_iso << 12)
                | ((~index & ((1 << self.idx_w) - 1)) << self.idxn_lsb) | (pt << (self.idxn_lsb + self.idx_w)))

    def cand_field(self, record):
        """TX0 field of a stored candidate record, zero unless its pt is nonzero."""
        pt = (record >> (self.idxn_lsb + self.idx_w)) & 0xF
        if pt == 0:
            return 0
        index = ~(record >> self.idxn_lsb) & ((1 << self.idx_w) - 1)
        return ((record & 0xFF) | (pt << 8) | (((record >> 8) & 0xF) << 12) | (index << 16)
                | (((record >> 12) & 1) << TX_NOT_ISO))

    def pair_bits(self, tx_word):
        return self.cand_record(tx_word & 0xFFFFFFFF) | (self.cand_record(tx_word >> 32) << self.rec_w)

    def pair_word(self, bits):
        mask = (1 << self.rec_w) - 1
        return self.cand_field(bits & mask) | (self.cand_field((bits >> self.rec_w) & mask) << 32)

    def words_of(self, tx0, tx1):
        """Record words 0 and 1 of a crossing from its TX frames."""
        words = [0, 0]
        for pair in range(8):
            bits = self.pair_bits(tx0[pair])
            if pair < self.pairs0:
                words[0] |= bits << (self.pair_w * pair)
            else:
                words[1] |= bits << (self.pair_w * (pair - self.pairs0))
        words[0] |= (tx1[0] & ((1 << 45) - 1)) << self.mult_lsb
        words[0] |= ((tx1[0] >> 52) & 0xFFF) << self.bcid_lsb
        link_map = (tx1[1] | (tx1[2] << 64)) & ((1 << self.build.nl) - 1)
        words[self.map_at[0]] |= link_map << self.map_at[1]
        words[0] |= ((tx1[0] >> TX1_XL_USED) & 3) << self.used_lsb
        words[0] |= ((tx1[0] >> TX1_PLAYBACK) & 1) << self.playback_at
        return words[0], words[1]

    def beats_of(self, word0, word1):
        pair_mask = (1 << self.pair_w) - 1
        beats = []
        for pair in range(8):
            if pair < self.pairs0:
                bits = (word0 >> (self.pair_w * pair)) & pair_mask
            else:
                bits = (word1 >> (self.pair_w * (pair - self.pairs0))) & pair_mask
            beats.append(self.pair_word(bits))
        mult = (word0 >> self.mult_lsb) & ((1 << 45) - 1)
        bcid = (word0 >> self.bcid_lsb) & 0xFFF
        used = (word0 >> self.used_lsb) & 3
        playback = (word0 >> self.playback_at) & 1
        beats.append(mult | (used << TX1_XL_USED) | (playback << TX1_PLAYBACK) | (bcid << 52))
        link_map = ((word0, word1)[self.map_at[0]] >> self.map_at[1]) & ((1 << self.build.nl) - 1)
        beats.append(link_map & (2**64 - 1))
        if self.large:
            beats.append(link_map >> 64)
        return beats

    @staticmethod
    def column_data(col, value):
        return (value >> (DATA_W * col)) & DATA_MASK

    def read_word(self, word, value, flips):
        """Word as passed on by the decoder and the outcome of each of its codewords.

        flips: {col: column bits flipped ahead of the decoder}."""
        out = value
        outcomes = {}
        for col in self.columns[word]:
            bits = flips.get(col)
            if not bits:
                outcomes[col] = CLEAN
                continue
            data = self.column_data(col, value)
            decoded, outcomes[col] = secded_decode(secded_encode(data) ^ flip_mask(bits))
            out ^= (data ^ decoded) << (DATA_W * col)
        return out, outcomes


# READOUT LOG
class ReadoutLog:
    """Port samples of one run: resets, TTC pulses, transferred beats and busy."""

    def __init__(self):
        self.resets = []  # (cycle, level) at every change, first sample included
        self.l1a = []
        self.ecr = []
        self.beats = []  # (cycle, data, last)
        self.busy = []  # (cycle, level) at every change
        self.end = None

    @classmethod
    def load(cls, path):
        log = cls()
        with open(path) as text:
            for line in text:
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "rst":
                    log.resets.append((int(fields[1]), int(fields[2])))
                elif kind == "l1a":
                    log.l1a.append(int(fields[1]))
                elif kind == "ecr":
                    log.ecr.append(int(fields[1]))
                elif kind == "beat":
                    log.beats.append((int(fields[1]), int(fields[2], 16), int(fields[3])))
                elif kind == "busy":
                    log.busy.append((int(fields[1]), int(fields[2])))
                elif kind == "end":
                    log.end = int(fields[1])
                else:
                    raise ValueError(f"unparsed line in ro.log: {line.strip()}")
        if log.end is None:
            raise ValueError("ro.log has no end record")
        if not log.resets or not log.busy:
            raise ValueError("ro.log has no reset or busy sample")
        return log


class PinsLog:
    """irq and ro_tready of a run, (cycle, level) at every change, written by tests that check irq."""

    def __init__(self):
        self.irq = []
        self.ready = []
        self.ready_starts = []

    @classmethod
    def load(cls, path):
        if not os.path.exists(path):
            return None
        pins = cls()
        with open(path) as text:
            for line in text:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] not in ("irq", "ready") or len(fields) != 3:
                    raise ValueError(f"unparsed line in pins.log: {line.strip()}")
                getattr(pins, fields[0]).append((int(fields[1]), int(fields[2])))
        pins.ready_starts = [cycle for cycle, _ in pins.ready]
        return pins


class Epoch:
    """Time from one release of rst_sys_n to the next assertion."""

    def __init__(self, release, stop):
        self.release = release  # first cycle sampled out of reset
        self.stop = stop  # first cycle sampled in reset again, or the end
        self.run_from = None  # first cycle after the BCR that started the timing unit
        self.first_strobe = None
        self.cut = False
        self.index = 0


class Event:
    __slots__ = ("cycle", "crossing", "number", "latency", "window", "lost", "unwritten", "beats",
                 "known", "first", "last", "header", "corrected", "uncorrectable", "flips")

    def __init__(self, cycle, crossing, number, latency, window, lost):
        self.cycle = cycle
        self.crossing = crossing
        self.number = number
        self.latency = latency
        self.window = window
        self.lost = lost
        self.unwritten = crossing - latency < 0
        self.beats = None
        self.known = None
        self.first = None
        self.last = None
        self.header = None
        self.corrected = False
        self.uncorrectable = False
        self.flips = {}  # (record, word) -> {col: column bits flipped ahead of the decoder}


# ERROR PROTECTION TIMELINE
# Record k, word w of the window of an L1A in crossing t is read from the pipeline memory in
# cycle READ_CYCLE + 2k + w of crossing t + 1, written to the derandomizer data memory
# DR_DELAY cycles later and counted in the cycle after that write.
READ_CYCLE = 2
DR_DELAY = 2
COUNT_DELAY = 1
# record n, word w is written to the pipeline memory in cycle 9 + w of crossing n + 2
WRITE_CYCLE = 9
PIPE_WORDS = 128


class EccState:
    __slots__ = ("corrected", "uncorrectable", "addr", "sticky_corrected", "sticky_uncorrectable",
                 "inj_pend", "par_pend", "inj")

    def __init__(self):
        self.corrected = 0
        self.uncorrectable = 0
        self.addr = 0
        self.sticky_corrected = False
        self.sticky_uncorrectable = False
        self.inj_pend = None  # (bits, col, word) of an armed flip
        self.par_pend = None  # (col, word) of an armed parity flip
        self.inj = 0

    def copy(self):
        other = EccState()
        for name in self.__slots__:
            setattr(other, name, getattr(self, name))
        return other


def inj_flip(value):
    bits = {value & 0xFF}
    if (value >> 18) & 1:
        bits.add((value >> 8) & 0xFF)
    return frozenset(bits), (value >> 16) & 1, (value >> 17) & 1


class EccEpoch:
    """Armed flips, macro upsets, counters, flags and the last-error address of one epoch."""

    def __init__(self, model, epoch, events, beats):
        self.model = model
        self.build = model.build
        self.layout = model.layout
        self.epoch = epoch
        self.events = events
        self.beats = beats
        self.changes = []  # (first cycle, EccState)
        self.parity = []  # (earliest, latest or None) cycles of the count of one parity error
        self.par_clears = []  # first access cycles of the L1_PAR_CNT clears
        self.par_w1c = []  # first access cycles of the W1C writes of PARITY
        self.upset_reads = {}
        self.starts = []
        self.armed_at = None  # completing cycle of the last INJ command
        self.count_cycle = {CORRECTED: None, UNCORRECTABLE: None}  # last counting cycle of each kind
        self.last_clear = None  # first access cycle of the last L1_ECC_CNT clear
        self.clear_meets = set()  # cycles of it with a count, 0 first access and 1 completing
        self.last_w1c = (None, 0)  # first access cycle and data of the last W1C of L1_STICKY
        self.w1c_meets = set()
        self.dips = []  # (flag bit, first access cycle) of a W1C met in its completing cycle

    def crossing_cycle(self, crossing, cycle):
        return self.epoch.first_strobe + CYC_PER_XING * crossing + cycle

    def upset_bits(self, crossing, word, col, read):
        """Column bits flipped in the macro after the record was written and by the read."""
        written = self.crossing_cycle(crossing + 2, WRITE_CYCLE + word)
        addr = 2 * (crossing % PIPE_WORDS) + word
        bits = set()
        cycles, entries = self.model.upset_index.get((addr, col), ((), ()))
        for pos in range(bisect.bisect_right(cycles, written), bisect.bisect_right(cycles, read)):
            bits ^= {entries[pos][3]}
            self.model.upsets_read.add(entries[pos])
        return bits

    def run(self):
        model = self.model
        epoch = self.epoch
        if epoch.first_strobe is None:
            self.changes.append((epoch.release, EccState()))
            self.starts.append(epoch.release)
            return self
        queue = []
        seq = 0

        def push(cycle, priority, kind, payload):
            nonlocal seq
            heapq.heappush(queue, (cycle, priority, seq, kind, payload))
            seq += 1

        for event in self.events:
            for k in range(event.window):
                crossing = event.crossing - event.latency + k
                if crossing < 0:
                    continue
                for word in (0, 1):
                    read = self.crossing_cycle(event.crossing + 1, READ_CYCLE + 2 * k + word)
                    if read < epoch.stop:
                        push(read, 0, "read", (event, k, word, crossing))
        for edge, write, addr, data, strb, slverr in model.apb:
            cycle = edge - COMPLETING
            access = edge - FIRST_ACCESS
            if not write or not epoch.release <= cycle < epoch.stop:
                continue
            word = addr & 0xFFFC
            if word == REG_L1_INJ:
                push(cycle, 1, "inj", (edge, data, strb, slverr))
            elif word == REG_L1_CMD and strb & 1:
                push(cycle, 1, "cmd", data)
            elif word == REG_L1_STICKY and strb & 1:
                push(access, 1, "w1c", data)
            elif word == REG_L1_ECC_CNT and strb:
                push(access, 1, "clear", None)
            elif word == REG_L1_PAR_CNT and strb:
                self.par_clears.append(access)

        state = EccState()
        self.changes.append((epoch.release, state.copy()))
        self.starts.append(epoch.release)
        while queue:
            cycle, _, _, kind, payload = heapq.heappop(queue)
            if cycle >= epoch.stop:
                continue
            if kind == "read":
                self.read(state, cycle, push, *payload)
            elif kind == "drwrite":
                self.dr_write(state, cycle, *payload)
            elif kind == "count":
                self.count(state, cycle, *payload)
            elif kind == "inj":
                self.inj_write(state, cycle, *payload)
            elif kind == "cmd":
                if payload & 1:
                    state.inj_pend = inj_flip(state.inj)
                    self.armed_at = cycle
                    model.cover["ecc_inj_armed"] += 1
                if payload & 2:
                    _, col, word = inj_flip(state.inj)
                    state.par_pend = (col, word)
                    model.cover["ecc_par_armed"] += 1
            elif kind == "w1c":
                # errors of this cycle and the next are counted after it
                for outcome in (CORRECTED, UNCORRECTABLE):
                    if payload & (1 << outcome) and self.count_cycle[outcome] == cycle - 1:
                        model.cover[f"meet_{ECC_NAMES[outcome]}_w1c_setup"] += 1
                if payload & 2:
                    state.sticky_corrected = False
                if payload & 4:
                    state.sticky_uncorrectable = False
                if payload & 8:
                    self.par_w1c.append(cycle)
                self.last_w1c = (cycle, payload)
                self.w1c_meets = set()
            elif kind == "clear":
                if state.corrected == CNT_MAX or state.uncorrectable == CNT_MAX:
                    model.cover["ecc_cnt_cleared_at_max"] += 1
                for outcome in (CORRECTED, UNCORRECTABLE):
                    if self.count_cycle[outcome] == cycle - 1:
                        model.cover[f"meet_{ECC_NAMES[outcome]}_clear_setup"] += 1
                state.corrected = 0
                state.uncorrectable = 0
                self.last_clear = cycle
                self.clear_meets = set()
            self.changes.append((cycle + 1, state.copy()))
            self.starts.append(cycle + 1)
        if epoch.cut and (state.inj_pend is not None or state.par_pend is not None):
            model.cover["ecc_pending_dropped_by_reset"] += 1
        self.parity_meets()
        return self

    def read(self, state, cycle, push, event, k, word, crossing):
        model = self.model
        flips = {}
        injected = False
        if state.inj_pend is not None and state.inj_pend[2] == word:
            bits, col, _ = state.inj_pend
            flips[col] = set(bits)
            state.inj_pend = None
            injected = True
            first_read = self.crossing_cycle(event.crossing + 1, READ_CYCLE)
            if k > 0 and self.armed_at >= first_read:
                model.cover["ecc_flip_taken_mid_copy"] += 1
        upset = False
        for col in self.layout.columns[word]:
            bits = self.upset_bits(crossing, word, col, cycle)
            if bits:
                flips[col] = flips.get(col, set()) ^ bits
                upset = True
        if flips:
            event.flips[(k, word)] = flips
            if any(len(bits) >= 3 for bits in flips.values()):
                model.cover["ecc_three_flips"] += 1
        _, outcomes = self.layout.read_word(word, 0, flips)
        errors = []
        for col, outcome in sorted(outcomes.items()):
            if outcome == CLEAN:
                continue
            errors.append((col, outcome))
            kind = "corrected" if outcome == CORRECTED else "uncorrectable"
            if outcome == CORRECTED:
                event.corrected = True
            else:
                event.uncorrectable = True
            model.cover[f"ecc_{kind}"] += 1
            model.cover[f"ecc_{kind}_word{word}_col{col}"] += 1
            if injected:
                model.cover[f"ecc_injected_{kind}"] += 1
                if outcome == CORRECTED and not upset and len(flips[col]) == 1:
                    model.single_bits[(word, col)] |= flips[col]
            if upset:
                model.cover[f"ecc_upset_{kind}"] += 1
        if injected and not errors:
            model.cover["ecc_injected_cancelled"] += 1
        if upset:
            model.cover["ecc_upset_read"] += 1
            key = (crossing, word)
            self.upset_reads[key] = self.upset_reads.get(key, 0) + 1
            if self.upset_reads[key] > 1:
                model.cover["ecc_upset_read_again"] += 1
        push(cycle + DR_DELAY, 0, "drwrite", (event, k, word))
        if errors:
            push(cycle + DR_DELAY + COUNT_DELAY, 2, "count", (crossing, word, errors))

    def dr_write(self, state, cycle, event, k, word):
        if state.par_pend is None or state.par_pend[1] != word:
            return
        state.par_pend = None
        self.model.cover["ecc_parity_flipped"] += 1
        earliest = cycle + 1
        latest = None
        if event.first is not None:
            pos = event.first + 1 + k * self.model.rb + self.layout.first_beat[word]
            if pos < len(self.beats):
                latest = self.beats[pos][0]
                # The error is counted in the first cycle in which the beat is offered. That
                # is after the beat before it has left and after the last cycle with ro_tready
                # high, because an offered beat would have left then.
                earliest = max(earliest, self.beats[pos - 1][0] + 1)
                ready = self.model.ready_high_before(latest)
                if ready is not None:
                    earliest = max(earliest, ready + 1)
        self.parity.append((earliest, latest))

    def count(self, state, cycle, crossing, word, errors):
        cover = self.model.cover
        for col, outcome in errors:
            self.count_cycle[outcome] = cycle
            name = ECC_NAMES[outcome]
            if self.last_clear is not None and cycle - self.last_clear in (0, 1):
                offset = cycle - self.last_clear
                cover[f"meet_{name}_clear_{MEET_PHASES[offset]}"] += 1
                cover["ecc_cnt_clear_meets_count"] += 1
                self.clear_meets.add(offset)
                if self.clear_meets == {0, 1}:
                    cover["meet_ecc_clear_both"] += 1
            access, data = self.last_w1c
            if access is not None and cycle - access in (0, 1) and data & (1 << outcome):
                offset = cycle - access
                cover[f"meet_{name}_w1c_{MEET_PHASES[offset]}"] += 1
                cover["ecc_w1c_meets_count"] += 1
                self.w1c_meets.add(offset)
                if self.w1c_meets == {0, 1}:
                    cover["meet_ecc_w1c_both"] += 1
                if offset == 1:
                    self.dips.append((outcome, access))
            if outcome == CORRECTED:
                if state.corrected == CNT_MAX:
                    self.model.cover["ecc_corrected_saturated"] += 1
                state.corrected = min(CNT_MAX, state.corrected + 1)
                state.sticky_corrected = True
            else:
                if state.uncorrectable == CNT_MAX:
                    self.model.cover["ecc_uncorrectable_saturated"] += 1
                state.uncorrectable = min(CNT_MAX, state.uncorrectable + 1)
                state.sticky_uncorrectable = True
        col, outcome = errors[-1]
        state.addr = (crossing % PIPE_WORDS) | (word << 8) | (col << 9) | (int(outcome == UNCORRECTABLE) << 12)

    def pend_at(self, cycle):
        state = self.state_at(cycle)
        return state.inj_pend is not None or state.par_pend is not None

    def inj_write(self, state, cycle, edge, data, strb, slverr):
        model = self.model
        value = merge(state.inj, data, strb) & L1_INJ_MASK
        pend = {self.pend_at(c) for c in (cycle - 2, cycle - 1)}
        pend.add(state.inj_pend is not None or state.par_pend is not None)
        refuse = {p or inj_refused(self.build, value) for p in pend}
        if slverr not in refuse:
            model.error("register", f"L1_INJ write {data:#010x} strb {strb:x} at edge {edge} over "
                        f"{state.inj:#x}: PSLVERR {slverr}, expected {int(refuse.pop())}")
        elif len(refuse) > 1:
            model.cover["l1_inj_race"] += 1
        if slverr:
            model.cover["l1_inj_refused_pending" if any(pend) and not inj_refused(self.build, value)
                        else "l1_inj_refused"] += 1
        else:
            state.inj = value
            model.cover["l1_inj_written"] += 1

    # STATE FOR REGISTER READS
    def state_at(self, cycle):
        pos = bisect.bisect_right(self.starts, cycle) - 1
        return self.changes[max(pos, 0)][1]

    def parity_span(self, cycle, clears):
        """Parity errors seen in this cycle, as (fewest, most). An error is seen from the cycle
        after its counting cycle, and a clear in first access cycle A removes those counted
        before A."""
        last = max((c for c in clears if c < cycle), default=None)
        low = high = 0
        for earliest, latest in self.parity:
            if earliest >= cycle:
                continue
            if latest is not None and latest < cycle and (last is None or earliest >= last):
                low += 1
            if last is None or latest is None or latest >= last:
                high += 1
        return min(low, CNT_MAX), min(high, CNT_MAX)

    def parity_meets(self):
        """Cover points of parity errors counted around a clear or a W1C of PARITY."""
        cover = self.model.cover
        for earliest, latest in self.parity:
            for write, accesses in (("clear", self.par_clears), ("w1c", self.par_w1c)):
                for access in accesses:
                    if latest == earliest and latest - access in MEET_PHASES:
                        cover[f"meet_parity_{write}_{MEET_PHASES[latest - access]}"] += 1
                    if write == "w1c" and earliest <= access + 1 and (latest is None or latest >= access + 1):
                        self.dips.append((3, access))


# MODEL
class L1Model:
    """Predicts the readout from the TTC samples, L1_CFG, the resets and the model's own TX frames.

    bc_of(epoch, crossing) gives the bunch counter of a crossing, record_of(epoch, crossing) the
    expected (TX0, TX1) words of its record or None where the model cannot predict them.
    apb is a list of (edge, write, addr, data, strb, slverr) in time order.
    """

    def __init__(self, build, log, apb, bcr_edges, strobe_starts, bc_of, record_of, upsets=(), pins=None):
        self.build = build
        self.layout = RecordLayout(build)
        self.upsets = sorted(upsets)  # (cycle, address, column, bit) flipped in the pipeline macro
        self.upsets_read = set()
        grouped = defaultdict(list)
        for entry in self.upsets:
            grouped[(entry[1], entry[2])].append(entry)
        self.upset_index = {key: ([e[0] for e in entries], entries) for key, entries in grouped.items()}
        self.single_bits = defaultdict(set)  # codeword -> column bits injected alone and corrected
        self.ecc = []
        self.log = log
        self.apb = apb
        self.bcr_edges = sorted(bcr_edges)
        self.strobe_starts = sorted(strobe_starts)
        self.bc_of = bc_of
        self.record_of = record_of
        self.rb = beats_per_record(build)
        self.errors = []
        self.error_count = defaultdict(int)
        self.cover = defaultdict(int)
        self.events = []
        self.refused = []
        self.dips = []  # (L1_STICKY bit, first access cycle) of a W1C met in its completing cycle
        self.pins = pins

    def error(self, kind, text):
        self.error_count[kind] += 1
        if self.error_count[kind] <= MAX_REPORTED:
            self.errors.append(f"{kind}: {text}")

    # EPOCHS
    def epochs(self):
        log = self.log
        out = []
        level = None
        start = None
        for cycle, value in log.resets:
            if value == 1 and level != 1:
                start = cycle
            elif value == 0 and level == 1:
                out.append(Epoch(start, cycle))
                out[-1].cut = True
            level = value
        if level == 1:
            out.append(Epoch(start, log.end + 1))
        for index, epoch in enumerate(out):
            epoch.index = index
            for edge in self.bcr_edges:
                if epoch.release <= edge < epoch.stop:
                    epoch.run_from = edge + 1
                    break
            for edge in self.strobe_starts:
                if epoch.run_from is not None and epoch.run_from <= edge < epoch.stop:
                    epoch.first_strobe = edge
                    break
        return out

    # CONFIGURATION
    def config_timeline(self):
        """L1_CFG by cycle of effect, register writes by cycle, and the PSLVERR check."""
        self.cfg_changes = []  # (cycle of the write, value before, value after)
        self.ovf_clears = []
        self.sticky_clears = []
        self.reads = []
        value = L1_CFG_RESET
        resets = [cycle for cycle, level in self.log.resets if level == 0]
        reset_pos = 0
        for edge, write, addr, data, strb, slverr in self.apb:
            cycle = edge - 1
            while reset_pos < len(resets) and resets[reset_pos] <= cycle:
                value = L1_CFG_RESET
                self.cfg_changes.append((resets[reset_pos], None, L1_CFG_RESET))
                reset_pos += 1
            word = addr & 0xFFFC
            if not write:
                self.reads.append((edge, word, data))
                continue
            if word == REG_L1_CFG:
                new = merge(value, data, strb) & L1_CFG_MASK
                legal = cfg_legal(new)
                if slverr != (not legal):
                    self.error("register", f"L1_CFG write {data:#010x} strb {strb:x} at edge {edge} over "
                               f"{value:#010x}: PSLVERR {slverr}, expected {int(not legal)}")
                if legal and new != value:
                    self.cfg_changes.append((cycle, value, new))
                    value = new
                self.cover["l1_cfg_refused" if not legal else "l1_cfg_written"] += 1
            else:
                if l1_register(word) and word != REG_L1_INJ and slverr:
                    self.error("register", f"write {word:#06x} at edge {edge} has PSLVERR")
                if word == REG_L1_OVF and strb:
                    self.ovf_clears.append(edge - FIRST_ACCESS)
                if word == REG_L1_STICKY and (strb & 1) and (data & 1):
                    self.sticky_clears.append(edge - FIRST_ACCESS)
        for cycle in resets[reset_pos:]:
            self.cfg_changes.append((cycle, None, L1_CFG_RESET))

    def cfg_at(self, cycle, epoch):
        """L1_CFG that applies to an L1A in this cycle."""
        value = L1_CFG_RESET
        for write, _, new in self.cfg_changes:
            if write >= cycle:
                break
            if epoch.first_strobe is not None and write >= epoch.first_strobe:
                crossing_end = epoch.first_strobe + CYC_PER_XING * ((write - epoch.first_strobe)
                                                                    // CYC_PER_XING + 1)
                if cycle < crossing_end:
                    break
            value = new
        return value

    def thresholds_at(self, cycle):
        """Accepted BUSY_THR values for busy in the cycle after this one."""
        value = L1_CFG_RESET
        accept = set()
        for write, before, new in self.cfg_changes:
            if write > cycle:
                break
            if before is not None and cycle - write < THR_SPAN:
                accept.add(cfg_fields(before)[2])
            value = new
        accept.add(cfg_fields(value)[2])
        return accept

    # EVENTS
    def run_epoch(self, epoch, beats):
        """Accepts or refuses the L1As of one epoch and maps its beats to events."""
        log = self.log
        first = epoch.first_strobe
        total = []
        cursor = 0
        number = 0
        lost = False
        ovf = 0
        sticky = False
        changes = []  # (cycle, evcnt) from this cycle on
        flag_changes = []  # (cycle, ovf, sticky) from this cycle on
        gap = 0  # L1As refused since the last stored event
        previous = None  # crossing and window of the last L1A, stored or refused
        # A refusal is counted in the cycle after its L1A, so L1As are stamped one cycle before
        # their counting cycle, and so are the clears, which go ahead of the counts of their
        # first access cycle. Both are seen two cycles after their stamp.
        stamps = []
        for cycle in log.ecr:
            if epoch.release <= cycle < epoch.stop:
                stamps.append((cycle, 0, "ecr"))
        for access in self.sticky_clears:
            if epoch.release <= access < epoch.stop:
                stamps.append((access - 1, 1, "sticky"))
        for access in self.ovf_clears:
            if epoch.release <= access < epoch.stop:
                stamps.append((access - 1, 1, "ovf"))
        for cycle in log.l1a:
            if epoch.release <= cycle < epoch.stop:
                stamps.append((cycle, 2, "l1a"))
        stamps.sort()
        last_refusal = None
        clear_at = {"ovf": None, "sticky": None}
        clear_meets = {"ovf": set(), "sticky": set()}
        for cycle, _, kind in stamps:
            if kind == "ecr":
                number = 0
            elif kind in clear_at:
                if last_refusal == cycle - 1:
                    self.cover[f"meet_ovf_{'clear' if kind == 'ovf' else 'w1c'}_setup"] += 1
                clear_at[kind] = cycle
                clear_meets[kind] = set()
                if kind == "sticky":
                    sticky = False
                else:
                    if ovf == OVF_MAX:
                        self.cover["ovf_cleared_at_max"] += 1
                    ovf = 0
            else:
                if epoch.run_from is None or cycle < epoch.run_from:
                    self.cover["l1a_ignored_stopped"] += 1
                    continue
                if first is None or cycle < first:
                    self.cover["l1a_ignored_before_crossing_0"] += 1
                    continue
                crossing = (cycle - first) // CYC_PER_XING
                if previous is not None and previous[0] == crossing:
                    self.error("tb", f"second L1A in crossing {crossing} at cycle {cycle}, which the "
                               "specification does not define")
                latency, window, _ = cfg_fields(self.cfg_at(cycle, epoch))
                stored = 0
                for event in reversed(total):
                    if event.last is not None and event.last < cycle:
                        break
                    if event.cycle < cycle:
                        stored += 1
                if stored >= DEPTH:
                    self.refused.append((cycle, crossing, number))
                    self.cover["l1a_refused"] += 1
                    last_refusal = cycle
                    for write, stamp in clear_at.items():
                        if stamp is None or cycle - stamp not in (0, 1):
                            continue
                        offset = cycle - stamp
                        name = "clear" if write == "ovf" else "w1c"
                        self.cover[f"meet_ovf_{name}_{MEET_PHASES[offset]}"] += 1
                        clear_meets[write].add(offset)
                        if clear_meets[write] == {0, 1}:
                            self.cover[f"meet_ovf_{name}_both"] += 1
                        if write == "sticky" and offset == 1:
                            self.dips.append((0, stamp + 1))
                    if any(e.last == cycle for e in total):
                        self.cover["l1a_refused_as_last_beat_leaves"] += 1
                    if previous is not None and crossing - previous[0] < previous[1]:
                        self.cover["l1a_refused_inside_previous_window"] += 1
                    if epoch.cut and epoch.stop - cycle <= 2 * CYC_PER_XING:
                        self.cover["l1a_refused_before_reset"] += 1
                        if epoch.stop - cycle == 1:
                            self.cover["l1a_refused_last_cycle_before_reset"] += 1
                    if ovf == OVF_MAX:
                        self.cover["ovf_saturated"] += 1
                    ovf = min(OVF_MAX, ovf + 1)
                    sticky = True
                    lost = True
                    gap += 1
                else:
                    event = Event(cycle, crossing, number, latency, window, lost)
                    if lost:
                        self.cover["lost_flag"] += 1
                        if gap > OVF_MAX:
                            self.cover["lost_after_saturation"] += 1
                    lost = False
                    gap = 0
                    count = 1 + window * self.rb
                    event.first = cursor
                    if cursor + count <= len(beats):
                        event.last = beats[cursor + count - 1][0]
                    cursor += count
                    total.append(event)
                    if stored == DEPTH - 1:
                        self.cover["derandomizer_full"] += 1
                number = (number + 1) & EVENT_MASK
                previous = (crossing, window)
            changes.append((cycle + 1, number))
            flag_changes.append((cycle + 2, ovf, sticky))
        return total, changes, flag_changes

    # CHECKS
    def expected_beats(self, epoch, event):
        bc = self.bc_of(epoch, event.crossing)
        head = header_word(event.number, bc if bc is not None else 0, event.window, event.latency, event.lost,
                           event.unwritten, event.corrected, event.uncorrectable)
        beats = [head]
        known = [bc is not None]
        playback = False
        self.playback_known = True
        for k in range(event.window):
            crossing = event.crossing - event.latency + k
            if crossing < 0:
                beats += [0] * self.rb
                known += [True] * self.rb
                self.cover["unwritten_record"] += 1
                continue
            record = self.record_of(epoch, crossing)
            if record is None:
                beats += [0] * self.rb
                known += [False] * self.rb
                self.cover["record_not_predicted"] += 1
                self.playback_known = False
            else:
                playback = playback or bool((record[1][0] >> TX1_PLAYBACK) & 1)
                flipped = [event.flips.get((k, word)) for word in (0, 1)]
                if flipped[0] and event.uncorrectable:
                    # an uncorrectable word 0 may pass either value of the playback bit
                    self.playback_known = False
                if any(flipped):
                    words = list(self.layout.words_of(*record))
                    for word in (0, 1):
                        if flipped[word]:
                            words[word], _ = self.layout.read_word(word, words[word], flipped[word])
                    beats += self.layout.beats_of(*words)
                    self.cover["ecc_record_compared"] += 1
                else:
                    beats += record_beats(self.build, *record)
                known += [True] * self.rb
                self.cover["record_compared"] += 1
                if any((word >> (32 * half + TX_NOT_ISO)) & 1 for word in record[0][:8] for half in (0, 1)):
                    self.cover["record_not_iso"] += 1
        beats[0] |= int(playback) << HEADER_PLAYBACK
        return beats, known

    def check_beats(self, epoch, events, beats):
        cursor = 0
        for pos_event, event in enumerate(events):
            want, known = self.expected_beats(epoch, event)
            got = beats[cursor:cursor + len(want)]
            cursor += len(want)
            if not got:
                if epoch.cut:
                    self.cover["event_dropped_by_reset"] += 1
                    continue
                self.error("readout", f"event {event.number} of the L1A at cycle {event.cycle} never sent")
                continue
            if got[0][0] <= event.cycle:
                self.error("readout", f"event {event.number} starts at cycle {got[0][0]}, not after its L1A "
                           f"at cycle {event.cycle}")
            head = got[0][1]
            for name, low in (("corrected", 50), ("uncorrectable", 51)):
                if not known[0] and (want[0] >> low) & 1 != (head >> low) & 1:
                    self.error("header", f"event of the L1A at cycle {event.cycle} (crossing "
                               f"{event.crossing}): {name} {(head >> low) & 1}, expected {(want[0] >> low) & 1}")
            if (head >> 50) & 1:
                self.cover["header_corrected"] += 1
            if (head >> 51) & 1:
                self.cover["header_uncorrectable"] += 1
            if self.playback_known and (want[0] ^ head) >> HEADER_PLAYBACK & 1:
                self.error("header", f"event of the L1A at cycle {event.cycle} (crossing {event.crossing}): "
                           f"PLAYBACK {(head >> HEADER_PLAYBACK) & 1}, expected {(want[0] >> HEADER_PLAYBACK) & 1}")
            elif self.playback_known and (head >> HEADER_PLAYBACK) & 1:
                self.cover["header_playback"] += 1
            if known[0]:
                for name, low, width in HEADER_FIELDS:
                    e = (want[0] >> low) & ((1 << width) - 1)
                    g = (head >> low) & ((1 << width) - 1)
                    if e != g:
                        self.error("header", f"event of the L1A at cycle {event.cycle} (crossing "
                                   f"{event.crossing}): {name} {g:#x}, expected {e:#x}")
            if head & ~HEADER_USED:
                self.error("header", f"event of the L1A at cycle {event.cycle}: reserved bits set in "
                           f"{head:#018x}")
            for pos, (cycle, data, last) in enumerate(got):
                if pos and known[pos] and data != want[pos]:
                    record, beat = divmod(pos - 1, self.rb)
                    self.error("record", f"event of the L1A at cycle {event.cycle}, record {record} (crossing "
                               f"{event.crossing - event.latency + record}) beat {beat} at cycle {cycle}: "
                               f"{data:#018x}, expected {want[pos]:#018x}")
                should_end = pos == len(want) - 1
                if last != should_end:
                    self.error("tlast", f"event of the L1A at cycle {event.cycle}: beat {pos} of {len(want)} "
                               f"at cycle {cycle} has TLAST {last}")
            if len(got) < len(want):
                if epoch.cut:
                    self.cover["event_cut_by_reset"] += 1
                else:
                    self.error("readout", f"event {event.number} of the L1A at cycle {event.cycle}: "
                               f"{len(got)} of {len(want)} beats sent by the end")
            else:
                self.cover["event_checked"] += 1
                if pos_event == 0 and epoch.index > 0 and all(known):
                    self.cover["first_event_after_reset"] += 1
                if event.unwritten:
                    self.cover["unwritten_flag"] += 1
        if cursor < len(beats):
            extra = beats[cursor]
            self.error("readout", f"{len(beats) - cursor} beat(s) from cycle {extra[0]} belong to no event")

    def check_busy(self, epochs, event_sets):
        log = self.log
        low = log.resets[0][0]
        high = log.end
        size = high - low + 1
        seen = np.zeros(size, dtype=np.int8)
        for pos, (cycle, value) in enumerate(log.busy):
            stop = log.busy[pos + 1][0] if pos + 1 < len(log.busy) else high + 1
            seen[max(cycle, low) - low:max(stop, low) - low] = value
        reset = np.zeros(size, dtype=bool)
        for pos, (cycle, value) in enumerate(log.resets):
            stop = log.resets[pos + 1][0] if pos + 1 < len(log.resets) else high + 1
            reset[cycle - low:stop - low] = value == 0
        stored = np.zeros(size + 1, dtype=np.int32)
        filled = np.zeros(size, dtype=bool)
        for epoch, events in zip(epochs, event_sets):
            for event in events:
                start = event.cycle + 1
                stop = (event.last + 1) if event.last is not None else epoch.stop
                stop = min(stop, epoch.stop, high + 1)
                if start < stop:
                    stored[start - low] += 1
                    stored[stop - low] -= 1
            if epoch.first_strobe is not None:
                begin = epoch.first_strobe + FILLED_CROSSING * CYC_PER_XING
                if begin < epoch.stop:
                    filled[begin - low:min(epoch.stop, high + 1) - low] = True
        stored = np.cumsum(stored)[:size]
        self.stored = stored
        self.filled = filled
        self.low = low
        if stored.max(initial=0) > DEPTH:
            self.error("model", "more than 8 events stored")

        # threshold now and, shortly after an L1_CFG write, the one before it
        thr_now = np.full(size, cfg_fields(L1_CFG_RESET)[2], dtype=np.int32)
        thr_old = thr_now.copy()
        for write, before, new in self.cfg_changes:
            index = max(write - low, 0)
            if index >= size:
                continue
            thr_now[index:] = cfg_fields(new)[2]
            thr_old[index:] = cfg_fields(new)[2]
            if before is not None:
                thr_old[index:min(index + THR_SPAN, size)] = cfg_fields(before)[2]

        # busy in cycle c follows the state at the end of cycle c - 1
        prev_stored = stored[:-1]
        forced = reset[1:] | reset[:-1] | ~filled[:-1]
        want_a = forced | (prev_stored >= thr_now[:-1])
        want_b = forced | (prev_stored >= thr_old[:-1])
        got = seen[1:].astype(bool)
        bad = np.nonzero((got != want_a) & (got != want_b))[0]
        for index in bad[:MAX_REPORTED]:
            cycle = low + 1 + int(index)
            self.error("busy", f"cycle {cycle}: busy {int(got[index])}, expected {int(want_a[index])} "
                       f"({int(prev_stored[index])} events stored at the end of the cycle before, "
                       f"FILLED {int(filled[index])})")
        if len(bad) > MAX_REPORTED:
            self.error_count["busy"] += len(bad) - MAX_REPORTED
        rule = ~forced & want_a & want_b
        self.cover["busy_from_threshold"] += int(np.count_nonzero(rule))
        self.cover["busy_low"] += int(np.count_nonzero(~got))
        self.cover["busy_before_filled"] += int(np.count_nonzero(~reset[:-1] & ~filled[:-1] & got))
        self.cover["derandomizer_full_cycles"] += int(np.count_nonzero(stored == DEPTH))
        return len(bad)

    @staticmethod
    def state_at(cycle, changes, starts, default):
        pos = bisect.bisect_right(starts, cycle) - 1
        if pos < 0:
            return default
        return changes[pos][1:]

    def check_reads(self, epochs, change_sets, flag_sets):
        start_sets = [[c for c, *_ in changes] for changes in change_sets]
        flag_starts = [[c for c, *_ in changes] for changes in flag_sets]
        for edge, word, data in self.reads:
            if word not in L1_REGISTERS and word != REG_IRQ_STATUS:
                continue
            options = set()
            for cycle in range(edge - READ_SPAN[1], edge - READ_SPAN[0] + 1):
                epoch_pos = None
                for pos, epoch in enumerate(epochs):
                    if epoch.release <= cycle < epoch.stop:
                        epoch_pos = pos
                if epoch_pos is None:
                    continue
                epoch = epochs[epoch_pos]
                number, = self.state_at(cycle, change_sets[epoch_pos], start_sets[epoch_pos], (0,))
                ovf, sticky = self.state_at(cycle, flag_sets[epoch_pos], flag_starts[epoch_pos], (0, False))
                ecc_epoch = self.ecc[epoch_pos]
                ecc = ecc_epoch.state_at(cycle)
                parity = {int(n > 0) for n in ecc_epoch.parity_span(cycle, ecc_epoch.par_w1c)}
                pend = (int(ecc.inj_pend is not None) << 6) | (int(ecc.par_pend is not None) << 7)
                flags = (int(ecc.sticky_corrected) << 1) | (int(ecc.sticky_uncorrectable) << 2)
                index = cycle - self.low
                if word == REG_L1_CFG:
                    value = L1_CFG_RESET
                    for write, _, new in self.cfg_changes:
                        if write < cycle:
                            value = new
                    options.add(value)
                elif word == REG_L1_STATUS:
                    events = int(self.stored[index]) if 0 <= index < len(self.stored) else 0
                    filled = bool(self.filled[index]) if 0 <= index < len(self.filled) else False
                    for busy in (0, 1):
                        options.add(events | (busy << 4) | (int(filled) << 5) | pend)
                elif word == REG_L1_EVCNT:
                    options.add(number)
                elif word == REG_L1_OVF:
                    options.add(ovf)
                elif word == REG_L1_STICKY:
                    options.update(int(sticky) | flags | (p << 3) for p in parity)
                elif word == REG_IRQ_STATUS:
                    options.update((int(sticky) << 7) | (flags << 7) | (p << 10) for p in parity)
                elif word == REG_L1_ECC_CNT:
                    options.add(ecc.corrected | (ecc.uncorrectable << 16))
                elif word == REG_L1_ECC_ADDR:
                    options.add(ecc.addr)
                elif word == REG_L1_INJ:
                    options.add(ecc.inj)
                elif word == REG_L1_CMD:
                    options.add(0)
                elif word == REG_L1_PAR_CNT:
                    low, high = ecc_epoch.parity_span(cycle, ecc_epoch.par_clears)
                    options.update(range(low, high + 1))
            if word == REG_IRQ_STATUS:
                data &= 0x80 | IRQ_L1_BITS
            if word == REG_L1_STATUS:
                busy = (data >> 4) & 1
                expected_busy = self.busy_at(edge - 2)
                if busy not in expected_busy:
                    self.error("register", f"L1_STATUS.BUSY {busy} at edge {edge}, port shows "
                               f"{sorted(expected_busy)} around the read")
            if options and data not in options:
                want = " or ".join(f"{v:#x}" for v in sorted(options))
                self.error("register", f"read {word:#06x} at edge {edge}: {data:#x}, expected {want}")
            elif options:
                self.cover[f"read_{word:04x}"] += 1
                if word == REG_L1_OVF and data == OVF_MAX:
                    self.cover["read_300c_max"] += 1
                if word == REG_L1_ECC_CNT and data & 0xFFFF == CNT_MAX:
                    self.cover["read_ecc_corrected_max"] += 1
                if word == REG_L1_ECC_CNT and data >> 16 == CNT_MAX:
                    self.cover["read_ecc_uncorrectable_max"] += 1
                if word == REG_L1_PAR_CNT and data:
                    self.cover["read_par_cnt_nonzero"] += 1
                if word == REG_IRQ_STATUS and data & IRQ_L1_BITS:
                    self.cover["read_irq_l1_ecc"] += 1

    def busy_at(self, cycle):
        values = set()
        for probe in range(cycle - 2, cycle + 2):
            pos = bisect.bisect_right([c for c, _ in self.log.busy], probe) - 1
            values.add(self.log.busy[pos][1] if pos >= 0 else 1)
        return values

    def run(self):
        log = self.log
        self.config_timeline()
        epochs = self.epochs()
        event_sets = []
        change_sets = []
        flag_sets = []
        for epoch in epochs:
            beats = [b for b in log.beats if epoch.release <= b[0] < epoch.stop]
            events, changes, flag_changes = self.run_epoch(epoch, beats)
            self.ecc.append(EccEpoch(self, epoch, events, beats).run())
            self.dips += self.ecc[-1].dips
            self.check_beats(epoch, events, beats)
            event_sets.append(events)
            change_sets.append(changes)
            flag_sets.append(flag_changes)
            self.events += events
        for (word, col), bits in self.single_bits.items():
            if len(bits) == COL_W:
                self.cover[f"ecc_every_single_bit_word{word}_col{col}"] += 1
        self.cover["ecc_upset_not_read"] += len(self.upsets) - len(self.upsets_read)
        outside = [b for b in log.beats if not any(e.release <= b[0] < e.stop for e in epochs)]
        if outside:
            self.error("readout", f"beat transferred in reset at cycle {outside[0][0]}")
        self.check_busy(epochs, event_sets)
        self.check_reads(epochs, change_sets, flag_sets)
        if self.pins is not None:
            self.check_irq(epochs, flag_sets)
        return self

    # IRQ PIN
    def ready_high_before(self, cycle):
        """Last cycle before this one with ro_tready high, or None where pins.log does not tell."""
        if self.pins is None or not self.pins.ready or cycle <= self.pins.ready[0][0]:
            return None
        starts = self.pins.ready_starts
        pos = bisect.bisect_right(starts, cycle - 1) - 1
        start, level = self.pins.ready[pos]
        if level:
            return cycle - 1
        return start - 1 if pos > 0 else None

    def flag_arrays(self, epochs, flag_sets, low, size):
        """L1_STICKY bits that must be and may be set in each cycle, before the W1C writes whose
        completing cycle meets an event of their kind are widened."""
        must = np.zeros((4, size), dtype=bool)
        may = np.zeros((4, size), dtype=bool)

        def fill(bit, begin, stop, value):
            begin = max(begin - low, 0)
            stop = min(stop - low, size)
            if begin < stop:
                must[bit, begin:stop] = value
                may[bit, begin:stop] = value

        # A parity error sets PARITY from the cycle after its count up to the first access cycle
        # of the first W1C that follows the counting cycle, which is the last cycle it shows.
        def cleared(ecc, epoch, count):
            after = [access for access in ecc.par_w1c if access >= count + 1]
            return min(after) + 1 if after else epoch.stop

        for epoch, flag_changes, ecc in zip(epochs, flag_sets, self.ecc):
            for pos, (start, _, sticky) in enumerate(flag_changes):
                stop = flag_changes[pos + 1][0] if pos + 1 < len(flag_changes) else epoch.stop
                fill(0, start, min(stop, epoch.stop), sticky)
            for pos, (start, state) in enumerate(ecc.changes):
                stop = ecc.changes[pos + 1][0] if pos + 1 < len(ecc.changes) else epoch.stop
                fill(1, start, min(stop, epoch.stop), state.sticky_corrected)
                fill(2, start, min(stop, epoch.stop), state.sticky_uncorrectable)
            for earliest, latest in ecc.parity:
                if latest is not None:
                    begin, stop = max(latest + 1 - low, 0), min(cleared(ecc, epoch, earliest) - low, size)
                    if begin < stop:
                        must[3, begin:stop] = True
                begin = max(earliest + 1 - low, 0)
                stop = min((cleared(ecc, epoch, latest) if latest is not None else epoch.stop) - low, size)
                if begin < stop:
                    may[3, begin:stop] = True
        return must, may

    def check_irq(self, epochs, flag_sets):
        """irq is the registered OR of IRQ_STATUS and IRQ_MASK. It is checked in every cycle in
        which IRQ_MASK holds level-1 bits only, so that flags the model does not hold are out."""
        pins = self.pins
        if not pins.irq:
            self.error("irq", "pins.log has no irq sample")
            return
        low = pins.irq[0][0]
        high = self.log.end
        size = high - low + 1
        if size <= 1:
            return
        seen = np.zeros(size, dtype=bool)
        for pos, (cycle, level) in enumerate(pins.irq):
            stop = pins.irq[pos + 1][0] if pos + 1 < len(pins.irq) else high + 1
            seen[cycle - low:stop - low] = bool(level)

        # IRQ_MASK, seen from the completing cycle of its write, and cleared by rst_sys_n
        mask = np.zeros(size, dtype=np.int64)
        checked = np.zeros(size, dtype=bool)
        for epoch in epochs:
            begin, stop = max(epoch.release - low, 0), min(epoch.stop - low, size)
            if begin < stop:
                checked[begin:stop] = True
        for epoch in epochs:
            value = 0
            for edge, write, addr, data, strb, _ in self.apb:
                cycle = edge - COMPLETING
                if not write or addr & 0xFFFC != REG_IRQ_MASK or not epoch.release <= cycle < epoch.stop:
                    continue
                value = merge(value, data, strb) & IRQ_MASK_BITS
                begin, stop = max(cycle - low, 0), min(epoch.stop - low, size)
                if begin < stop:
                    mask[begin:stop] = value

        must, may = self.flag_arrays(epochs, flag_sets, low, size)
        strict_may = may.copy()
        bits = np.array([1 << (IRQ_FLAG_LSB + n) for n in range(4)], dtype=np.int64)[:, None]
        enabled = (mask[None, :] & bits) != 0
        want_must = np.any(must & enabled, axis=0)
        want_may = np.any(may & enabled, axis=0)
        strict = np.any(strict_may & enabled, axis=0)

        # irq in cycle c follows the cycle before
        use = checked[:-1] & checked[1:] & ((mask[:-1] & ~IRQ_L1_BITS) == 0)
        got = seen[1:]
        bad = np.nonzero(use & ((got & ~want_may[:-1]) | (~got & want_must[:-1])))[0]
        for index in bad[:MAX_REPORTED]:
            cycle = low + 1 + int(index)
            flags = "".join(str(int(may[n, index])) if must[n, index] == may[n, index] else "x"
                            for n in range(4))
            self.error("irq", f"cycle {cycle}: irq {int(got[index])}, expected "
                       f"{int(want_must[index])} (L1_STICKY bits 0 to 3 {flags} and IRQ_MASK "
                       f"{int(mask[index]):#x} in the cycle before)")
        if len(bad) > MAX_REPORTED:
            self.error_count["irq"] += len(bad) - MAX_REPORTED
        known = use & (want_must[:-1] == want_may[:-1])
        self.cover["irq_checked"] += int(np.count_nonzero(use & (mask[:-1] != 0)))
        self.cover["irq_high_checked"] += int(np.count_nonzero(known & got))
        rise = known[1:] & known[:-1] & got[1:] & ~got[:-1]
        fall = known[1:] & known[:-1] & ~got[1:] & got[:-1]
        self.cover["irq_rise_checked"] += int(np.count_nonzero(rise))
        self.cover["irq_fall_checked"] += int(np.count_nonzero(fall))
        # which reading the design takes, where irq shows it
        for bit, access in self.dips:
            index = access + 1 - low
            if not 0 < index < size - 1 or not use[index] or strict[index]:
                continue
            others = np.any(may[:, index] & enabled[:, index] & (np.arange(4) != bit))
            if enabled[bit, index] and must[bit, index - 1] and not others:
                self.cover[f"w1c_completing_flag_{'kept' if got[index] else 'cleared'}"] += 1


# HOOK FOR THE TX CHECKER
def predict_record(checker, strobe):
    """Expected TX words of one crossing from the model alone, or None where a link's use is open."""
    use = checker.model_use(strobe)
    if use is None:
        return None
    used, frames = use
    snap = strobe.snap
    bcid = (strobe.bc - snap.trig_age) % snap.orbit
    return tx_frames(checker.build, bcid, used, frames, snap.table, None, strobe.iso,
                     checker.exchange(strobe, frames))


def load_upsets(path):
    """Bits flipped by the testbench in the pipeline macro model, if the test made any."""
    upsets = []
    if not os.path.exists(path):
        return upsets
    with open(path) as text:
        for line in text:
            fields = line.split()
            if not fields:
                continue
            if fields[0] != "upset" or len(fields) != 5:
                raise ValueError(f"unparsed line in upset.log: {line.strip()}")
            upsets.append(tuple(int(f) for f in fields[1:]))
    return upsets


def check_readout(checker):
    """Runs the readout model on a loaded and checked TX run and merges its results."""
    path = os.path.join(checker.dir, "ro.log")
    log = ReadoutLog.load(path)
    apb = []
    bcr_edges = []
    for _, _, kind, fields in checker.events:
        if kind == "apb":
            apb.append((int(fields[2]), fields[3] == "w", int(fields[4], 16), int(fields[5], 16),
                        int(fields[6], 16), int(fields[7])))
        elif kind == "bcr":
            bcr_edges.append(int(fields[2]))
    starts = [epoch["start"] for epoch in checker.epochs]
    cache = {}

    def strobe_of(epoch, crossing):
        return checker.strobes.get(epoch.first_strobe + CYC_PER_XING * crossing)

    def bc_of(epoch, crossing):
        strobe = strobe_of(epoch, crossing)
        return None if strobe is None else strobe.bc

    def record_of(epoch, crossing):
        strobe = strobe_of(epoch, crossing)
        if strobe is None:
            return None
        if strobe.edge not in cache:
            cache[strobe.edge] = predict_record(checker, strobe)
        return cache[strobe.edge]

    upsets = load_upsets(os.path.join(checker.dir, "upset.log"))
    pins = PinsLog.load(os.path.join(checker.dir, "pins.log"))
    model = L1Model(checker.build, log, apb, bcr_edges, starts, bc_of, record_of, upsets, pins).run()
    for line in model.errors:
        kind, text = line.split(": ", 1)
        checker.error(f"l1-{kind}", text)
    for kind, count in model.error_count.items():
        if count > MAX_REPORTED:
            checker.error_count[f"l1-{kind}"] += count - MAX_REPORTED
    for key, count in model.cover.items():
        checker.cover[key] += count
    checker.notes.append(f"model: {len(model.events)} events stored, {len(model.refused)} L1As refused, "
                         f"{len(log.beats)} beats logged")
    cover = model.cover
    checker.notes.append(f"ecc: {cover['ecc_corrected']} corrected and {cover['ecc_uncorrectable']} uncorrectable "
                         f"codeword reads, {cover['ecc_inj_armed']} flips and {cover['ecc_par_armed']} parity flips "
                         f"armed, {len(upsets)} macro upsets, {cover['ecc_upset_read']} upset reads, "
                         f"{cover['ecc_parity_flipped']} parity flips written")
    return model
