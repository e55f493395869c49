"""Register map of Sailor-MTP as the reference model sees it (doc/interface.rst, Register file)."""

from smp_model import ID_VALUE, ISO_PAIRS, ISO_SELF, ORBIT_DEFAULT, ORBIT_MIN, OVL_PAIRS
from smp_rate_model import (RATE_BASE, RATE_CFG_RESET, RATE_CNT_BASE, RATE_END, REG_RATE_CFG, REG_RATE_STATUS,
                            REG_RATE_STICKY, REG_RATE_XINGS, cfg_write, num_counters)
from smp_xchg_model import XCH_CFG_MASK, XCH_ENTRIES, XCH_ENTRY_MASK, XCH_ISO_ENTRIES, XchSettings

# GLOBAL
REG_ID = 0x0000
REG_BUILD = 0x0004
REG_BUILD2 = 0x0008
REG_TIM_CFG = 0x0010
REG_ORBIT_LEN = 0x0014
REG_BC_LOAD = 0x0018
REG_TRIG_AGE = 0x001C
REG_LINK_CFG = 0x0020
REG_TIM_STATUS = 0x0024
REG_CMD = 0x0028
REG_STICKY = 0x0030
REG_IRQ_MASK = 0x0034
REG_IRQ_STATUS = 0x0038
REG_LINK_UP = 0x0040
REG_LINK_FLAGGED = 0x0050
IRQ_SPY_DONE = 15  # SPY_STICKY.DONE
# bits 8 to 10 are the level-1 error flags, 11 and 12 the exchange, 13 and 14 the rate counters, 15 the
# snapshot and playback unit
IRQ_MASK_BITS = 0xFFFF

# LEVEL-1 ERROR PROTECTION
REG_L1_ECC_CNT = 0x3014
REG_L1_PAR_CNT = 0x3018
REG_L1_ECC_ADDR = 0x301C
REG_L1_INJ = 0x3020
REG_L1_CMD = 0x3024
L1_INJ_MASK = 0x0007FFFF
REG_PRBS_TIME_LO = 0x0060
REG_PRBS_TIME_HI = 0x0064
REG_ISO_PT_MIN = 0x0068
REG_XCH_CFG = 0x006C
REG_XCH_CNT = 0x0070

# STICKY AND IRQ_STATUS BITS OF THE EXCHANGE
STICKY_XCH_LSB = 2
IRQ_XCH_LSB = 11

# PER LINK
LINK_BASE = 0x1000
LINK_STRIDE = 0x20
LNK_CFG = 0x00
LNK_CMD = 0x04
LNK_STATUS = 0x08
LNK_STICKY = 0x0C
LNK_COUNT = 0x10
LNK_BCID = 0x14
LNK_CFG_RESET = 0x00000542
LNK_CFG_MASK = 0x0FFF077F
LNK_CFG_PRBS = 0x4
LNK_CMD_SNAP = 0x2
LNK_SNAP_PEND = 8  # LNK_STATUS bit
CMD_SNAP_ALL = 0x2
CMD_PRBS_SNAP = 0x8

OVL_BASE = 0x4000
OVL_ENTRY_MASK = 0x1FFFF
ISO_BASE = 0x5000
ISO_SELF_BASE = 0x5800
ISO_END = 0x6000
XCH_OVL_BASE = 0x5C00
XCH_ISO_BASE = 0x5C80
XCH_TABLE_END = 0x5D00

# RATE COUNTERS: RATE_CFG here, the status, flags and counters in smp_rate_check.py

# SNAPSHOT AND PLAYBACK, checked by smp_spy_check.py
REG_SPY_CFG = 0x7000
REG_SPY_BCID = 0x7004
REG_SPY_LEN = 0x7008
REG_SPY_CMD = 0x700C
REG_SPY_STATUS = 0x7010
REG_SPY_STICKY = 0x7014
SPY_BASE = 0x7000
SPY_MEM_BASE = 0x8000
SPY_MEM_END = 0x9000
SPY_MEM_ENTRY_STRIDE = 0x80
SPY_MEM_FLAGS_OFFSET = 0x40
SPY_CFG_MASK = 0x001F330F
SPY_LEN_RESET = 0x20

# CALIBRATION ENGINE, whose state the model does not hold
CAL_BASE = 0x2000
CAL_END = 0x3000
REG_CAL_CMD = 0x2004
REG_CAL_STATUS = 0x2008
REG_CAL_SEL = 0x2010
REG_CAL_AGES = 0x2024

# The PRBS time base is checked by smp_prbs_model.py.
# XCH_CNT, STICKY and IRQ_STATUS bits of the exchange are checked by smp_check.py.
STATUS_GLOBAL = {REG_TIM_STATUS, REG_STICKY, REG_IRQ_STATUS, REG_PRBS_TIME_LO, REG_PRBS_TIME_HI, REG_XCH_CNT}
STATUS_GLOBAL.update(REG_LINK_UP + 4 * n for n in range(4))
STATUS_GLOBAL.update(REG_LINK_FLAGGED + 4 * n for n in range(4))


def inj_refused(build, value):
    """L1_INJ values refused whatever the pending flips: a double flip of one bit, column 1
    in the small build, and word 1 column 1 in the large build."""
    bit, bit2 = value & 0xFF, (value >> 8) & 0xFF
    col, word, double = (value >> 16) & 1, (value >> 17) & 1, (value >> 18) & 1
    if double and bit == bit2:
        return True
    if build.nl <= 64:
        return bool(col)
    return bool(word and col)


def merge(old, data, strb):
    value = old
    for byte in range(4):
        if strb & (1 << byte):
            mask = 0xFF << (8 * byte)
            value = (value & ~mask) | (data & mask)
    return value & 0xFFFFFFFF


class RegModel:
    """Configuration registers with the refusal rules of the specification."""

    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        build = self.build
        self.phase_adj = 0
        self.orbit = ORBIT_DEFAULT
        self.bc_load = 0
        self.trig_age = 0
        self.lock_loss = 4
        self.irq_mask = 0
        self.lnk_cfg = [LNK_CFG_RESET] * build.nl
        self.lnk_care = [0xFFFFFFFF] * build.nl
        self.ovl = [[0] * OVL_PAIRS for _ in range(build.nbound)]
        self.iso = [[0] * ISO_PAIRS for _ in range(build.nbound)]
        self.iso_self = [[0] * ISO_SELF for _ in range(2)]
        self.iso_pt_min = 0
        self.xch_cfg = 0
        self.xch_ovl = [0] * XCH_ENTRIES
        self.xch_iso = [0] * XCH_ISO_ENTRIES
        self.rate_cfg = RATE_CFG_RESET

    # FIELDS
    def mask(self, link):
        return self.lnk_cfg[link] & 1

    def bcid_ofs(self, link):
        return (self.lnk_cfg[link] >> 16) & 0xFFF

    def admitted(self, link):
        return not self.mask(link) and self.bcid_ofs(link) == self.trig_age

    def prbs(self, link):
        return bool(self.lnk_cfg[link] & LNK_CFG_PRBS)

    def table(self):
        out = []
        for entries in self.ovl:
            out.append([(e & 0xFF, (e >> 8) & 0xFF, (e >> 16) & 1) for e in entries])
        return out

    def isolation(self):
        """Boundary table, same-link table and ISO_PT_MIN as the trigger path uses them."""
        entry = lambda e: (e & 0xFF, (e >> 8) & 0xFF, (e >> 16) & 1)
        bound = tuple(tuple(entry(e) for e in entries) for entries in self.iso)
        same = tuple(tuple(entry(e) for e in entries) for entries in self.iso_self)
        return bound, same, self.iso_pt_min

    def exchange(self):
        """XCH_CFG, cross-chip tables and ISO_PT_MIN as the exchange uses them."""
        return XchSettings(self.xch_cfg, self.xch_ovl, self.xch_iso, self.iso_pt_min)

    def decode(self, addr):
        addr &= 0xFFFC
        if CAL_BASE <= addr < CAL_END:
            return ("cal", addr, 0)
        if XCH_OVL_BASE <= addr < XCH_TABLE_END:
            table, entry = divmod(addr - XCH_OVL_BASE, XCH_ISO_BASE - XCH_OVL_BASE)
            return ("xch", table, entry // 4)
        if LINK_BASE <= addr < OVL_BASE:
            link, offset = divmod(addr - LINK_BASE, LINK_STRIDE)
            return ("link", link, offset)
        if ISO_SELF_BASE <= addr < ISO_END:
            link_type, entry = divmod((addr - ISO_SELF_BASE) // 4, ISO_SELF)
            return ("iso_self", link_type, entry)
        if ISO_BASE <= addr < ISO_SELF_BASE:
            bound, entry = divmod((addr - ISO_BASE) // 4, ISO_PAIRS)
            return ("iso", bound, entry)
        if OVL_BASE <= addr < ISO_BASE:
            slot = (addr - OVL_BASE) // 4
            bound, entry = divmod(slot, OVL_PAIRS)
            return ("ovl", bound, entry)
        if RATE_BASE <= addr < RATE_END:
            return ("rate", addr, 0)
        if addr >= ISO_END:
            return ("none", addr, 0)
        return ("global", addr, 0)

    def write(self, addr, data, strb):
        """Apply a write. Returns 0 or 1 for the expected PSLVERR, or 'busy' when
        only an ALIGN_BUSY check (not modelled) could refuse it."""
        kind, a, b = self.decode(addr)
        if kind == "cal":
            return None
        if kind == "none":
            return 0
        if kind == "rate":
            if a == REG_RATE_CFG:
                self.rate_cfg, refused = cfg_write(self.build.nl, self.rate_cfg, data, strb)
                return int(refused)
            return 0
        if kind == "iso":
            if a < self.build.nbound:
                self.iso[a][b] = merge(self.iso[a][b], data, strb) & OVL_ENTRY_MASK
            return 0
        if kind == "xch":
            entries = (self.xch_ovl, self.xch_iso)[a]
            if b < len(entries):
                entries[b] = merge(entries[b], data, strb) & XCH_ENTRY_MASK
            return 0
        if kind == "iso_self":
            if a < 2:
                self.iso_self[a][b] = merge(self.iso_self[a][b], data, strb) & OVL_ENTRY_MASK
            return 0
        if kind == "global":
            if a == REG_TIM_CFG:
                new = merge(self.phase_adj, data, strb) & 0xF
                if new > 10:
                    return 1
                self.phase_adj = new
            elif a == REG_ORBIT_LEN:
                new = merge(self.orbit, data, strb) & 0xFFF
                if new < ORBIT_MIN or new <= self.bc_load or new <= self.trig_age:
                    return 1
                self.orbit = new
            elif a == REG_BC_LOAD:
                new = merge(self.bc_load, data, strb) & 0xFFF
                if new >= self.orbit:
                    return 1
                self.bc_load = new
            elif a == REG_TRIG_AGE:
                new = merge(self.trig_age, data, strb) & 0xFFF
                if new >= self.orbit:
                    return 1
                self.trig_age = new
            elif a == REG_LINK_CFG:
                new = merge(self.lock_loss, data, strb) & 0xF
                if new == 0:
                    return 1
                self.lock_loss = new
            elif a == REG_IRQ_MASK:
                self.irq_mask = merge(self.irq_mask, data, strb) & IRQ_MASK_BITS
            elif a == REG_ISO_PT_MIN:
                self.iso_pt_min = merge(self.iso_pt_min, data, strb) & 0xF
            elif a == REG_XCH_CFG:
                self.xch_cfg = merge(self.xch_cfg, data, strb) & XCH_CFG_MASK
            return 0
        if kind == "link":
            if a >= self.build.nl or b != LNK_CFG:
                return 0
            new = merge(self.lnk_cfg[a], data, strb) & LNK_CFG_MASK
            if ((new >> 16) & 0xFFF) >= self.orbit:
                return 1
            for byte in range(4):
                if strb & (1 << byte):
                    self.lnk_care[a] |= 0xFF << (8 * byte)
            if (new ^ self.lnk_cfg[a]) & 0x70:
                return ("busy", a, new)
            self.lnk_cfg[a] = new
            return 0
        if a < self.build.nbound:
            self.ovl[a][b] = merge(self.ovl[a][b], data, strb) & OVL_ENTRY_MASK
        return 0

    def apply_busy_write(self, link, new):
        self.lnk_cfg[link] = new

    def engine_write(self, link, value, care):
        """LNK_CFG as the calibration engine must have left it, with the fields it may
        leave open cleared in care."""
        self.lnk_cfg[link] = value & LNK_CFG_MASK
        self.lnk_care[link] = care

    def care(self, addr):
        kind, a, b = self.decode(addr)
        if kind == "link" and a < self.build.nl and b == LNK_CFG:
            return self.lnk_care[a]
        return 0xFFFFFFFF

    def read(self, addr):
        """Expected read data, or None for status the model does not hold."""
        kind, a, b = self.decode(addr)
        build = self.build
        if kind == "cal":
            return None
        if kind == "none":
            return 0
        if kind == "rate":
            if a == REG_RATE_CFG:
                return self.rate_cfg
            if a in (REG_RATE_STATUS, REG_RATE_XINGS, REG_RATE_STICKY):
                return None
            if RATE_CNT_BASE <= a < RATE_CNT_BASE + 4 * num_counters(build.nl):
                return None
            return 0
        if kind == "iso":
            return self.iso[a][b] if a < build.nbound else 0
        if kind == "xch":
            entries = (self.xch_ovl, self.xch_iso)[a]
            return entries[b] if b < len(entries) else 0
        if kind == "iso_self":
            return self.iso_self[a][b] if a < 2 else 0
        if kind == "global":
            if a == REG_ID:
                return ID_VALUE
            if a == REG_BUILD:
                return build.nb | (build.ne << 8) | (OVL_PAIRS << 16) | (ISO_PAIRS << 24) | (ISO_SELF << 28)
            if a == REG_BUILD2:
                if build.tx_start is None:
                    return None
                return build.nbound | (build.tx_start << 16)
            if a == REG_TIM_CFG:
                return self.phase_adj
            if a == REG_ORBIT_LEN:
                return self.orbit
            if a == REG_BC_LOAD:
                return self.bc_load
            if a == REG_TRIG_AGE:
                return self.trig_age
            if a == REG_LINK_CFG:
                return self.lock_loss
            if a == REG_IRQ_MASK:
                return self.irq_mask
            if a == REG_ISO_PT_MIN:
                return self.iso_pt_min
            if a == REG_XCH_CFG:
                return self.xch_cfg
            if a == REG_CMD:
                return 0
            if a in STATUS_GLOBAL:
                return None
            return 0
        if kind == "link":
            if a >= build.nl:
                return 0
            if b == LNK_CFG:
                return self.lnk_cfg[a]
            if b == LNK_CMD:
                return 0
            if b in (LNK_STATUS, LNK_STICKY, LNK_COUNT, LNK_BCID):
                return None
            return 0
        if a < build.nbound:
            return self.ovl[a][b]
        return 0


class CountHold:
    """The hold registers that LNK_COUNT reads. Only a completed snapshot changes one, and
    rst_sys_n clears them all. A link reset clears the link's counters but not its hold register,
    so LNK_COUNT keeps the last snapshot until the next one completes. From a snapshot request
    until an LNK_STATUS read shows SNAP_PEND clear the value is open, and the first LNK_COUNT
    read after that fixes it."""

    def __init__(self, nl):
        self.nl = nl
        self.link_reset_fs = [-1] * nl
        self.system_reset(-1)

    def system_reset(self, fs):
        self.value = [0] * self.nl  # None while open
        self.pending = [False] * self.nl
        self.zeroed = [True] * self.nl  # value from rst_sys_n, no snapshot since
        self.fixed_fs = [fs] * self.nl  # when the value was fixed

    def link_reset(self, link, fs):
        self.link_reset_fs[link] = fs

    def request(self, links):
        for link in links:
            self.pending[link] = True
            self.value[link] = None
            self.zeroed[link] = False

    def status_read(self, link, data):
        if not (data >> LNK_SNAP_PEND) & 1:
            self.pending[link] = False

    def count_read(self, link, data, sample_fs):
        """Returns the value that the read must give and whether a link reset came after that value
        was fixed and before the read, or None where the read is not checked."""
        if self.pending[link]:
            return None
        if self.value[link] is None:
            self.value[link] = data & 0xFFFF
            self.fixed_fs[link] = sample_fs
            return None
        return self.value[link], self.fixed_fs[link] < self.link_reset_fs[link] <= sample_fs
