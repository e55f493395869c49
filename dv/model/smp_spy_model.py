"""Snapshot and playback memory, from doc/interface.rst (Snapshot and playback memory)."""

from smp_regs import (REG_SPY_BCID, merge, REG_SPY_CFG, REG_SPY_CMD, REG_SPY_LEN, REG_SPY_STATUS,
                      REG_SPY_STICKY, SPY_BASE, SPY_CFG_MASK, SPY_MEM_ENTRY_STRIDE, SPY_MEM_FLAGS_OFFSET, SPY_LEN_RESET,
                      SPY_MEM_BASE, SPY_MEM_END)

# SPY_CFG FIELDS
CFG_TRIG_BCID = 8
CFG_TRIG_ERR = 9
CFG_START = 12
CFG_LOOP = 13
CFG_POST_LSB = 16

CMD_ARM = 0
CMD_TRIG = 1
CMD_PLAY = 2
CMD_STOP = 3

# STATE AND TRIGGER SOURCES
IDLE = 0
RECORDING = 1
WAITING = 2
PLAYING = 3
SRC_NONE = 0
SRC_CMD = 1
SRC_BCID = 2
SRC_ERR = 3

DEPTH = 32
GROUP_LINKS = 8
FLAGS_MASK = (1 << 28) - 1
WORD_MASK = (1 << 64) - 1


def spy_address(addr):
    return SPY_BASE <= addr & 0xFFFC < SPY_MEM_END


def window_address(addr):
    return SPY_MEM_BASE <= addr & 0xFFFC < SPY_MEM_END


def num_groups(build):
    return build.nl // GROUP_LINKS


def group_links(group):
    return range(GROUP_LINKS * group, GROUP_LINKS * group + GROUP_LINKS)


def window_decode(addr):
    """('low' | 'high', entry, link), ('flags', entry, None) or ('none', None, None)."""
    offset = (addr & 0xFFFC) - SPY_MEM_BASE
    entry, inner = divmod(offset, SPY_MEM_ENTRY_STRIDE)
    if inner < SPY_MEM_FLAGS_OFFSET:
        link, half = divmod(inner, 8)
        return ("high" if half else "low"), entry, link
    if inner == SPY_MEM_FLAGS_OFFSET:
        return "flags", entry, None
    return "none", None, None


def pattern_cands(build, link, word):
    """Candidate words of one link as the decoder reads them from a 64-bit pattern word."""
    return [(word >> (16 * slot)) & 0xFFFF for slot in range(build.cands_of(link))]


def record_word(build, link, cands):
    """64-bit word of one link as a snapshot records it."""
    word = 0
    for slot, value in enumerate(cands[:build.cands_of(link)]):
        word |= (value & 0xFFFF) << (16 * slot)
    return word


class Played:
    """One played crossing: group, entry, the eight pattern words and VALID."""
    __slots__ = ("group", "entry", "words", "valid")

    def __init__(self, group, entry, words, valid):
        self.group = group
        self.entry = entry
        self.words = words
        self.valid = valid

    def link_valid(self, link):
        return bool((self.valid >> (link % GROUP_LINKS)) & 1)

    def link_word(self, link):
        return self.words[link % GROUP_LINKS]


class Cell:
    """A memory word with the bits the model knows."""
    __slots__ = ("value", "care")

    def __init__(self, value=0, care=0):
        self.value = value
        self.care = care


class SpyUnit:
    """Registers, memory and mode of the unit. Times are clk_sys edges: a write is applied at
    the edge that ends its access cycle, and a crossing is placed at the edge that starts its
    cycle 0. A crossing whose cycle 0 starts at or after the edge of a write sees the write."""

    def __init__(self, build):
        self.build = build
        self.mem = [[Cell() for _ in range(GROUP_LINKS)] for _ in range(DEPTH)]
        self.flags = [Cell() for _ in range(DEPTH)]
        self.reset()

    def reset(self):
        self.cfg = 0
        self.bcid = 0
        self.length = SPY_LEN_RESET
        self.staging = 0
        self.state = IDLE
        self.triggered = False
        self.wrapped = False
        self.trig_entry = 0
        self.last_entry = 0
        self.trig_src = SRC_NONE
        self.done = False
        self.pending_trig = False
        self.post_left = None
        self.count = 0
        self.group_run = 0
        self.play_next = None  # entry played in the next crossing
        self.play_cfg = 0
        self.stop_pending = False

    # FIELDS
    def group(self):
        return self.cfg & 0xF

    def post(self):
        return (self.cfg >> CFG_POST_LSB) & 0x1F

    def status(self):
        return (self.state | (int(self.triggered) << 2) | (int(self.wrapped) << 3) | (self.trig_entry << 8)
                | (self.last_entry << 16) | (self.trig_src << 24))

    # REGISTER ACCESS
    def write(self, addr, data, strb):
        """Applies a write and returns the expected PSLVERR."""
        addr &= 0xFFFC
        running = self.state != IDLE
        if window_address(addr):
            if running:
                return 1
            kind, entry, link = window_decode(addr)
            if kind == "low":
                self.staging = (self.staging & ~0xFFFFFFFF) | merge(self.staging & 0xFFFFFFFF, data, strb)
            elif kind == "high":
                high = merge(self.staging >> 32, data, strb)
                self.staging = (self.staging & 0xFFFFFFFF) | (high << 32)
                self.mem[entry][link] = Cell(self.staging, WORD_MASK)
            elif kind == "flags":
                self.staging = (self.staging & ~0xFFFFFFFF) | merge(self.staging & 0xFFFFFFFF, data, strb)
                self.flags[entry] = Cell(self.staging & FLAGS_MASK, FLAGS_MASK)
            return 0
        if addr == REG_SPY_CFG:
            new = merge(self.cfg, data, strb) & SPY_CFG_MASK
            if running or (new & 0xF) >= num_groups(self.build):
                return 1
            self.cfg = new
        elif addr == REG_SPY_BCID:
            if running:
                return 1
            self.bcid = merge(self.bcid, data, strb) & 0xFFF
        elif addr == REG_SPY_LEN:
            new = merge(self.length, data, strb) & 0x3F
            if running or not 1 <= new <= DEPTH:
                return 1
            self.length = new
        elif addr == REG_SPY_CMD:
            value = merge(0, data, strb)
            arm, trig, play, stop = ((value >> bit) & 1 for bit in (CMD_ARM, CMD_TRIG, CMD_PLAY, CMD_STOP))
            if (arm or play) and (running or (arm and play)):
                return 1
            if arm:
                self.state = RECORDING
                self.triggered = False
                self.wrapped = False
                self.trig_src = SRC_NONE
                self.pending_trig = False
                self.post_left = None
                self.count = 0
                self.group_run = self.group()
            elif play:
                self.state = WAITING
                self.play_next = None
                self.play_cfg = self.cfg
                self.group_run = self.group()
            if trig and self.state == RECORDING and not arm:
                self.pending_trig = True
            if stop and running:
                self.state = IDLE
                self.play_next = None
        elif addr == REG_SPY_STICKY:
            if merge(0, data, strb) & 1:
                self.done = False
        return 0

    def read(self, addr):
        """(expected data, care, PSLVERR)."""
        addr &= 0xFFFC
        if window_address(addr):
            if self.state != IDLE:
                return 0, 0xFFFFFFFF, 1
            kind, entry, link = window_decode(addr)
            if kind == "none":
                return 0, 0xFFFFFFFF, 0
            cell = self.flags[entry] if kind == "flags" else self.mem[entry][link]
            shift = 32 if kind == "high" else 0
            return (cell.value >> shift) & 0xFFFFFFFF, (cell.care >> shift) & 0xFFFFFFFF, 0
        if addr == REG_SPY_CFG:
            return self.cfg, 0xFFFFFFFF, 0
        if addr == REG_SPY_BCID:
            return self.bcid, 0xFFFFFFFF, 0
        if addr == REG_SPY_LEN:
            return self.length, 0xFFFFFFFF, 0
        if addr == REG_SPY_STATUS:
            return self.status(), 0xFFFFFFFF, 0
        if addr == REG_SPY_STICKY:
            return int(self.done), 0xFFFFFFFF, 0
        return 0, 0xFFFFFFFF, 0

    # CROSSINGS
    def crossing(self, bc, bc_load, sample):
        """Advances the unit by one crossing of bunch count bc. sample(link) gives the capture of a
        group link as (words, frame_good, admitted), each None where the model does not know it,
        and sample("error") whether the error trigger fires (None where open). Returns the Played
        record of the crossing or None, and the entry written or None."""
        played = None
        written = None
        if self.state == PLAYING or (self.state == WAITING and self.play_next is not None):
            entry = self.play_next
            words = [self.mem[entry][i].value if self.mem[entry][i].care == WORD_MASK else None
                     for i in range(GROUP_LINKS)]
            cell = self.flags[entry]
            valid = cell.value & 0xFF if cell.care & 0xFF == 0xFF else None
            played = Played(self.group_run, entry, words, valid)
            self.state = PLAYING
            if entry + 1 < self.length:
                self.play_next = entry + 1
            elif (self.play_cfg >> CFG_LOOP) & 1:
                self.play_next = 0
            else:
                self.play_next = None
                self.state = IDLE
                self.done = True
        elif self.state == WAITING:
            start = self.bcid if (self.play_cfg >> CFG_START) & 1 else bc_load
            if bc == start:
                self.play_next = 0
        elif self.state == RECORDING:
            entry = self.count % DEPTH
            written = entry
            words, flags = [], Cell((bc & 0xFFF) << 16, 0xFFF << 16)
            for i, link in enumerate(group_links(self.group_run)):
                cands, good, admitted = sample(link)
                cell = Cell()
                if cands is not None:
                    cell = Cell(record_word(self.build, link, cands), WORD_MASK)
                elif not self.build.is_endcap(link):
                    cell = Cell(0, WORD_MASK ^ 0xFFFFFFFF)
                words.append(cell)
                if good is not None:
                    flags.value |= int(good) << i
                    flags.care |= 1 << i
                if admitted is not None:
                    flags.value |= int(admitted) << (8 + i)
                    flags.care |= 1 << (8 + i)
            self.mem[entry] = words
            self.flags[entry] = flags
            self.count += 1
            if self.count >= DEPTH:
                self.wrapped = True
            self.last_entry = entry
            if not self.triggered:
                source = SRC_NONE
                if self.pending_trig:
                    source = SRC_CMD
                elif (self.cfg >> CFG_TRIG_BCID) & 1 and bc == self.bcid:
                    source = SRC_BCID
                elif (self.cfg >> CFG_TRIG_ERR) & 1 and sample("error"):
                    source = SRC_ERR
                if source != SRC_NONE:
                    self.triggered = True
                    self.trig_src = source
                    self.trig_entry = entry
                    self.post_left = self.post()
            elif self.post_left is not None:
                self.post_left -= 1
            if self.triggered and self.post_left == 0:
                self.state = IDLE
                self.done = True
        return played, written
