#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# test_model.py : self-tests of the Kinvara-BPS models
# -----------------------------------------------------------------------------

import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_bps_model as km  # noqa: E402
from kvr_bps_channel import make_bursts  # noqa: E402
from kvr_bps_float import float_bps  # noqa: E402
from kvr_bps_model import BpsConfig, BpsModel, BpsRegs, InBeat  # noqa: E402

CFG = BpsConfig()
TESTS = []


def test(function):
    TESTS.append(function)
    return function


def beats_of(containers, start=True, last=True):
    beats = [InBeat(*[int(v) for v in row]) for row in containers]
    if beats:
        beats[0].start = start
        beats[-1].last = last
    return beats


def decided(beats):
    return np.array([km.tuser_fields(b.tuser)['levels'] for b in beats])


# =============================================================================
# Arithmetic
# =============================================================================

@test
def worked_example():
    d = km.distances(CFG, 44, 66)
    assert d[20] == 0 and d[19] == 9 and d[21] == 9, d
    assert all(d[b] >= 30 for b in range(32) if b not in (19, 20, 21)), d
    assert km.cos_table(CFG)[4] == 251 and km.sin_table(CFG)[4] == 50
    assert tuple(int(v) for v in km.rotate(CFG, 44, 66, 4)) == (56, 56)
    assert tuple(int(v) for v in km.products(CFG, 44, 66, 4)) == (14344, 14366)
    assert list(km.level_index(CFG, [14344, 14366], fraction=8)) == [7, 7]

    for symbol, estimate, phase in (((44, 66), 20, 4), ((66, 44), 12, 124)):
        samples = [symbol * 2] * 9
        beats = BpsModel(CFG).burst(samples, BpsRegs(4, 32, 0x7FFC, 0x7FFC))[0]
        fields = km.tuser_fields(beats[4].tuser)
        assert beats[4].tdata == km.pack_components((56, 56, 56, 56)), hex(beats[4].tdata)
        assert fields['levels'] == [7, 7, 7, 7], fields
        assert fields['phase_x'] == phase and fields['phase_y'] == phase, fields
        dists = km.distances(CFG, np.array([symbol[0]] * 9), np.array([symbol[1]] * 9))
        assert np.all(km.window_estimates(CFG, dists, 4) == estimate)
        assert km.tuser_fields(beats[0].tuser)['pilot'] == 1 and beats[0].tuser & 1


@test
def coefficients():
    for phases in (16, 32, 64):
        cfg = BpsConfig(phases=phases, per_cycle=4)
        cos = km.cos_table(cfg)
        assert cos[0] == 256 and cos[phases] == 0 and cos[2 * phases] == -256
        assert np.all(np.abs(cos) < 512)
        assert np.all(km.sin_table(cfg)[:phases + 1] >= 0)


@test
def levels_and_errors():
    for width in (8, 9, 10):
        cfg = BpsConfig(sample_width=width)
        s = 1 << (width - 8)
        values = np.arange(cfg.sample_min, cfg.sample_max + 1)
        j = km.level_index(cfg, values)
        grid = (2 * j - 7) * 8 * s
        assert np.all(np.abs(values - grid) <= 8 * s + np.maximum(np.abs(values) - 64 * s, 0))
        assert km.level_index(cfg, 0) == 4 and km.level_index(cfg, -1) == 3
        assert km.level_index(cfg, 16 * s) == 4 and km.level_index(cfg, 16 * s + 1) == 5
        assert km.level_index(cfg, -16 * s) == 3 and km.level_index(cfg, -16 * s - 1) == 2
        assert km.clamped_error(cfg, cfg.sample_max) == 8 * s
        assert km.saturate_input(cfg, 0x7FFF) == cfg.sample_max
        assert km.saturate_input(cfg, 0x8000) == cfg.sample_min
        assert km.saturate_input(cfg, 0xFFFF) == -1


def reference_level(v, edge):
    """Level index counted from the boundaries, toward zero on a boundary."""
    level = 3 + int(v >= 0)
    for t in (1, 2, 3):
        level += int(v > t * edge) - int(v < -t * edge)
    return level


@test
def full_precision_levels():
    for width in (8, 10):
        cfg = BpsConfig(sample_width=width)
        edge = 16 << (width - 8 + 8)
        for v, level in ((0, 4), (-1, 3), (edge - 1, 4), (edge, 4), (edge + 1, 5),
                         (-edge + 1, 3), (-edge, 3), (-edge - 1, 2), (3 * edge, 6),
                         (3 * edge + 1, 7), (-3 * edge - 1, 0), (1 << 30, 7), (-(1 << 30), 0)):
            assert km.level_index(cfg, v, fraction=8) == level, (width, v)
            assert reference_level(v, edge) == level, (width, v)


@test
def full_precision_decisions():
    # Symbols whose X product a = 251 x + 50 y sits on or next to the 4/5 and 2/3 boundaries
    targets = {(-5, 107): 4095, (-4, 102): 4096, (-3, 97): 4097, (10, 33): 4160,
               (5, -107): -4095, (4, -102): -4096, (3, -97): -4097, (-10, -33): -4160}
    edge = 16 << 8
    corner = (44, 66)
    spacing = 10
    length = spacing * (len(targets) + 1)
    samples = [corner * 2] * length
    positions = []
    for number, symbol in enumerate(targets):
        position = spacing * (number + 1)
        samples[position] = symbol + corner
        positions.append(position)

    # Stimulus: the rounded point decides 4097, 4160, -4097 and -4160 the other way
    for symbol, a in targets.items():
        assert int(km.products(CFG, *symbol, 4)[0]) == a, symbol
    for a, rounded_level in ((4097, 4), (4160, 4), (-4097, 3), (-4160, 3)):
        assert km.level_index(CFG, (a + 128) >> 8) == rounded_level

    # The first pilot sees quadrant 0, so an expected quadrant of -Q mod 4 sets Q
    for quarters in range(4):
        seed = (-quarters) % 4
        regs = BpsRegs(4, 1000, seed, seed)
        beats = BpsModel(CFG).burst(samples, regs)[0]
        disagree = 0
        for position, symbol in zip(positions, targets):
            fields = km.tuser_fields(beats[position].tuser)
            assert fields['phase_x'] == (4 + 32 * quarters) % 128, (quarters, fields)
            a, b = (int(v) for v in km.products(CFG, *symbol, 4))
            turned = [(a, b), (b, -a), (-a, -b), (-b, a)][quarters]
            expected = [reference_level(v, edge) for v in turned]
            assert fields['levels'][:2] == expected, (quarters, symbol, fields['levels'])
            assert tuple(fields['levels'][2:]) == km.corner_levels(-quarters), fields

            # The output symbol stays the rounded point
            rx, ry = ((v + 128) >> 8 for v in (a, b))
            ux, uy = [(rx, ry), (ry, -rx), (-rx, -ry), (-ry, rx)][quarters]
            assert beats[position].tdata & 0xFFFFFFFF == \
                km.pack_components((ux, uy)), (quarters, symbol)
            disagree += int(list(km.level_index(CFG, [ux, uy])) != expected)
        assert disagree == 4, (quarters, disagree)


@test
def rotation_range():
    for phases, width, dist in ((16, 8, 5), (64, 10, 7), (32, 9, 6)):
        cfg = BpsConfig(phases=phases, per_cycle=4, sample_width=width, dist_width=dist)
        edge = np.array([cfg.sample_min, cfg.sample_max, 0, cfg.sample_min])
        x, y = np.meshgrid(edge, edge)
        d = km.distances(cfg, x.ravel(), y.ravel())
        assert d.max() <= (1 << dist) - 1


# =============================================================================
# Window and unwrapping
# =============================================================================

@test
def window_truncation():
    dists = np.arange(20).reshape(5, 4)
    sums = km.window_sums(dists, 1)
    assert np.array_equal(sums[0], dists[0] + dists[1])
    assert np.array_equal(sums[2], dists[1] + dists[2] + dists[3])
    assert np.array_equal(sums[4], dists[3] + dists[4])
    ties = np.zeros((3, 4), dtype=np.int64)
    assert np.all(km.window_estimates(CFG, ties, 1) == 0)


@test
def unwrapping():
    phase, flags = km.unwrap(CFG, [16, 17, 31, 0, 15, 30], 8)
    expected = [0]
    for previous, current in zip([16, 17, 31, 0, 15], [17, 31, 0, 15, 30]):
        delta = ((current - previous + 16) % 32) - 16
        expected.append((expected[-1] + delta) % 128)
    assert list(phase) == expected, (list(phase), expected)
    assert list(phase) == [0, 1, 15, 16, 31, 46]
    assert list(flags) == [False, False, True, False, True, True]
    assert not km.unwrap(CFG, [16, 30], 0)[1].any()
    assert km.unwrap(CFG, [0], 8)[0][0] == 112


# =============================================================================
# Pilot register
# =============================================================================

@test
def lfsr():
    assert km.lfsr_quadrants(1, 4) == [1, 2, 0, 0]
    assert km.lfsr_quadrants(0, 6) == [0] * 6
    state, count = 1, 0
    while True:
        state = km.lfsr_step(state)
        count += 1
        if state == 1:
            break
    assert count == 32767
    state = 0x4000
    assert km.lfsr_step(state) == 1
    assert km.lfsr_step(0x6000) == 0x4000


# =============================================================================
# Against the floating-point model
# =============================================================================

@test
def constant_phase_against_float():
    for radians in (np.pi / 16, -np.pi / 16, 0.3, -0.3, 0.7, -0.7, 2.5, -2.5):
        channel = make_bursts(7, 1, 200, period=32, start_phase=radians)
        containers = channel.containers[0]
        result = BpsModel(CFG).run(beats_of(containers), [BpsRegs(7)])
        assert np.array_equal(decided(result.beats), channel.sent[0]), radians
        assert not result.events
        for pol in range(2):
            levels = float_bps(channel.received[0, pol], 32, 7, 32, (1, 0x7FFF)[pol])[0]
            assert np.array_equal(levels, channel.sent[0, :, 2 * pol:2 * pol + 2]), radians


@test
def float_phase_index():
    channel = make_bursts(3, 1, 64, period=16, start_phase=np.pi / 16)
    for pol in range(2):
        levels, index, _, slips = float_bps(channel.received[0, pol], 32, 5, 16,
                                            (1, 0x7FFF)[pol])
        assert np.all(index == 4) and not slips


# =============================================================================
# Pilots and slips
# =============================================================================

@test
def quarter_step_slip():
    steps = [(50, 0, np.pi / 2)]
    channel = make_bursts(5, 1, 160, period=32, steps=steps, start_phase=0.1)
    result = BpsModel(CFG).run(beats_of(channel.containers[0]), [BpsRegs(5)])
    assert [(e.pol, e.quarters, e.index) for e in result.events] == [(0, 1, 64)]
    levels = decided(result.beats)
    assert np.array_equal(levels[64:], channel.sent[0, 64:])
    assert not np.array_equal(levels[50:64, :2], channel.sent[0, 50:64, :2])
    assert np.array_equal(levels[:, 2:], channel.sent[0, :, 2:])
    assert result.counters['SLIPS_X'] == 1 and result.counters['PILOTS'] == 5
    fields = km.tuser_fields(result.beats[64].tuser)
    assert fields['slip_x'] == 1 and fields['slip_y'] == 0 and fields['pilot'] == 1


@test
def eighth_step_jump():
    steps = [(40, 2, np.pi / 4 - 0.02)]
    channel = make_bursts(6, 1, 100, period=0, steps=steps, start_phase=0.0)
    result = BpsModel(CFG).run(beats_of(channel.containers[0]), [BpsRegs(3)])
    flags = [km.tuser_fields(b.tuser) for b in result.beats]
    assert any(f['jump_x'] for f in flags[37:44]) and any(f['jump_y'] for f in flags[37:44])
    assert not any(f['jump_x'] or f['jump_y'] for f in flags[:36] + flags[45:])


@test
def no_pilots():
    channel = make_bursts(8, 1, 50, period=0, start_phase=np.pi / 2 + 0.05)
    result = BpsModel(CFG).run(beats_of(channel.containers[0]), [BpsRegs(3, period=0)])
    assert result.counters['PILOTS'] == 0
    assert not any(km.tuser_fields(b.tuser)['pilot'] for b in result.beats)
    phase = km.tuser_fields(result.beats[10].tuser)['phase_x']
    assert phase < 32 or phase >= 96


# =============================================================================
# Framing
# =============================================================================

@test
def framing():
    model = BpsModel(CFG)
    row = (56, 56, 56, 56)

    def stream(marks):
        return [InBeat(*row, start=s, last=t) for s, t in marks]

    # Start mark inside an open burst
    bursts, errors = model.split(stream([(1, 0), (0, 0), (1, 0), (0, 1)]))
    assert bursts == [([0, 1], True), ([2, 3], True)] and errors == 1

    # Beat outside a burst
    bursts, errors = model.split(stream([(0, 0), (0, 1), (0, 1)]))
    assert bursts == [([0, 1], True), ([2], True)] and errors == 2

    # One-symbol bursts and an open tail
    bursts, errors = model.split(stream([(1, 1), (1, 1), (1, 0), (0, 0), (0, 0)]))
    assert bursts == [([0], True), ([1], True), ([2, 3, 4], False)] and errors == 0

    result = model.run(stream([(1, 0), (0, 0), (1, 0)] + [(0, 0)] * 5), [BpsRegs(3)])
    assert [b.tlast for b in result.beats] == [False, True, False, False, False]
    assert result.counters['BURSTS'] == 2 and result.counters['FRAMING_ERRORS'] == 1
    assert result.counters['SYMBOLS'] == 8 and result.status_bits == 4

    result = model.run(stream([(1, 0)] * 3), [BpsRegs(2), BpsRegs(1)])
    assert [b.tlast for b in result.beats] == [True, True]


@test
def registers():
    assert km.limit_half_window(CFG, 0) == 1
    assert km.limit_half_window(CFG, 40) == 31
    assert km.limit_half_window(BpsConfig(max_half_window=3), 7) == 3
    assert BpsRegs.reset(CFG).half_window == 15
    assert BpsRegs.reset(BpsConfig(max_half_window=3)).half_window == 3
    assert BpsRegs.reset(CFG).seed_word() == 0x7FFF0001
    assert CFG.cap_value() == 0x1F680820
    events = [km.Event(0, 1, i) for i in range(11)]
    kept, dropped = km.fifo_view(CFG, events)
    assert len(kept) == 8 and dropped == 3
    assert km.Event(1, 3, 70000).word() == 0x8103FFFF


# =============================================================================
# Main
# =============================================================================

def main():
    failed = 0
    for function in TESTS:
        try:
            function()
            print(f'pass {function.__name__}')
        except Exception:
            failed += 1
            print(f'FAIL {function.__name__}')
            traceback.print_exc()
    print(f'{len(TESTS) - failed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
