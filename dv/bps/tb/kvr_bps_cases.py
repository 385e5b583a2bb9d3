#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_bps_cases.py : generator of the Kinvara-BPS top-level cases
# -----------------------------------------------------------------------------

import argparse
import copy
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(os.path.dirname(HERE), 'model'))

import kvr_bps_model as km  # noqa: E402
from kvr_bps_case import (BURSTS, CAP, COUNTER_REGS, CTRL, DROPPED_EVENTS,  # noqa: E402
                          EVENT, EVENT_FILL, FRAMING_BIT, FRAMING_ERRORS, HALF_WINDOW, ID,
                          IRQ_ENABLE, JUMP_THRESHOLD, MAPPED, OKAY, OVERFLOW_BIT,
                          PILOT_PERIOD, PILOT_SEED, PILOTS, SLIP_BIT, SLIPS_X, SLIPS_Y, SLVERR,
                          STATUS, SYMBOLS, Case, beats_of)
from kvr_bps_channel import make_bursts  # noqa: E402
from kvr_bps_float import float_bps  # noqa: E402
from kvr_bps_model import BpsConfig, BpsRegs  # noqa: E402

CASES = {}

# Es/N0 where the block makes a few errors in a thousand symbols
SNR_LOW   = 21.0
SNR_CLEAN = 30.0


def case(function):
    CASES[function.__name__] = function
    return function


def decided(beats):
    return np.array([km.tuser_fields(b.tuser)['levels'] for b in beats])


def channel(args, rng, length, bursts=1, **options):
    options.setdefault('sample_width', args.cfg.sample_width)
    return make_bursts(int(rng.integers(1 << 30)), bursts, length, **options)


def set_regs(c, half_window=None, period=None, seed=None, jump=None):
    if half_window is not None:
        c.write(HALF_WINDOW, half_window)
    if period is not None:
        c.write(PILOT_PERIOD, period)
    if seed is not None:
        c.write(PILOT_SEED, seed)
    if jump is not None:
        c.write(JUMP_THRESHOLD, jump)


def clear_counters(c):
    c.drain()
    c.write(CTRL, 1)


def require(condition, message):
    if not condition:
        raise AssertionError(message)


# =============================================================================
# Arithmetic and estimation
# =============================================================================

@case
def worked_example(args, rng):
    c = Case(args.cfg, 'constant carrier phase of +pi/16 and -pi/16 on the corner (56, 56)')
    s = 1 << (args.cfg.sample_width - 8)
    set_regs(c, half_window=min(15, args.cfg.max_half_window), period=1000, seed=0x00040004)
    for symbol, phase in (((44 * s, 66 * s), 4), ((66 * s, 44 * s), -4)):
        beats = beats_of([symbol * 2] * 40)
        result = c.send(beats)
        last = result.beats[-40:]
        if s == 1 and args.cfg.phases == 32:
            require(all(b.tdata == km.pack_components((56, 56, 56, 56)) for b in last),
                    'derotated corner is not (56, 56)')
        fields = [km.tuser_fields(b.tuser) for b in last]
        require(all(f['levels'] == [7, 7, 7, 7] for f in fields), 'decisions are not 7')
        expected = phase % 128
        if args.cfg.phases == 32:
            require(all(f['phase_x'] == expected and f['phase_y'] == expected for f in fields),
                    'phase index differs from the worked example')
    c.check_counters()
    return c


@case
def constant_phase(args, rng):
    c = Case(args.cfg, 'noiseless constant phases of both signs against the floating-point model')
    set_regs(c, half_window=7, period=32)
    for radians in (np.pi / 16, -np.pi / 16, 0.35, -0.35, 0.7, -0.7, 2.0, -2.9):
        ch = channel(args, rng, 150, period=32, start_phase=radians)
        result = c.send(beats_of(ch.containers[0]))
        levels = decided(result.beats[-150:])
        require(np.array_equal(levels, ch.sent[0]), f'model decisions wrong at {radians}')
        for pol in range(2):
            scale = 1 << (args.cfg.sample_width - 8)
            floats = float_bps(ch.received[0, pol], args.cfg.phases, 7, 32,
                               (1, 0x7FFF)[pol], scale=scale)[0]
            require(np.array_equal(floats, ch.sent[0, :, 2 * pol:2 * pol + 2]),
                    f'floating-point decisions wrong at {radians}')
    c.check_counters()
    c.check_status()
    return c


def boundary_targets(cfg, rng, count):
    """Targets of the first product at even numbers and of the second at odd ones."""
    edge = 1 << (cfg.grid_shift + 8)
    exact = [t * edge for t in range(-3, 4)]
    near = [t * edge + o for t in range(-3, 4) for o in (-128, -127, -1, 1, 64, 127, 128)]
    near += [int(rng.integers(-3, 4)) * edge + int(rng.integers(-256, 257))
             for _ in range(count - len(near) - 2 * len(exact))]
    near = [near[i] for i in rng.permutation(len(near))]

    # Every boundary exactly once on each axis
    axes = []
    for axis in range(2):
        own = exact + near[axis::2]
        axes.append([own[i] for i in rng.permutation(len(own))])
    return [axes[number % 2][number // 2] for number in range(count)]


class BoundarySearch:
    """Input points whose product at a phase index comes closest to a target."""

    def __init__(self, cfg):
        self.cfg = cfg
        values = np.arange(-cfg.sample_max, cfg.sample_max + 1)
        self.x, self.y = (v.ravel() for v in np.meshgrid(values, values, indexing='ij'))
        self.centre = 1 << (cfg.grid_shift + 7)
        self.products = {}

    def ranked(self, phase, target, which):
        """Indices of the nearest points, best first, and their distance from the target."""
        if phase not in self.products:
            self.products[phase] = km.products(self.cfg, self.x, self.y, phase)
        products = self.products[phase]
        error = np.abs(products[which] - target)
        hits = np.flatnonzero(error == error.min())

        # The other product near a level keeps the point from pulling the estimate
        other = products[1 - which][hits]
        miss = np.abs(((other - self.centre) % (2 * self.centre)) - self.centre)
        outside = np.maximum(np.abs(other) - 7 * self.centre, 0)
        return hits[np.argsort(miss + outside, kind='stable')], int(error.min())

    def point(self, phase, target, which, rng):
        best = self.ranked(phase, target, which)[0][:4]
        pick = best[rng.integers(best.size)]
        return int(self.x[pick]), int(self.y[pick])

    def exact(self, phase, target, which):
        hits, error = self.ranked(phase, target, which)
        return [] if error else [(int(self.x[i]), int(self.y[i])) for i in hits]

    def pull(self, phase, x, y):
        """Drop of the distance of each point within two test phases of the phase index."""
        test_phase = (phase + self.cfg.phases // 2) % self.cfg.phases
        nearby = slice(max(test_phase - 2, 0), test_phase + 3)
        dists = np.atleast_2d(km.distances(self.cfg, x, y))
        return dists[:, test_phase] - dists[:, nearby].min(axis=1)


def target_kind(cfg, value):
    """Exactly on a boundary, and whether a slicer of the rounded point decides otherwise."""
    edge = 1 << (cfg.grid_shift + 8)
    rounded = km.level_index(cfg, (value + 128) >> 8)
    return value % edge == 0, int(rounded) != int(km.level_index(cfg, value, fraction=8))


def other_boundary(cfg, target, search, phase, which, rng):
    """A target of the same kind near another boundary, the one of six whose point pulls least.

    A window of 7 at B 64 cannot hold the phase index against many boundary
    points, so a point that moved it is replaced by one that the window holds.
    Targets exactly on a boundary are aimed at another phase index instead.
    """
    edge = 1 << (cfg.grid_shift + 8)
    boundary = (target + edge // 2) // edge
    kind = target_kind(cfg, target)
    values = []
    while len(values) < 6:
        other = (boundary + 4 + int(rng.integers(6))) % 7 - 3
        value = other * edge + int(rng.integers(-256, 257))
        if target_kind(cfg, value) == kind:
            values.append(value)
    points = np.array([search.point(phase, value, which, rng) for value in values])
    return values[int(np.argmin(search.pull(phase, points[:, 0], points[:, 1])))]


def turned_forward(x, y, quarters):
    for _ in range(quarters % 4):
        x, y = -y, x
    return x, y


def window_phase(cfg, containers, pol, position, half_window):
    """Phase index that the window of one symbol gives, before the unwrapping."""
    rows = containers[max(position - half_window, 0):position + half_window + 1]
    values = km.saturate_input(cfg, rows[:, 2 * pol:2 * pol + 2])
    sums = km.distances(cfg, values[:, 0], values[:, 1]).sum(axis=0)
    return int(np.argmin(sums)) - cfg.phases // 2


@case
def decision_boundaries(args, rng):
    c = Case(args.cfg, 'derotated products on and next to the decision boundaries, every Q')
    cfg = args.cfg
    step = cfg.phases // 8
    edge = 1 << (cfg.grid_shift + 8)
    count = 96

    # Every boundary point pulls the estimate away, so the finer steps of B 64 need sparser points
    spacing = 6 if cfg.phases <= 32 else 20
    set_regs(c, half_window=min(15, cfg.max_half_window), period=32, seed=0x7FFF0001)
    search = BoundarySearch(cfg)
    half_window = c.regs.half_window
    covered = set()
    for quarters_x in range(4):
        quarters = (quarters_x, (quarters_x + 1) % 4)
        positions = [p for p in range(1, 2 * spacing * count)
                     if p % 32 and p % spacing == 1][:count]
        length = positions[-1] + 2

        # Corners at +pi/16 and Q quarter turns around the pilots of the channel
        turn = [np.pi / 16 + np.pi / 2 * q for q in quarters]
        ch = channel(args, rng, length, period=32, start_phase=turn[0],
                     xy_phase=turn[1] - turn[0])
        containers = ch.containers[0].astype(np.int64)
        radius = cfg.corner * np.sqrt(2)
        ideal = ch.received[0].copy()
        for pol in range(2):
            angle = np.pi / 4 + np.pi / 2 * rng.integers(4, size=length) + turn[pol]
            rows = np.arange(length) % 32 != 0
            ideal[pol, rows] = radius * np.exp(1j * angle[rows])
            containers[rows, 2 * pol] = np.rint(ideal[pol, rows].real)
            containers[rows, 2 * pol + 1] = np.rint(ideal[pol, rows].imag)

        def turn_window(pol, position, phase):
            rows = [r for r in range(max(position - half_window, 0),
                                     min(position + half_window + 1, length))
                    if r not in positions]
            turned = ideal[pol, rows] * np.exp(1j * np.pi / (2 * cfg.phases) * (phase - step))
            containers[rows, 2 * pol] = np.rint(turned.real)
            containers[rows, 2 * pol + 1] = np.rint(turned.imag)

        # An exact target that moved the phase index gets the corners of its window
        # turned to the nearest phase index whose exact point the window holds. At
        # W 8 a boundary has one exact point per phase index, and at B 64 most of
        # them pull the estimate away from +pi/16.
        def aim(pol, position, target, which):
            reach = step // 2
            for phase in sorted(range(step - reach, step + reach + 1),
                                key=lambda p: (abs(p - step), p)):
                turn_window(pol, position, phase)
                for x, y in search.exact(phase, target, which):
                    containers[position, 2 * pol:2 * pol + 2] = turned_forward(x, y, quarters[pol])
                    if window_phase(cfg, containers, pol, position, half_window) == phase:
                        return phase
            turn_window(pol, position, step)
            x, y = search.point(step, target, which, rng)
            containers[position, 2 * pol:2 * pol + 2] = turned_forward(x, y, quarters[pol])
            return step

        # Boundary points
        targets = [boundary_targets(cfg, rng, count) for _ in range(2)]
        aims = [[step] * count for _ in range(2)]
        found = [[None] * count for _ in range(2)]
        for _ in range(8):
            for pol in range(2):
                for number, position in enumerate(positions):
                    target, which = targets[pol][number], number % 2
                    if found[pol][number] == aims[pol][number]:
                        continue
                    if found[pol][number] is not None and target % edge == 0:
                        aims[pol][number] = aim(pol, position, target, which)
                        continue
                    if found[pol][number] is not None:
                        targets[pol][number] = other_boundary(cfg, target, search, step, which,
                                                              rng)
                    x, y = search.point(step, targets[pol][number], which, rng)
                    containers[position, 2 * pol:2 * pol + 2] = turned_forward(x, y, quarters[pol])
            trial = c.model.burst(containers, c.regs)[0]
            found = [[(km.tuser_fields(trial[p].tuser)[f'phase_{"xy"[pol]}']
                       - cfg.phases * quarters[pol]) % cfg.turn for p in positions]
                     for pol in range(2)]
            if found == aims:
                break
        planned = found
        result = c.send(beats_of(containers))
        beats = result.beats[-length:]
        fields = [km.tuser_fields(b.tuser) for b in beats]

        # Q as intended, and enough products exactly on a boundary
        require(not result.events, 'slip in a burst without steps')
        hits = 0
        for pol in range(2):
            for f in fields:
                offset = (f[f'phase_{"xy"[pol]}'] - step - cfg.phases * quarters[pol]) % cfg.turn
                require(min(offset, cfg.turn - offset) < cfg.phases // 8,
                        f'{"XY"[pol]} is not {quarters[pol]} quarter turns out')
            for number, position in enumerate(positions):
                x, y = (int(v) for v in containers[position, 2 * pol:2 * pol + 2])
                a, b = (int(v) for v in km.products(cfg, x, y, planned[pol][number]))
                value = [(a, b), (b, -a), (-a, -b), (-b, a)][quarters[pol]][number % 2]
                if value % edge == 0 and value == targets[pol][number]:
                    hits += 1
                    covered.add((pol, number % 2, value // edge))
        require(hits >= 12, f'only {hits} products exactly on a boundary')

        # A slicer of the rounded point must disagree on many beats
        rounded = np.array([[km.saturate_input(cfg, (b.tdata >> (16 * i)) & 0xFFFF)
                             for i in range(4)] for b in beats])
        levels = np.array([f['levels'] for f in fields])
        differ = int(np.count_nonzero(np.any(km.level_index(cfg, rounded) != levels, axis=1)))
        require(differ >= 40, f'only {differ} beats tell the two slicers apart')

    # Every boundary hit exactly on each axis of both polarizations
    missed = [f'{"XY"[pol]}{"IQ"[axis]} at {16 * boundary}S' for pol in range(2)
              for axis in range(2) for boundary in range(-3, 4)
              if (pol, axis, boundary) not in covered]
    require(not missed, f'no product exactly on the boundary of {", ".join(missed)}')
    c.check_counters()
    c.check_status()
    return c


@case
def xy_phase(args, rng):
    c = Case(args.cfg, 'large fixed phase between X and Y')
    set_regs(c, half_window=10)
    for offset in (0.6, -1.1, 2.4):
        ch = channel(args, rng, 300, period=32, xy_phase=offset, snr_db=SNR_CLEAN,
                     linewidth_time=2e-5)
        result = c.send(beats_of(ch.containers[0]))
        levels = decided(result.beats[-300:])
        require(np.mean(levels != ch.sent[0]) < 0.01, f'model fails at X-to-Y phase {offset}')
    c.check_counters()
    return c


@case
def short_bursts(args, rng):
    c = Case(args.cfg, 'back-to-back bursts of 1, N, N + 1 and 2N + 2 symbols')
    for n in (2, min(15, args.cfg.max_half_window), 1):
        set_regs(c, half_window=n, period=5)
        beats = []
        for length in (1, n, n + 1, 2 * n + 2, 1, 2 * n + 2, n):
            ch = channel(args, rng, length, period=5, snr_db=SNR_LOW)
            beats += beats_of(ch.containers[0])
        c.send(beats)
        c.check_counters()
    return c


@case
def half_window_limits(args, rng):
    c = Case(args.cfg, 'N = 1 and N = N_max, and limits of written values')
    nmax = args.cfg.max_half_window
    for written, stored in ((0, 1), (40, nmax), (63, nmax), (nmax, nmax), (1, 1), (0x42, 2),
                            (0x100, 1)):
        c.write(HALF_WINDOW, written)
        c.read(HALF_WINDOW, stored)
        require(km.limit_half_window(args.cfg, written) == stored, 'limit')
        ch = channel(args, rng, 3 * stored + 20, period=16, snr_db=SNR_LOW,
                     linewidth_time=1e-4)
        c.send(beats_of(ch.containers[0]))
    c.check_counters()
    return c


@case
def full_scale_noise(args, rng):
    c = Case(args.cfg, 'full-scale noise at N_max, every distance saturated')
    set_regs(c, half_window=args.cfg.max_half_window, period=8)
    low, high = -(1 << 15), 1 << 15
    for _ in range(2):
        containers = rng.integers(low, high, size=(3 * args.cfg.max_half_window + 9, 4))
        c.send(beats_of(containers))
    c.check_counters()
    return c


# =============================================================================
# Framing and bursts
# =============================================================================

@case
def start_after_gap(args, rng):
    c = Case(args.cfg, 'N = 1, burst closed by a start mark after a long input gap')
    set_regs(c, half_window=1, period=4)
    ch = channel(args, rng, 20, 2, period=4, snr_db=SNR_LOW)
    first = beats_of(ch.containers[0], last=False)
    c.send(first)
    c.line('outwait 19')
    c.line('wait 600')
    c.line('outcount 19 19')
    c.send(beats_of(ch.containers[1]))
    require(c.result.beats[19].tlast, 'first burst did not end with tlast')
    c.check_counters()
    c.check_status()
    return c


@case
def framing_errors(args, rng):
    c = Case(args.cfg, 'start mark inside a burst and a beat outside a burst')
    set_regs(c, half_window=3, period=6)
    c.write(IRQ_ENABLE, FRAMING_BIT)
    c.line('irq 0')
    ch = channel(args, rng, 30, 6, period=6, snr_db=SNR_LOW)
    c.send(beats_of(ch.containers[0], last=False)[:17])
    c.send(beats_of(ch.containers[1]))
    c.check_counters()
    c.check_status()
    c.write(STATUS, FRAMING_BIT)
    c.check_status()
    c.send(beats_of(ch.containers[2], start=False))
    c.send(beats_of(ch.containers[3], start=False, last=False)[:9])
    c.send(beats_of(ch.containers[4][:1]))
    c.send(beats_of(ch.containers[5][:1], start=False))
    c.check_counters()
    c.check_status()
    require(c.result.counters['FRAMING_ERRORS'] == 5, 'framing count')
    return c


@case
def one_symbol_bursts(args, rng):
    c = Case(args.cfg, 'bursts that carry both marks on one beat')
    set_regs(c, half_window=4, period=1)
    ch = channel(args, rng, 1, 12, period=1, snr_db=SNR_LOW)
    for index in range(12):
        c.send(beats_of(ch.containers[index]))
    c.check_counters()
    return c


@case
def window_bursts(args, rng):
    c = Case(args.cfg, 'bursts of exactly 2N + 1 symbols, then one of 4,096 symbols at N_max')
    nmax = args.cfg.max_half_window
    for n in sorted({1, 2, nmax}):
        set_regs(c, half_window=n, period=7)
        ch = channel(args, rng, 2 * n + 1, 3, period=7, snr_db=SNR_LOW)
        beats = []
        for index in range(3):
            beats += beats_of(ch.containers[index])
        result = c.send(beats)
        require(len(result.beats) >= 3 * (2 * n + 1), 'bursts of 2N + 1 lost symbols')
        c.check_counters()
    set_regs(c, half_window=nmax, period=32)
    ch = channel(args, rng, 4096, period=32, snr_db=25.0, linewidth_time=2e-5)
    result = c.send(beats_of(ch.containers[0]))
    require(result.beats[-1].tlast, 'burst of 4,096 did not end with tlast')
    c.check_counters()
    c.check_status()
    return c


@case
def output_full(args, rng):
    c = Case(args.cfg, 'output held while one-symbol bursts take every output entry')
    set_regs(c, half_window=1, period=1)
    ch = channel(args, rng, 1, 64, period=1, snr_db=SNR_LOW)
    c.line('sinkhold 4000')
    beats = []
    for index in range(64):
        beats += beats_of(ch.containers[index])
    result = c.send(beats)
    require(len(result.beats) == 64, 'one-symbol bursts lost symbols')
    c.check_counters()
    return c


def restart_segments(rng, n):
    """Burst lengths, each closed by tlast or by the next start mark."""
    segments = [(1, False), (1, False), (2, False), (1, False), (2, True), (1, True), (3, False),
                (1, True), (1, False), (1, False), (1, False), (1, False), (4, True), (2, False)]
    segments += [(int(rng.integers(3, 3 * n + 8)), bool(rng.random() < 0.3)) for _ in range(8)]
    segments += [(n, False), (n + 1, False), (2 * n + 1, False), (2 * n + 2, True), (1, True),
                 (1, True), (4, False), (1, True), (3, True)]
    return segments


@case
def restart_marks(args, rng):
    c = Case(args.cfg, 'start marks inside open bursts under input gaps and output stalls')
    nmax = args.cfg.max_half_window
    rounds = (((0, 0), 1, 0), ((30, 0), 2, 5), ((0, 60), 4, 0), ((40, 40), min(9, nmax), 3),
              ((70, 20), nmax, 0))
    c.write(IRQ_ENABLE, FRAMING_BIT)
    for (gap, stall), n, period in rounds:
        c.line(f'traffic {gap} {stall}')
        set_regs(c, half_window=n, period=period)
        segments = restart_segments(rng, n)
        ch = channel(args, rng, sum(length for length, _ in segments), snr_db=SNR_LOW,
                     linewidth_time=1e-4)
        rows = ch.containers[0]
        beats = []
        for length, last in segments:
            beats += beats_of(rows[:length], last=last)
            rows = rows[length:]
        result = c.send(beats)
        restarts = sum(1 for length, last in segments[:-1] if not last)
        require(result.counters['FRAMING_ERRORS'] >= restarts, 'restarts missing')
        c.check_counters()
        c.check_status()
        c.check_events()
        c.write(STATUS, SLIP_BIT | OVERFLOW_BIT | FRAMING_BIT)
        c.check_status()
    c.line('traffic')
    return c


# =============================================================================
# Pilots, slips and jumps
# =============================================================================

def slip_burst(args, rng, c, period, intervals, steps, start_phase):
    """One burst with quarter-turn steps, checked for detection and correction."""
    length = period * intervals + 1
    ch = channel(args, rng, length, period=period, steps=steps, start_phase=start_phase,
                 snr_db=SNR_CLEAN)
    result = c.send(beats_of(ch.containers[0]))
    beats = result.beats[-length:]
    levels = decided(beats)
    fields = [km.tuser_fields(b.tuser) for b in beats]
    for position, pol, radians in steps:
        closing = (position // period + 1) * period
        quarters = int(round(radians / (np.pi / 2))) % 4
        for p in ((0, 1) if pol == 2 else (pol,)):
            later = [s[0] for s in steps if s[0] > position and s[1] in (p, 2)]
            end = min(later + [length])
            require(fields[closing][f'slip_{"xy"[p]}'] == 1, f'step at {position} not detected')
            require(np.array_equal(levels[closing:end, 2 * p:2 * p + 2],
                                   ch.sent[0, closing:end, 2 * p:2 * p + 2]),
                    f'step at {position} not corrected')
        require(quarters != 0, 'step is not a quarter turn')
    require(len(result.events) >= len(steps), 'slips missing')
    return result


@case
def quarter_slips(args, rng):
    c = Case(args.cfg, 'one quarter-turn step per pilot interval, detected at the closing pilot')
    set_regs(c, half_window=6, period=32)
    c.write(IRQ_ENABLE, SLIP_BIT)
    c.line('irq 0')
    steps = [(40, 0, np.pi / 2), (75, 1, -np.pi / 2), (110, 2, np.pi), (150, 0, -np.pi / 2),
             (170, 1, np.pi / 2)]
    slip_burst(args, rng, c, 32, 6, steps, 0.2)
    c.drain()
    c.line('irqwait 1 4')
    c.check_counters()
    c.check_status()
    c.check_events()
    c.write(STATUS, SLIP_BIT)
    c.line('irqwait 0 4')
    c.check_status()
    return c


@case
def eighth_steps(args, rng):
    c = Case(args.cfg, 'steps of close to an eighth of a turn set jump flags')
    set_regs(c, half_window=4, period=0, jump=args.cfg.phases // 4)
    positions = (30, 90, 150)
    steps = [(30, 2, np.pi / 4 - 0.03), (90, 0, -(np.pi / 4 - 0.03)), (150, 1, np.pi / 4 - 0.05)]
    ch = channel(args, rng, 200, period=0, steps=steps, start_phase=0.1, snr_db=SNR_CLEAN)
    result = c.send(beats_of(ch.containers[0]))
    fields = [km.tuser_fields(b.tuser) for b in result.beats]
    for position, pol, _ in steps:
        for p in ((0, 1) if pol == 2 else (pol,)):
            window = fields[position - 5:position + 6]
            require(any(f[f'jump_{"xy"[p]}'] for f in window), f'no jump flag at {position}')
    quiet = [f for k, f in enumerate(fields) if all(abs(k - p) > 8 for p in positions)]
    require(not any(f['jump_x'] or f['jump_y'] for f in quiet), 'jump flag without a step')

    # Lower threshold, then none
    set_regs(c, jump=2)
    ch = channel(args, rng, 120, period=0, snr_db=SNR_LOW, linewidth_time=1e-3)
    c.send(beats_of(ch.containers[0]))
    set_regs(c, jump=0)
    c.send(beats_of(ch.containers[0]))
    require(not any(km.tuser_fields(b.tuser)['jump_x'] for b in c.result.beats[-120:]),
            'jump flag with J = 0')
    c.check_counters()
    return c


@case
def pilot_periods(args, rng):
    c = Case(args.cfg, 'K = 0, 1, 2 and large, and seed fields of 0')
    for period, seed in ((0, 0x7FFF0001), (1, 0x12345678), (2, 0x00000000), (1000, 0x7FFF0000),
                         (65535, 0x00017FFF)):
        set_regs(c, half_window=5, period=period, seed=seed)
        c.read(PILOT_SEED, seed & 0x7FFF7FFF)
        ch = channel(args, rng, 140, period=period, seed_x=seed & 0x7FFF,
                     seed_y=(seed >> 16) & 0x7FFF, snr_db=SNR_CLEAN, start_phase=1.0)
        result = c.send(beats_of(ch.containers[0]))
        levels = decided(result.beats[-140:])
        require(np.mean(levels != ch.sent[0]) < 0.01 or period == 0, f'model fails at K {period}')
    c.check_counters()
    return c


@case
def event_overflow(args, rng):
    c = Case(args.cfg, 'more slips than the event FIFO holds')
    set_regs(c, half_window=4, period=16)
    c.write(IRQ_ENABLE, OVERFLOW_BIT)
    c.line('irq 0')
    steps = [(16 * k + 5, 2 if k % 3 == 0 else k % 2, np.pi / 2 * (1 + k % 3)) for k in range(7)]
    slip_burst(args, rng, c, 16, 8, steps, -0.3)
    c.drain()
    require(len(c.result.events) > args.cfg.event_depth, 'too few events to overflow')
    c.line('irqwait 1 4')
    c.check_counters()
    c.check_status()
    c.check_events()
    c.read(DROPPED_EVENTS, c.counter('DROPPED_EVENTS'))
    c.write(STATUS, OVERFLOW_BIT | SLIP_BIT)
    c.line('irqwait 0 4')
    c.check_status()
    clear_counters(c)
    c.check_counters()
    return c


@case
def index_saturation(args, rng):
    c = Case(args.cfg, 'slip at a pilot past symbol 65,535')
    set_regs(c, half_window=3, period=32800)
    steps = [(65590, 0, np.pi / 2)]
    length = 65610
    ch = channel(args, rng, length, period=32800, steps=steps, start_phase=0.3, snr_db=SNR_CLEAN)
    result = c.send(beats_of(ch.containers[0]))
    require([(e.pol, e.quarters, e.index) for e in result.events] == [(0, 1, 65535)],
            'event of the late pilot')
    c.check_counters()
    c.check_events()
    return c


# =============================================================================
# Registers
# =============================================================================

@case
def mid_burst_writes(args, rng):
    c = Case(args.cfg, 'run-time register writes in an open burst apply to the next burst')
    set_regs(c, half_window=2, period=16, seed=0x7FFF0001, jump=8)
    ch = channel(args, rng, 240, 3, period=16, snr_db=SNR_LOW, linewidth_time=1e-4)
    c.send(beats_of(ch.containers[0]))
    c.send(beats_of(ch.containers[1], last=False)[:200])
    c.line('outwait 250')
    burst_regs = len(c.segment_regs)
    wider = min(9, args.cfg.max_half_window)
    set_regs(c, half_window=wider, period=24, seed=0x00020003, jump=3)
    c.send(beats_of(ch.containers[1], start=False)[200:])
    require(len(c.segment_regs) == burst_regs, 'write must fall inside the burst')
    c.send(beats_of(ch.containers[2]))
    require(c.segment_regs[-1].half_window == wider and c.segment_regs[-2].half_window == 2,
            'register use')
    c.check_counters()
    return c


@case
def access_rules(args, rng):
    c = Case(args.cfg, 'reset values, access rules and same-cycle requests')
    cfg = args.cfg
    for addr in MAPPED:
        c.read(addr, c.register_value(addr))
    c.read(JUMP_THRESHOLD, cfg.phases // 4)
    c.read(HALF_WINDOW, min(15, cfg.max_half_window))
    c.read(PILOT_SEED, 0x7FFF0001)
    c.read(CAP, cfg.cap_value())

    # Unmapped and read-only
    for addr in (0x2C, 0x30, 0x3C, 0x5C, 0x60, 0x80, 0xFC):
        c.read(addr, 0, resp=SLVERR)
        c.write(addr, 0xFFFFFFFF, resp=SLVERR)
    for addr in (ID, CAP, EVENT, EVENT_FILL) + tuple(COUNTER_REGS):
        c.write(addr, 0xFFFFFFFF, resp=OKAY)
        c.read(addr, c.register_value(addr))
    c.read(CTRL, 0)
    c.read(EVENT, 0)
    c.write(CTRL, 0)
    c.read(CTRL, 0)

    # Fields and ignored bits
    for addr, value in ((PILOT_PERIOD, 0xFFFFFFFF), (PILOT_SEED, 0xFFFFFFFF),
                        (JUMP_THRESHOLD, 0xFFFFFFC5), (IRQ_ENABLE, 0xFFFFFFFF),
                        (HALF_WINDOW, 0x00000000), (PILOT_PERIOD, 0x12345)):
        c.write(addr, value)
        c.read(addr, c.register_value(addr))
    c.read(IRQ_ENABLE, 7)
    c.write(STATUS, 7)
    c.read(STATUS, 0)

    # Write strobes are ignored
    c.write(PILOT_SEED, 0x12345678, strobes=0)
    c.read(PILOT_SEED, 0x12345678)
    c.write(JUMP_THRESHOLD, 0x0000002A, strobes=0x2)
    c.read(JUMP_THRESHOLD, 0x2A)

    # Address bits 1 and 0 are ignored
    c.write(HALF_WINDOW | 3, 5)
    c.read(HALF_WINDOW | 1, c.register_value(HALF_WINDOW))
    c.read(ID | 2, km.ID_VALUE)
    c.write(IRQ_ENABLE | 2, 0)
    c.read(IRQ_ENABLE, 0)

    # Write and read in the same cycle: the write first
    c.line(f'wrrd {PILOT_PERIOD:02x} 00000021 0 {PILOT_PERIOD:02x} 00000021 ffffffff 0')
    c.write(PILOT_PERIOD, 0x21)
    c.line(f'wrrd {JUMP_THRESHOLD:02x} 00000005 0 {JUMP_THRESHOLD:02x} 00000005 ffffffff 0')
    c.write(JUMP_THRESHOLD, 5)
    c.line(f'wrrd 30 00000001 2 {ID:02x} {km.ID_VALUE:08x} ffffffff 0')

    # Counters count and clear
    ch = channel(args, rng, 40, 2, period=0x21, snr_db=SNR_LOW)
    c.send(beats_of(ch.containers[0]))
    c.send(beats_of(ch.containers[1], start=False))
    c.check_counters()
    c.check_status()
    clear_counters(c)
    c.check_counters()
    c.write(STATUS, FRAMING_BIT)
    c.check_status()
    return c


# =============================================================================
# Same-cycle register orders
# =============================================================================

ORDER_OFFSETS = range(-3, 4)


def order_sweep(c, prepare, play, kind, count, access, after):
    """A learn pass, then the access at every offset from the event.

    Each pass starts from reset with the same stream after the anchor, so the
    event falls in the same cycle and the access walks across it.
    """
    for offset in (None,) + tuple(ORDER_OFFSETS):
        c.reset()
        prepare()
        c.line('traffic 0 0')
        c.line('wait 20')
        c.line('anchor')
        if offset is not None:
            access(offset)
        c.line('wait 12')
        play()
        if offset is None:
            c.line(f'learn {kind} {count}')
            c.drain()
        else:
            c.line('timedwait')
            after()
    c.line('traffic')


def x_slips(args, rng, c, period, count):
    return pol_slips(args, rng, c, period, count, 0)


def pol_slips(args, rng, c, period, count, pol):
    """One burst with a quarter-turn step of pol (0 X, 1 Y) before each of count pilots."""
    length = period * (count + 1) + 1
    steps = [(period * k + 3, pol, np.pi / 2 * (1 if k % 2 else -1)) for k in range(count)]
    ch = channel(args, rng, length, period=period, steps=steps, start_phase=0.2,
                 snr_db=SNR_CLEAN)
    beats = beats_of(ch.containers[0])
    events = c.model.run(beats, [c.regs]).events
    require(len(events) == count and all(e.pol == pol for e in events), 'slips of one polarization')
    return beats, [e.word() for e in events]


@case
def event_orders(args, rng):
    c = Case(args.cfg, 'EVENT reads, a full FIFO and STATUS clears in the cycle of a slip')
    depth = args.cfg.event_depth

    def prepare():
        set_regs(c, half_window=2, period=8)
        c.write(IRQ_ENABLE, SLIP_BIT | OVERFLOW_BIT)

    # EVENT read of an empty FIFO: either order, but the event is kept once
    prepare()
    beats, words = x_slips(args, rng, c, 8, 1)

    def read_empty(offset):
        c.timed_read('slip', 1, offset, EVENT, 0, [0, words[0]], words[0])

    def after_empty():
        c.drain()
        c.read_by_order(EVENT_FILL, 1, 1, 0)
        c.read_by_order(EVENT, words[0], words[0], 0)
        c.read(EVENT, 0)
        c.read(STATUS, SLIP_BIT)
        c.line('irq 1')
        c.check_counters()

    order_sweep(c, prepare, lambda: c.send(beats), 'slip', 1, read_empty, after_empty)

    # EVENT read of a FIFO that holds one event
    two, pair = x_slips(args, rng, c, 8, 2)

    def read_held(offset):
        c.timed_read('slip', 2, offset, EVENT, pair[0], pair[0], pair[0])

    def after_held():
        c.drain()
        c.read(EVENT_FILL, 1)
        c.read(EVENT, pair[1])
        c.read(EVENT, 0)
        c.check_counters()

    order_sweep(c, prepare, lambda: c.send(two), 'slip', 2, read_held, after_held)

    # EVENT read of a full FIFO: a new event in the same cycle is dropped
    many, full = x_slips(args, rng, c, 8, depth + 1)

    def read_full(offset):
        c.timed_read('slip', depth + 1, offset, EVENT, full[0], full[0], full[0])

    def after_full():
        c.drain()
        c.read_by_order(EVENT_FILL, depth, depth - 1, depth - 1)
        c.read_by_order(DROPPED_EVENTS, 0, 1, 1)
        c.read_by_order(STATUS, SLIP_BIT, SLIP_BIT | OVERFLOW_BIT, SLIP_BIT | OVERFLOW_BIT)
        c.line('irq 1')
        for word in full[1:depth]:
            c.read(EVENT, word)
        c.read_by_order(EVENT, full[depth], 0, 0)
        c.read(EVENT, 0)

    order_sweep(c, prepare, lambda: c.send(many), 'slip', depth + 1, read_full, after_full)

    # Write of 1 to STATUS.SLIP in the cycle of a slip: the set wins
    def prepare_slip():
        set_regs(c, half_window=2, period=8)
        c.write(IRQ_ENABLE, SLIP_BIT)

    def clear_slip(offset):
        c.timed_write('slip', 1, offset, STATUS, SLIP_BIT)

    def after_clear():
        c.drain()
        c.read_by_order(STATUS, SLIP_BIT, SLIP_BIT, 0)
        c.line('irq 1/1/0')
        c.read(EVENT, words[0])

    order_sweep(c, prepare_slip, lambda: c.send(beats), 'slip', 1, clear_slip, after_clear)
    return c


@case
def count_orders(args, rng):
    c = Case(args.cfg, 'STATUS.FRAMING clear and CNT_CLEAR in the cycle of the event')
    ch = channel(args, rng, 3, 2, period=0, snr_db=SNR_LOW)
    unmarked = beats_of(ch.containers[0], start=False)
    single = beats_of(ch.containers[1][:1])
    again = beats_of(ch.containers[1][1:2])

    def prepare():
        set_regs(c, half_window=2, period=0)
        c.write(IRQ_ENABLE, FRAMING_BIT)

    # Write of 1 to STATUS.FRAMING in the cycle of a framing error
    def clear_framing(offset):
        c.timed_write('framing', 1, offset, STATUS, FRAMING_BIT)

    def after_framing():
        c.drain()
        c.read_by_order(STATUS, FRAMING_BIT, FRAMING_BIT, 0)
        c.line('irq 1/1/0')
        c.read(FRAMING_ERRORS, 1)

    order_sweep(c, prepare, lambda: c.send(unmarked), 'framing', 1, clear_framing,
                after_framing)

    # CNT_CLEAR in the cycle of the SYMBOLS increment: the clear wins
    def clear_counters_timed(offset):
        c.timed_write('symbol', 1, offset, CTRL, 1)

    def after_clear():
        c.drain()
        c.read_by_order(SYMBOLS, 1, 0, 0)
        c.read(BURSTS, [0, 1])
        c.read(FRAMING_ERRORS, 0)
        c.send(again)
        c.drain()
        c.read_by_order(SYMBOLS, 2, 1, 1)

    order_sweep(c, prepare, lambda: c.send(single), 'symbol', 1, clear_counters_timed,
                after_clear)

    # CNT_CLEAR in the cycle of the BURSTS increment
    def clear_bursts_timed(offset):
        c.timed_write('burst', 1, offset, CTRL, 1)

    def after_bursts():
        c.drain()
        c.read_by_order(BURSTS, 1, 0, 0)
        c.read(SYMBOLS, [0, 1])

    order_sweep(c, prepare, lambda: c.send(single), 'burst', 1, clear_bursts_timed,
                after_bursts)
    return c


@case
def first_beat_writes(args, rng):
    c = Case(args.cfg, 'HALF_WINDOW writes answered around the first beat of a burst')
    old = BpsRegs.reset(args.cfg)
    old.half_window, old.period = 2, 8
    new = copy.copy(old)
    new.half_window = min(6, args.cfg.max_half_window)

    # Data on which the two windows give different beats
    for _ in range(20):
        ch = channel(args, rng, 14, 2, period=8, snr_db=SNR_LOW - 4, linewidth_time=1e-3)
        first = c.model.burst(ch.containers[0], old)[0]
        second = c.model.burst(ch.containers[0], new)[0]
        if [b.tuser for b in first] != [b.tuser for b in second]:
            break
    require([b.tuser for b in first] != [b.tuser for b in second], 'N does not show')
    following = c.model.burst(ch.containers[1], new)[0]

    def prepare():
        set_regs(c, half_window=old.half_window, period=old.period)
        c.line('sinkhold 150')

    def play_learn():
        c.send(beats_of(ch.containers[0]))

    def play():
        for beat in beats_of(ch.containers[0]):
            c.line(f'in {int(beat.start):x} {int(beat.last):x} {beat.tdata():016x}')

    # A response in the cycle of the first beat or earlier applies to the burst
    def after():
        for classes, beats in (('01', second), ('2', first)):
            for beat in beats:
                c.line(f'outif {classes} {int(beat.tlast):x} {beat.tuser:010x} {beat.tdata:016x}')
        c.line('drain')
        for beat in beats_of(ch.containers[1]):
            c.line(f'in {int(beat.start):x} {int(beat.last):x} {beat.tdata():016x}')
        for beat in following:
            c.line(f'out {int(beat.tlast):x} {beat.tuser:010x} {beat.tdata:016x}')
        c.line('drain')
        c.read(HALF_WINDOW, new.half_window)

    for offset in (None,) + tuple(ORDER_OFFSETS):
        c.reset()
        prepare()
        c.line('traffic 0 0')
        c.line('wait 20')
        c.line('anchor')
        if offset is None:
            c.line('wait 12')
            play_learn()
            c.line('learn in 1')
            c.drain()
            continue
        c.timed_write('in', 1, offset, HALF_WINDOW, new.half_window)
        c.line('wait 12')
        play()
        c.line('timedwait')
        after()
    c.line('traffic')
    return c


# =============================================================================
# Reset
# =============================================================================

@case
def reset_traffic(args, rng):
    c = Case(args.cfg, 'reset with outputs in flight, then accesses from the release')
    set_regs(c, half_window=8, period=16)
    c.write(IRQ_ENABLE, FRAMING_BIT)
    ch = channel(args, rng, 200, 4, period=16, snr_db=SNR_LOW)
    c.send(beats_of(ch.containers[0], start=False))
    c.send(beats_of(ch.containers[1]))
    c.line('outwait 260')
    c.line('irq 1')
    c.reset(3)

    # Registers and counters read as reset
    c.line('irq 0')
    for addr in (HALF_WINDOW, PILOT_PERIOD, IRQ_ENABLE, STATUS) + tuple(COUNTER_REGS):
        c.read(addr, c.register_value(addr))

    # Stream beat from the release
    c.reset(2)
    c.send(beats_of(ch.containers[2]))
    c.check_counters()

    # AXI4-Lite write from the release
    c.reset(2)
    c.write(HALF_WINDOW, 3)
    c.read(HALF_WINDOW, 3)
    c.send(beats_of(ch.containers[3]))
    c.check_counters()

    # Read from the release
    c.reset(1)
    c.read(ID, km.ID_VALUE)
    c.check_counters()

    # Reset with the output held, so the whole window is in flight
    c.line('sinkhold 400')
    c.send(beats_of(ch.containers[2]))
    c.line('wait 200')
    c.reset(5)
    c.send(beats_of(ch.containers[0][:50]))
    c.check_counters()
    return c


# =============================================================================
# Random traffic
# =============================================================================

@case
def random_traffic(args, rng):
    c = Case(args.cfg, 'random bursts with long output stalls')
    set_regs(c, half_window=int(rng.integers(1, args.cfg.max_half_window + 1)),
             period=int(rng.integers(0, 40)), seed=int(rng.integers(1 << 31)),
             jump=int(rng.integers(0, args.cfg.phases // 2)))
    for round_number in range(6):
        lengths = rng.integers(1, 300, size=4)
        for length in lengths:
            ch = channel(args, rng, int(length), period=c.regs.period,
                         snr_db=float(rng.uniform(18, 30)), seed_x=c.regs.seed_x,
                         seed_y=c.regs.seed_y, linewidth_time=1e-4)
            start = bool(rng.random() > 0.05)
            last = bool(rng.random() > 0.1)
            c.send(beats_of(ch.containers[0], start=start, last=last))
        c.line(f'sinkhold {int(rng.integers(1000, 4000))}')
        if round_number % 2:
            c.drain()
            set_regs(c, half_window=int(rng.integers(1, args.cfg.max_half_window + 1)),
                     period=int(rng.integers(0, 40)))
    c.send(beats_of(np.zeros((1, 4)), start=True, last=True))
    c.check_counters()
    c.check_status()
    c.check_events()
    return c


# =============================================================================
# Held start beats
# =============================================================================

# Largest offset that a timed access can aim at
SWEEP_LIMIT = 16


def in_lines(c, beats):
    for beat in beats:
        c.line(f'in {int(beat.start):x} {int(beat.last):x} {beat.tdata():016x}')


def out_lines(c, beats, orders=None):
    for beat in beats:
        text = f'{int(beat.tlast):x} {beat.tuser:010x} {beat.tdata:016x}'
        c.line(f'outif {orders} {text}' if orders else f'out {text}')


@case
def held_writes(args, rng):
    c = Case(args.cfg, 'run-time writes answered from the transfer to the start of a held beat')
    cfg = args.cfg
    open_half = max(1, min(3, 13 // cfg.cycles))
    last_offset = min(open_half * cfg.cycles + 3, SWEEP_LIMIT)
    old = BpsRegs(half_window=open_half, period=4, seed_x=0x0001, seed_y=0x7FFF, jump=0)

    # The sink is held until the beats that the order picks are queued, so every
    # symbol before then must fit the credits of the smallest build
    lengths = (4, 5, 3)
    held_at = lengths[0] + 1
    queued = lengths[0] + lengths[1]
    writes = ((HALF_WINDOW, 1 if open_half > 1 else min(4, cfg.max_half_window), 'half_window'),
              (PILOT_PERIOD, 3, 'period'), (PILOT_SEED, 0x00020003, None),
              (JUMP_THRESHOLD, 1, 'jump'))

    for addr, value, name in writes:
        new = copy.copy(old)
        if name is None:
            new.seed_x, new.seed_y = value & 0x7FFF, (value >> 16) & 0x7FFF
        else:
            setattr(new, name, value)

        # Data on which the held burst shows which values it took
        for _ in range(40):
            ch = channel(args, rng, sum(lengths), period=old.period, snr_db=SNR_LOW - 4,
                         linewidth_time=1e-3)
            rows = ch.containers[0]
            beats = (beats_of(rows[:lengths[0]], last=False)
                     + beats_of(rows[lengths[0]:queued], last=False) + beats_of(rows[queued:]))
            taken = c.model.run(beats, [old, new, new])
            missed = c.model.run(beats, [old, old, new])
            if [(b.tuser, b.tdata) for b in taken.beats] != \
                    [(b.tuser, b.tdata) for b in missed.beats]:
                break
        require([(b.tuser, b.tdata) for b in taken.beats] !=
                 [(b.tuser, b.tdata) for b in missed.beats], f'write of {addr:02x} does not show')
        learned = c.model.run(beats, [old, old, old])

        for offset in (None,) + tuple(range(-3, last_offset + 1)):
            c.reset()
            set_regs(c, half_window=old.half_window, period=old.period,
                     seed=old.seed_word(), jump=old.jump)
            c.line(f'sinkhold {300 + 40 * cfg.cycles}')
            c.line('traffic 0 0')
            c.line('wait 20')
            c.line('anchor')
            if offset is not None:
                c.timed_write('in', held_at, offset, addr, value)
            c.line('wait 12')
            in_lines(c, beats[:queued])
            if offset is None:
                c.line(f'learn in {held_at}')
                in_lines(c, beats[queued:])
                out_lines(c, learned.beats)
                c.line('drain')
                continue

            # A response in the transfer cycle or earlier applies to the held burst
            c.line('timedwait')
            in_lines(c, beats[queued:])
            out_lines(c, taken.beats, '01')
            out_lines(c, missed.beats, '2')
            c.line('drain')
            c.read(addr, value)
            c.read(BURSTS, 3)
            c.read(SYMBOLS, sum(lengths))
            c.read(FRAMING_ERRORS, 2)
            c.read_by_order(PILOTS, taken.counters['PILOTS'], taken.counters['PILOTS'],
                            missed.counters['PILOTS'])
    c.line('traffic')
    return c


@case
def restart_credit(args, rng):
    c = Case(args.cfg, 'start marks in open bursts while the held output takes every credit')
    cfg = args.cfg
    depth = cfg.max_half_window + 1 + -(-16 // cfg.cycles) + 4
    c.write(IRQ_ENABLE, FRAMING_BIT)
    for n in sorted({1, 2, cfg.max_half_window}):
        set_regs(c, half_window=n, period=7)
        for open_length in (depth - 1, depth, depth + 1, depth + n):
            segments = ((open_length, False), (1, False), (1, True), (4, False), (5, True))
            ch = channel(args, rng, sum(length for length, _ in segments), period=7,
                         snr_db=SNR_LOW, linewidth_time=1e-4)
            rows = ch.containers[0]
            beats = []
            for length, last in segments:
                beats += beats_of(rows[:length], last=last)
                rows = rows[length:]

            # The hold outlasts the open burst taking every credit with a start mark waiting
            c.line(f'sinkhold {(open_length + 2 * n + 12) * cfg.cycles + 300}')
            result = c.send(beats)
            require(len(result.beats) == len(c.segment), 'symbols lost in the model')
            c.drain()
        c.check_counters()
        c.check_status()
    return c


# =============================================================================
# Counter cycles of a first beat
# =============================================================================

# Idle cycles around the beat under test, so that no other count falls within
# three cycles of a read
COUNT_GAP = 8

INPUT_COUNTERS = (BURSTS, SYMBOLS, FRAMING_ERRORS)


def staged(c, regs, parts, gaps):
    """A stream that queues every expected beat first and then sends its parts
    with the given idle cycles between them."""
    expected = c.model.run([beat for part in parts for beat in part], [regs]).beats

    def play():
        out_lines(c, expected)
        for index, part in enumerate(parts):
            if index:
                c.line('inwait')
                c.line(f'wait {gaps[index - 1]}')
            in_lines(c, part)

    return play


def input_counts(c, beats, regs):
    counters = c.model.run(beats, [regs]).counters
    return {addr: counters[COUNTER_REGS[addr]] for addr in INPUT_COUNTERS}


def first_beat_counts(c, regs, lead, beat, rest, held):
    """Every input counter read at every offset from the events of one beat.

    A held start beat counts in SYMBOLS and FRAMING_ERRORS in the cycle after
    its transfer and in BURSTS in the cycle after its start, N slots later. Any
    other first beat counts in all three in the cycle after its transfer, which
    is also its start. A counter that the rule does not move at an event must
    read the same on both sides of it.
    """
    before = input_counts(c, lead, regs)
    after = input_counts(c, lead + [beat], regs)
    total = input_counts(c, lead + [beat] + rest, regs)
    moved = {addr for addr in INPUT_COUNTERS if after[addr] != before[addr]}
    starts = len(c.model.split(lead)[0]) + 1
    if held:
        events = (('held', 1, moved - {BURSTS}), ('start', starts, moved & {BURSTS}))
    else:
        events = (('start', starts, moved),)

    def prepare():
        set_regs(c, half_window=regs.half_window, period=regs.period)

    play = staged(c, regs, [lead, [beat], rest],
                  [COUNT_GAP, regs.half_window * c.cfg.cycles + COUNT_GAP])

    def totals():
        c.drain()
        for addr in INPUT_COUNTERS:
            c.read(addr, total[addr])

    base = dict(before)
    for kind, count, counted in events:
        for addr in INPUT_COUNTERS:
            old = base[addr]
            new = after[addr] if addr in counted else old

            def read(offset, kind=kind, count=count, addr=addr, old=old, new=new):
                c.timed_read(kind, count, offset, addr, old, sorted({old, new}), new)

            order_sweep(c, prepare, play, kind, count, read, totals)
        base.update((addr, after[addr]) for addr in counted)


@case
def held_counts(args, rng):
    c = Case(args.cfg, 'input counters read around the transfer and the start of first beats')
    ch = channel(args, rng, 7, period=0, snr_db=SNR_LOW)
    rows = ch.containers[0]
    open_burst = beats_of(rows[:4], last=False)
    closed_burst = beats_of(rows[:4])
    rest = beats_of(rows[5:7], start=False)

    # N C of at least 4 keeps the start of a held burst clear of the reads
    # around its transfer
    short = max(1, -(-4 // args.cfg.cycles))
    variants = (
        (2, open_burst, beats_of(rows[4:5], last=False)[0], rest, True, (1, 1, 1)),
        (short, open_burst, beats_of(rows[4:5])[0], [], True, (1, 1, 1)),
        (2, closed_burst, beats_of(rows[4:5], last=False)[0], rest, False, (1, 1, 0)),
        (2, closed_burst, beats_of(rows[4:5], start=False, last=False)[0], rest, False,
         (1, 1, 1)),
    )
    for half, lead, beat, tail, held, steps in variants:
        regs = BpsRegs.reset(args.cfg)
        regs.half_window, regs.period = half, 0
        step = [b - a for a, b in zip(input_counts(c, lead, regs).values(),
                                      input_counts(c, lead + [beat], regs).values())]
        require(tuple(step) == steps, f'counts of the beat under test {step}')
        first_beat_counts(c, regs, lead, beat, tail, held)
    return c


# =============================================================================
# Same-cycle orders of the other counters and of STATUS
# =============================================================================

def counted_after(total, number):
    """What a counter keeps of total increments after a clear that meets the
    increment with this number, for access first, same cycle and event first."""
    return total - number + 1, total - number, total - number


def clear_sweep(c, prepare, play, kind, count, by_order, fixed):
    def clear(offset):
        c.timed_write(kind, count, offset, CTRL, 1)

    def after():
        c.drain()
        for addr, values in by_order.items():
            c.read_by_order(addr, *values)
        for addr, value in fixed.items():
            c.read(addr, value)

    order_sweep(c, prepare, play, kind, count, clear, after)


def held_framing(args, rng, c, regs):
    """An open burst, then after a gap a start beat with tlast that is held."""
    ch = channel(args, rng, 5, period=0, snr_db=SNR_LOW)
    lead = beats_of(ch.containers[0][:4], last=False)
    held = beats_of(ch.containers[0][4:])
    return staged(c, regs, [lead, held], [COUNT_GAP])


@case
def clear_orders(args, rng):
    c = Case(args.cfg, 'CNT_CLEAR in the cycle of a pilot, a slip, a framing error and a drop')
    depth = args.cfg.event_depth
    period = 8

    def prepare():
        set_regs(c, half_window=2, period=period)

    prepare()
    regs = copy.copy(c.regs)

    # PILOTS, cleared at the second of four pilots
    ch = channel(args, rng, 3 * period + 1, period=period, start_phase=0.2, snr_db=SNR_CLEAN)
    beats = beats_of(ch.containers[0])
    result = c.model.run(beats, [regs])
    require(result.counters['PILOTS'] == 4 and not result.events, 'four pilots, no slip')
    clear_sweep(c, prepare, staged(c, regs, [beats], []), 'pilot', 2,
                {PILOTS: counted_after(4, 2)},
                {SLIPS_X: 0, SLIPS_Y: 0, DROPPED_EVENTS: 0, FRAMING_ERRORS: 0})

    # SLIPS_X and SLIPS_Y, cleared at the first of two slips
    for pol, counter, other in ((0, SLIPS_X, SLIPS_Y), (1, SLIPS_Y, SLIPS_X)):
        two, _ = pol_slips(args, rng, c, period, 2, pol)
        result = c.model.run(two, [regs])
        pilot = result.events[0].index // period + 1
        clear_sweep(c, prepare, staged(c, regs, [two], []), 'slip', 1,
                    {counter: counted_after(2, 1),
                     PILOTS: counted_after(result.counters['PILOTS'], pilot)},
                    {other: 0, DROPPED_EVENTS: 0, EVENT_FILL: 2})

    # DROPPED_EVENTS, cleared at the event that finds the FIFO full
    many, _ = x_slips(args, rng, c, period, depth + 1)
    result = c.model.run(many, [regs])
    pilot = result.events[depth].index // period + 1
    clear_sweep(c, prepare, staged(c, regs, [many], []), 'slip', depth + 1,
                {DROPPED_EVENTS: counted_after(1, 1), SLIPS_X: counted_after(depth + 1, depth + 1),
                 PILOTS: counted_after(result.counters['PILOTS'], pilot)},
                {EVENT_FILL: depth, SLIPS_Y: 0, STATUS: SLIP_BIT | OVERFLOW_BIT})

    # FRAMING_ERRORS and SYMBOLS at the transfer of a held start beat. Its
    # burst starts N slots later, after every clear of the sweep.
    def prepare_framing():
        set_regs(c, half_window=2, period=0)

    no_pilots = copy.copy(regs)
    no_pilots.period = 0
    clear_sweep(c, prepare_framing, held_framing(args, rng, c, no_pilots), 'framing', 1,
                {FRAMING_ERRORS: counted_after(1, 1), SYMBOLS: counted_after(1, 1)},
                {BURSTS: 1, PILOTS: 0})
    return c


@case
def status_orders(args, rng):
    c = Case(args.cfg, 'STATUS.OVERFLOW clear and IRQ_ENABLE writes in the cycle of a STATUS set')
    depth = args.cfg.event_depth

    def prepare_with(enable, period=8):
        def prepare():
            set_regs(c, half_window=2, period=period)
            c.write(IRQ_ENABLE, enable)
        return prepare

    prepare_with(0)()
    regs = copy.copy(c.regs)
    no_pilots = copy.copy(regs)
    no_pilots.period = 0
    one, _ = x_slips(args, rng, c, 8, 1)
    many, _ = x_slips(args, rng, c, 8, depth + 1)
    play_one = staged(c, regs, [one], [])
    play_many = staged(c, regs, [many], [])

    # W1C of STATUS.OVERFLOW in the cycle of a dropped event: the set wins
    def clear_overflow(offset):
        c.timed_write('slip', depth + 1, offset, STATUS, OVERFLOW_BIT)

    def after_overflow():
        c.drain()
        c.read_by_order(STATUS, SLIP_BIT | OVERFLOW_BIT, SLIP_BIT | OVERFLOW_BIT, SLIP_BIT)
        c.line('irq 1/1/0')
        c.read(DROPPED_EVENTS, 1)
        c.read(EVENT_FILL, depth)

    order_sweep(c, prepare_with(OVERFLOW_BIT), play_many, 'slip', depth + 1, clear_overflow,
                after_overflow)

    # IRQ_ENABLE written in the cycle of a STATUS set. The testbench checks
    # irq_o against both registers in every cycle.
    sweeps = (
        ('slip', 1, play_one, SLIP_BIT, 0, SLIP_BIT, 8),
        ('slip', 1, play_one, SLIP_BIT, SLIP_BIT, 0, 8),
        ('slip', depth + 1, play_many, SLIP_BIT | OVERFLOW_BIT, 0, OVERFLOW_BIT, 8),
        ('framing', 1, held_framing(args, rng, c, no_pilots), FRAMING_BIT, 0, FRAMING_BIT, 0),
    )
    for kind, count, play, status, initial, written, period in sweeps:
        def enable(offset, kind=kind, count=count, written=written):
            c.timed_write(kind, count, offset, IRQ_ENABLE, written)

        def after(status=status, written=written):
            c.drain()
            c.read(STATUS, status)
            c.read(IRQ_ENABLE, written)
            c.line(f'irq {int(bool(status & written)):x}')

        order_sweep(c, prepare_with(initial, period), play, kind, count, enable, after)
    return c


# =============================================================================
# Resets of one and two rising edges
# =============================================================================

def short_resets(args, rng, edges):
    """Power-up reset and resets during traffic, each held for EDGES edges.

    Each reset in traffic comes at a further cycle after the 40th output beat
    of a burst, so that over 2C offsets it meets every cycle of a slot while
    symbols are taken, derotated and sent.
    """
    c = Case(args.cfg, f'power-up reset and resets in traffic of {edges} rising edges')
    c.power_up(edges)
    cycles = args.cfg.phases // args.cfg.per_cycle

    # Burst from the power-up release
    set_regs(c, half_window=8, period=16)
    ch = channel(args, rng, 120, 2 * cycles + 2, period=16, snr_db=SNR_LOW)
    c.send(beats_of(ch.containers[0]))
    c.check_counters()
    c.check_status()

    # Resets while a burst is taken and sent
    c.line('traffic 0 0')
    for offset in range(2 * cycles):
        c.send(beats_of(ch.containers[1 + offset]))
        c.line('outwait 40')
        c.line(f'wait {offset}')
        c.reset(edges)
        set_regs(c, half_window=8, period=16)
    c.line('traffic')

    # Burst, counters and status from the last release
    c.send(beats_of(ch.containers[-1]))
    c.check_counters()
    c.check_status()
    return c


@case
def reset_one_edge(args, rng):
    return short_resets(args, rng, 1)


@case
def reset_two_edges(args, rng):
    return short_resets(args, rng, 2)


# =============================================================================
# Performance
# =============================================================================

def perf_case(args, rng, bursts=6):
    c = Case(args.cfg, 'back-to-back bursts of 4,096 symbols, N = 15 and K = 32')
    set_regs(c, half_window=15, period=32)
    c.line('traffic 0 0')
    ch = channel(args, rng, 4096, bursts, period=32, snr_db=25.0, linewidth_time=2e-5)
    c.line('mark perf')
    beats = []
    for index in range(bursts):
        beats += beats_of(ch.containers[index])
    c.send(beats)
    c.check_counters()
    return c


# =============================================================================
# Command line
# =============================================================================

def config_of(args):
    return BpsConfig(phases=args.phases, per_cycle=args.per_cycle,
                     sample_width=args.sample_width, dist_width=args.dist_width,
                     max_half_window=args.max_half_window)


def main(argv=None):
    parser = argparse.ArgumentParser(description='Write Kinvara-BPS case scripts.')
    parser.add_argument('name', help="case name, or 'list'")
    parser.add_argument('folder', nargs='?')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--phases', type=int, default=32)
    parser.add_argument('--per-cycle', type=int, default=8)
    parser.add_argument('--sample-width', type=int, default=8)
    parser.add_argument('--dist-width', type=int, default=6)
    parser.add_argument('--max-half-window', type=int, default=31)
    args = parser.parse_args(argv)
    if args.name == 'list':
        print('\n'.join(CASES))
        return 0
    args.cfg = config_of(args)
    rng = np.random.default_rng(args.seed * 7919 + 13)
    maker = perf_case if args.name == 'perf' else CASES.get(args.name)
    if maker is None or args.folder is None:
        parser.error(f'unknown case {args.name} or no folder')
    maker(args, rng).write_file(args.folder)
    return 0


if __name__ == '__main__':
    sys.exit(main())
