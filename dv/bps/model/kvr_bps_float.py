# -----------------------------------------------------------------------------
# kvr_bps_float.py : floating-point blind phase search
# -----------------------------------------------------------------------------

import numpy as np

from kvr_bps_model import lfsr_quadrants

# =============================================================================
# Grid
# =============================================================================

def nearest_levels(values, scale):
    """Level index 0 to 7 of the nearest grid point, per component."""
    return np.clip(np.floor(np.asarray(values) / (16.0 * scale)) + 4, 0, 7).astype(np.int64)


def grid_value(levels, scale):
    return (2.0 * np.asarray(levels) - 7.0) * 8.0 * scale


def squared_distance(z, scale):
    nearest = (grid_value(nearest_levels(z.real, scale), scale)
               + 1j * grid_value(nearest_levels(z.imag, scale), scale))
    return np.abs(z - nearest) ** 2


# =============================================================================
# Estimator
# =============================================================================

def float_bps(symbols, phases, half_window, period, seed, jump=0, scale=1.0):
    """BPS of one polarization of one burst.

    symbols is the received complex burst at the container scale. Returns the
    level indices (L, 2) of the output decisions, the absolute phase index
    (P + B Q) mod 4B, the jump flags and the slip positions.
    """
    z = np.asarray(symbols, dtype=np.complex128)
    length = z.size
    turn = 4 * phases
    half = phases // 2
    step = np.pi / (2 * phases)

    # Metric and window
    test = (np.arange(phases) - half) * step
    metric = np.empty((length, phases))
    for b in range(phases):
        metric[:, b] = squared_distance(z * np.exp(-1j * test[b]), scale)
    total = np.vstack([np.zeros((1, phases)), np.cumsum(metric, axis=0)])
    k = np.arange(length)
    sums = total[np.minimum(k + half_window + 1, length)] - total[np.maximum(k - half_window, 0)]
    estimate = np.argmin(sums, axis=1)

    # Unwrapping
    delta = np.zeros(length, dtype=np.int64)
    delta[1:] = ((np.diff(estimate) + half) % phases) - half
    index = (estimate[0] - half + np.cumsum(delta)) % turn if length else delta
    jumps = (jump != 0) & (np.abs(delta) >= jump)
    jumps[:1] = False

    # Derotation and pilots
    r = z * np.exp(-1j * index * step)
    pilots = np.arange(0, length, period) if period else np.array([], dtype=np.int64)
    expected = lfsr_quadrants(seed, pilots.size)
    offset = np.zeros(length, dtype=np.int64)
    slips = []
    q_now = 0
    previous = 0
    for number, position in enumerate(pilots):
        offset[previous:position] = q_now
        observed = _quadrant(r[position])
        if number == 0:
            q_now = (observed - expected[0]) % 4
        else:
            q = (observed - q_now - expected[number]) % 4
            if q:
                q_now = (q_now + q) % 4
                slips.append((int(position), int(q)))
        previous = position
    offset[previous:] = q_now

    u = r * np.exp(-1j * offset * np.pi / 2)
    levels = np.stack([nearest_levels(u.real, scale), nearest_levels(u.imag, scale)], axis=1)
    return levels, (index + phases * offset) % turn, jumps, slips


def _quadrant(value):
    if value.real >= 0:
        return 0 if value.imag >= 0 else 3
    return 1 if value.imag >= 0 else 2


# =============================================================================
# Error counting
# =============================================================================

def symbol_errors(levels, sent):
    """Symbols of one polarization with either component decided wrongly."""
    return int(np.count_nonzero(np.any(np.asarray(levels) != np.asarray(sent), axis=-1)))
