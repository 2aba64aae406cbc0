"""Binary32 helpers of the Python cross-checks, after the numerics chapter's fadd and fmul:
numpy float32 arithmetic (round to nearest even) with subnormal inputs and results flushed
to zero of their sign. Used by xcheck.py and xcheck_fp8_layers.py."""
import numpy as np

TINY = np.float32(2.0 ** -126)


def ftz(a):
    """Flush subnormals (inputs or results) to zero of their sign."""
    a = np.asarray(a, dtype=np.float32)
    return np.where(np.abs(a) < TINY, np.copysign(np.float32(0.0), a), a).astype(np.float32)


def fadd(a, b):
    with np.errstate(all="ignore"):
        return ftz(ftz(a) + ftz(b))


def fmul(a, b):
    with np.errstate(all="ignore"):
        return ftz(ftz(a) * ftz(b))


def bits32(a):
    return np.asarray(a, dtype=np.float32).view(np.uint32)
