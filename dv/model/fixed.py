"""Fixed-point helpers"""

import numpy as np


def saturate(values, width):
    """Clamp to the signed range of width bits."""
    limit = 1 << (width - 1)
    return np.clip(np.asarray(values, dtype=np.int64), -limit, limit - 1)
