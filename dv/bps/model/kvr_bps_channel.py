# -----------------------------------------------------------------------------
# kvr_bps_channel.py : DP 64-QAM channel with phase noise
# -----------------------------------------------------------------------------

from dataclasses import dataclass

import numpy as np

from kvr_bps_model import corner_levels, lfsr_quadrants

# =============================================================================
# Bursts
# =============================================================================

@dataclass
class Channel:
    sent: np.ndarray       # level indices (bursts, length, 4): XI, XQ, YI, YQ
    received: np.ndarray   # complex values before rounding (bursts, 2, length)
    containers: np.ndarray # int16 containers (bursts, length, 4)
    phase: np.ndarray      # carrier phase in radians (bursts, 2, length)


def make_bursts(seed, bursts, length, snr_db=None, linewidth_time=0.0, xy_phase=0.0,
                steps=(), period=32, seed_x=0x0001, seed_y=0x7FFF, sample_width=8,
                scale=1.0, start_phase=None):
    """Random DP 64-QAM bursts with pilots, phase noise and phase steps.

    steps holds (position, pol, radians) with pol 0 for X, 1 for Y and 2 for
    both. start_phase None draws the carrier phase of each burst at random.
    """
    rng = np.random.default_rng(seed)
    grid = 8.0 * (1 << (sample_width - 8)) * scale
    sent = rng.integers(0, 8, size=(bursts, length, 4))

    # Pilots at 0, K, 2K on corner points
    if period:
        positions = np.arange(0, length, period)
        for pol, pilot_seed in enumerate((seed_x, seed_y)):
            quadrants = lfsr_quadrants(pilot_seed, positions.size)
            levels = np.array([corner_levels(q) for q in quadrants])
            sent[:, positions, 2 * pol] = levels[:, 0]
            sent[:, positions, 2 * pol + 1] = levels[:, 1]

    # Carrier phase, common to X and Y apart from the fixed offset
    if start_phase is None:
        start = rng.uniform(-np.pi, np.pi, size=(bursts, 1))
    else:
        start = np.full((bursts, 1), float(start_phase))
    walk = rng.standard_normal((bursts, length)) * np.sqrt(2 * np.pi * linewidth_time)
    walk[:, 0] = 0.0
    common = start + np.cumsum(walk, axis=1)
    phase = np.stack([common, common + xy_phase], axis=1)
    for position, pol, radians in steps:
        for p in (0, 1):
            if pol == 2 or pol == p:
                phase[:, p, position:] += radians

    # Symbols, noise and rounding
    values = (2.0 * sent - 7.0) * grid
    symbols = np.stack([values[:, :, 0] + 1j * values[:, :, 1],
                        values[:, :, 2] + 1j * values[:, :, 3]], axis=1)
    received = symbols * np.exp(1j * phase)
    if snr_db is not None:
        sigma = np.sqrt(42.0 * grid ** 2 / 10.0 ** (snr_db / 10.0) / 2.0)
        received = received + sigma * (rng.standard_normal(received.shape)
                                       + 1j * rng.standard_normal(received.shape))
    containers = np.empty((bursts, length, 4), dtype=np.int64)
    for pol in range(2):
        containers[:, :, 2 * pol] = np.rint(received[:, pol].real)
        containers[:, :, 2 * pol + 1] = np.rint(received[:, pol].imag)
    containers = np.clip(containers, -32768, 32767).astype(np.int16)
    return Channel(sent, received, containers, phase)
