# =============================================================================
# regs.py : register map, reset values and range checks
# =============================================================================
WIN_MAX = 48
K_MAX = WIN_MAX // 2
G_MAX = 4
BUF_DEPTH = 4096
L_MIN = ((2 * (G_MAX + K_MAX) + 1 + 7) // 8) * 8
L_MAX = BUF_DEPTH

ID_VALUE = 0x504B4346

# -----------------------------------------------------------------------------
# Addresses
# -----------------------------------------------------------------------------
ID = 0x000
CTRL = 0x004
STATUS = 0x008
DET_CFG = 0x00C
INTEG = 0x010
SWEEP_LEN = 0x014
ACT_CFG = 0x018
ACT_INTEG = 0x01C
OFF_CA_FULL = 0x020
OFF_GO_FULL = 0x024
OFF_SO_FULL = 0x028
OFF_OS_FULL = 0x02C
EXC_C0_FULL = 0x030
EXC_GAM_FULL = 0x034
EDGE_DELTA = 0x020
IRQ_STATUS = 0x060
IRQ_ENABLE = 0x064
CNT_GROUPS = 0x080
CNT_OVERRUN = 0x084
CNT_PROTO = 0x088
CNT_LENGTH = 0x08C
CNT_RPT_DROP = 0x090
CNT_SUM_LOST = 0x094
CNT_SWEEPS = 0x098
SUM_SEQ = 0x0A0
SUM_TIME_LO = 0x0A4
SUM_TIME_HI = 0x0A8
SUM_AZIM = 0x0AC
SUM_CELLS = 0x0B0
SUM_DETS = 0x0B4
SUM_DROPS = 0x0B8
SUM_FLAGS = 0x0BC
CEN_FULL = 0x100
THR_FULL = 0x200
CEN_EDGE = 0x300
THR_EDGE = 0x380
HIST = 0x400

COUNTERS = (CNT_GROUPS, CNT_OVERRUN, CNT_PROTO, CNT_LENGTH, CNT_RPT_DROP,
            CNT_SUM_LOST, CNT_SWEEPS)
SUMMARY = (SUM_SEQ, SUM_TIME_LO, SUM_TIME_HI, SUM_AZIM, SUM_CELLS, SUM_DETS,
           SUM_DROPS, SUM_FLAGS)
SCALARS = tuple(OFF_CA_FULL + 4 * i for i in range(6)) + \
    tuple(OFF_CA_FULL + EDGE_DELTA + 4 * i for i in range(6))


def cen_full(k):
    return CEN_FULL + 4 * k


def thr_full(d):
    return THR_FULL + 4 * d


def cen_edge(k):
    return CEN_EDGE + 4 * k


def thr_edge(d):
    return THR_EDGE + 4 * d


def hist(b):
    return HIST + 4 * b


TABLES = tuple(cen_full(k) for k in range(1, WIN_MAX)) + \
    tuple(thr_full(d) for d in range(1, WIN_MAX + 1)) + \
    tuple(cen_edge(k) for k in range(1, K_MAX)) + \
    tuple(thr_edge(d) for d in range(1, K_MAX + 1))
HISTS = tuple(hist(b) for b in range(WIN_MAX + 1))
SHADOW = (DET_CFG, INTEG) + SCALARS + TABLES
READ_ONLY = (ID, STATUS, ACT_CFG, ACT_INTEG) + COUNTERS + SUMMARY + HISTS
READ_WRITE = (CTRL, IRQ_STATUS, IRQ_ENABLE, SWEEP_LEN)
MAPPED = frozenset(SHADOW + READ_ONLY + READ_WRITE)

# -----------------------------------------------------------------------------
# Flags, IRQ bits, modes
# -----------------------------------------------------------------------------
FLAG_OVERFLOW = 1 << 0
FLAG_SHORT = 1 << 1
FLAG_LONG = 1 << 2
FLAG_NO_TRIG = 1 << 3
FLAG_OVERRUN = 1 << 4
FLAG_SATURATED = 1 << 5
FLAG_MERGED = 1 << 6
FLAG_COMMIT = 1 << 7

IRQ_SWEEP_DONE = 1 << 0
IRQ_OVERFLOW = 1 << 1
IRQ_OVERRUN = 1 << 2
IRQ_PROTO = 1 << 3
IRQ_LENGTH = 1 << 4
IRQ_SUM_LOST = 1 << 5
IRQ_COMMIT_DONE = 1 << 6
IRQ_MASK = 0x7F

CA, GO, SO, OS, ACOSD, ACCAD, EXC = range(7)
MODE_NAMES = {"CA": CA, "GO": GO, "SO": SO, "OS": OS, "ACOSD": ACOSD,
              "ACCAD": ACCAD, "EXC": EXC}
FORWARD, BACKWARD = 0, 1

# threshold combination with the clutter map (DET_CFG.CMAP_MODE)
CMAP_CFAR, CMAP_MAX, CMAP_MAP = range(3)
CMAP_LAT = 6


# -----------------------------------------------------------------------------
# DET_CFG fields
# -----------------------------------------------------------------------------
def det_cfg(mode=CA, direction=FORWARD, g=2, n=WIN_MAX, p=None, kos=None,
            cmap=CMAP_CFAR):
    p = n // 2 if p is None else p
    kos = 3 * n // 4 if kos is None else kos
    return ((mode & 7) | ((direction & 1) << 3) | ((g & 7) << 4)
            | ((n & 63) << 8) | ((p & 63) << 16) | ((kos & 63) << 24)
            | ((cmap & 3) << 30))


def cfg_fields(word):
    return {"mode": word & 7, "dir": (word >> 3) & 1, "g": (word >> 4) & 7,
            "n": (word >> 8) & 63, "p": (word >> 16) & 63,
            "kos": (word >> 24) & 63, "cmap": (word >> 30) & 3}


DET_CFG_MASK = 0xFF3F3F7F
DET_CFG_RESET = det_cfg(CA, FORWARD, 2, WIN_MAX, K_MAX, 3 * WIN_MAX // 4)


def det_cfg_legal(word):
    f = cfg_fields(word)
    n = f["n"]
    return (f["mode"] <= 6 and f["g"] <= G_MAX and n % 2 == 0
            and 8 <= n <= WIN_MAX and n // 2 <= f["p"] <= n - 4
            and n // 2 <= f["kos"] <= n and f["cmap"] <= CMAP_MAP)


def reset_shadow():
    regs = {a: 0 for a in SHADOW}
    regs[DET_CFG] = DET_CFG_RESET
    regs[INTEG] = 1
    return regs


def write_check(addr, data):
    """Return (legal, stored value) for a full-strobe write to a writable register."""
    if addr == DET_CFG:
        word = data & DET_CFG_MASK
        return det_cfg_legal(word), word
    if addr == INTEG:
        m = data & 0x1F
        return 1 <= m <= 16, m
    if addr == SWEEP_LEN:
        length = data & 0x1FFF
        return L_MIN <= length <= L_MAX, length
    if addr in SCALARS:
        return True, data & 0xFFFF
    if addr in TABLES:
        return True, data & 0xFFFFF
    if addr in (IRQ_STATUS, IRQ_ENABLE):
        return True, data & IRQ_MASK
    if addr == CTRL:
        return True, data & 0x7
    raise KeyError(addr)
