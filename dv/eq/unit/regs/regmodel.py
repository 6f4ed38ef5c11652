import sys

sys.path.insert(0, "dv/eq/model")
from eqparams import EqParams  # noqa: E402

MASK32 = (1 << 32) - 1

# offsets and layout as the register table of the interface specification gives them
ID = 0x000
PARAMS = 0x004
TRAIN = 0x008
AMP = 0x00C
LAMBDA = 0x010
THR = 0x014
BANK = 0x018
STATUS = 0x020
IRQ_EN = 0x024
TBL_CMD = 0x080
TBL_STATUS = 0x084
COUNTER_BASE = 0x100
COUNTER_NAMES = ("BURSTS", "SOLVED", "FB_QUALITY", "FB_SHORT", "FB_BUSY", "FB_IDENTITY",
                 "FRAMING_ERR", "TRUNCATED")
TAP_WIN = 0x400
TRAIN_MEM = 0x800

# bits in use of each writable register, a write that sets any other is illegal
RESERVED_FREE = {"TRAIN": 0x1FFFFF, "AMP": 0xFF, "LAMBDA": 0xFFFFF, "THR": 0xFFFF, "BANK": 0x1,
                 "STATUS": 0x7F, "IRQ_EN": 0x7F, "TBL_CMD": 0x3FF}

# events in the order of eq_events_t, lowest bit first
EVENTS = ("burst_in", "framing_err", "truncated", "solved", "fb_quality", "fb_short", "fb_busy",
          "fb_identity", "seq_err")
COUNTER_EVENT = {"BURSTS": "burst_in", "SOLVED": "solved", "FB_QUALITY": "fb_quality",
                 "FB_SHORT": "fb_short", "FB_BUSY": "fb_busy", "FB_IDENTITY": "fb_identity",
                 "FRAMING_ERR": "framing_err", "TRUNCATED": "truncated"}
STATUS_EVENT = ("framing_err", "truncated", "fb_quality", "fb_short", "fb_busy", "fb_identity",
                "seq_err")


def event_mask(*names):
    return sum(1 << EVENTS.index(name) for name in names)


class RegModel:
    def __init__(self, p):
        self.p = p
        self.train_words = p.t_max // 8
        self.window = [None] * p.tap_words
        self.banks = [[None] * self.train_words for _ in range(2)]
        self.reset()

    def reset(self):
        p = self.p
        self.t = p.t_reset
        self.m = p.eq_m_reset
        self.amp = 128
        self.lam = 4096
        self.thr = 0x8000
        self.bank = 0
        self.status = 0
        self.irq_en = 0
        self.tbl_cmd = 0
        self.tbl_status = 0
        self.counters = [0] * len(COUNTER_NAMES)

    def cfg(self):
        # eq_cfg_t, t lowest
        p = self.p
        value, pos = 0, 0
        for field, width in ((self.t, p.t_w), (self.m, p.eq_m_w), (self.amp, 8), (self.lam, 20),
                             (self.thr, 16), (self.bank, 1)):
            value |= field << pos
            pos += width
        return value, pos

    def irq(self):
        return int(self.status & self.irq_en != 0)

    def bank_value(self, bank):
        value = 0
        for word, data in enumerate(self.banks[bank]):
            value |= (data or 0) << (32 * word)
        return value

    def window_value(self):
        value = 0
        for word, data in enumerate(self.window):
            value |= (data or 0) << (32 * word)
        return value

    def decode(self, addr):
        if addr & 3:
            return None
        if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTER_NAMES):
            return ("counter", (addr - COUNTER_BASE) // 4)
        if TAP_WIN <= addr < TAP_WIN + 4 * self.p.tap_words:
            return ("window", (addr - TAP_WIN) // 4)
        if addr >= TRAIN_MEM:
            bank, rest = divmod(addr - TRAIN_MEM, 0x200)
            if bank < 2 and rest // 4 < self.train_words:
                return ("train", (bank, rest // 4))
            return None
        names = {ID: "ID", PARAMS: "PARAMS", TRAIN: "TRAIN", AMP: "AMP", LAMBDA: "LAMBDA",
                 THR: "THR", BANK: "BANK", STATUS: "STATUS", IRQ_EN: "IRQ_EN",
                 TBL_CMD: "TBL_CMD", TBL_STATUS: "TBL_STATUS"}
        return (names[addr], None) if addr in names else None

    def read(self, addr):
        # returns (data, pslverr); None data for a word never written since power-up
        where = self.decode(addr)
        if where is None:
            return 0, 1
        kind, index = where
        p = self.p
        values = {
            "ID": 0x42450100,
            "PARAMS": p.lanes | (p.ntaps << 8) | ((p.t_max // 64) << 16) | (p.m_max << 24),
            "TRAIN": self.t | (self.m << 16),
            "AMP": self.amp,
            "LAMBDA": self.lam,
            "THR": self.thr,
            "BANK": self.bank,
            "STATUS": self.status,
            "IRQ_EN": self.irq_en,
            "TBL_CMD": self.tbl_cmd,
            "TBL_STATUS": self.tbl_status,
        }
        if kind == "counter":
            return self.counters[index], 0
        if kind == "window":
            return self.window[index], 0
        if kind == "train":
            return self.banks[index[0]][index[1]], 0
        return values[kind], 0

    def write(self, addr, data, strb=0xF):
        # returns pslverr; a table command is handled by command()
        where = self.decode(addr)
        if where is None or strb != 0xF:
            return 1
        kind, index = where
        if kind in ("ID", "PARAMS", "TBL_STATUS", "counter"):
            return 1
        if data & ~RESERVED_FREE.get(kind, MASK32):
            return 1
        if kind == "TRAIN":
            t, m = data & 0xFFFF, (data >> 16) & 0x1F
            if t % 64 or not 64 <= t <= self.p.t_max or not 1 <= m <= self.p.m_max:
                return 1
            self.t, self.m = t, m
        elif kind == "AMP":
            if data & 0xFF == 0:
                return 1
            self.amp = data & 0xFF
        elif kind == "LAMBDA":
            self.lam = data & 0xFFFFF
        elif kind == "THR":
            self.thr = data & 0xFFFF
        elif kind == "BANK":
            self.bank = data & 1
        elif kind == "STATUS":
            self.status &= ~data & 0x7F
        elif kind == "IRQ_EN":
            self.irq_en = data & 0x7F
        elif kind == "TBL_CMD":
            if (data >> 8) & 3 == 0:
                return 1
            raise ValueError("a legal table command goes through command()")
        elif kind == "window":
            self.window[index] = data & MASK32
        elif kind == "train":
            self.banks[index[0]][index[1]] = data & MASK32
        return 0

    def command(self, data, rsp_valid, rsp_set):
        # a legal table command; returns the request the hardware must see
        op, src = (data >> 8) & 3, data & 0xFF
        request = (op, src, self.window_value())
        self.tbl_cmd = data & 0x3FF
        if op == 1:
            self.tbl_status = rsp_valid
            for word in range(self.p.tap_words):
                self.window[word] = (rsp_set >> (32 * word)) & MASK32
        return request

    def event(self, mask, clear=0):
        # one cycle of event pulses, with the W1C mask of a write in the same cycle
        fired = {name for bit, name in enumerate(EVENTS) if mask >> bit & 1}
        for index, name in enumerate(COUNTER_NAMES):
            if COUNTER_EVENT[name] in fired:
                self.counters[index] = (self.counters[index] + 1) & MASK32
        set_bits = sum(1 << bit for bit, name in enumerate(STATUS_EVENT) if name in fired)
        self.status = (self.status & ~clear & 0x7F) | set_bits
