#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# gen.py : distance beats and expected estimates of the window testbench
# -----------------------------------------------------------------------------

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / 'model'))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from kvr_bps_model import window_estimates  # noqa: E402
from kvr_bps_unit_gen import main  # noqa: E402

CASES = ('truncated', 'back_to_back', 'ties', 'half_window_1', 'half_window_max',
         'saturation', 'random_bursts')

INDEX_MAX = 65535


# =============================================================================
# Distances
# =============================================================================

def dist_max(cfg):
    return (1 << cfg.dist_width) - 1


def random_dists(cfg, rng, length):
    return rng.integers(0, dist_max(cfg) + 1, size=(length, cfg.phases))


# Noise around one preferred test phase, so that sums carried over from an
# earlier burst would move the estimate
def biased_dists(cfg, rng, length):
    dists = rng.integers(dist_max(cfg) // 4, dist_max(cfg) + 1, size=(length, cfg.phases))
    preferred = int(rng.integers(0, cfg.phases))
    dists[:, preferred] = rng.integers(0, dist_max(cfg) // 2 + 1, size=length)
    return dists


# =============================================================================
# Slots of one burst
# =============================================================================

def burst(cfg, rng, dists_x, dists_y, n, gap=0, slot_gap=0):
    """Slots of a burst as the ingest issues them, and the expected estimates."""
    length = dists_x.shape[0]
    estimates_x = window_estimates(cfg, dists_x, n)
    estimates_y = window_estimates(cfg, dists_y, n)
    period = int(rng.integers(0, 6))
    jump = int(rng.integers(0, 64))
    slots = []
    for t in range(length + n):
        sym_valid = t < length
        emit = t >= n
        if emit:
            centre = t - n
            ctl = {
                'emit':   1,
                'start':  int(t == n),
                'last':   int(t == length + n - 1),
                'pilot':  int(period != 0 and centre % period == 0),
                'quad_x': int(rng.integers(0, 4)),
                'quad_y': int(rng.integers(0, 4)),
                'index':  min(centre, INDEX_MAX),
                'jump':   jump,
            }
            estimate = (int(estimates_x[centre]), int(estimates_y[centre]))
        else:
            ctl = {
                'emit':   0,
                'start':  int(rng.integers(0, 2)),
                'last':   int(rng.integers(0, 2)),
                'pilot':  int(rng.integers(0, 2)),
                'quad_x': int(rng.integers(0, 4)),
                'quad_y': int(rng.integers(0, 4)),
                'index':  int(rng.integers(0, INDEX_MAX + 1)),
                'jump':   int(rng.integers(0, 64)),
            }
            estimate = None

        # Flush slots carry random distances, which the window must ignore
        if sym_valid:
            row_x, row_y = dists_x[t], dists_y[t]
        else:
            row_x = rng.integers(0, dist_max(cfg) + 1, size=cfg.phases)
            row_y = rng.integers(0, dist_max(cfg) + 1, size=cfg.phases)

        slots.append({
            'gap':       gap if t == 0 else slot_gap,
            'sym_valid': int(sym_valid),
            'first':     int(t == 0),
            'retire':    int(t >= 2 * n + 1),
            'half':      n,
            'ctl':       ctl,
            'dist_x':    [int(v) for v in row_x],
            'dist_y':    [int(v) for v in row_y],
            'estimate':  estimate,
        })
    return slots


def bursts(cfg, rng, plan, make=random_dists):
    """plan: list of (length, n) or (length, n, gap, slot_gap)."""
    slots = []
    for entry in plan:
        length, n = entry[0], entry[1]
        gap, slot_gap = (entry[2], entry[3]) if len(entry) > 2 else (0, 0)
        slots += burst(cfg, rng, make(cfg, rng, length), make(cfg, rng, length), n,
                       gap, slot_gap)
    return slots


# =============================================================================
# Cases
# =============================================================================

def case_truncated(cfg, rng):
    return bursts(cfg, rng, [(40, 5), (3, 7), (12, 6), (25, 12)])


def case_back_to_back(cfg, rng):
    plan = []
    for n in (1, 4, 9, cfg.max_half_window):
        for length in (1, n, n + 1, 2 * n + 2):
            plan.append((length, n))
    return bursts(cfg, rng, plan, biased_dists)


# Few distinct values give many equal sums
def tie_dists(cfg, rng, length):
    choice = int(rng.integers(0, 3))
    if choice == 0:
        return rng.integers(0, 2, size=(length, cfg.phases))
    if choice == 1:
        return np.full((length, cfg.phases), int(rng.integers(0, dist_max(cfg) + 1)))
    dists = np.full((length, cfg.phases), dist_max(cfg))
    low = sorted(rng.choice(cfg.phases, size=3, replace=False))
    dists[:, low] = int(rng.integers(0, dist_max(cfg)))
    return dists


def case_ties(cfg, rng):
    plan = [(int(rng.integers(1, 30)), int(rng.integers(1, 8))) for _ in range(12)]
    return bursts(cfg, rng, plan, tie_dists)


def case_half_window_1(cfg, rng):
    plan = [(1, 1), (2, 1), (3, 1), (4, 1), (40, 1), (1, 1), (5, 1)]
    return bursts(cfg, rng, plan)


def case_half_window_max(cfg, rng):
    n = cfg.max_half_window
    plan = [(3 * n, n), (1, n), (2 * n, n), (2 * n + 1, n), (2 * n + 2, n), (5 * n, n)]
    return bursts(cfg, rng, plan)


# Half of the test phases stay at the saturation value and the others just
# below half of it. A sum one bit short would wrap the saturated phases below
# the others and pick one of them.
def saturated_dists(cfg, rng, length):
    dists = np.full((length, cfg.phases), dist_max(cfg))
    lower = rng.choice(cfg.phases, size=cfg.phases // 2, replace=False)
    middle = (dist_max(cfg) + 1) // 2
    dists[:, lower] = rng.integers(middle - 2, middle, size=(length, lower.size))
    return dists


def case_saturation(cfg, rng):
    n = cfg.max_half_window
    plan = [(2 * n + 1, n), (4 * n + 2, n), (2 * n + 1, n)]
    slots = bursts(cfg, rng, plan, saturated_dists)
    length = 2 * n + 1
    slots += burst(cfg, rng, np.full((length, cfg.phases), dist_max(cfg)),
                   np.full((length, cfg.phases), dist_max(cfg)), n)
    return slots


def case_random_bursts(cfg, rng):
    plan = []
    for _ in range(20):
        n = int(rng.integers(1, cfg.max_half_window + 1))
        length = int(rng.integers(1, 3 * n + 4))
        gap = int(rng.choice([0, 0, 1, cfg.cycles, 7]))
        slot_gap = int(rng.choice([0, 0, 0, 1, 3]))
        plan.append((length, n, gap, slot_gap))
    return bursts(cfg, rng, plan)


# =============================================================================
# Files
# =============================================================================

CONTROL = ('emit', 'start', 'last', 'pilot', 'quad_x', 'quad_y', 'index', 'jump')


def write_case(cfg, slots, folder):
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / 'stim.txt', 'w') as stim:
        stim.write(f'{len(slots)}\n')
        for slot in slots:
            fields = ([slot['gap'], slot['sym_valid'], slot['first'], slot['retire'],
                       slot['half']] + [slot['ctl'][name] for name in CONTROL]
                      + slot['dist_x'] + slot['dist_y'])
            stim.write(' '.join(str(v) for v in fields) + '\n')

    estimates = [(number, slot['estimate']) for number, slot in enumerate(slots)
                 if slot['estimate'] is not None]
    with open(folder / 'expect.txt', 'w') as expect:
        expect.write(f'{len(estimates)}\n')
        for number, (test_x, test_y) in estimates:
            expect.write(f'{number} {test_x} {test_y}\n')


if __name__ == '__main__':
    main(CASES, globals(), write_case)
