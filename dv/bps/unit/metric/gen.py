#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# gen.py : slot stimulus and expected distances of the metric testbench
# -----------------------------------------------------------------------------

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / 'model'))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

from kvr_bps_model import distances  # noqa: E402
from kvr_bps_unit_gen import main  # noqa: E402

CASES = ('worked_example', 'random', 'full_scale', 'zero', 'boundary', 'gaps')


# =============================================================================
# Slot requests
# =============================================================================

def random_control(rng, sym_valid=1):
    return {
        'sym_valid': sym_valid,
        'first':     int(rng.integers(0, 2)),
        'retire':    int(rng.integers(0, 2)),
        'half':      int(rng.integers(0, 64)),
        'emit':      int(rng.integers(0, 2)),
        'start':     int(rng.integers(0, 2)),
        'last':      int(rng.integers(0, 2)),
        'pilot':     int(rng.integers(0, 2)),
        'quad_x':    int(rng.integers(0, 4)),
        'quad_y':    int(rng.integers(0, 4)),
        'index':     int(rng.integers(0, 65536)),
        'jump':      int(rng.integers(0, 64)),
    }


def slot(rng, components, gap=0, sym_valid=1):
    request = random_control(rng, sym_valid)
    request['gap'] = gap
    request['sym'] = [int(v) for v in components]
    return request


def random_components(cfg, rng, count):
    return rng.integers(cfg.sample_min, cfg.sample_max + 1, size=(count, 4))


# Flush slots carry a random symbol, which the metric must still accept
def with_flushes(cfg, rng, requests, share=0.1):
    for request in requests:
        if rng.random() < share:
            request['sym_valid'] = 0
    return requests


# =============================================================================
# Cases
# =============================================================================

def case_worked_example(cfg, rng):
    scale = 1 << (cfg.sample_width - 8)
    if cfg.phases == 32 and cfg.per_cycle == 8 and cfg.sample_width == 8:
        check_worked_example(cfg)
    points = [
        (44, 66, 66, 44),
        (66, 44, 44, 66),
        (56, 56, -56, -56),
        (-44, -66, 44, -66),
    ]
    requests = []
    for point in points * 3:
        requests.append(slot(rng, [scale * v for v in point]))
    requests.append(slot(rng, [0, 0, 0, 0], sym_valid=0))
    requests.append(slot(rng, [scale * v for v in points[0]]))
    return requests


# The figures of the worked example hold only in the default build
def check_worked_example(cfg):
    x = distances(cfg, 44, 66)
    y = distances(cfg, 66, 44)
    others = np.delete(x, [19, 20, 21])
    if not (x[20] == 0 and x[19] == 9 and x[21] == 9 and others.min() >= 30
            and int(np.argmin(y)) == 12):
        sys.exit('gen.py: the model does not reproduce the worked example')


def case_random(cfg, rng):
    requests = [slot(rng, row) for row in random_components(cfg, rng, 400)]
    return with_flushes(cfg, rng, requests)


def case_full_scale(cfg, rng):
    low, high = cfg.sample_min, cfg.sample_max
    extremes = [low, low + 1, -high, high - 1, high]
    requests = []
    for x in extremes:
        for y in extremes:
            requests.append(slot(rng, [x, y, y, x]))
    for row in random_components(cfg, rng, 200):
        forced = rng.integers(0, 4, size=2)
        row[forced] = rng.choice(extremes, size=2)
        requests.append(slot(rng, row))
    return requests


def case_zero(cfg, rng):
    requests = [slot(rng, [0, 0, 0, 0]), slot(rng, [0, 1, -1, 0]), slot(rng, [1, -1, 0, 0])]
    for row in random_components(cfg, rng, 200):
        row[rng.random(4) < 0.5] = 0
        requests.append(slot(rng, row))
    return requests


def case_boundary(cfg, rng):
    spacing = 16 << (cfg.sample_width - 8)
    values = set()
    for k in range(-8, 8):
        for offset in (-1, 0, 1):
            values.add(k * spacing + offset)
    for j in range(8):
        values.add((2 * j - 7) * spacing // 2)
    values = sorted(v for v in values if cfg.sample_min <= v <= cfg.sample_max)
    requests = [slot(rng, [v, v, -v if -v <= cfg.sample_max else v, v]) for v in values]
    for _ in range(300):
        requests.append(slot(rng, rng.choice(values, size=4)))
    return requests


def case_gaps(cfg, rng):
    requests = []
    for row in random_components(cfg, rng, 200):
        gap = int(rng.choice([0, 0, 1, cfg.cycles - 1, cfg.cycles, 3 * cfg.cycles + 1]))
        requests.append(slot(rng, row, gap=gap))
    return with_flushes(cfg, rng, requests, share=0.2)


# =============================================================================
# Files
# =============================================================================

CONTROL = ('sym_valid', 'first', 'retire', 'half', 'emit', 'start', 'last', 'pilot',
           'quad_x', 'quad_y', 'index', 'jump')


def write_case(cfg, requests, folder):
    folder.mkdir(parents=True, exist_ok=True)
    symbols = np.array([request['sym'] for request in requests], dtype=np.int64)
    dist_x = distances(cfg, symbols[:, 0], symbols[:, 1])
    dist_y = distances(cfg, symbols[:, 2], symbols[:, 3])

    with open(folder / 'stim.txt', 'w') as stim:
        stim.write(f'{len(requests)}\n')
        for request in requests:
            fields = [request['gap']] + [request[name] for name in CONTROL] + request['sym']
            stim.write(' '.join(str(v) for v in fields) + '\n')

    with open(folder / 'expect.txt', 'w') as expect:
        expect.write(f'{len(requests)}\n')
        for row_x, row_y in zip(dist_x, dist_y):
            expect.write(' '.join(str(int(v)) for v in list(row_x) + list(row_y)) + '\n')


if __name__ == '__main__':
    main(CASES, globals(), write_case)
