from scenario import COUNTER_NAMES, Scenario, drain_time, new_channel, signal_burst

RW = {"EST_CFG": 0x007F07FF, "QUAL_THR": 0xFFFF, "CPE_CFG": 0x1F, "SYNC_CFG": 0xFF0F, "IRQ_EN": 0xFF,
      "SYNC_WORD0": 0xFFFFFFFF, "SYNC_WORD1": 0xFFFFFFFF, "SYNC_WORD2": 0xFFFFFFFF, "SYNC_WORD3": 0xFFFFFFFF}
UNMAPPED = [0x030, 0x034, 0x038, 0x03C, 0x074, 0x078, 0x07C, 0x0A0, 0x0FC, 0x100, 0x200, 0x3FC]


def build(p, seed):
    sc = Scenario(p, seed, "apb_regs")
    rng = sc.rng
    sc.reset(4)
    cycle = 5

    def step(gap=2):
        nonlocal cycle
        cycle += gap
        return cycle

    # reset values, every mapped register
    for name in ["ID", "CTRL", "EST_CFG", "QUAL_THR", "CPE_CFG", "SYNC_CFG", "STATUS", "IRQ_EN",
                 "SYNC_WORD0", "SYNC_WORD1", "SYNC_WORD2", "SYNC_WORD3"] + COUNTER_NAMES:
        sc.read(step(), name)
    for k in range(8):
        sc.read(step(), 0x080 + 4 * k)
    for entry in (0, 1, 127, 255):
        sc.read(step(), 0x400 + 4 * entry)

    # legal writes and read-back
    legal = {
        "EST_CFG": [n | (m << 16) for n in (p.n_min, p.n_max) for m in (1, p.m_max)],
        "QUAL_THR": [0, 0xFFFF, 0x1234],
        "CPE_CFG": [p.l_min, p.l_max, 9],
        "SYNC_CFG": [0, 15 | (0xFF << 8), 7 | (0x41 << 8)],
        "IRQ_EN": [0xFF, 0x00, 0xA5],
    }
    for word in range(4):
        legal[f"SYNC_WORD{word}"] = [0xFFFFFFFF, int(rng.integers(0, 1 << 32))]
    for name, values in legal.items():
        for value in values:
            sc.write(step(), name, value)
            sc.read(step(), name)

    # illegal values leave the register unchanged
    illegal = {
        "EST_CFG": [(p.n_min + 32) | (1 << 16), (p.n_min - 64) | (1 << 16), (p.n_max + 64) | (1 << 16),
                    p.n_min | (0 << 16), p.n_min | ((p.m_max + 1) << 16), p.n_min | (1 << 16) | (1 << 11),
                    p.n_min | (1 << 16) | (1 << 23), 0],
        "QUAL_THR": [0x10000, 0x80000000],
        "CPE_CFG": [p.l_min - 1, p.l_max + 1, 0, 0x20 | 8],
        "SYNC_CFG": [0x10, 0x80, 0x10000, 0x80000000],
        "IRQ_EN": [0x100, 0xFFFFFFFF],
        "STATUS": [0x100],
        "CTRL": [0x4, 0x80000000],
    }
    for name, values in illegal.items():
        for value in values:
            sc.write(step(), name, value & 0xFFFFFFFF)
            sc.read(step(), name)

    # partial strobes change nothing
    for name in ("EST_CFG", "QUAL_THR", "CPE_CFG", "SYNC_WORD1", "SYNC_WORD3", "IRQ_EN", "CTRL"):
        for strobe in (0x0, 0x1, 0x7, 0xE):
            sc.write(step(), name, 0, strb=strobe)
        sc.read(step(), name)
    sc.write(step(), 0x400 + 4 * 9, 0x12345678, strb=0x3)
    sc.read(step(), 0x400 + 4 * 9)
    sc.read(step(), "TBL_VALID0")

    # read-only registers
    for name in ["ID"] + COUNTER_NAMES:
        sc.write(step(), name, 0xFFFFFFFF)
        sc.read(step(), name)
    for k in range(8):
        sc.write(step(), 0x080 + 4 * k, 0xFFFFFFFF)
        sc.read(step(), 0x080 + 4 * k)

    # unmapped addresses
    for addr in UNMAPPED:
        sc.write(step(), addr, 0xFFFFFFFF)
        sc.read(step(), addr)

    # source table and its valid bits
    for entry in (0, 31, 32, 200, 255):
        sc.write(step(), 0x400 + 4 * entry, int(rng.integers(0, 1 << 32)))
        sc.read(step(), 0x400 + 4 * entry)
    for k in range(8):
        sc.read(step(), 0x080 + 4 * k)
    sc.write(step(), "CTRL", 0x2)
    sc.read(step(), 0x400 + 4 * 31)
    sc.read(step(), "TBL_VALID0")
    sc.write(step(), "CTRL", 0x0)
    sc.read(step(), "CTRL")

    # counters and status from a little traffic, then cleared
    sc.write(step(), "EST_CFG", p.n_reset | (p.m_reset << 16))
    sc.write(step(), "SYNC_CFG", p.sync_thr_reset << 8)
    sc.write(step(), "CPE_CFG", p.l_reset)
    sc.write(step(), "QUAL_THR", p.thr_reset)
    sc.until(step(40))
    channel = new_channel(seed, "apb_regs")
    sc.beat(sc.random_beat(), start=0, last=1)
    sc.idle(4)
    start = sc.burst(signal_burst(channel, p.n_reset - 1, 12.0)[0], src=4)
    quiet = drain_time(p, start, p.n_reset // p.lanes)
    cycle = quiet
    sc.read_counters(step())
    sc.read(step(), "STATUS")
    sc.write(step(), "STATUS", 0x01)
    sc.read(step(), "STATUS")
    sc.write(step(), "STATUS", 0xFF)
    sc.read(step(), "STATUS")
    sc.write(step(), "CTRL", 0x1)
    sc.read_counters(step())
    sc.write(step(), "CTRL", 0x3)
    sc.read(step(), "TBL_VALID0")
    sc.until(cycle + 20)
    return sc
