# =============================================================================
# stimulus.py : clutter, noise, targets and input quantization
# =============================================================================
# Every generator returns complex cell amplitudes for one sweep (power is
# |z|^2 in input units squared). The clutter shape parameters describe the
# distribution of the cell power P = I^2 + Q^2 that the square-law stage
# forms from one sweep:
#   lognormal  ln P is normal with standard deviation sigma (natural log),
#              so the detector's log2 level is normal with deviation
#              sigma / ln 2;
#   weibull    P is Weibull with shape beta, P(P > x) = exp(-(x/b)^beta),
#              so ln P is Gumbel (minimum) with scale 1 / beta;
#   gaussian   I and Q are independent zero-mean normal, so P is
#              exponential (Weibull with beta = 1).
# The scale argument is the median power for lognormal clutter and the mean
# power for the others.
import numpy as np

IQ_MIN = -(1 << 17)
IQ_MAX = (1 << 17) - 1


def _phase(rng, n):
    return np.exp(2j * np.pi * rng.random(n))


def gaussian(rng, n, mean_power):
    scale = np.sqrt(mean_power / 2.0)
    return scale * (rng.standard_normal(n) + 1j * rng.standard_normal(n))


def lognormal(rng, n, median_power, sigma):
    power = median_power * np.exp(sigma * rng.standard_normal(n))
    return np.sqrt(power) * _phase(rng, n)


def weibull(rng, n, mean_power, beta):
    from scipy.special import gamma
    scale = mean_power / gamma(1.0 + 1.0 / beta)
    power = scale * rng.weibull(beta, n)
    return np.sqrt(power) * _phase(rng, n)


def clutter(rng, n, kind, power, shape=None):
    if kind == "gaussian":
        return gaussian(rng, n, power)
    if kind == "lognormal":
        return lognormal(rng, n, power, shape)
    if kind == "weibull":
        return weibull(rng, n, power, shape)
    raise ValueError(kind)


def edge(z, cell, step_db):
    """Clutter edge: cells from `cell` on are stronger by step_db."""
    out = np.array(z, dtype=complex)
    out[cell:] *= 10.0 ** (step_db / 20.0)
    return out


def target_amplitude(rng, power, swerling=0):
    """Complex amplitude of one target return for one sweep or group.

    Swerling 0 has fixed power. Swerling 1 (drawn once per group) and 2
    (drawn every sweep) have exponential power of the given mean.
    """
    if swerling == 0:
        p = power
    else:
        p = power * rng.exponential()
    return np.sqrt(p) * np.exp(2j * np.pi * rng.random())


def add_targets(z, targets):
    """targets: iterable of (cell, complex amplitude)."""
    out = np.array(z, dtype=complex)
    for cell, amp in targets:
        out[cell] += amp
    return out


def quantize(z):
    """Round to 18-bit I and Q, saturating at full scale."""
    i = np.clip(np.rint(np.real(z)), IQ_MIN, IQ_MAX).astype(np.int64)
    q = np.clip(np.rint(np.imag(z)), IQ_MIN, IQ_MAX).astype(np.int64)
    return i, q


def full_scale(n):
    return np.full(n, IQ_MIN, dtype=np.int64), np.full(n, IQ_MIN, dtype=np.int64)


def db(value):
    return 10.0 ** (value / 10.0)


def clutter_amplitude(rng, n, kind, shape, scale):
    """Clutter whose amplitude |z| is lognormal or Weibull.

    For lognormal clutter ln |z| is normal with deviation shape around
    ln scale, and for Weibull clutter |z| / scale has shape parameter shape.
    This is the convention of the censoring and detection constants.
    """
    if kind == "lognormal":
        amp = scale * np.exp(shape * rng.standard_normal(n))
    elif kind == "weibull":
        amp = scale * rng.weibull(shape, n)
    else:
        raise ValueError(kind)
    return amp * _phase(rng, n)
