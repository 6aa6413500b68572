# =============================================================================
# regs.py : clutter map register map and range checks
# =============================================================================
ID = 0x000
CTRL = 0x004
STATUS = 0x008
BASE = 0x00C
GEOM = 0x010
UPDATE = 0x014
OFFSET = 0x018
AXI_ATTR = 0x01C
IRQ_STATUS = 0x060
IRQ_ENABLE = 0x064

COUNTERS = (
    ("CNT_GROUPS", 0x080),
    ("CNT_MAPPED", 0x084),
    ("CNT_UNMAPPED", 0x088),
    ("CNT_NOT_ACC", 0x08C),
    ("CNT_VISITS", 0x090),
    ("CNT_ROWS_WR", 0x094),
    ("CNT_READ_ERR", 0x098),
    ("CNT_WRITE_ERR", 0x09C),
    ("CNT_OVERSIZE", 0x0A0),
    ("CNT_FLAGGED", 0x0A4),
    ("CNT_ACC_HELD", 0x0A8),
)
COUNTER_ADDR = dict(COUNTERS)
COUNTER_NAMES = [name for name, _ in COUNTERS]

ID_VALUE = 0x504B434D
CTRL_ENABLE = 1
CTRL_CLEAR = 2

IRQ_READ_ERR = 1
IRQ_WRITE_ERR = 2
IRQ_OVERSIZE = 4
IRQ_NOT_ACC = 8
IRQ_MASK = 0xF

RESET = {
    CTRL: 0,
    BASE: 0,
    GEOM: 0x00000802,
    UPDATE: 0x00000403,
    OFFSET: 0x00000C00,
    AXI_ATTR: 0x00000003,
    IRQ_ENABLE: 0,
}
WRITABLE = set(RESET) | {IRQ_STATUS}
READ_ONLY = {ID, STATUS} | set(COUNTER_ADDR.values())
MAPPED = WRITABLE | READ_ONLY


# -----------------------------------------------------------------------------
# Fields
# -----------------------------------------------------------------------------
def geom(rs, ab):
    return (rs & 7) | ((ab & 15) << 8)


def update(k, learn):
    return (k & 7) | ((learn & 0xFF) << 8)


def axi_attr(cache, prot):
    return (cache & 15) | ((prot & 7) << 4)


def rs_of(word):
    return word & 7


def ab_of(word):
    return (word >> 8) & 15


def k_of(word):
    return word & 7


def learn_of(word):
    return (word >> 8) & 0xFF


def _fits(base, ab):
    return (base >> 12) + (1 << (ab - 1)) <= 1 << 20


# -----------------------------------------------------------------------------
# Range checks
# -----------------------------------------------------------------------------
def write_legal(addr, data, values):
    """Whether a full-strobe write of data to addr is accepted.

    values holds the current register values, for the checks that BASE and
    GEOM make against each other.
    """
    data &= 0xFFFFFFFF
    if addr == BASE:
        return data & 0xFFF == 0 and _fits(data, ab_of(values[GEOM]))
    if addr == GEOM:
        rs, ab = rs_of(data), ab_of(data)
        return (data == geom(rs, ab) and rs <= 4 and 4 <= ab <= 10
                and _fits(values[BASE], ab))
    if addr == UPDATE:
        return data == update(k_of(data), learn_of(data)) and learn_of(data) >= 1
    if addr == OFFSET:
        return data <= 0xFFFF
    if addr == AXI_ATTR:
        cache = data & 15
        return data <= 0x7F and not (cache & 2 == 0 and cache & 12)
    return addr in (CTRL, IRQ_STATUS, IRQ_ENABLE)


def access_error(addr, write, strb=0xF):
    if addr & 3 or addr not in MAPPED:
        return True
    if write and (addr in READ_ONLY or strb != 0xF):
        return True
    return False
