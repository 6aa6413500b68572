# =============================================================================
# cases.py : named test cases
# =============================================================================
from . import regs, stimulus
from .case import Case

NOISE = 2.0e6


def q610(value):
    """Q6.10 code of a level offset in log2 units."""
    return int(round(value * 1024))


def q812(value):
    return int(round(value * 4096))


def offsets(ca=3.0, go=3.0, so=3.5, os_=3.0, c0=2.25, gam=3.0, edge_extra=0.5):
    """Scalar constants of both rows; the edge row is a little higher."""
    full = [ca, go, so, os_, c0, gam]
    out = {}
    for k, v in enumerate(full):
        out[regs.OFF_CA_FULL + 4 * k] = q610(v)
        out[regs.OFF_CA_FULL + regs.EDGE_DELTA + 4 * k] = q610(v + edge_extra)
    return out


# -----------------------------------------------------------------------------
# smoke_ca
# -----------------------------------------------------------------------------
def smoke_ca(seed):
    c = Case("smoke_ca", seed)
    c.configure(regs.CA, n=16, p=8, g=2, m=1, length=64, scalars=offsets())
    c.sync()
    for sweep in range(2):
        i, q = c.noise_sweep(64, NOISE, targets=[(10 + 7 * sweep, NOISE * 300, 0),
                                                 (40, NOISE * 100, 0)])
        c.sweep(i, q, azim=0x100 + sweep)
    c.model.apb_wait(1)
    c.model.idle(8)
    c.model.read(regs.CNT_GROUPS)
    c.model.read(regs.CNT_SWEEPS)
    c.model.read(regs.SUM_SEQ)
    c.model.read(regs.SUM_CELLS)
    c.model.read(regs.SUM_DETS)
    return c


CASES = {
    "smoke_ca": smoke_ca,
}
