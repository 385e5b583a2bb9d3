#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# test_model.py : self-tests of the reference models
# -----------------------------------------------------------------------------

import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_codegen as cg  # noqa: E402
import kvr_model as km  # noqa: E402
from kvr_case import Case, OKAY, SLVERR, prof_addr, edge_addr  # noqa: E402
from kvr_float import decode_float  # noqa: E402
from kvr_model import Config, Edge, Profile  # noqa: E402

CFG = Config()
TESTS = []


def test(function):
    TESTS.append(function)
    return function


# =============================================================================
# Helpers
# =============================================================================

def one_layer(values, z=16):
    """Profile of one layer over len(values) columns, every shift 0."""
    degree = len(values)
    edges = [Edge(c, 0, c == degree - 1, c) for c in range(degree)]
    return Profile(z, 1, degree, degree, 0, edges)


def app_after(profile, llr, cap, weights, offsets, cfg=CFG):
    sched = km.parse_profile(profile, cfg)
    llr = np.atleast_2d(llr)
    iterations = np.zeros(llr.shape[0], dtype=np.int64)
    converged = np.zeros(llr.shape[0], dtype=bool)
    app = km._decode_batch(sched, profile.z, profile.cols, weights, offsets,
                           km.saturate_llr(llr), cap, False, cfg, iterations,
                           converged)
    return app, converged


def flat_weights(w, o=0):
    weights = np.full((km.MAX_ITER, km.MAX_EDGES), w, dtype=np.int64)
    offsets = np.full((km.MAX_ITER, km.MAX_EDGES), o, dtype=np.int64)
    return weights, offsets


def layer_result(values, w, o=0, cfg=CFG):
    """APP of every column after one layer, lane 0, constant over lanes."""
    profile = one_layer(values)
    llr = np.repeat(np.array(values), profile.z)[None, :]
    app, converged = app_after(profile, llr, 1, *flat_weights(w, o), cfg)
    return [int(v) for v in app[0, :, 0]], bool(converged[0])


def scalar_decode(profile, weights, offsets, llr, cap, et_en, cfg):
    """Lane-by-lane decoder written from the arithmetic rules alone."""
    z = profile.z
    amax = (1 << (cfg.app_width - 1)) - 1
    frac = cfg.weight_width - 1
    sched = km.parse_profile(profile, cfg)
    app = [[max(-32, min(31, int(v))) for v in llr[c * z:(c + 1) * z]]
           for c in range(profile.cols)]
    channel = [v < 0 for column in app for v in column]
    c2v = {}
    iterations = 0
    converged = False
    for t in range(cap):
        ok = True
        for layer in sched.layers:
            degree = len(layer.cols)
            for lane in range(z):
                read = []
                v2c = []
                for p in range(degree):
                    bit = (lane + int(layer.shifts[p])) % z
                    value = app[layer.cols[p]][bit]
                    read.append(value)
                    old = c2v.get((int(layer.edge_ids[p]), lane), 0)
                    v2c.append(max(-amax, min(amax, value - old)))
                if sum(v < 0 for v in read) % 2:
                    ok = False
                min1, min2, idx = amax, amax, 0
                for p, v in enumerate(v2c):
                    if abs(v) < min1:
                        min1, min2, idx = abs(v), min1, p
                    elif abs(v) < min2:
                        min2 = abs(v)
                parity = sum(v < 0 for v in v2c) % 2
                for p in layer.write_order:
                    e = int(layer.edge_ids[p])
                    w = int(weights[t][e]) & ((1 << cfg.weight_width) - 1)
                    o = int(offsets[t][e]) & 7
                    m = min2 if p == idx else min1
                    mag = min(31, max(0, ((w * m + (1 << (frac - 1))) >> frac)
                                      - o))
                    negative = parity ^ (v2c[p] < 0)
                    out = -mag if negative else mag
                    c2v[(e, lane)] = out
                    new = max(-amax, min(amax, v2c[p] + out))
                    if (new < 0) != (read[p] < 0):
                        ok = False
                    bit = (lane + int(layer.shifts[p])) % z
                    app[layer.cols[p]][bit] = new
        iterations = t + 1
        converged = ok
        if et_en and ok:
            break
    hard = [v < 0 for column in app for v in column]
    changed = sum(a != b for a, b in zip(hard, channel))
    bits = np.array(hard[:profile.info_cols * z], dtype=np.uint8)
    return bits, iterations, converged, changed


# =============================================================================
# Arithmetic by hand
# =============================================================================

@test
def rounding_half_up():
    m = np.array([1, 3, 5, 2])
    got = km.weighted_magnitude(m, 16, 0, CFG)
    assert list(got) == [1, 2, 3, 1], got
    assert km.weighted_magnitude(16, 1, 0, CFG) == 1
    assert km.weighted_magnitude(15, 1, 0, CFG) == 0


@test
def offset_clamp():
    assert km.weighted_magnitude(2, 32, 5, CFG) == 0
    assert km.weighted_magnitude(9, 32, 7, CFG) == 2
    assert km.weighted_magnitude(0, 63, 0, CFG) == 0


@test
def saturation_at_31():
    assert km.weighted_magnitude(60, 63, 0, CFG) == 31
    assert km.weighted_magnitude(127, 63, 3, CFG) == 31
    assert km.weighted_magnitude(31, 32, 0, CFG) == 31
    assert km.weighted_magnitude(32, 32, 0, CFG) == 31


@test
def degree_one_min2():
    # min2 starts at 127, so a weight of 1/32 still gives 4
    app, _ = layer_result([10], 1)
    assert app == [14], app
    # the sign product of no other edge is positive
    app, _ = layer_result([-10], 1)
    assert app == [-6], app
    app, _ = layer_result([10], 32)
    assert app == [41], app


@test
def two_minimum_and_signs():
    app, converged = layer_result([6, 2, 9], 32)
    assert app == [8, 8, 11], app
    assert converged
    # ties give min2 == min1 and the first position holds idx
    app, _ = layer_result([4, 7, 4], 32)
    assert app == [8, 11, 8], app
    # zero has sign 0, so the product here is the sign of -3 alone
    app, converged = layer_result([-3, 0, 5], 32)
    assert app == [-3, -3, 5], app
    assert not converged


@test
def app_saturation():
    cfg = Config(128, 7, 6)
    app, _ = layer_result([31, 31], 63, 0, cfg)
    assert app == [62, 62], app
    app, _ = layer_result([-32, -32], 63, 0, cfg)
    assert app == [-63, -63], app


@test
def weight_width_four():
    cfg = Config(128, 8, 4)
    assert km.weighted_magnitude(3, 4, 0, cfg) == 2
    assert km.weighted_magnitude(5, 8, 1, cfg) == 4
    assert km.weighted_magnitude(100, 15, 0, cfg) == 31


@test
def circulant_lane_map():
    # lane i of a shift-s edge reads natural bit (i + s) mod Z
    z = 16
    profile = Profile(z, 1, 2, 2, 0, [Edge(0, 3, False, 0),
                                      Edge(1, 0, True, 1)])
    llr = np.zeros(2 * z, dtype=np.int64)
    llr[:z] = np.arange(z) + 1
    llr[z:] = 20
    app, _ = app_after(profile, llr, 1, *flat_weights(32))
    want = llr[:z].copy()
    for lane in range(z):
        want[(lane + 3) % z] += 20
    assert list(app[0, 0]) == list(want), app[0, 0]


# =============================================================================
# Cross-check against the scalar decoder
# =============================================================================

@test
def vector_matches_scalar():
    rng = np.random.default_rng(5)
    for trial in range(6):
        cfg = Config(32, 7 + trial % 3, 4 + trial % 5)
        rows = 1 + trial % 3
        code = cg.random_code(rng, rows, rows + 4, 16)
        order = cg.random_order(rng, code)
        profile = cg.make_profile(code, 7 * trial, order)
        weights, offsets = cg.wild_weights(rng, cfg)
        containers, _, _ = cg.random_frames(rng, code, 3, 2.0)
        et_en = trial % 2 == 0
        result = km.decode(profile, weights, offsets, containers, 5, et_en,
                           cfg)
        for f in range(3):
            bits, its, conv, changed = scalar_decode(
                profile, weights, offsets, containers[f], 5, et_en, cfg)
            assert np.array_equal(bits, result.bits[f])
            assert its == result.iterations[f]
            assert conv == result.converged[f]
            assert changed == result.changed[f]


# =============================================================================
# Codes and frames
# =============================================================================

@test
def encoder_syndrome_zero():
    rng = np.random.default_rng(9)
    shapes = [(1, 6, 16), (2, 8, 24), (3, 10, 32), (5, 20, 64),
              (12, 48, 16), (4, 12, 256)]
    for rows, cols, z in shapes:
        code = cg.random_code(rng, rows, cols, z)
        info = rng.integers(0, 2, (4, code.info_cols * z), dtype=np.uint8)
        words = cg.encode(code, info)
        assert not cg.syndrome(code, words).any(), (rows, cols, z)
        assert np.array_equal(words[:, :info.shape[1]], info)
    code = cg.throughput_code(rng, 128)
    assert code.circulants == 140 and code.info_cols == 32
    degrees = [len(code.layer_cols(r)) for r in range(8)]
    assert max(degrees) <= km.MAX_DEGREE
    words = cg.encode(code, rng.integers(0, 2, (2, 4096), dtype=np.uint8))
    assert not cg.syndrome(code, words).any()
    code = cg.random_code(rng, 4, 12, 16, shift_choices=[0, 15],
                          side_shift=15)
    words = cg.encode(code, rng.integers(0, 2, (2, 128), dtype=np.uint8))
    assert not cg.syndrome(code, words).any()


@test
def noiseless_one_iteration():
    rng = np.random.default_rng(11)
    for rows, cols, z in ((1, 6, 16), (2, 8, 32), (8, 40, 128)):
        code = cg.random_code(rng, rows, cols, z, circulants=None if rows < 8
                              else 140)
        info = rng.integers(0, 2, (3, code.info_cols * z), dtype=np.uint8)
        words = cg.encode(code, info)
        llr = np.where(words == 1, -20, 20)
        profile = cg.make_profile(code, 0)
        result = km.decode(profile, *cg.trained_weights(rng, CFG), llr, 10,
                           True, CFG)
        assert (result.iterations == 1).all() and result.converged.all()
        assert np.array_equal(result.bits, info)
        assert (result.changed == 0).all()


@test
def fixed_tracks_float():
    rng = np.random.default_rng(13)
    code = cg.throughput_code(rng, 128)
    profile = cg.make_profile(code, 0)
    weights, offsets = cg.trained_weights(rng, CFG)
    containers, words, llr = cg.random_frames(rng, code, 100, 4.0)
    info = words[:, :code.info_cols * 128]
    fixed = km.decode(profile, weights, offsets, containers, 10, True, CFG)
    bits, iterations, converged = decode_float(profile, weights, offsets, llr,
                                               10, True, CFG)
    assert np.mean(np.any(fixed.bits != info, axis=1)) <= 0.01
    assert np.mean(np.any(bits != info, axis=1)) <= 0.01
    assert np.mean(np.abs(fixed.iterations - iterations)) < 1.0


@test
def edge_order_rule():
    rng = np.random.default_rng(17)
    code = cg.throughput_code(rng, 128)
    reads, writes = cg.plan_order(code)
    rows = code.rows
    for row in range(rows):
        read = reads[row]
        before = set(reads[(row - 1) % rows])
        shared = [i for i, c in enumerate(read) if c in before]
        assert shared == list(range(len(read) - len(shared), len(read)))
        after = reads[(row + 1) % rows]
        steps = [read[p] for p in writes[row]]
        first = [c for c in after if c in read]
        assert steps[:len(first)] == first
        assert sorted(writes[row]) == list(range(len(read)))


@test
def edge_order_saves_stalls():
    # issue estimate of the throughput profile, final pass excluded
    rng = np.random.default_rng(29)
    for _ in range(5):
        code = cg.throughput_code(rng, 128)
        planned, stalls = cg.issue_cycles(cg.make_profile(code, 0), 10)
        natural, _ = cg.issue_cycles(
            cg.make_profile(code, 0, cg.natural_order(code)), 10)
        assert planned <= 1600 and stalls <= 2 * 80, (planned, stalls)
        assert natural > planned


# =============================================================================
# Profile errors, ingest and output packing
# =============================================================================

@test
def profile_error_rules():
    rng = np.random.default_rng(19)
    code = cg.random_code(rng, 3, 10, 32)

    def flagged(change, z=32):
        profile = cg.make_profile(code, 0)
        profile.z = z
        change(profile)
        return km.parse_profile(profile, CFG)

    assert not flagged(lambda p: None).error
    sched = flagged(lambda p: setattr(p.edges[0], 'col', 12))
    assert sched.error and sched.layers[0].cols[0] == 0
    sched = flagged(lambda p: setattr(p.edges[0], 'shift', 40), z=32)
    assert sched.error and sched.layers[0].shifts[0] == 0
    assert flagged(lambda p: setattr(p.edges[-1], 'last', False)).error
    sched = flagged(lambda p: setattr(p.edges[1], 'worder',
                                      p.edges[0].worder))
    assert sched.error
    assert list(sched.layers[0].write_order) == \
        list(range(len(sched.layers[0].cols)))
    assert flagged(lambda p: setattr(p.edges[1], 'col', p.edges[0].col)).error
    assert flagged(lambda p: setattr(p, 'layers', 2)).error

    wide = Profile(16, 2, 40, 30, 0, [Edge(c, 0, False, c % 32)
                                      for c in range(40)])
    sched = km.parse_profile(wide, CFG)
    assert sched.error and [len(x.cols) for x in sched.layers] == [32, 8]


@test
def ingest_length_rules():
    beats = [[k == 3, 0x0101010101010101 * (k + 1)] for k in range(4)]
    llr, error = km.ingest(beats, 4)
    assert not error and llr[0] == 1 and llr[31] == 4
    early = [list(b) for b in beats[:2]]
    early[-1][0] = True
    llr, error = km.ingest(early, 4)
    assert error and llr[15] == 2 and not llr[16:].any()
    missing = [list(b) for b in beats] + [[False, 0x7F], [True, 0x7F]]
    missing[3][0] = False
    llr, error = km.ingest(missing, 4)
    assert error and llr[31] == 4 and llr.size == 32
    profile = one_layer([0] * 4, z=16)
    profile.cols = profile.info_cols = 4
    job = km.decode_job(profile, *flat_weights(32), early * 1, 1, False, CFG)
    assert job['length_error'] and job['iterations'] == 1
    assert job['bits'].size == 64 and not job['profile_error']
    saturated = km.saturate_llr([-128, -33, 32, 127, 5])
    assert list(saturated) == [-32, -32, 31, 31, 5]


@test
def output_packing():
    bits = np.zeros(24, dtype=np.uint8)
    bits[0] = bits[23] = 1
    assert km.data_beats(bits) == [(0, 0x07, 0x800001)]
    bits = np.ones(128, dtype=np.uint8)
    assert [b[1] for b in km.data_beats(bits)] == [0xFF, 0xFF]
    word = km.status_word(0xBEEF, 32, True, True, False, 0x1234)
    assert word == 0x0000_1234_0320_BEEF


@test
def register_model_refusals():
    case = Case(CFG)
    rng = np.random.default_rng(23)
    code = cg.random_code(rng, 2, 8, 16)
    profile = cg.make_profile(code, 10)
    case.load_profile(2, profile, *cg.plain_weights(CFG), 2)
    assert case.prof[2][6] == 1
    case.submit(2, 2, False, resp=OKAY)
    assert case.wr(prof_addr(2, 0), 16) == SLVERR
    assert case.wr(edge_addr(10), 0) == SLVERR
    assert case.wr(edge_addr(9), 0) == OKAY
    assert case.count['wr_ref'] == 2
    case.submit(2, 0, False, resp=SLVERR)
    assert case.count['sub_ref'] == 1


# =============================================================================
# Main
# =============================================================================

def main():
    passed = failed = 0
    for function in TESTS:
        try:
            function()
        except Exception:
            failed += 1
            print(f'FAIL {function.__name__}')
            traceback.print_exc()
        else:
            passed += 1
            print(f'pass {function.__name__}')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
