# =============================================================================
# regs.py : plot extractor register map and field ranges
# =============================================================================
ID_VALUE = 0x504B5058
PLOT_MAX = 256

# -----------------------------------------------------------------------------
# Addresses
# -----------------------------------------------------------------------------
ID = 0x000
CTRL = 0x004
STATUS = 0x008
PARAM = 0x00C
GAP_R = 0x010
GAP_AZ = 0x014
SPLIT_DROP = 0x018
EXT_R = 0x01C
EXT_AZ = 0x020
MIN_CELLS = 0x024
MIN_SWEEPS = 0x028
IRQ_STATUS = 0x060
IRQ_ENABLE = 0x064
CNT_RECORDS = 0x080
CNT_SWEEPS = 0x084
CNT_REPORTED = 0x088
CNT_REJECTED = 0x08C
CNT_DROPPED = 0x090
CNT_PLOT_FULL = 0x094
CNT_INPUT_ERR = 0x098

# -----------------------------------------------------------------------------
# Configuration fields: address, mask, legal range, reset value
# -----------------------------------------------------------------------------
FIELDS = {
    "GAP_R":      (GAP_R,      0x0003, 0, 3,      1),
    "GAP_AZ":     (GAP_AZ,     0x000F, 0, 15,     2),
    "SPLIT_DROP": (SPLIT_DROP, 0xFFFF, 0, 0xFFFF, 0x0800),
    "EXT_R":      (EXT_R,      0x00FF, 1, 255,    64),
    "EXT_AZ":     (EXT_AZ,     0x00FF, 1, 255,    64),
    "MIN_CELLS":  (MIN_CELLS,  0x00FF, 1, 255,    1),
    "MIN_SWEEPS": (MIN_SWEEPS, 0x001F, 1, 16,     1),
}

COUNTERS = {
    "CNT_RECORDS": CNT_RECORDS,
    "CNT_SWEEPS": CNT_SWEEPS,
    "CNT_REPORTED": CNT_REPORTED,
    "CNT_REJECTED": CNT_REJECTED,
    "CNT_DROPPED": CNT_DROPPED,
    "CNT_PLOT_FULL": CNT_PLOT_FULL,
    "CNT_INPUT_ERR": CNT_INPUT_ERR,
}

CTRL_ENABLE = 1 << 0
CTRL_FLUSH = 1 << 1

STATUS_ENABLED = 0
STATUS_FLUSHING = 1
STATUS_SWEEP = 2
STATUS_DISCARD = 3
STATUS_OPEN_LSB = 16
STATUS_MASK = 0x1FFF000F

IRQ_PLOT = 1 << 0
IRQ_PLOT_FULL = 1 << 1
IRQ_DROPPED = 1 << 2
IRQ_INPUT_ERR = 1 << 3
IRQ_FLUSH_DONE = 1 << 4
IRQ_MASK = 0x1F

ADDRESSES = {"ID": ID, "CTRL": CTRL, "STATUS": STATUS, "PARAM": PARAM,
             "IRQ_STATUS": IRQ_STATUS, "IRQ_ENABLE": IRQ_ENABLE}


def address(name):
    if name in FIELDS:
        return FIELDS[name][0]
    if name in COUNTERS:
        return COUNTERS[name]
    return ADDRESSES[name]


def reset_settings():
    return {name: spec[4] for name, spec in FIELDS.items()}


def field_write(name, value):
    """(address, data, pslverr) of a write of one configuration field."""
    address, mask, low, high, _ = FIELDS[name]
    return address, value, int(value & ~mask != 0 or not low <= value <= high)
