#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# make_case.py : builds the named top-level test cases
# -----------------------------------------------------------------------------

import argparse
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kvr_model import (Config, Edge, Profile, decode, data_beats,  # noqa: E402
                       status_word, MAX_ITER, MAX_LAYERS, MAX_EDGES,
                       LLR_MIN, LLR_MAX, STREAM_BYTES, descriptor_ok,
                       parse_profile, saturate_llr, ingest, QUEUE_DEPTH)
import kvr_codegen as cg  # noqa: E402
from kvr_case import (Case, beats_of, job_word, OKAY, SLVERR, prof_addr,  # noqa: E402
                      edge_addr, weight_addr, PROF_Z, PROF_LAYERS, PROF_COLS,
                      PROF_INFO, PROF_BASE, PROF_COUNT, PROF_VALID,
                      REG_ID, REG_CAP, REG_CTRL, REG_STATUS, REG_JOB_SUBMIT,
                      REG_QUEUE, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                      COUNTER_REGS, REG_CNT_DONE, REG_CNT_CONV,
                      REG_CNT_WR_REF, REG_CNT_SUB_REF, REG_CNT_LEN,
                      REG_CNT_PROF, REG_PROF_BASE, REG_PROF_STRIDE,
                      REG_EDGE_BASE, REG_WEIGHT_BASE, PROF_FIELD_MASK,
                      IRQ_DONE, IRQ_SUB_REF, IRQ_WR_REF, IRQ_LEN, IRQ_PROF)

TESTS = {}


def test(function):
    TESTS[function.__name__] = function
    return function


# =============================================================================
# Helpers
# =============================================================================

def lifting(args, preferred):
    """Largest legal Z not above the preferred one for this build."""
    return max(16, min(preferred, args.zmax) // 8 * 8)


def frames_for(rng, code, count, ebn0, zero_words=False):
    containers, _, _ = cg.random_frames(rng, code, count, ebn0, zero_words)
    return [beats_of(row) for row in containers]


def jobs_on(p, cap, et_en, beat_lists):
    return [(p, cap, et_en, beats) for beats in beat_lists]


def new_case(args, title):
    return Case(Config(args.zmax, args.app_width, args.weight_width), title)


# =============================================================================
# Profiles and frames
# =============================================================================

class Loader:
    """Places profiles one after the other in the edge table."""

    def __init__(self, case):
        self.case = case
        self.next_base = 0

    def load(self, p, code, weight_set, iterations, order=None):
        profile = cg.make_profile(code, self.next_base, order)
        self.load_profile(p, profile, weight_set, iterations)
        return profile

    def load_profile(self, p, profile, weight_set, iterations):
        weights, offsets = weight_set
        if profile.edge_base + profile.edge_count > 512:
            raise ValueError('edge table full')
        self.case.load_profile(p, profile, weights, offsets, iterations)
        self.next_base = profile.edge_base + profile.edge_count


def layer_starts(profile):
    starts = [0]
    for k, edge in enumerate(profile.edges[:-1]):
        if edge.last:
            starts.append(k + 1)
    return starts


def insert_layer(profile, position, edges):
    starts = layer_starts(profile) + [profile.edge_count]
    at = starts[position]
    profile.edges = profile.edges[:at] + edges + profile.edges[at:]
    profile.layers += 1
    return profile


def first_iteration_frames(case, rng, code, p, count):
    """Frames that the model decodes in one iteration with ET."""
    profile = case.snapshot(p)[0]
    found = []
    for _ in range(50):
        containers, _, _ = cg.random_frames(rng, code, 16, 10.0)
        result = decode(profile, case.weights, case.offsets, containers, 10,
                        True, case.cfg)
        for row, its in zip(containers, result.iterations):
            if its == 1 and len(found) < count:
                found.append(beats_of(row))
        if len(found) == count:
            return found
    raise RuntimeError('no frame converges in one iteration')


def queue_input(case, beats):
    for last, data in beats:
        case.emit(f'in {int(last)} {data:016x}')


def expect_data(case, job, count=None):
    """Expected data beats of a job, all or the first count."""
    beats = data_beats(job.result['bits'])
    for last, keep, data in beats[:count]:
        case.emit(f'out {last} {keep:02x} {data:016x}')
    return len(beats)


def expect_status(case, job):
    r = job.result
    word = status_word(job.tag, r['iterations'], r['converged'],
                       r['length_error'], r['profile_error'], r['changed'])
    case.emit(f'out 1 ff {word:016x}')


def output_beats(job):
    return len(data_beats(job.result['bits'])) + 1


# =============================================================================
# Tests
# =============================================================================

@test
def smoke(args, rng):
    case = new_case(args, 'smoke: one profile at Z = ZMax, four frames')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    weights, offsets = cg.plain_weights(case.cfg)
    case.load_profile(0, cg.make_profile(code, 0), weights, offsets, 5)
    beats = frames_for(rng, code, 4, 3.0)
    case.run_jobs(jobs_on(0, 5, False, beats))
    case.finish()
    return case


@test
def frames_snr(args, rng):
    count = args.frames or 40
    case = new_case(args, f'frames_snr: {count} frames over several SNRs')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 6, 24, z)
    trained = cg.trained_weights(rng, case.cfg)
    plain = cg.plain_weights(case.cfg)
    cap = 8
    loader = Loader(case)
    loader.load(0, code, trained, cap)
    loader.load(1, code, plain, cap)
    snrs = [2.0, 2.5, 3.0, 3.5, 4.5]
    specs = []
    for index in range(count):
        beats = frames_for(rng, code, 1, snrs[index % len(snrs)])[0]
        specs.append((index % 2, cap, index % 4 >= 2, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_edge_order(args, rng):
    case = new_case(args, 'test_edge_order: three generated 8 x 40 codes')
    z = lifting(args, 128)
    loader = Loader(case)
    weights = cg.trained_weights(rng, case.cfg)
    specs = []
    for p in range(3):
        code = cg.throughput_code(rng, z)
        loader.load(p, code, weights, 10)
        for beats in frames_for(rng, code, 2, 4.0):
            specs.append((p, 10, False, beats))
    case.run_jobs(specs, marks=True)
    case.finish()
    return case


@test
def perf(args, rng):
    count = args.frames or 8
    if count > 8:
        raise SystemExit('perf: at most eight frames stay back to back')
    case = new_case(args, f'perf: {count} back-to-back frames, 8 x 40 code')
    z = lifting(args, 128)
    code = cg.throughput_code(rng, z)
    weights = cg.trained_weights(rng, case.cfg)
    Loader(case).load(0, code, weights, 10)
    beats = frames_for(rng, code, count, 4.0)
    case.run_jobs(jobs_on(0, 10, False, beats), marks=True)
    case.finish()
    return case


@test
def test_raw_distance(args, rng):
    case = new_case(args, 'test_raw_distance: two layers sharing one column')
    z = lifting(args, args.zmax)
    kb = 8
    shifts = {}
    for col in range(kb):
        shifts[(col // 4, col)] = int(rng.integers(z))
    shifts[(0, kb)] = 0
    shifts[(1, kb)] = 0
    shifts[(1, kb + 1)] = 0
    code = cg.Code(2, kb + 2, z, shifts)
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)

    # plan order reads the shared column last and writes it first, the
    # other profile does the opposite to force a scoreboard wait
    loader.load(0, code, weights, 6)
    reads, writes = cg.natural_order(code)
    far = []
    for row in range(2):
        read = [kb] + [c for c in reads[row] if c != kb]
        far.append(read)
    writes = [list(range(len(r)))[::-1] for r in far]
    loader.load(1, code, weights, 6, order=(far, writes))
    specs = []
    for index, beats in enumerate(frames_for(rng, code, 8, 3.0)):
        specs.append((index % 2, 6, index >= 6, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_worder(args, rng):
    case = new_case(args, 'test_worder: random read and write orders')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 6, 24, z)
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 6, order=cg.random_order(rng, code))
    loader.load(1, code, weights, 6, order=cg.random_order(rng, code))
    specs = []
    for index, beats in enumerate(frames_for(rng, code, 8, 3.0)):
        specs.append((index % 2, 6, index % 3 == 0, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_weights_per_edge(args, rng):
    case = new_case(args, 'test_weights_per_edge: weights per edge and '
                    'iteration, back to back')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 6, 24, z)
    loader = Loader(case)
    loader.load(0, code, cg.wild_weights(rng, case.cfg), 8)
    loader.load(1, code, cg.trained_weights(rng, case.cfg), 8)
    specs = []
    for index, beats in enumerate(frames_for(rng, code, 8, 3.5)):
        specs.append((index % 2, 8, False, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_profile_switch(args, rng):
    case = new_case(args, 'test_profile_switch: alternating Z and columns')
    small = cg.random_code(rng, 4, 20, lifting(args, args.zmax // 2))
    large = cg.random_code(rng, 12, 48, lifting(args, args.zmax))
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, small, weights, 4)
    loader.load(1, large, weights, 4)
    small_beats = frames_for(rng, small, 4, 3.0)
    large_beats = frames_for(rng, large, 4, 3.5)
    specs = []
    for index in range(4):
        specs.append((0, 4, index == 1, small_beats[index]))
        specs.append((1, 4, index == 2, large_beats[index]))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_et_short_codes(args, rng):
    case = new_case(args, 'test_et_short_codes: one and two layers with '
                    'early termination')
    z = lifting(args, args.zmax)
    one = cg.random_code(rng, 1, 6, z)
    two = cg.random_code(rng, 2, 8, z)
    other = cg.random_code(rng, 4, 16, z)
    weights = cg.plain_weights(case.cfg)
    loader = Loader(case)
    loader.load(0, one, weights, 10)
    loader.load(1, two, weights, 10)
    loader.load(2, other, weights, 10)

    quick = {}
    for p, code in ((0, one), (1, two)):
        quick[p] = first_iteration_frames(case, rng, code, p, 3)
    noisy = frames_for(rng, other, 3, 3.0)
    specs = [(0, 10, True, quick[0][0]), (2, 10, False, noisy[0]),
             (1, 10, True, quick[1][0]), (2, 10, True, noisy[1]),
             (0, 10, True, quick[0][1]), (1, 10, True, quick[1][1]),
             (0, 10, True, quick[0][2]), (2, 6, False, noisy[2]),
             (1, 10, True, quick[1][2])]
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_degree_one(args, rng):
    case = new_case(args, 'test_degree_one: a layer of one edge, small weights')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 12, z)
    weights, offsets = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    for p, position in ((0, 3), (1, 1)):
        base = loader.next_base
        profile = cg.make_profile(code, base)
        profile = insert_layer(profile, position,
                               [Edge(int(rng.integers(code.info_cols)),
                                     int(rng.integers(z)), True, 0)])
        e = base + layer_starts(profile)[position]
        weights[:, e] = rng.integers(1, 4, size=MAX_ITER)
        offsets[:, e] = 0
        loader.load_profile(p, profile, (weights, offsets), 6)
    specs = []
    for index, beats in enumerate(frames_for(rng, code, 6, 3.0)):
        specs.append((index % 2, 6, index >= 4, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_share_all(args, rng):
    case = new_case(args, 'test_share_all: consecutive layers share every '
                    'column')
    z = lifting(args, args.zmax)
    shifts = {(r, c): int(rng.integers(z)) for r in range(3) for c in range(8)}
    code = cg.Code(3, 8, z, shifts)
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 10, order=cg.natural_order(code))
    loader.load(1, code, weights, 10, order=cg.random_order(rng, code))
    specs = []
    beats = frames_for(rng, code, 6, 1.5, zero_words=True)
    for index in range(6):
        specs.append((index % 2, 5 if index < 3 else 10, index >= 3,
                      beats[index]))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_z16_shifts(args, rng):
    case = new_case(args, 'test_z16_shifts: Z = 16 with shifts 0 and 15')
    code = cg.random_code(rng, 4, 12, 16, shift_choices=[0, 15],
                          side_shift=15)
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 8)
    specs = []
    for index, beats in enumerate(frames_for(rng, code, 6, 3.0)):
        specs.append((0, 8, index % 2 == 1, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_full_scale(args, rng):
    case = new_case(args, 'test_full_scale: LLRs at full scale')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    loader = Loader(case)
    loader.load(0, code, cg.plain_weights(case.cfg), 10)
    loader.load(1, code, cg.trained_weights(rng, case.cfg), 10)
    specs = []
    for index in range(4):
        info = rng.integers(0, 2, size=(1, code.info_cols * z), dtype=np.uint8)
        word = cg.encode(code, info)[0]
        positive = rng.choice([31, 32, 100, 127], size=word.size)
        negative = rng.choice([-32, -33, -100, -128], size=word.size)
        containers = np.where(word == 1, negative, positive)
        specs.append((index % 2, 10 if index < 3 else 3, index < 3,
                      beats_of(containers)))
    jobs = case.run_jobs(specs)
    for job in jobs[:3]:
        assert job.result['iterations'] == 1 and job.result['converged']
    case.finish()
    return case


@test
def test_zero_weights(args, rng):
    case = new_case(args, 'test_zero_weights: zero weights on some edges')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    weights, offsets = cg.trained_weights(rng, case.cfg)
    edges = code.circulants
    always = rng.random(edges) < 0.25
    weights[:, :edges][:, always] = 0
    sometimes = rng.random((MAX_ITER, edges)) < 0.2
    weights[:, :edges][sometimes] = 0
    big_offset = rng.random((MAX_ITER, edges)) < 0.1
    offsets[:, :edges][big_offset] = 7
    loader = Loader(case)
    loader.load(0, code, (weights, offsets), 6)
    specs = []
    for index, beats in enumerate(frames_for(rng, code, 6, 3.5)):
        specs.append((0, 6, index % 2 == 1, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_caps(args, rng):
    case = new_case(args, 'test_caps: iteration caps 1 and 32, early '
                    'termination on and off')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
    loader.load(0, code, cg.trained_weights(rng, case.cfg), MAX_ITER)
    case.submit(0, 0, False, resp=SLVERR)
    case.submit(0, 33, True, resp=SLVERR)
    case.submit(0, 63, True, resp=SLVERR)
    quick = first_iteration_frames(case, rng, code, 0, 2)
    good = frames_for(rng, code, 4, 4.0)
    bad = frames_for(rng, code, 4, -1.0)
    specs = []
    for cap in (1, 32):
        for et_en in (False, True):
            specs.append((0, cap, et_en, good.pop()))
            specs.append((0, cap, et_en, bad.pop()))
    specs += [(0, 1, True, quick[0]), (0, 32, True, quick[1])]
    jobs = case.run_jobs(specs)
    for job in jobs:
        r = job.result
        if not job.et_en:
            assert r['iterations'] == job.cap
        elif r['converged']:
            assert r['iterations'] <= job.cap
        else:
            assert r['iterations'] == job.cap
    assert jobs[7].result['iterations'] == 32
    assert jobs[8].result['iterations'] == 1 and jobs[9].result['iterations'] == 1
    case.finish()
    return case


@test
def test_eight_profiles(args, rng):
    case = new_case(args, 'test_eight_profiles: eight profiles of different Z')
    legal = list(range(16, args.zmax + 1, 8))
    picks = np.linspace(0, len(legal) - 1, 8).round().astype(int)
    loader = Loader(case)
    codes = []
    for p in range(8):
        rows = 3 + p % 3
        code = cg.random_code(rng, rows, rows + 6 + p, legal[picks[p]])
        loader.load(p, code, cg.trained_weights(rng, case.cfg), 6)
        codes.append(code)
    specs = []
    for round_index in range(2):
        for p in range(8):
            beats = frames_for(rng, codes[p], 1, 3.5)[0]
            specs.append((p, 6, (p + round_index) % 2 == 0, beats))
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_eight_profiles_et(args, rng):
    case = new_case(args, 'test_eight_profiles_et: eight profiles back to '
                    'back, early termination on, off and mixed')
    legal = list(range(16, args.zmax + 1, 8))
    picks = np.linspace(0, len(legal) - 1, 8).round().astype(int)[::-1]
    loader = Loader(case)
    codes = []
    for p in range(8):
        rows = 2 + p % 4
        code = cg.random_code(rng, rows, rows + 5 + p, legal[picks[p]])
        loader.load(p, code, cg.trained_weights(rng, case.cfg), 8)
        codes.append(code)
    quick = [first_iteration_frames(case, rng, codes[p], p, 2)
             for p in range(8)]

    # all on with one-iteration frames, all off, then mixed caps and noise
    groups = [[(p, 8, True, quick[p][0]) for p in range(8)],
              [(p, 8, False, frames_for(rng, codes[p], 1, 3.0)[0])
               for p in range(8)],
              [(p, 1 if p % 3 == 0 else 8, p % 2 == 0,
                quick[p][1] if p % 4 == 1
                else frames_for(rng, codes[p], 1, 2.5)[0])
               for p in (7, 0, 6, 1, 5, 2, 4, 3)]]
    for specs in groups:
        case.run_jobs(specs, marks=True)
    case.finish()
    return case


def load_malformed(case, loader, rng, args, code, weights):
    """Profiles 0 to 6, each malformed in one way, with their codes."""
    z = code.z
    kinds = []

    def broken(p, name, change, profile_z=z):
        c = code if profile_z == z else cg.random_code(rng, 3, 10, profile_z)
        profile = cg.make_profile(c, loader.next_base)
        change(profile)
        loader.load_profile(p, profile, weights, 4)
        kinds.append((p, name, c))

    def column(profile):
        profile.edges[2].col = profile.cols + 3

    def shift(profile):
        profile.edges[4].shift = profile.z + 3

    def no_last(profile):
        profile.edges[-1].last = False

    def worder(profile):
        profile.edges[1].worder = profile.edges[0].worder

    def repeat(profile):
        profile.edges[1].col = profile.edges[0].col

    def layers(profile):
        profile.layers = 2

    broken(0, 'column out of range', column)
    broken(1, 'shift out of range', shift, lifting(args, args.zmax // 2))
    broken(2, 'last layer without LAST', no_last)
    broken(3, 'write order not a permutation', worder)
    broken(4, 'repeated column', repeat)
    broken(5, 'layer count', layers)

    # one layer of 40 entries and no LAST splits after 32 entries
    wide = cg.Code(1, 40, 16, {(0, c): int(rng.integers(16)) if c < 39 else 0
                               for c in range(40)})
    profile = cg.make_profile(wide, loader.next_base)
    profile.edges[-1].last = False
    loader.load_profile(6, profile, weights, 4)
    kinds.append((6, 'layer longer than 32 entries', wide))
    return kinds


@test
def test_profile_errors(args, rng):
    case = new_case(args, 'test_profile_errors: one malformed profile of each '
                    'kind')
    z = lifting(args, args.zmax)
    weights = cg.trained_weights(rng, case.cfg)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
    kinds = load_malformed(case, loader, rng, args, code, weights)

    loader.load(7, code, weights, 4)
    specs = []
    for index, (p, name, c) in enumerate(kinds):
        case.comment(name)
        beats = frames_for(rng, c, 1, 3.0)[0]
        specs.append((p, 4, index % 2 == 0, beats))
        beats = frames_for(rng, code, 1, 3.0)[0]
        specs.append((7, 4, index % 2 == 1, beats))
    jobs = case.run_jobs(specs)
    for job in jobs:
        assert job.result['profile_error'] == (job.profile != 7)
    case.finish()
    return case


def long_range_profile(rng, layers, degree, cols, z, base):
    """A range of more layers than LAYERS allows.

    Neighbouring layers share no column, and the recommended edge order keeps
    the layer after next from waiting, so the layers read back to back.
    """
    ring = rng.permutation(cols)
    shifts = {}
    for layer in range(layers):
        for k in range(degree):
            col = int(ring[(degree * layer + k) % cols])
            shifts[(layer, col)] = int(rng.integers(z))
    code = cg.Code(layers, cols, z, shifts)
    profile = cg.make_profile(code, base)
    profile.layers = MAX_LAYERS
    profile.info_cols = cols // 2
    return profile


def layers_past_limit(args, rng, name, layers, degree):
    """A job whose short layers past the twelfth share per-layer storage."""
    case = new_case(args, f'{name}: {layers} layers of degree {degree} in a '
                    f'range with LAYERS {MAX_LAYERS}, then an exact job')
    z = 16
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    profile = long_range_profile(rng, layers, degree, 8, z, 0)
    loader.load_profile(0, profile, weights, 3)
    code = cg.random_code(rng, 4, 8, z)
    loader.load(1, code, weights, 3)

    # The layers run back to back only with no stall at either stream
    case.emit('traffic 0 0')
    beats = frames_for(rng, code, 2, 3.0)
    jobs = case.run_jobs([(0, 3, False, beats[0]), (1, 3, False, beats[1])])
    assert jobs[0].result['profile_error']
    assert not jobs[1].result['profile_error']
    case.emit('traffic')
    case.finish()
    return case


@test
def test_layers_past_limit(args, rng):
    return layers_past_limit(args, rng, 'test_layers_past_limit', 13, 3)


@test
def test_layers_past_short(args, rng):
    return layers_past_limit(args, rng, 'test_layers_past_short', 15, 2)


@test
def test_repeated_visits(args, rng):
    """One-layer codes whose repeated column is written first and last."""
    case = new_case(args, 'test_repeated_visits: one layer with a '
                    'repeated column, first and last in write order, then an '
                    'exact job')
    z = 16
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    degrees = range(4, 9)
    for p, degree in enumerate(degrees):
        others = rng.permutation(range(1, 8))[:degree - 2]
        columns = [0] + [int(c) for c in others] + [0]
        order = [degree - 1] + list(range(1, degree - 1)) + [0]
        edges = [Edge(col, int(rng.integers(z)), k == degree - 1, order[k])
                 for k, col in enumerate(columns)]
        loader.load_profile(p, Profile(z, 1, 8, 4, loader.next_base, edges),
                            weights, 3)
    code = cg.random_code(rng, 4, 8, z)
    good = len(degrees)
    loader.load(good, code, weights, 3)

    # The next visit passes the scoreboard at the first write of the column
    case.emit('traffic 0 0')
    beats = frames_for(rng, code, len(degrees) + 1, 3.0)
    specs = [(p, 3, False, beats[p]) for p in range(len(degrees))]
    jobs = case.run_jobs(specs + [(good, 3, False, beats[-1])])
    assert all(job.result['profile_error'] for job in jobs[:-1])
    assert not jobs[-1].result['profile_error']
    case.emit('traffic')
    case.finish()
    return case


@test
def test_length_errors(args, rng):
    case = new_case(args, 'test_length_errors: early and missing tlast')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    loader = Loader(case)
    loader.load(0, code, cg.trained_weights(rng, case.cfg), 6)
    frames = frames_for(rng, code, 12, 3.5)
    n = len(frames[0])

    def early(beats, at):
        out = [list(b) for b in beats[:at + 1]]
        out[-1][0] = True
        return out

    def missing(beats, extra):
        out = [list(b) for b in beats]
        out[-1][0] = False
        for k in range(extra):
            out.append([k == extra - 1, int(rng.integers(1 << 63))])
        return out

    specs = [(0, 6, False, frames[0]),
             (0, 6, False, early(frames[1], n // 3)),
             (0, 6, True, frames[2]),
             (0, 6, False, missing(frames[3], 5)),
             (0, 6, False, frames[4]),
             (0, 6, True, early(frames[5], 0)),
             (0, 6, False, missing(frames[6], 1)),
             (0, 6, False, frames[7])]
    case.run_jobs(specs)

    # the dropped beats must drain with no job waiting for a frame
    case.comment('missing tlast on the last job, drop with no job pending')
    case.run_jobs([(0, 6, False, missing(frames[8], 20))])
    case.run_jobs([(0, 6, False, frames[9]),
                   (0, 6, True, early(frames[10], n - 2))])
    case.finish()
    return case


@test
def test_regs_descriptor(args, rng):
    case = new_case(args, 'test_regs_descriptor: field checks on set-valid')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
    loader.load(0, code, cg.trained_weights(rng, case.cfg), 4)
    for index in range(7):
        case.rd(prof_addr(0, index))

    case.comment('a field write clears VALID and a submit is refused')
    case.wr(prof_addr(0, PROF_LAYERS), code.rows, OKAY)
    case.rd(prof_addr(0, PROF_VALID))
    case.submit(0, 4, False, resp=SLVERR)
    case.wr(prof_addr(0, PROF_VALID), 1, OKAY)
    case.rd(prof_addr(0, PROF_VALID))

    case.comment('set-valid with one bad field at a time')
    regs = list(case.prof[0][:6])
    count = regs[PROF_COUNT]
    bad = [(PROF_Z, 0), (PROF_Z, 8), (PROF_Z, 20), (PROF_Z, args.zmax + 8),
           (PROF_LAYERS, 0), (PROF_LAYERS, 13), (PROF_COLS, 0),
           (PROF_COLS, 49), (PROF_INFO, 0), (PROF_INFO, regs[PROF_COLS] + 1),
           (PROF_COUNT, 0), (PROF_BASE, 512 - count + 1)]
    for index, value in bad:
        case.wr(prof_addr(0, index), value, OKAY)
        case.wr(prof_addr(0, PROF_VALID), 1, SLVERR)
        case.rd(prof_addr(0, PROF_VALID))
        case.wr(prof_addr(0, index), regs[index], OKAY)
    case.wr(prof_addr(0, PROF_VALID), 1, OKAY)

    case.comment('limits that pass')
    good = [(16, 1, 1, 1, 511, 1), (args.zmax, 12, 48, 48, 0, 512)]
    for fields in good:
        for index, value in enumerate(fields):
            case.wr(prof_addr(1, index), value, OKAY)
        case.wr(prof_addr(1, PROF_VALID), 1, OKAY)
        case.rd(prof_addr(1, PROF_VALID))
    case.wr(prof_addr(1, PROF_VALID), 0, OKAY)
    case.rd(prof_addr(1, PROF_VALID))
    case.submit(1, 4, False, resp=SLVERR)

    case.comment('the restored profile decodes')
    beats = frames_for(rng, code, 2, 3.5)
    case.run_jobs(jobs_on(0, 4, True, beats))
    case.finish()
    return case


@test
def test_regs(args, rng):
    case = new_case(args, 'test_regs: reset values, access types, refusals')
    cfg = case.cfg

    case.comment('reset values')
    for addr in (REG_ID, REG_CAP, REG_CTRL, REG_JOB_SUBMIT, REG_QUEUE,
                 REG_IRQ_STATUS, REG_IRQ_ENABLE, *COUNTER_REGS):
        case.rd(addr)
    case.rd(REG_STATUS)
    for p in range(8):
        for index in range(7):
            case.rd(prof_addr(p, index))
    case.irq(0)

    case.comment('read-only registers ignore writes')
    for addr in (REG_ID, REG_CAP, REG_STATUS, REG_QUEUE, *COUNTER_REGS):
        case.wr(addr, 0xFFFFFFFF, OKAY)
        case.rd(addr)
    case.wr(REG_CTRL, 0xFFFFFFFE, OKAY)
    case.rd(REG_CTRL)

    case.comment('read-write fields')
    case.wr(REG_IRQ_ENABLE, 0xFFFFFFFF, OKAY)
    case.rd(REG_IRQ_ENABLE)
    case.wr(REG_IRQ_ENABLE, 0, OKAY)
    case.rd(REG_IRQ_ENABLE)
    for index in range(6):
        case.wr(prof_addr(3, index), 0xFFFFFFFF, OKAY)
        case.rd(prof_addr(3, index))
    case.wr(prof_addr(3, PROF_VALID), 1, SLVERR)
    case.rd(prof_addr(3, PROF_VALID))
    for index in range(6):
        case.wr(prof_addr(3, index), 0, OKAY)
    for e, word in ((511, 0xFFFFFFFF), (300, 0x12345678), (0, 0xA5A5A5A5)):
        case.wr(edge_addr(e), word, OKAY)
        case.rd(edge_addr(e))
    for t, e in ((31, 511), (0, 0), (17, 300)):
        case.wr(weight_addr(t, e), 0xFFFFFFFF, OKAY)
        case.rd(weight_addr(t, e))
        case.wr(weight_addr(t, e), 0x5A5A5A5A, OKAY)
        case.rd(weight_addr(t, e))

    case.comment('unmapped addresses')
    for addr in (0x00038, 0x000FC, 0x0011C, 0x001FC, 0x00200, 0x00FFC,
                 0x01800, 0x0FFFC):
        case.wr(addr, 0xFFFFFFFF, SLVERR)
        case.rd(addr, resp=SLVERR)
    case.rd(REG_CNT_WR_REF)

    case.comment('submission refusals and a full queue')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
    loader.load(0, code, cg.trained_weights(rng, cfg), 4)
    other = cg.random_code(rng, 3, 10, z)
    loader.load(1, other, cg.trained_weights(rng, cfg), 4)
    case.submit(5, 4, False, resp=SLVERR)
    case.submit(0, 0, False, resp=SLVERR)
    case.submit(0, 33, False, resp=SLVERR)
    case.submit(0, 63, False, resp=SLVERR)
    jobs = [case.submit(0, 4, index % 2 == 0, resp=OKAY) for index in range(8)]
    case.rd(REG_QUEUE)
    case.rd(REG_STATUS, mask=0x1)
    case.submit(1, 4, False, resp=SLVERR)

    case.comment('writes to the profile in use are refused')
    base = case.prof[0][PROF_BASE]
    for index in range(6):
        case.wr(prof_addr(0, index), case.prof[0][index], SLVERR)
    case.wr(prof_addr(0, PROF_VALID), 1, SLVERR)
    case.wr(prof_addr(0, PROF_VALID), 0, SLVERR)
    case.rd(prof_addr(0, PROF_VALID))
    case.wr(edge_addr(base), 0, SLVERR)
    case.wr(edge_addr(base + code.circulants - 1), 0, SLVERR)
    case.rd(edge_addr(base))
    case.wr(weight_addr(31, base), 0, SLVERR)
    case.wr(weight_addr(0, base + 5), 0, SLVERR)
    case.rd(weight_addr(0, base + 5))
    case.wr(edge_addr(base + code.circulants), 0x3F, OKAY)
    case.wr(weight_addr(0, 500), 0x3F, OKAY)
    case.wr(prof_addr(1, PROF_VALID), 1, OKAY)
    case.rd(REG_CNT_WR_REF)

    case.comment('interrupt status, enable and write-one-to-clear')
    case.rd(REG_IRQ_STATUS)
    case.irq(0)
    case.wr(REG_IRQ_ENABLE, 1 << 1, OKAY)
    case.wait(4)
    case.irq(1)
    case.wr(REG_IRQ_STATUS, 1 << 1, OKAY)
    case.wait(4)
    case.irq(0)
    case.rd(REG_IRQ_STATUS)
    case.wr(REG_IRQ_ENABLE, 1 << 2, OKAY)
    case.wait(4)
    case.irq(1)
    case.wr(REG_IRQ_ENABLE, 0, OKAY)
    case.wait(4)
    case.irq(0)

    case.comment('feed the eight queued jobs')
    beats = frames_for(rng, code, 8, 3.5)
    case.attach(jobs, beats)
    for job in jobs:
        case.queue_job(job)
    case.drain()
    case.check_counters()

    case.comment('counter clear')
    case.wr(REG_CTRL, 1, OKAY)
    case.rd(REG_CTRL)
    for addr in COUNTER_REGS:
        case.rd(addr)
    case.wr(REG_IRQ_ENABLE, 0x1F, OKAY)
    case.wait(4)
    case.irq(1)
    case.wr(REG_IRQ_STATUS, 0x1F, OKAY)
    case.wait(4)
    case.irq(0)
    case.finish()
    return case


@test
def test_reload_refused(args, rng):
    case = new_case(args, 'test_reload_refused: refused reload under output '
                    'stall')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 6, 24, z)
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 10)
    spare = cg.random_code(rng, 4, 16, z)
    loader.load(1, spare, weights, 10)

    case.comment('hold the output so the job on profile 0 cannot retire')
    case.sinkhold(6000)
    jobs = [case.submit(0, 10, False, resp=OKAY) for _ in range(2)]
    case.attach(jobs, frames_for(rng, code, 2, 3.0))
    for job in jobs:
        case.queue_job(job)
    case.wait(300)
    base = case.prof[0][PROF_BASE]
    for index in range(7):
        value = 1 if index == PROF_VALID else case.prof[0][index]
        case.wr(prof_addr(0, index), value, SLVERR)
    case.wr(edge_addr(base + 3), 0, SLVERR)
    case.wr(weight_addr(0, base + 3), 0, SLVERR)
    case.wr(weight_addr(9, base + code.circulants - 1), 0, SLVERR)
    case.wr(weight_addr(31, base), 0, SLVERR)
    for index in range(7):
        case.rd(prof_addr(0, index))
    case.rd(edge_addr(base + 3))
    case.rd(weight_addr(0, base + 3))

    case.comment('reload profile 1 while profile 0 decodes')
    fresh = cg.random_code(rng, 4, 16, lifting(args, args.zmax // 2))
    loader.next_base = case.prof[1][PROF_BASE]
    loader.load(1, fresh, cg.trained_weights(rng, case.cfg), 10)
    job = case.submit(1, 10, True, resp=OKAY)
    case.attach([job], frames_for(rng, fresh, 1, 3.0))
    case.queue_job(job)
    case.drain()

    case.comment('profile 0 accepts writes again')
    case.wr(prof_addr(0, PROF_Z), case.prof[0][PROF_Z], OKAY)
    case.wr(prof_addr(0, PROF_VALID), 1, OKAY)
    case.run_jobs(jobs_on(0, 4, True, frames_for(rng, code, 1, 3.5)))
    case.finish()
    return case


@test
def test_reset(args, rng):
    case = new_case(args, 'test_reset: reset in mid-traffic')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    weights = cg.trained_weights(rng, case.cfg)

    def reload():
        Loader(case).load(0, code, weights, 6)

    reload()
    case.comment('reset during ingest')
    case.sinkhold(100000)
    for _ in range(2):
        case.submit(0, 6, False, resp=OKAY)
    for beats in frames_for(rng, code, 2, 3.0):
        queue_input(case, beats)
    case.wait(100)
    case.reset(4)

    case.comment('first cycle after release on the stream and the bus')
    frames = frames_for(rng, code, 1, 3.0)
    queue_input(case, frames[0])
    case.rd(REG_ID)
    for addr in (REG_QUEUE, REG_IRQ_STATUS, REG_IRQ_ENABLE, *COUNTER_REGS):
        case.rd(addr)
    for index in range(7):
        case.rd(prof_addr(0, index))
    reload()
    job = case.submit(0, 6, False, resp=OKAY)
    case.attach([job], frames)
    case.queue_job(job, inputs=False)
    case.drain()
    case.check_counters()

    case.comment('reset during output under a held sink')
    job = case.submit(0, 6, True, resp=OKAY)
    queue_input(case, frames_for(rng, code, 1, 3.0)[0])
    case.sinkhold(100000)
    case.wait(3000)
    case.reset(3)
    case.wr(REG_IRQ_ENABLE, 1, OKAY)
    case.rd(REG_QUEUE)
    reload()
    case.run_jobs(jobs_on(0, 6, True, frames_for(rng, code, 2, 3.0)))
    case.wait(4)
    case.irq(1)

    case.comment('reset during decode')
    case.sinkhold(100000)
    for _ in range(2):
        case.submit(0, 6, False, resp=OKAY)
    for beats in frames_for(rng, code, 2, 3.0):
        queue_input(case, beats)
    case.wait(z * 16 // 8 + 200)
    case.reset(1)
    reload()
    case.run_jobs(jobs_on(0, 6, False, frames_for(rng, code, 2, 3.0)))
    case.finish()
    return case


@test
def test_strobes(args, rng):
    case = new_case(args, 'test_strobes: write strobes and address bits 1 '
                    'and 0 are ignored')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    weights, offsets = cg.trained_weights(rng, case.cfg)
    profile = cg.make_profile(code, 40)
    cap = 3

    def strobes():
        return int(rng.integers(16)), int(rng.integers(4))

    case.comment('profile loaded with random strobes and low address bits')
    for index, value in enumerate(profile.fields()):
        strb, low = strobes()
        case.wr(prof_addr(0, index) | low, value, OKAY, strb=strb)
    for k, edge in enumerate(profile.edges):
        strb, low = strobes()
        case.wr(edge_addr(40 + k) | low, edge.word(case.cfg), OKAY, strb=strb)
    for t in range(cap):
        for k in range(profile.edge_count):
            e = 40 + k
            strb, low = strobes()
            case.wr(weight_addr(t, e) | low,
                    int(weights[t, e]) | (int(offsets[t, e]) << 8), OKAY,
                    strb=strb)
    case.wr(prof_addr(0, PROF_VALID) | 3, 1, OKAY, strb=0)
    for index in range(7):
        case.rd(prof_addr(0, index) | int(rng.integers(4)))
    for e in (40, 40 + profile.edge_count - 1):
        case.rd(edge_addr(e) | 1)
        case.rd(weight_addr(cap - 1, e) | 2)

    case.comment('every byte is written whatever the strobes')
    for strb, value in ((0x0, 0x1F), (0x1, 0x00), (0x2, 0x15), (0x8, 0x0A),
                        (0xE, 0x00)):
        case.wr(REG_IRQ_ENABLE, value, OKAY, strb=strb)
        case.rd(REG_IRQ_ENABLE)
    for strb, word in ((0x0, 0x01FF3F2A), (0x1, 0x00A53F15), (0xC, 0x1234)):
        case.wr(edge_addr(500) | 2, word, OKAY, strb=strb)
        case.rd(edge_addr(500))
    for strb, word in ((0x0, 0x0715), (0x2, 0x0321), (0x1, 0x0400)):
        case.wr(weight_addr(31, 511), word, OKAY, strb=strb)
        case.rd(weight_addr(31, 511))

    case.comment('refused submission, write-one-to-clear and counter clear')
    case.wr(REG_JOB_SUBMIT | 1, job_word(0x55, 3, 4, False), SLVERR, strb=0)
    case.rd(REG_CNT_SUB_REF)
    case.wr(REG_IRQ_STATUS | 2, 1 << 1, OKAY, strb=0x4)
    case.rd(REG_IRQ_STATUS)
    case.wr(REG_CTRL | 3, 1, OKAY, strb=0x2)
    case.rd(REG_CNT_SUB_REF)

    case.comment('submissions with strobes, low address bits and bits 31:26 set')
    beats = frames_for(rng, code, 4, 3.5)
    jobs = []
    for index in range(4):
        strb, low = strobes()
        word = job_word(0x700 + index, 0, cap, index % 2 == 1)
        word |= int(rng.integers(1, 64)) << 26
        case.wr(REG_JOB_SUBMIT | low, word, OKAY, strb=strb)
        jobs.append(case.jobs[-1])
    case.rd(REG_QUEUE)
    case.attach(jobs, beats)
    for job in jobs:
        case.queue_job(job)
    case.drain()
    case.finish()
    return case


@test
def test_same_cycle(args, rng):
    case = new_case(args, 'test_same_cycle: a write and a read presented '
                    'together, the write served first')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    weights = cg.trained_weights(rng, case.cfg)
    Loader(case).load(0, code, weights, 4)
    layers = case.prof[0][PROF_LAYERS]

    case.comment('plain registers')
    case.wrrd(REG_IRQ_ENABLE, 0x15, REG_IRQ_ENABLE)
    case.wrrd(REG_IRQ_ENABLE, 0x0A, REG_IRQ_ENABLE)
    case.wrrd(prof_addr(1, PROF_Z), 0x48, prof_addr(1, PROF_Z))
    case.wrrd(prof_addr(1, PROF_COUNT), 0x3FF, prof_addr(1, PROF_COUNT))
    case.wrrd(edge_addr(500), 0x01071A05, edge_addr(500))
    case.wrrd(weight_addr(7, 500), 0x0517, weight_addr(7, 500))
    case.wrrd(REG_IRQ_ENABLE, 0, REG_CNT_WR_REF)

    case.comment('VALID follows the write it meets')
    case.wrrd(prof_addr(0, PROF_VALID), 0, prof_addr(0, PROF_VALID))
    case.wrrd(prof_addr(0, PROF_VALID), 1, prof_addr(0, PROF_VALID))
    case.wrrd(prof_addr(0, PROF_LAYERS), layers, prof_addr(0, PROF_VALID))
    case.wrrd(prof_addr(0, PROF_VALID), 1, prof_addr(0, PROF_VALID))
    case.wrrd(prof_addr(1, PROF_VALID), 1, REG_CNT_WR_REF)
    case.wrrd(prof_addr(1, PROF_VALID), 1, REG_IRQ_STATUS)

    case.comment('refusals, write-one-to-clear and counter clear')
    case.wrrd(REG_JOB_SUBMIT, job_word(0x40, 2, 4, False), REG_CNT_SUB_REF)
    case.wrrd(REG_JOB_SUBMIT, job_word(0x41, 0, 0, False), REG_IRQ_STATUS)
    case.wrrd(REG_IRQ_STATUS, 1 << 1, REG_IRQ_STATUS)
    case.wrrd(REG_IRQ_STATUS, 0x1F, REG_IRQ_STATUS)
    case.wrrd(REG_CTRL, 1, REG_CNT_SUB_REF)
    case.wrrd(REG_CTRL, 1, REG_CNT_WR_REF)
    case.wrrd(0x00038, 1, 0x0003C)
    case.wrrd(0x0011C, 1, REG_CNT_WR_REF)

    case.comment('submissions read back through the queue status')
    jobs = []
    for index in range(8):
        target = REG_STATUS if index == 3 else REG_QUEUE
        case.wrrd(REG_JOB_SUBMIT, job_word(0x80 + index, 0, 4, index % 2 == 0),
                  target, mask=0x1 if target == REG_STATUS else 0xFFFFFFFF)
        jobs.append(case.jobs[-1])
    case.wrrd(REG_JOB_SUBMIT, job_word(0x90, 0, 4, False), REG_QUEUE)
    case.wrrd(REG_JOB_SUBMIT, job_word(0x91, 0, 4, False), REG_CNT_SUB_REF)
    case.wrrd(prof_addr(0, PROF_Z), case.prof[0][PROF_Z], REG_CNT_WR_REF)
    case.wrrd(edge_addr(case.prof[0][PROF_BASE]), 0, prof_addr(0, PROF_VALID))

    case.attach(jobs, frames_for(rng, code, 8, 3.5))
    for job in jobs:
        case.queue_job(job)
    case.drain()
    case.wrrd(prof_addr(0, PROF_Z), case.prof[0][PROF_Z],
              prof_addr(0, PROF_VALID))
    case.finish()
    return case


@test
def test_reset_cut(args, rng):
    case = new_case(args, 'test_reset_cut: reset inside a bus transaction, '
                    'an input frame and an output frame')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 8, z)
    weights = cg.trained_weights(rng, case.cfg)
    cap = 4

    def reload():
        Loader(case).load(0, code, weights, cap)

    def after_release(enable):
        """Every port busy from the release: a frame, a write and a read."""
        frame = frames_for(rng, code, 1, 3.5)[0]
        queue_input(case, frame)
        case.wrrd(REG_IRQ_ENABLE, enable, REG_IRQ_ENABLE)
        case.rd(prof_addr(0, PROF_Z))
        case.rd(REG_QUEUE)
        case.rd(REG_CNT_DONE)
        reload()
        job = case.submit(0, cap, True, resp=OKAY)
        case.attach([job], [frame])
        case.queue_job(job, inputs=False)
        case.drain()
        case.check_counters()
        case.wr(REG_IRQ_STATUS, 0x1F, OKAY)

    reload()
    case.comment('address of a write accepted, its data never sent')
    case.reset(2, cut=('aw', prof_addr(0, PROF_Z), 0))
    after_release(0x0A)

    case.comment('data of a write accepted, its address never sent')
    case.reset(1, cut=('w', 0, 0x13))
    after_release(0x05)

    case.comment('write response pending')
    case.reset(3, cut=('b', prof_addr(1, PROF_Z), 0x20))
    after_release(0x11)

    case.comment('read data pending')
    case.reset(1, cut=('r', REG_ID, 0))
    after_release(0x1F)

    case.comment('half an input frame received')
    job = case.submit(0, cap, False, resp=OKAY)
    frame = frames_for(rng, code, 1, 3.5)[0]
    queue_input(case, frame[:len(frame) // 2])
    case.drain()
    case.reset(2)
    after_release(0x03)

    case.comment('part of an output frame sent')
    job = case.submit(0, cap, False, resp=OKAY)
    case.attach([job], frames_for(rng, code, 1, 3.5))
    total = len(data_beats(job.result['bits']))
    sent = max(1, total // 2)
    case.sinkstop(sent)
    queue_input(case, job.beats)
    expect_data(case, job, sent)
    case.drain()
    case.reset(2)
    after_release(0x1C)

    case.comment('status beat of an output frame pending')
    job = case.submit(0, cap, True, resp=OKAY)
    case.attach([job], frames_for(rng, code, 1, 3.5))
    case.sinkstop(total)
    queue_input(case, job.beats)
    expect_data(case, job)
    case.drain()
    case.wait(20)
    case.reset(1)
    after_release(0x01)
    case.finish()
    return case


@test
def test_races(args, rng):
    case = new_case(args, 'test_races: retirement against counter clear, '
                    'interrupt clear and a submission to a full queue')
    code = cg.random_code(rng, 2, 6, 16)
    weights = cg.trained_weights(rng, case.cfg)
    cap = 2

    def reload():
        Loader(case).load(0, code, weights, cap)

    def park(count):
        """Run count jobs and hold the last one before its status beat."""
        jobs = [case.submit(0, cap, False, resp=OKAY) for _ in range(count)]
        case.attach(jobs, frames_for(rng, code, count, 3.0))
        held = jobs[-1]
        beats = sum(output_beats(job) for job in jobs[:-1])
        case.sinkstop(beats + output_beats(held) - 1)
        for job in jobs[:-1]:
            case.queue_job(job)
        queue_input(case, held.beats)
        expect_data(case, held)
        case.drain()
        return held

    reload()
    case.enable_irq(1 << 0)

    # The clear wins over an increment in its cycle, so a counter must read
    # either the retirement alone or nothing, never the count before.
    for delay in range(14):
        case.comment(f'counter clear, retirement released after {delay}')
        held = park(3)
        expect_status(case, held)
        case.sinkhold(delay)
        case.mark(f'clear_{delay}')
        case.emit(f'wr {REG_CTRL:05x} 00000001 0')
        case.mark(f'clear_{delay}_done')
        case.emit('drain')
        case.wait(8)
        case.rd(REG_CNT_DONE, data=[0, 1])
        case.rd(REG_CNT_CONV,
                data=[0, 1] if held.result['converged'] else [0])
        for addr in (REG_CNT_WR_REF, REG_CNT_SUB_REF, REG_CNT_LEN,
                     REG_CNT_PROF):
            case.rd(addr, data=0)
        held.state = 'running'
        case.retire(held)
        case.wr(REG_CTRL, 1, OKAY)

    # An event sets its bit even when a one is written to it in the same
    # cycle. The bit starts clear, so irq_o must rise in every case, though
    # it may fall again when the event came first.
    for delay in range(14):
        case.comment(f'interrupt clear, retirement released after {delay}')
        held = park(3)
        case.clear_irq()
        case.wait(4)
        case.irq(0)
        case.emit('irqwatch')
        expect_status(case, held)
        case.sinkhold(delay)
        case.mark(f'irq_{delay}')
        case.emit(f'wr {REG_IRQ_STATUS:05x} 00000001 0')
        case.mark(f'irq_{delay}_done')
        case.emit('drain')
        case.wait(8)
        held.state = 'running'
        case.retire(held)
        case.emit('irqseen 1')
        case.rd(REG_IRQ_STATUS, data=[0, 1])
        case.rd(REG_CNT_DONE)
        case.clear_irq()
        case.wr(REG_CTRL, 1, OKAY)

    # A profile write meeting the retirement of its last job may go either
    # way. One issued after JOBS_DONE shows the retirement must be accepted.
    for delay in range(10):
        case.comment(f'profile write, retirement released after {delay}')
        held = park(1)
        expect_status(case, held)
        case.sinkhold(delay)
        case.mark(f'profile_{delay}')
        case.emit(f'wr {prof_addr(0, PROF_Z):05x} {case.prof[0][PROF_Z]:08x} '
                  '0|2')
        case.mark(f'profile_{delay}_done')
        case.emit('drain')
        held.state = 'running'
        case.retire(held)
        case.poll(REG_CNT_DONE, case.count['done'], 0xFFFFFFFF)
        case.rd(prof_addr(0, PROF_VALID), data=[0, 1], tied=True)
        case.rd(REG_CNT_WR_REF, data=[0, 1], tied=True)
        case.wr(prof_addr(0, PROF_Z), case.prof[0][PROF_Z], OKAY)
        case.rd(prof_addr(0, PROF_VALID))
        case.wr(prof_addr(0, PROF_VALID), 1, OKAY)
        case.clear_irq()
        case.wr(REG_CTRL, 1, OKAY)

    # A submission meeting a retirement with the queue full may go either
    # way. One issued after QUEUE_STATUS shows room must be accepted.
    case.enable_irq(0)
    for delay in range(10):
        case.comment(f'full queue, retirement released after {delay}')
        jobs = [case.submit(0, cap, delay % 2 == 0, resp=OKAY)
                for _ in range(8)]
        case.attach(jobs, frames_for(rng, code, 8, 3.0))
        first = jobs[0]
        case.sinkstop(output_beats(first) - 1)
        queue_input(case, first.beats)
        expect_data(case, first)
        case.drain()
        case.rd(REG_QUEUE)
        expect_status(case, first)
        for job in jobs[1:]:
            case.queue_job(job)
        case.sinkhold(delay)
        word = job_word(0xA00 + delay, 0, cap, False)
        case.mark(f'submit_{delay}')
        case.emit(f'wr {REG_JOB_SUBMIT:05x} {word:08x} 0|2')
        case.mark(f'submit_{delay}_done')
        case.poll(REG_QUEUE, 0, 0x100)
        word = job_word(0xB00 + delay, 0, cap, False)
        case.emit(f'wr {REG_JOB_SUBMIT:05x} {word:08x} 0')
        case.emit('drain')
        case.wait(8)
        case.rd(REG_QUEUE, data=[0x002, 0x001], tied=True)
        case.rd(REG_CNT_SUB_REF, data=[0, 1], tied=True)
        case.rd(REG_CNT_DONE, data=8)
        case.rd(REG_STATUS, mask=0x1, data=1)

        # The jobs without a frame are dropped by a reset
        case.reset(2)
        case.rd(REG_QUEUE)
        reload()
    case.finish()
    return case


@test
def test_status(args, rng):
    case = new_case(args, 'test_status: STATUS bits through ingest, output '
                    'and a dropped tail')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    Loader(case).load(0, code, cg.trained_weights(rng, case.cfg), 4)
    busy, ingest, decode, output = 1, 2, 4, 8
    case.rd(REG_STATUS, data=0)

    case.comment('job queued, no frame')
    job = case.submit(0, 4, False, resp=OKAY)
    case.attach([job], frames_for(rng, code, 1, 3.5))
    case.rd(REG_STATUS, mask=busy | decode | output, data=busy)

    case.comment('half a frame received')
    half = len(job.beats) // 2
    queue_input(case, job.beats[:half])
    case.drain()
    case.rd(REG_STATUS, mask=0xF, data=busy | ingest)

    case.comment('result held after its first beat')
    case.sinkstop(1)
    queue_input(case, job.beats[half:])
    expect_data(case, job, 1)
    case.drain()
    case.wait(50)
    case.rd(REG_STATUS, mask=busy | ingest | output, data=busy | output)
    data = data_beats(job.result['bits'])
    for last, keep, word in data[1:]:
        case.emit(f'out {last} {keep:02x} {word:016x}')
    expect_status(case, job)
    case.sinkhold(0)
    job.state = 'running'
    case.drain()
    case.rd(REG_STATUS, data=0)

    case.comment('tail of an overlong frame dropped with no job queued')
    job = case.submit(0, 4, True, resp=OKAY)
    frame = [list(beat) for beat in frames_for(rng, code, 1, 3.5)[0]]
    frame[-1][0] = False
    tail = [[False, int(rng.integers(1 << 63))] for _ in range(6)]
    closing = [True, int(rng.integers(1 << 63))]
    case.attach([job], [frame + tail + [closing]])
    assert job.result['length_error']
    queue_input(case, frame + tail)
    case.queue_job(job, inputs=False)
    case.drain()
    case.rd(REG_STATUS, mask=0xF, data=ingest)
    case.rd(REG_QUEUE)
    queue_input(case, [closing])
    case.drain()
    case.rd(REG_STATUS, data=0)

    case.comment('the next frame starts clean')
    case.run_jobs(jobs_on(0, 4, True, frames_for(rng, code, 2, 3.5)))
    case.rd(REG_STATUS, data=0)
    case.finish()
    return case


@test
def test_shared_ranges(args, rng):
    case = new_case(args, 'test_shared_ranges: profiles naming overlapping '
                    'edge ranges')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    weights, offsets = cg.trained_weights(rng, case.cfg)
    cap = 6
    base = 20
    profile = cg.make_profile(code, base)
    case.load_profile(0, profile, weights, offsets, cap)
    count = profile.edge_count
    two_layers = layer_starts(profile)[2]

    case.comment('profile 1 on the same range with fewer information columns')
    fields = [z, code.rows, code.cols, code.info_cols - 2, base, count]
    for index, value in enumerate(fields):
        case.wr(prof_addr(1, index), value, OKAY)
    case.wr(prof_addr(1, PROF_VALID), 1, OKAY)

    case.comment('profile 2 on the first two layers of the range')
    fields = [z, 2, code.cols, code.info_cols, base, two_layers]
    for index, value in enumerate(fields):
        case.wr(prof_addr(2, index), value, OKAY)
    case.wr(prof_addr(2, PROF_VALID), 1, OKAY)

    specs = []
    for index, beats in enumerate(frames_for(rng, code, 6, 3.0)):
        specs.append((index % 3, cap, index >= 3, beats))
    case.run_jobs(specs)

    case.comment('a job on profile 1 locks the shared entries')
    case.sinkhold(100000)
    job = case.submit(1, cap, False, resp=OKAY)
    case.attach([job], frames_for(rng, code, 1, 3.0))
    case.queue_job(job)
    case.wait(300)
    case.wr(prof_addr(0, PROF_Z), z, OKAY)
    case.wr(prof_addr(0, PROF_VALID), 1, OKAY)
    case.wr(prof_addr(2, PROF_COUNT), two_layers, OKAY)
    case.wr(prof_addr(2, PROF_VALID), 1, OKAY)
    case.wr(prof_addr(1, PROF_INFO), code.info_cols, SLVERR)
    case.wr(edge_addr(base), profile.edges[0].word(case.cfg), SLVERR)
    case.wr(edge_addr(base + count - 1),
            profile.edges[-1].word(case.cfg), SLVERR)
    case.wr(weight_addr(0, base + two_layers), 0x20, SLVERR)
    case.wr(edge_addr(base - 1), 0x0101, OKAY)
    case.wr(weight_addr(cap, base + count), 0x0410, OKAY)
    case.rd(REG_CNT_WR_REF)
    for p in range(3):
        case.rd(prof_addr(p, PROF_VALID))
    case.sinkhold(0)
    case.drain()

    case.comment('edge and weight writes leave VALID set')
    case.wr(edge_addr(base + 1), profile.edges[1].word(case.cfg), OKAY)
    case.wr(weight_addr(1, base + 1),
            int(weights[1, base + 1]) | (int(offsets[1, base + 1]) << 8), OKAY)
    for p in range(3):
        case.rd(prof_addr(p, PROF_VALID))
    specs = [(p, cap, p == 1, beats)
             for p, beats in zip((2, 1, 0), frames_for(rng, code, 3, 3.0))]
    case.run_jobs(specs)
    case.finish()
    return case


@test
def test_random(args, rng):
    count = args.frames or 12
    case = new_case(args, f'test_random: {count} jobs on random profiles')
    loader = Loader(case)
    codes = []
    for p in range(int(rng.integers(2, 5))):
        for _ in range(20):
            rows = int(rng.integers(1, 13))
            cols = int(rng.integers(rows + 1, 49))
            z = int(rng.choice(np.arange(16, args.zmax + 1, 8)))
            code = cg.random_code(rng, rows, cols, z,
                                  col_degree=int(rng.integers(1, 4)))
            if loader.next_base + code.circulants <= 512:
                break
        else:
            break
        if rng.random() < 0.5:
            order = cg.random_order(rng, code)
        else:
            order = cg.plan_order(code)
        if rng.random() < 0.5:
            weight_set = cg.wild_weights(rng, case.cfg)
        else:
            weight_set = cg.trained_weights(rng, case.cfg)
        loader.load(p, code, weight_set, 12, order=order)
        codes.append(code)
    specs = []
    for _ in range(count):
        p = int(rng.integers(len(codes)))
        beats = frames_for(rng, codes[p], 1, float(rng.uniform(1.0, 6.0)))[0]
        specs.append((p, int(rng.integers(1, 13)), bool(rng.random() < 0.5),
                      beats))
    case.run_jobs(specs)
    case.finish()
    return case


# =============================================================================
# Weighting sweep
# =============================================================================

# Probe layers pair a magnitude column X with a probe column T. T's update is
# +-f(w, o, |X|), and T's channel LLR is set to minus that value or one below,
# so its decision lands on 0 or 1 and any error of one step flips it.
PAIR_LAYERS = 12
SWEEP_CAPS = (1, 2, 3, 32)


def weighting_value(cfg, w, o, m):
    """Weighted magnitude before the clamp."""
    return ((w * m + (1 << (cfg.frac_bits - 1))) >> cfg.frac_bits) - o


def weighting_result(cfg, w, o, m):
    return min(31, max(0, weighting_value(cfg, w, o, m)))


def magnitude_points(rng, cfg, w, offsets, low, high, slots):
    """Magnitudes in [low, high] where a weighting slip shows, most telling
    first, cut or padded to the slot count."""
    frac = cfg.frac_bits
    half = 1 << (frac - 1)
    rounded = [(w * m + half) >> frac for m in range(high + 1)]
    steps = []
    levels = [1 << k for k in range(5, cfg.weight_width + cfg.app_width)]
    for o in offsets:
        for level in [1 + o, 31 + o, 32 + o] + levels:
            first = next((m for m in range(high + 1) if rounded[m] >= level),
                         None)
            if first is not None:
                steps += [first - 1, first]

    # w * m at a rounding tie or just below it
    ties = [m for m in range(low, high + 1)
            if (w * m) % (2 * half) in (half - 1, half)]
    ties = [ties[k] for k in rng.permutation(len(ties))]

    points = []
    for m in [high, high - 1, low, low + 1] + steps + ties:
        if low <= m <= high and m not in points:
            points.append(m)
    points = points[:slots]
    while len(points) < slots:
        points.append(int(rng.integers(low, high + 1)))
    return points


def sweep_shift(rng, z):
    return int(rng.choice([0, 1, z - 1, int(rng.integers(z))]))


def pair_profile(rng, z, base):
    """Twelve layers of two entries, a magnitude column and a probe column."""
    columns = [int(c) for c in rng.permutation(2 * PAIR_LAYERS)]
    edges = []
    layout = []
    for j in range(PAIR_LAYERS):
        entries = [('x', columns[2 * j], sweep_shift(rng, z)),
                   ('t', columns[2 * j + 1], sweep_shift(rng, z))]
        if rng.random() < 0.5:
            entries.reverse()
        order = [int(k) for k in rng.permutation(2)]
        roles = {}
        for k, (role, col, shift) in enumerate(entries):
            roles[role] = (col, shift, base + len(edges))
            edges.append(Edge(col, shift, k == 1, order[k]))
        layout.append(roles)
    cols = 2 * PAIR_LAYERS
    return Profile(z, PAIR_LAYERS, cols, cols, base, edges), layout


def ladder_profile(rng, z, base, pumps, probes):
    """Pump layers that raise column X to any magnitude up to M, then probe
    layers of X and one probe column each."""
    cols = 1 + pumps + probes
    columns = [int(c) for c in rng.permutation(cols)]
    x = columns[0]
    edges = []
    layout = []
    for j in range(pumps + probes):
        role = 'd' if j < pumps else 't'
        entries = [('x', x, sweep_shift(rng, z)),
                   (role, columns[1 + j], sweep_shift(rng, z))]
        if rng.random() < 0.5:
            entries.reverse()
        order = [int(k) for k in rng.permutation(2)]
        roles = {}
        for k, (name, col, shift) in enumerate(entries):
            roles[name] = (col, shift, base + len(edges))
            edges.append(Edge(col, shift, k == 1, order[k]))
        layout.append(roles)
    return Profile(z, pumps + probes, cols, cols, base, edges), layout


def probe_llr(cfg, llr, probe, row, z, signed_m, w, o, variant):
    """Channel LLR of the probe bit read by the given check row."""
    col, shift, _ = probe
    sign = -1 if signed_m < 0 else 1
    r = weighting_result(cfg, w, o, abs(signed_m))
    bit = (row + shift) % z
    llr[col, bit] = -sign * r - variant
    return col * z + bit


def pair_frame(rng, cfg, z, layout, probes):
    """Frame for twelve (w, o) probes, each against its own magnitudes."""
    llr = np.zeros((2 * PAIR_LAYERS, z), dtype=np.int64)
    planned = []
    for roles, (w, o) in zip(layout, probes):
        points = magnitude_points(rng, cfg, w, [o], 0, 32, z // 2)
        rows = rng.permutation(z)
        x_col, x_shift, _ = roles['x']
        for slot, m in enumerate(points):
            for variant in (0, 1):
                row = int(rows[2 * slot + variant])
                negative = m == 32 or (m > 0 and rng.random() < 0.5)
                signed_m = -m if negative else m
                llr[x_col, (row + x_shift) % z] = signed_m
                position = probe_llr(cfg, llr, roles['t'], row, z, signed_m,
                                     w, o, variant)
                planned.append((position, variant))
    return beats_of(llr.reshape(-1)), planned


def ladder_terms(rng, signed_m, pumps, app_max):
    """Channel LLR of X and pump amounts that sum to the signed magnitude."""
    sign = -1 if signed_m < 0 else 1
    m = abs(signed_m)
    if m == app_max and rng.random() < 0.5:
        # overshoot, the APP saturates on the way up
        return sign * 31, [sign * 31] * pumps
    start = int(rng.integers(max(0, m - 31 * pumps), min(m, 31) + 1))
    left = m - start
    terms = []
    for k in range(pumps):
        low = max(0, left - 31 * (pumps - k - 1))
        amount = int(rng.integers(low, min(31, left) + 1))
        terms.append(sign * amount)
        left -= amount
    assert left == 0
    return sign * start, terms


def ladder_frame(rng, cfg, z, layout, pumps, w, offsets):
    """Frame for one weight and several offsets against large magnitudes."""
    app_max = cfg.app_max
    cols = 1 + len(layout)
    llr = np.zeros((cols, z), dtype=np.int64)
    points = magnitude_points(rng, cfg, w, offsets, 33, app_max, z // 2)
    x_col = layout[0]['x'][0]
    bits = rng.permutation(z)
    planned = []
    for slot, m in enumerate(points):
        for twin in (0, 1):
            b = int(bits[2 * slot + twin])
            signed_m = -m if rng.random() < 0.5 else m
            start, terms = ladder_terms(rng, signed_m, pumps, app_max)
            llr[x_col, b] = start
            for roles, amount in zip(layout[:pumps], terms):
                row = (b - roles['x'][1]) % z
                d_col, d_shift, _ = roles['d']
                llr[d_col, (row + d_shift) % z] = amount
            for j, (roles, o) in enumerate(zip(layout[pumps:], offsets)):
                variant = (twin + j) % 2
                row = (b - roles['x'][1]) % z
                position = probe_llr(cfg, llr, roles['t'], row, z, signed_m,
                                     w, o, variant)
                planned.append((position, variant))
    return beats_of(llr.reshape(-1)), planned


def check_plan(job, planned, what):
    # The plan follows the arithmetic rules directly, so a mismatch means the
    # model departs from them or a probe has lost its sensitivity.
    bits = job.result['bits']
    wrong = [position for position, want in planned if bits[position] != want]
    if wrong:
        raise RuntimeError(f'{what}: the reference model misses the planned '
                           f'decision on {len(wrong)} of {len(planned)} probe '
                           f'bits, first at bit {wrong[0]}')


@test
def test_weight_sweep(args, rng):
    case = new_case(args, 'test_weight_sweep: every weight and offset at the '
                    'rounding and clamp edges')
    cfg = case.cfg
    z = lifting(args, args.zmax)
    app_max = cfg.app_max
    pumps = -(-(app_max - 31) // 31)
    probes = 8 if pumps <= MAX_LAYERS - 8 else 4
    weights, offsets = cg.wild_weights(rng, cfg)
    one = cfg.weight_one

    # pair profiles 0 to 3, ladder profiles 4 to 7, the first ending at 511
    stride = 2 * PAIR_LAYERS
    pair_layouts = []
    ladder_layouts = []
    for p in range(8):
        base = MAX_EDGES - stride * (p + 1)
        if p < 4:
            profile, layout = pair_profile(rng, z, base)
            pair_layouts.append(layout)
            iterations = max(SWEEP_CAPS)
        else:
            profile, layout = ladder_profile(rng, z, base, pumps, probes)
            ladder_layouts.append(layout)
            # X passes the pumps at weight 1.0 and keeps its value in the
            # probe layers at weight 0
            for roles in layout:
                e = roles['x'][2]
                weights[0, e] = one if 'd' in roles else 0
                offsets[0, e] = 0 if 'd' in roles else offsets[0, e]
            iterations = 1
        case.load_profile(p, profile, weights, offsets, iterations)

    # every weight with every offset
    pairs = [(w, o) for w in range(cfg.weight_mask + 1) for o in range(8)]
    pairs = [pairs[k] for k in rng.permutation(len(pairs))]
    pair_jobs = [pairs[k:k + PAIR_LAYERS]
                 for k in range(0, len(pairs), PAIR_LAYERS)]
    pair_jobs[-1] += pairs[:PAIR_LAYERS - len(pair_jobs[-1])]
    # Below Z = 64 the lanes hold the clamp edges of only two offsets
    per_job = probes if z >= 64 else 2
    ladder_jobs = [(w, list(range(k, k + per_job)))
                   for w in range(cfg.weight_mask + 1)
                   for k in range(0, 8, per_job)]
    ladder_jobs = [ladder_jobs[k] for k in rng.permutation(len(ladder_jobs))]

    rounds = max(-(-len(pair_jobs) // 4), -(-len(ladder_jobs) // 4))
    for index in range(rounds):
        case.comment(f'round {index}')
        plans = []
        for slot, probe_set in enumerate(pair_jobs[4 * index:4 * index + 4]):
            layout = pair_layouts[slot]
            cap = SWEEP_CAPS[(index + slot) % len(SWEEP_CAPS)]
            for roles, (w, o) in zip(layout, probe_set):
                e = roles['t'][2]
                case.wr(weight_addr(cap - 1, e), w | (o << 8), OKAY)
            beats, planned = pair_frame(rng, cfg, z, layout, probe_set)
            plans.append((slot, cap, beats, planned))
        for slot, (w, offset_set) in enumerate(
                ladder_jobs[4 * index:4 * index + 4]):
            layout = ladder_layouts[slot]
            for roles, o in zip(layout[pumps:], offset_set):
                case.wr(weight_addr(0, roles['t'][2]), w | (o << 8), OKAY)
            beats, planned = ladder_frame(rng, cfg, z, layout, pumps, w,
                                          offset_set)
            plans.append((4 + slot, 1, beats, planned))
        jobs = [case.submit(p, cap, False, resp=OKAY)
                for p, cap, _, _ in plans]
        case.attach(jobs, [beats for _, _, beats, _ in plans])
        for job, (p, cap, _, planned) in zip(jobs, plans):
            check_plan(job, planned, f'round {index} profile {p}')
            case.queue_job(job)
        case.drain()
    case.finish()
    return case


# =============================================================================
# Ingest sweep
# =============================================================================

@test
def test_ingest_sweep(args, rng):
    case = new_case(args, 'test_ingest_sweep: every container value in every '
                    'byte of a beat, read back exactly')
    cfg = case.cfg
    z = lifting(args, args.zmax)
    profile, layout = pair_profile(rng, z, 0)
    weights, offsets = cg.plain_weights(cfg)
    case.load_profile(0, profile, weights, offsets, 1)

    # T's update is f(1.0, 0, |X|) = |X|, so X can cancel the saturated T
    # to 0 or to -1. Either check is skipped where it needs |X| = 32.
    wanted = [[] for _ in range(STREAM_BYTES)]
    for byte in range(STREAM_BYTES):
        for container in range(-128, 128):
            value = min(LLR_MAX, max(LLR_MIN, container))
            for variant in (0, 1):
                if abs(value + variant) <= 31:
                    wanted[byte].append((container, variant))
        wanted[byte] = [wanted[byte][k]
                        for k in rng.permutation(len(wanted[byte]))]

    specs = []
    plans = []
    while any(wanted):
        containers = np.zeros((2 * PAIR_LAYERS, z), dtype=np.int64)
        planned = []
        for roles in layout:
            x_col, x_shift, _ = roles['x']
            t_col, t_shift, _ = roles['t']
            for row in range(z):
                t_bit = (row + t_shift) % z
                pool = wanted[t_bit % STREAM_BYTES]
                if pool:
                    container, variant = pool.pop()
                else:
                    container = int(rng.integers(-128, 128))
                    variant = int(rng.integers(2))
                value = min(LLR_MAX, max(LLR_MIN, container))
                if abs(value + variant) > 31:
                    variant = 1 - variant
                x = -(value + variant)
                if x == 31:
                    x = int(rng.integers(31, 128))
                containers[x_col, (row + x_shift) % z] = x
                containers[t_col, t_bit] = container
                planned.append((t_col * z + t_bit, variant))
        specs.append((0, 1, False, beats_of(containers.reshape(-1))))
        plans.append(planned)

    for start in range(0, len(specs), 8):
        chunk = specs[start:start + 8]
        jobs = [case.submit(p, cap, et_en, resp=OKAY)
                for p, cap, et_en, _ in chunk]
        case.attach(jobs, [beats for *_, beats in chunk])
        for job, planned in zip(jobs, plans[start:start + 8]):
            check_plan(job, planned, 'ingest sweep')
            case.queue_job(job)
        case.drain()
    case.finish()
    return case


# =============================================================================
# Rotation sweep
# =============================================================================

def rotation_code(rng, layers, cols, z):
    """Every column in every layer, with shift sequences that step across
    the wrap from Z-1 to 0 and back."""
    specials = [0, z - 1, 1, z - 1, 0, 1, 2, z - 2, z // 2, 0]
    shifts = {}
    for c in range(cols):
        for r in range(layers):
            if c < len(specials):
                shifts[(r, c)] = specials[(3 * c + r) % len(specials)]
            else:
                shifts[(r, c)] = int(rng.integers(z))
    return cg.Code(layers, cols, z, shifts)


def rotation_slips(profile, weights, offsets, llr, cap, cfg):
    """Entries whose shift, one step off either way, leaves every result of
    these frames unchanged."""
    nominal = decode(profile, weights, offsets, llr, cap, False, cfg).bits
    blind = []
    for k, edge in enumerate(profile.edges):
        seen = False
        for step in (1, -1):
            edge.shift = (edge.shift + step) % profile.z
            bits = decode(profile, weights, offsets, llr, cap, False, cfg).bits
            edge.shift = (edge.shift - step) % profile.z
            seen = seen or not np.array_equal(bits, nominal)
        if not seen:
            blind.append(k)
    return blind


@test
def test_rotation_sweep(args, rng):
    case = new_case(args, 'test_rotation_sweep: shifts 0, 1, Z-1 and random '
                    'at Z from 16 to ZMax')
    legal = list(range(16, args.zmax + 1, 8))
    sizes = []
    for z in (16, 24, 40, 120, args.zmax, args.zmax - 8, 64, 88):
        if z in legal and z not in sizes:
            sizes.append(z)
    while len(sizes) < 8:
        sizes.append(int(rng.choice(legal)))
    sizes = sizes[:8]
    weights, offsets = cg.trained_weights(rng, case.cfg)
    cap = 3

    # profile 0 has two layers of degree 32, the others four of degree 10
    loader = Loader(case)
    codes = []
    for p, z in enumerate(sizes):
        layers, cols = (2, 32) if p == 0 else (4, 10)
        code = rotation_code(rng, layers, cols, z)
        order = cg.random_order(rng, code) if p % 2 else cg.natural_order(code)
        profile = cg.make_profile(code, loader.next_base, order)
        profile.info_cols = profile.cols
        loader.load_profile(p, profile, (weights, offsets), 8)
        codes.append(code)

    # frames of plain noise keep every lane sensitive to its neighbours
    frames = []
    for p, code in enumerate(codes):
        llr = rng.integers(-40, 40, size=(4, code.cols * code.z))
        profile, w, o = case.snapshot(p)
        blind = rotation_slips(profile, w, o, llr[:3], cap, case.cfg)
        if blind:
            raise RuntimeError(f'profile {p}: a shift slip on entries {blind} '
                               'would go unseen')
        frames.append([beats_of(row) for row in llr])

    # back-to-back jobs change Z at every step
    orders = [list(range(8)), [7, 0, 6, 1, 5, 2, 4, 3],
              [int(p) for p in rng.permutation(8)],
              [0, 4, 1, 5, 2, 6, 3, 7]]
    for index, order in enumerate(orders):
        specs = []
        for p in order:
            beats = frames[p][index]
            if index < 3:
                specs.append((p, cap, False, beats))
            else:
                specs.append((p, 8, True, beats))
        case.run_jobs(specs)
    case.finish()
    return case


# =============================================================================
# Partial last data beats
# =============================================================================

@test
def test_partial_beats(args, rng):
    case = new_case(args, 'test_partial_beats: every tkeep of a last data '
                    'beat')
    legal = list(range(16, args.zmax + 1, 8))
    loader = Loader(case)
    codes = []
    for eighths in range(1, 8):
        shapes = [(z, info) for z in legal for info in range(1, 45)
                  if info * z % 64 == 8 * eighths]
        z, info = shapes[int(rng.integers(len(shapes)))]
        rows = int(rng.integers(2, 5))
        code = cg.random_code(rng, rows, info + rows, z, col_degree=1)
        loader.load(eighths - 1, code, cg.trained_weights(rng, case.cfg), 4)
        codes.append(code)
    specs = []
    for index in range(2):
        for p in rng.permutation(len(codes)):
            beats = frames_for(rng, codes[p], 1, 3.0)[0]
            specs.append((int(p), 4, index == 1, beats))
    case.run_jobs(specs)
    case.finish()
    return case


# =============================================================================
# Refused reload during decoding
# =============================================================================

@test
def test_reload_decoding(args, rng):
    case = new_case(args, 'test_reload_decoding: refused reload while the '
                    'profile decodes and its result is held')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 8, 24, z)
    spare = cg.random_code(rng, 3, 10, lifting(args, args.zmax // 2))
    weights = cg.wild_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, MAX_ITER)
    loader.load(1, spare, cg.trained_weights(rng, case.cfg), MAX_ITER)
    base = case.prof[0][PROF_BASE]
    count = case.prof[0][PROF_COUNT]
    decoding, output = 4, 8

    def refused():
        for index in range(7):
            value = 1 if index == PROF_VALID else case.prof[0][index]
            case.wr(prof_addr(0, index), value, SLVERR)
        for e in (base, base + count // 2, base + count - 1):
            case.wr(edge_addr(e), 0, SLVERR)
            for t in (0, 17, MAX_ITER - 1):
                case.wr(weight_addr(t, e), 0x0700, SLVERR)
        case.rd(prof_addr(0, PROF_VALID))
        case.rd(edge_addr(base + count - 1))
        case.rd(weight_addr(0, base))

    case.comment('two long jobs on profile 0, output held')
    case.sinkhold(12000)
    jobs = [case.submit(0, MAX_ITER, False, resp=OKAY) for _ in range(2)]
    case.attach(jobs, frames_for(rng, code, 2, 1.0))
    for job in jobs:
        case.queue_job(job)
    case.mark('hold_start')
    case.poll(REG_STATUS, decoding, decoding)
    case.mark('refused_decoding')
    refused()

    # profile 1 starts at the entry after profile 0, so its weights share
    # memory words with entries that decoding fetches
    case.comment('profile 1 reloaded while profile 0 decodes')
    fresh = cg.random_code(rng, 3, 10, lifting(args, args.zmax // 2))
    loader.next_base = base + count
    loader.load(1, fresh, cg.wild_weights(rng, case.cfg), 4)

    case.comment('first result held, second frame decoding')
    case.poll(REG_STATUS, output, output)
    case.mark('refused_held')
    refused()
    case.mark('refused_held_done')
    case.drain()

    case.comment('profile 1 and then profile 0 decode with their own weights')
    case.run_jobs(jobs_on(1, 4, False, frames_for(rng, fresh, 2, 3.0)))
    case.wr(prof_addr(0, PROF_Z), z, OKAY)
    case.wr(prof_addr(0, PROF_VALID), 1, OKAY)
    case.run_jobs(jobs_on(0, 6, True, frames_for(rng, code, 2, 3.5)))
    case.finish()
    return case


# =============================================================================
# Reset while idle
# =============================================================================

@test
def test_reset_idle(args, rng):
    case = new_case(args, 'test_reset_idle: reset with nothing in flight, an '
                    'access in the first cycle after release')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    weights = cg.trained_weights(rng, case.cfg)
    cap = 4

    def busy_state():
        Loader(case).load(0, code, weights, cap)
        case.enable_irq(0x1F)
        case.submit(0, 0, False, resp=SLVERR)
        case.run_jobs(jobs_on(0, cap, True, frames_for(rng, code, 2, 3.5)))
        case.wait(4)
        case.irq(1)

    def reset_values():
        for addr in (REG_QUEUE, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                     *COUNTER_REGS):
            case.rd(addr)
        for p in (0, 7):
            for index in range(7):
                case.rd(prof_addr(p, index))
        case.irq(0)

    busy_state()
    case.comment('write and read together in the first cycle')
    case.reset(1)
    case.wrrd(REG_IRQ_ENABLE, 0x1F, REG_IRQ_ENABLE)
    reset_values()

    busy_state()
    case.comment('read alone in the first cycle')
    case.reset(3)
    case.rd(REG_IRQ_STATUS)
    reset_values()

    busy_state()
    case.comment('descriptor write alone in the first cycle')
    case.reset(2)
    case.wr(prof_addr(0, PROF_Z), z, OKAY)
    case.rd(prof_addr(0, PROF_Z))
    reset_values()

    busy_state()
    case.comment('submission in the first cycle is refused, VALID was reset')
    case.reset(1)
    case.submit(0, cap, False, resp=SLVERR)
    case.rd(REG_CNT_SUB_REF)
    case.rd(REG_IRQ_STATUS)

    case.comment('a second reset right after edge 1, then a frame from the '
                 'release')
    case.reset(1)
    case.wait(1)
    case.reset(1)
    frame = frames_for(rng, code, 1, 3.5)[0]
    queue_input(case, frame)
    case.rd(REG_ID)
    reset_values()
    Loader(case).load(0, code, weights, cap)
    job = case.submit(0, cap, False, resp=OKAY)
    case.attach([job], [frame])
    case.queue_job(job, inputs=False)
    case.drain()
    case.finish()
    return case


# =============================================================================
# Edge table access during decoding
# =============================================================================

EDGE_ROUNDS = 64


@test
def test_edge_access(args, rng):
    case = new_case(args, 'test_edge_access: host edge table accesses while '
                    'frames decode')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 12, 48, z)
    spare = cg.random_code(rng, 4, 16, lifting(args, args.zmax // 2))
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, MAX_ITER)
    spare_profile = loader.load(1, spare, weights, 4)
    base = case.prof[0][PROF_BASE]
    count = case.prof[0][PROF_COUNT]
    in_use = list(range(base, base + count))
    free = [e for e in range(MAX_EDGES) if not base <= e < base + count]
    written = [e for e in free if e in case.edges]
    decoding = 4

    def entry(choices):
        return int(rng.choice(choices))

    def word():
        return int(rng.integers(1 << 32))

    # The last job gets its frame only after the accesses, so profile 0
    # stays in use throughout whatever the decoding time.
    case.comment('five jobs on profile 0, the fifth frame held back')
    jobs = [case.submit(0, MAX_ITER, False, resp=OKAY) for _ in range(5)]
    case.attach(jobs, frames_for(rng, code, 5, 3.0))
    for job in jobs[:-1]:
        case.queue_job(job)
    case.queue_job(jobs[-1], inputs=False)

    for round_index in range(EDGE_ROUNDS):
        case.comment(f'accesses while decoding, round {round_index}')
        case.poll(REG_STATUS, decoding, decoding)
        case.mark(f'round{round_index}')
        ends = (base, base + count - 1) if round_index % 4 == 0 else ()
        for e in ends + tuple(entry(in_use) for _ in range(3)):
            case.rd(edge_addr(e))

        for _ in range(2):
            e = entry(free)
            case.wr(edge_addr(e), word(), OKAY)
            case.rd(edge_addr(e))
            written.append(e)
        case.wr(edge_addr(base + count), word(), OKAY)
        case.rd(edge_addr(base + count))

        e = entry(free)
        case.wrrd(edge_addr(e), word(), edge_addr(e))
        case.wrrd(edge_addr(entry(free)), word(), edge_addr(entry(in_use)))
        case.wrrd(edge_addr(entry(in_use)), word(), edge_addr(entry(written)))

        e = entry(in_use)
        case.wr(edge_addr(e), word(), SLVERR)
        case.rd(edge_addr(e))
        case.rd(edge_addr(entry(written)))

    case.comment('profile 1 rewritten while profile 0 decodes')
    case.poll(REG_STATUS, decoding, decoding)
    for k, edge in enumerate(spare_profile.edges):
        e = spare_profile.edge_base + k
        case.wr(edge_addr(e), word(), OKAY)
        case.wr(edge_addr(e), edge.word(case.cfg), OKAY)
        case.rd(edge_addr(e))
    case.rd(REG_CNT_WR_REF)
    case.mark('accesses_done')
    queue_input(case, jobs[-1].beats)
    case.drain()

    case.comment('profile 1 decodes with the entries written during decoding')
    case.rd(prof_addr(1, PROF_VALID))
    case.run_jobs(jobs_on(1, 4, True, frames_for(rng, spare, 2, 3.0)))
    case.finish()
    return case


# =============================================================================
# Length and profile errors in one job
# =============================================================================

@test
def test_both_errors(args, rng):
    case = new_case(args, 'test_both_errors: malformed profiles fed short and '
                    'long frames')
    z = lifting(args, args.zmax)
    weights = cg.trained_weights(rng, case.cfg)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
    kinds = load_malformed(case, loader, rng, args, code, weights)
    loader.load(7, code, weights, 4)
    case.enable_irq((1 << IRQ_LEN) | (1 << IRQ_PROF))

    def shortened(beats):
        end = int(rng.integers(len(beats) - 1)) + 1
        out = [list(beat) for beat in beats[:end]]
        out[-1][0] = True
        return out

    def lengthened(beats):
        out = [list(beat) for beat in beats]
        out[-1][0] = False
        extra = int(rng.integers(1, 9))
        out += [[k == extra - 1, int(rng.integers(1 << 63))]
                for k in range(extra)]
        return out

    def flags(job):
        return job.result['length_error'], job.result['profile_error']

    # Each flag is cleared on its own, so irq_o must stay high on the other
    def run_one(p, beats, et_en, expected):
        job = case.run_jobs([(p, 4, et_en, beats)])[0]
        assert flags(job) == expected
        case.check_counters()
        for bit in (IRQ_LEN, IRQ_PROF, IRQ_DONE):
            case.clear_irq(1 << bit)
            case.wait(4)
            case.irq()
            case.rd(REG_IRQ_STATUS)

    for index, (p, name, c) in enumerate(kinds):
        case.comment(f'{name}, short frame')
        frames = frames_for(rng, c, 2, 3.0)
        run_one(p, shortened(frames[0]), index % 2 == 0, (True, True))
        case.comment(f'{name}, long frame')
        run_one(p, lengthened(frames[1]), index % 2 == 1, (True, True))
        if index % 2 == 0:
            case.comment('good profile, short frame')
            beats = shortened(frames_for(rng, code, 1, 3.0)[0])
            run_one(7, beats, True, (True, False))
        else:
            case.comment(f'{name}, exact frame')
            run_one(p, frames_for(rng, c, 1, 3.0)[0], False, (False, True))

    case.comment('both flags with the next job waiting')
    (p0, _, c0), (p3, _, c3) = kinds[0], kinds[3]
    good = frames_for(rng, code, 2, 3.0)
    specs = [(p0, 4, False, lengthened(frames_for(rng, c0, 1, 3.0)[0])),
             (7, 4, True, good[0]),
             (p3, 4, True, shortened(frames_for(rng, c3, 1, 3.0)[0])),
             (7, 4, False, lengthened(good[1]))]
    jobs = case.run_jobs(specs)
    assert [flags(job) for job in jobs] == [(True, True), (False, False),
                                             (True, True), (True, False)]
    case.check_counters()

    case.comment('counter clear, then the converged count is exact again')
    case.wr(REG_CTRL, 1, OKAY)
    case.clear_irq()
    case.check_counters()
    case.run_jobs(jobs_on(7, 4, True, frames_for(rng, code, 2, 3.5)))
    case.finish()
    return case


# =============================================================================
# Status beat fields at their widest
# =============================================================================

def odd_layer_profile(rng, z, base):
    """Twelve layers of odd degree that hold every one of 48 columns once."""
    degrees = [5] * 8 + [3, 3, 1, 1]
    columns = [int(c) for c in rng.permutation(48)]
    edges = []
    start = 0
    for degree in degrees:
        layer = columns[start:start + degree]
        order = [int(k) for k in rng.permutation(degree)]
        for k, col in enumerate(layer):
            edges.append(Edge(col, int(rng.integers(z)), k == degree - 1,
                              order[k]))
        start += degree
    return Profile(z, len(degrees), 48, 48, base, edges)


@test
def test_status_range(args, rng):
    case = new_case(args, 'test_status_range: tags over all 16 bits, '
                    'BITS_CHANGED up to COLS * Z, 48 information columns')
    z = lifting(args, args.zmax)
    profile = odd_layer_profile(rng, z, 0)
    weights, offsets = cg.plain_weights(case.cfg)
    case.load_profile(0, profile, weights, offsets, 4)
    bits = profile.cols * z

    # An LLR of -1 in every lane of an odd layer meets a sign product of 1
    # and a check value of +1, so every decision turns to 0 in iteration 0.
    # Other frames spread BITS_CHANGED over the counts between.
    frames = [np.full(bits, -1)]
    for share in (0.97, 0.9, 0.75, 0.5, 0.3):
        llr = rng.integers(-31, 32, size=bits)
        llr[rng.random(bits) < share] = -1
        frames.append(llr)
    frames.append(np.where(rng.random(bits) < 0.5, -128, 127))
    frames.append(rng.integers(-128, 128, size=bits))

    tags = [0xFFFF, 0x8000, 0x7FFF, 0x0000, 0xF0F0, 0x0F0F, 0xA5A5, 0x5A5A]
    plans = [(1, False), (1, True), (4, False), (2, True), (3, False),
             (1, False), (4, True), (2, False)]
    jobs = []
    for tag, (cap, et_en) in zip(tags, plans):
        jobs.append(case.submit(0, cap, et_en, tag=tag, resp=OKAY))
    case.attach(jobs, [beats_of(llr) for llr in frames])
    for job in jobs:
        case.queue_job(job)
    case.drain()

    changed = [job.result['changed'] for job in jobs]
    assert changed[0] == bits
    assert len(set(changed)) >= 6
    case.finish()
    return case


# =============================================================================
# VALID against every descriptor field
# =============================================================================

@test
def test_valid_clear(args, rng):
    case = new_case(args, 'test_valid_clear: each field write clears VALID, '
                    'field checks at the widest values')
    cfg = case.cfg
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    Loader(case).load(0, code, cg.trained_weights(rng, cfg), 4)

    case.comment('a write of the same value to any field clears VALID')
    for index in range(PROF_VALID):
        case.wr(prof_addr(0, index), case.prof[0][index], OKAY)
        case.rd(prof_addr(0, PROF_VALID))
        case.submit(0, 4, False, resp=SLVERR)
        case.wr(prof_addr(0, PROF_VALID), 1, OKAY)
        case.rd(prof_addr(0, PROF_VALID))

    case.comment('VALID takes bit 0 only')
    case.wr(prof_addr(0, PROF_VALID), 0xFFFFFFFE, OKAY)
    case.rd(prof_addr(0, PROF_VALID))
    case.wr(prof_addr(0, PROF_VALID), 0xFFFFFFFF, OKAY)
    case.rd(prof_addr(0, PROF_VALID))

    # Sums and fields past the width of a narrow adder or compare, each
    # beside otherwise legal fields
    case.comment('one field out of range at its widest')
    legal = [16, 1, 1, 1, 0, 1]
    top = [cfg.zmax, 12, 48, 48, 0, 512]
    faults = [{PROF_BASE: 511, PROF_COUNT: 513},
              {PROF_BASE: 1, PROF_COUNT: 1023},
              {PROF_BASE: 256, PROF_COUNT: 768},
              {PROF_BASE: 0, PROF_COUNT: 513},
              {PROF_BASE: 0, PROF_COUNT: 1023},
              {PROF_BASE: 511, PROF_COUNT: 2},
              {PROF_LAYERS: 15},
              {PROF_COLS: 63, PROF_INFO: 1},
              {PROF_COLS: 48, PROF_INFO: 63},
              {PROF_COLS: 1, PROF_INFO: 2},
              {PROF_Z: 0x100 | cfg.zmax},
              {PROF_Z: 0x1F8},
              {PROF_Z: cfg.zmax + 8},
              {PROF_Z: 17},
              {PROF_Z: cfg.zmax | 4}]
    for base in (legal, top):
        for fault in faults:
            fields = list(base)
            for index, value in fault.items():
                fields[index] = value
            if descriptor_ok(*fields, cfg):
                continue
            for index, value in enumerate(fields):
                case.wr(prof_addr(1, index), value, OKAY)
            case.wr(prof_addr(1, PROF_VALID), 1, SLVERR)
            case.rd(prof_addr(1, PROF_VALID))
            for index in fault:
                case.rd(prof_addr(1, index))
    case.submit(1, 4, False, resp=SLVERR)

    case.comment('limits that pass')
    for fields in ([16, 1, 1, 1, 511, 1], [cfg.zmax, 12, 48, 48, 0, 512],
                   [16, 12, 48, 1, 256, 256], [cfg.zmax, 1, 1, 1, 1, 511]):
        for index, value in enumerate(fields):
            case.wr(prof_addr(1, index), value, OKAY)
        case.wr(prof_addr(1, PROF_VALID), 1, OKAY)
        case.rd(prof_addr(1, PROF_VALID))
    case.wr(prof_addr(1, PROF_VALID), 0, OKAY)

    case.comment('profile 0 still decodes')
    case.run_jobs(jobs_on(0, 4, True, frames_for(rng, code, 2, 3.5)))
    case.finish()
    return case


# =============================================================================
# Interrupt sources one at a time
# =============================================================================

@test
def test_irq_sources(args, rng):
    case = new_case(args, 'test_irq_sources: each interrupt bit alone raises '
                    'irq_o, enable and clear act within one cycle')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 4)
    broken = cg.make_profile(code, loader.next_base)
    broken.edges[1].col = code.cols + 2
    loader.load_profile(1, broken, weights, 4)
    for index, value in enumerate([z, 13, 10, 4, 0, 1]):
        case.wr(prof_addr(2, index), value, OKAY)

    # A register changes no later than the response of its write, and irq_o
    # follows one cycle after, so two edges after the response must show it
    def settle():
        case.wait(2)
        case.irq()

    def good_job():
        case.run_jobs(jobs_on(0, 4, False, frames_for(rng, code, 1, 3.5)))

    def short_job():
        beats = [list(beat) for beat in frames_for(rng, code, 1, 3.5)[0]]
        beats = beats[:len(beats) // 2]
        beats[-1][0] = True
        job = case.run_jobs(jobs_on(0, 4, True, [beats]))[0]
        assert job.result['length_error']

    def broken_job():
        job = case.run_jobs(jobs_on(1, 4, False,
                                    frames_for(rng, code, 1, 3.5)))[0]
        assert job.result['profile_error'] and not job.result['length_error']

    events = {IRQ_DONE: good_job,
              IRQ_SUB_REF: lambda: case.submit(0, 0, False, resp=SLVERR),
              IRQ_WR_REF: lambda: case.wr(prof_addr(2, PROF_VALID), 1, SLVERR),
              IRQ_LEN: short_job,
              IRQ_PROF: broken_job}

    # Every job sets JOB_DONE, so with that bit enabled only the register
    # events may come first
    job_events = (IRQ_DONE, IRQ_LEN, IRQ_PROF)
    for bit, event in events.items():
        case.comment(f'interrupt bit {bit} enabled alone')
        case.clear_irq()
        case.enable_irq(1 << bit)
        settle()
        for other, cause in events.items():
            if other == bit or (bit == IRQ_DONE and other in job_events):
                continue
            cause()
        case.rd(REG_IRQ_STATUS)
        settle()
        event()
        case.wait(8)
        assert case.irq_status & case.irq_enable
        case.irq()
        case.rd(REG_IRQ_STATUS)

        case.comment('clearing the other bits keeps irq_o high')
        case.clear_irq(0x1F & ~(1 << bit))
        settle()
        case.wait(40)
        case.irq()

        case.comment('disable, enable, clear')
        case.enable_irq(0)
        settle()
        case.enable_irq(1 << bit)
        settle()
        case.clear_irq(1 << bit)
        settle()
        case.rd(REG_IRQ_STATUS)
    case.enable_irq(0)
    case.finish()
    return case


# =============================================================================
# Smallest code
# =============================================================================

@test
def test_smallest_code(args, rng):
    case = new_case(args, 'test_smallest_code: one column, one layer, one '
                    'entry, two-beat frames among long ones')
    z = lifting(args, args.zmax)
    weights, offsets = cg.wild_weights(rng, case.cfg)
    tiny = Profile(16, 1, 1, 1, 511, [Edge(0, int(rng.integers(16)), True, 0)])
    wide = Profile(z, 1, 1, 1, 510, [Edge(0, int(rng.integers(z)), True, 0)])
    case.load_profile(0, tiny, weights, offsets, MAX_ITER)
    case.load_profile(1, wide, weights, offsets, MAX_ITER)
    code = cg.random_code(rng, 3, 10, z)
    Loader(case).load(2, code, cg.trained_weights(rng, case.cfg), 6)

    def frame(profile, kind):
        bits = profile.cols * profile.z
        if kind == 'positive':
            return beats_of(rng.integers(0, 128, size=bits))
        if kind == 'weak':
            return beats_of(rng.integers(-40, 8, size=bits))
        return beats_of(rng.integers(-128, 128, size=bits))

    # back to back, caps 1 and 32, early termination on and off
    specs = []
    for kind in ('positive', 'weak', 'random'):
        for cap, et_en in ((1, False), (32, True), (32, False), (5, True)):
            specs.append((0, cap, et_en, frame(tiny, kind)))
            specs.append((1, cap, et_en, frame(wide, kind)))
    normal = frames_for(rng, code, 4, 3.0)
    for index, beats in enumerate(normal):
        specs.insert(6 * index + 3, (2, 6, index % 2 == 0, beats))
    case.run_jobs(specs)
    case.finish()
    return case


# =============================================================================
# Convergence verdict terms
# =============================================================================

def verdict_trace(profile, weights, offsets, llr, cap, cfg):
    """Layer check and flip terms of every iteration, decoded one layer at a
    time by the rules of the decoding section."""
    layers = parse_profile(profile, cfg).layers
    limit = cfg.app_max
    frac = cfg.frac_bits
    z = profile.z
    app = saturate_llr(llr).reshape(profile.cols, z).copy()
    old = {}
    lanes = np.arange(z)
    terms = []
    for t in range(cap):
        checks_pass = True
        flipped = False
        for layer in layers:
            degree = layer.cols.size
            bits = [(lanes + s) % z for s in layer.shifts]
            read = [app[c][b].copy() for c, b in zip(layer.cols, bits)]
            v2c = [np.clip(read[k] - old.get(int(layer.edge_ids[k]), 0),
                           -limit, limit) for k in range(degree)]
            parity = np.zeros(z, dtype=bool)
            sign = np.zeros(z, dtype=bool)
            for k in range(degree):
                parity ^= read[k] < 0
                sign ^= v2c[k] < 0
            checks_pass &= not parity.any()

            min1 = np.full(z, limit)
            min2 = np.full(z, limit)
            first = np.zeros(z, dtype=np.int64)
            for k in range(degree):
                m = np.abs(v2c[k])
                lower = m < min1
                second = ~lower & (m < min2)
                min2 = np.where(lower, min1, np.where(second, m, min2))
                first = np.where(lower, k, first)
                min1 = np.where(lower, m, min1)

            for q in range(degree):
                k = int(layer.write_order[q])
                e = int(layer.edge_ids[k])
                m = np.where(first == k, min2, min1)
                w = int(weights[t, e])
                o = int(offsets[t, e])
                r = np.clip(((w * m + (1 << (frac - 1))) >> frac) - o, 0, 31)
                new = np.where(sign ^ (v2c[k] < 0), -r, r)
                u = np.clip(v2c[k] + new, -limit, limit)
                app[layer.cols[k]][bits[k]] = u
                flipped |= bool(((u < 0) != (read[k] < 0)).any())
                old[e] = new
        terms.append((checks_pass, flipped))
    return terms


@test
def test_verdict_terms(args, rng):
    case = new_case(args, 'test_verdict_terms: flips hold off early '
                    'termination, CONVERGED of the last iteration')
    cfg = case.cfg
    code = cg.random_code(rng, 4, 12, 16)
    weights, offsets = cg.wild_weights(rng, cfg)
    cap = 10
    Loader(case).load(0, code, (weights, offsets), cap)
    profile = case.snapshot(0)[0]

    # Flip frames pass every layer check in an iteration that still flips a
    # decision, so a verdict without the flip term stops early. Relapse
    # frames converge in an early iteration and fail again by the last.
    flips = []
    relapses = []
    for _ in range(40):
        llr, _, _ = cg.random_frames(rng, code, 32, 3.0)
        stop = decode(profile, weights, offsets, llr, cap, True, cfg)
        full = decode(profile, weights, offsets, llr, cap, False, cfg)
        for index in range(llr.shape[0]):
            iterations = int(stop.iterations[index])
            if stop.converged[index] and iterations < cap \
                    and not full.converged[index] and len(relapses) < 3:
                relapses.append(llr[index])
            if len(flips) < 3:
                terms = verdict_trace(profile, weights, offsets, llr[index],
                                      cap, cfg)
                clean = [t for t, (ok, flip) in enumerate(terms)
                         if ok and not flip]
                assert (clean[0] + 1 if clean else cap) == iterations
                if any(ok and flip for ok, flip in terms[:iterations]):
                    flips.append(llr[index])
        if len(flips) == 3 and len(relapses) == 3:
            break
    else:
        raise RuntimeError('too few frames that tell the verdict terms apart')

    specs = [(0, cap, True, beats_of(llr)) for llr in flips]
    for llr in relapses:
        specs += [(0, cap, False, beats_of(llr)), (0, cap, True, beats_of(llr))]
    jobs = case.run_jobs(specs)
    for job in jobs[3::2]:
        assert not job.result['converged'] and job.result['iterations'] == cap
    case.finish()
    return case


# =============================================================================
# Full queue behind a held output
# =============================================================================

@test
def test_queue_hold(args, rng):
    case = new_case(args, 'test_queue_hold: eight jobs and their frames held '
                    'behind a stalled output')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    spare = cg.random_code(rng, 3, 10, lifting(args, args.zmax // 2))
    weights = cg.trained_weights(rng, case.cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 8)
    loader.load(1, spare, weights, 4)
    base = case.prof[0][PROF_BASE]
    count = case.prof[0][PROF_COUNT]
    busy, ingest, output = 1, 2, 8
    full = QUEUE_DEPTH | (1 << 8)

    frames = frames_for(rng, code, QUEUE_DEPTH + 1, 3.0)
    n = len(frames[0])
    settle = 8 * n + 2000

    case.comment('output held, eight jobs fill the queue')
    case.sinkhold(1000000)
    jobs = [case.submit(0, 4 + 4 * (k % 2), k % 3 == 0, resp=OKAY)
            for k in range(QUEUE_DEPTH)]
    assert case.model_read(REG_QUEUE)[0] == full
    case.rd(REG_QUEUE)
    case.rd(REG_STATUS, mask=busy)

    case.comment('a ninth job is refused on either profile')
    case.submit(1, 4, False, resp=SLVERR)
    case.submit(0, 4, True, resp=SLVERR)
    case.rd(REG_CNT_SUB_REF)
    case.rd(REG_IRQ_STATUS)
    case.rd(REG_QUEUE)

    # The ninth frame follows the eight at once and must wait for a job
    case.attach(jobs, frames[:QUEUE_DEPTH])
    for job in jobs:
        case.queue_job(job)
    queue_input(case, frames[QUEUE_DEPTH])

    # At least two frames enter, one per channel slot. A third can take the
    # slot that the first frame's final pass frees, because its result then
    # waits in the output, and no further frame can enter.
    case.comment('input stalls with both channel slots taken')
    case.poll(REG_STATUS, output, output)
    case.wait(settle)
    case.inleft(6 * n, 7 * n)
    case.rd(REG_STATUS, mask=busy | ingest | output, data=busy | output)
    case.rd(REG_QUEUE)

    case.comment('profile 0 stays in use, profile 1 can be rewritten')
    for index in range(7):
        value = 1 if index == PROF_VALID else case.prof[0][index]
        case.wr(prof_addr(0, index), value, SLVERR)
    for e in (base, base + count - 1):
        case.wr(edge_addr(e), 0, SLVERR)
        case.wr(weight_addr(7, e), 0, SLVERR)
    case.rd(edge_addr(base + count - 1))
    case.rd(weight_addr(7, base))
    case.wr(prof_addr(1, PROF_Z), case.prof[1][PROF_Z], OKAY)
    case.wr(prof_addr(1, PROF_VALID), 1, OKAY)
    case.submit(1, 4, False, resp=SLVERR)
    case.rd(REG_CNT_WR_REF)
    case.wait(settle)
    case.inleft(6 * n, 7 * n)
    case.rd(REG_QUEUE)

    case.comment('release the output, the ninth frame stays in the source')
    case.sinkhold(0)
    case.drain_output()
    case.inleft(n)
    case.rd(REG_QUEUE)
    case.rd(REG_STATUS, data=0)
    case.check_counters()

    case.comment('the waiting frame goes to the next accepted job')
    job = case.submit(0, 6, True, resp=OKAY)
    case.attach([job], [frames[QUEUE_DEPTH]])
    case.queue_job(job, inputs=False)
    case.drain()
    case.finish()
    return case


# =============================================================================
# Decode time under host access
# =============================================================================

TIMING_CAP = 10
TIMING_ROUNDS = (1, 2, 4, 8, 16, 48)
WEIGHT_CAP = 16
WEIGHT_REACH = 7

# Source gap and sink stall percentages while single accesses are timed
ACCESS_TRAFFIC = (30, 60)
ACCESS_GROUPS = 4
ACCESS_PER_GROUP = 5
ACCESS_LATEST = 90

# Accesses of the decodes that meet several, then a dense decode with one
# access or pair every ACCESS_DENSE_STEP percent of the quiet decode. The
# dense windows stop at ACCESS_DENSE_LAST percent, so the last one closes
# before the decode ends.
ACCESS_SEVERAL = (2, 3)
ACCESS_DENSE_STEP = 2
ACCESS_DENSE_LAST = 90


def edge_accesses(case, rng, in_use, spare, count):
    """Random edge table accesses, returns how many reach the table."""
    made = 0
    while made < count:
        kind = int(rng.integers(5))
        e = int(rng.choice(in_use))
        f = int(rng.choice(spare))
        word = int(rng.integers(1 << 32))
        if kind == 0:
            case.rd(edge_addr(e))
            made += 1
        elif kind == 1:
            case.wr(edge_addr(f), word, OKAY)
            case.rd(edge_addr(f))
            made += 2
        elif kind == 2:
            case.wr(edge_addr(e), word, SLVERR)
            made += 1
        elif kind == 3:
            case.wrrd(edge_addr(f), word, edge_addr(e))
            made += 2
        else:
            written = sorted(case.edges)
            case.wrrd(edge_addr(e), word, edge_addr(int(rng.choice(written))))
            made += 2
    return made


def single_access(case, rng, kind, in_use, spare):
    """One edge table access, or a same-cycle pair, returns how many."""
    e = int(rng.choice(in_use))
    f = int(rng.choice(spare))
    word = int(rng.integers(1 << 32))
    if kind == 0:
        case.rd(edge_addr(e))
        return 1
    if kind == 1:
        case.wr(edge_addr(f), word, OKAY)
        return 1
    if kind == 2:
        case.wr(edge_addr(e), word, SLVERR)
        return 1
    if kind == 3:
        loaded = sorted(set(case.edges) - set(in_use))
        case.rd(edge_addr(int(rng.choice(loaded))))
        return 1
    case.wrrd(edge_addr(f), word, edge_addr(e))
    return 2


def timing_jobs(case, frame, count):
    """Queues count jobs on one frame and returns their numbers."""
    jobs = [case.submit(0, TIMING_CAP, False, resp=OKAY) for _ in range(count)]
    case.attach(jobs, [frame] * len(jobs))
    numbers = [case.jobs.index(job) for job in jobs]
    for job in jobs:
        case.queue_job(job)
    return numbers


def access_in_decode(case, rng, number, percent, reference, kind, in_use, spare):
    """One access or pair that waits for a point of the decode and is counted."""
    case.emit(f'decwait {number} {percent} {reference}')
    made = single_access(case, rng, kind, in_use, spare)
    case.emit(f'decaccess {number} {made}')


def timed_accesses(case, rng, frame, in_use, spare):
    """Decodes with one access each under traffic, against a quiet one."""
    gap, stall = ACCESS_TRAFFIC
    case.emit(f'traffic {gap} {stall}')
    kind = 0
    for _ in range(ACCESS_GROUPS):
        numbers = timing_jobs(case, frame, ACCESS_PER_GROUP)
        reference = numbers[0]

        # The first access of a group comes as its decode starts, while the
        # result of the decode before it is still leaving
        for position, number in enumerate(numbers[1:]):
            percent = 0
            if position != 0:
                percent = int(rng.integers(1, ACCESS_LATEST + 1))
            access_in_decode(case, rng, number, percent, reference, kind % 5, in_use, spare)
            kind += 1
        for number in numbers[1:]:
            case.emit(f'decwithin {number} {reference}')
        case.drain()
    case.emit('dectraffic')
    case.emit('traffic')


def access_windows(rng, total, first):
    """Start percents and access kinds that add up to total accesses."""
    kinds = []
    left = total
    while left > 0:
        kind = int(rng.integers(5 if left >= 2 else 4))
        kinds.append(kind)
        left -= 2 if kind == 4 else 1
    percents = sorted(int(p) for p in
                      rng.integers(1, ACCESS_LATEST + 1, len(kinds)))
    if first:
        percents[0] = 0
    return list(zip(percents, kinds))


def several_accesses(case, rng, frame, in_use, spare):
    """Decodes with two, three and many accesses each under traffic."""
    gap, stall = ACCESS_TRAFFIC
    case.emit(f'traffic {gap} {stall}')
    steps = range(0, ACCESS_DENSE_LAST + 1, ACCESS_DENSE_STEP)
    totals = list(ACCESS_SEVERAL) + [None]

    # A quiet job at each end, the last one only to send a frame during the
    # dense decode
    numbers = timing_jobs(case, frame, len(totals) + 2)
    reference = numbers[0]
    timed = numbers[1:-1]

    # A window whose start has passed opens as soon as the one before it
    # closes, so the windows of one decode never overlap
    for position, (number, total) in enumerate(zip(timed, totals)):
        if total is None:
            kinds = rng.integers(5, size=len(steps))
            windows = [(p, int(k)) for p, k in zip(steps, kinds)]
        else:
            windows = access_windows(rng, total, position == 0)
        for percent, kind in windows:
            access_in_decode(case, rng, number, percent, reference, kind, in_use, spare)
    for number in timed:
        case.emit(f'decwithin {number} {reference}')
    case.drain()
    case.emit('dectraffic')
    case.emit('traffic')


@test
def test_access_timing(args, rng):
    case = new_case(args, 'test_access_timing: decode time under edge table '
                    'accesses, weight words shared with in-use entries')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 8, 32, z)
    neighbour = cg.random_code(rng, 3, 10, lifting(args, args.zmax // 2))
    weights = cg.trained_weights(rng, case.cfg)
    decoding, output = 4, 8

    # Profile 0 starts and ends off any multiple of four entries, so the
    # weight words at its ends hold free entries as well. Profile 1 follows
    # it directly.
    count = cg.make_profile(code, 0).edge_count
    base = next(b for b in range(9, 25, 2) if (b + count) % 8 not in (0, 4))
    loader = Loader(case)
    loader.next_base = base
    loader.load(0, code, weights, WEIGHT_CAP)
    upper = loader.load(1, neighbour, weights, WEIGHT_CAP)
    end = upper.edge_base + upper.edge_count
    in_use = list(range(base, base + count))
    spare = [e for e in range(MAX_EDGES) if not base <= e < end]
    lower = list(range(base - WEIGHT_REACH, base))
    higher = list(range(base + count, base + count + WEIGHT_REACH))
    frame = frames_for(rng, code, 1, 3.0)[0]

    case.comment('weights of the free entries below profile 0')
    for t in range(WEIGHT_CAP):
        for e in lower:
            case.wr(weight_addr(t, e), int(rng.integers(1 << 11)), OKAY)

    # The spans run from the stamp to the status beat, so the source and the
    # sink must not add cycles of their own.
    case.comment('decode spans with and without edge table accesses')
    case.emit('traffic 0 0')
    for index, accesses in enumerate(TIMING_ROUNDS):
        made = 0
        order = (False, True) if index % 2 == 0 else (True, False)
        for busy in order:
            name = f'{"busy" if busy else "quiet"}{index}'
            job = case.submit(0, TIMING_CAP, False, resp=OKAY)
            case.attach([job], [frame])
            case.queue_job(job)
            case.emit(f'stamp {name}')
            case.poll(REG_STATUS, decoding, decoding)
            if busy:
                made = edge_accesses(case, rng, in_use, spare, accesses)
            case.rd(REG_STATUS, mask=output)
            case.drain()
        case.emit(f'within busy{index} quiet{index} {made}')
    case.emit('traffic')

    case.comment('decodes with one edge table access each, under traffic')
    timed_accesses(case, rng, frame, in_use, spare)

    case.comment('decodes with several edge table accesses each, under traffic')
    several_accesses(case, rng, frame, in_use, spare)

    # The first frame is still decoding when the reads and writes end
    case.comment('weights around profile 0 rewritten while it decodes')
    jobs = [case.submit(0, WEIGHT_CAP, False, resp=OKAY) for _ in range(2)]
    case.attach(jobs, frames_for(rng, code, 2, 3.0))
    for job in jobs:
        case.queue_job(job)
    case.poll(REG_STATUS, decoding, decoding)
    case.mark('weights')
    for t in range(WEIGHT_CAP):
        for e in (lower[t % WEIGHT_REACH], higher[t % WEIGHT_REACH]):
            case.wr(weight_addr(t, e), int(rng.integers(1 << 11)), OKAY)
        case.wr(weight_addr(t, int(rng.choice(in_use))), 0x0700, SLVERR)
        for e in (base, base + count - 1):
            case.rd(weight_addr(t, e))
        case.rd(weight_addr(t, int(rng.choice(lower + higher))))
    case.mark('weights_done')
    case.rd(REG_STATUS, mask=output)
    case.drain()

    case.comment('rewritten weights read back, profile 1 decodes on them')
    for t in range(WEIGHT_CAP):
        for e in lower + higher + [base, base + count - 1]:
            case.rd(weight_addr(t, e))
    case.run_jobs(jobs_on(1, WEIGHT_CAP, False,
                          frames_for(rng, neighbour, 2, 3.0)))
    case.finish()
    return case


# =============================================================================
# Writes that change nothing
# =============================================================================

ALIAS_BITS = range(6, 16)
ALIAS_PICKS = 3


def unmapped(address):
    """Unmapped word addresses of the register map."""
    if address < REG_CNT_PROF + 4:
        return False
    if address < REG_PROF_BASE:
        return True
    if address < REG_PROF_BASE + 8 * REG_PROF_STRIDE:
        return address % REG_PROF_STRIDE == 4 * (PROF_VALID + 1)
    if address < REG_EDGE_BASE:
        return True
    if address < REG_EDGE_BASE + 4 * MAX_EDGES:
        return False
    return address < REG_WEIGHT_BASE


@test
def test_ignored_writes(args, rng):
    case = new_case(args, 'test_ignored_writes: counters, read-only registers '
                    'and unmapped addresses under writes')
    cfg = case.cfg
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    weights = cg.trained_weights(rng, cfg)
    loader = Loader(case)
    loader.load(0, code, weights, 4)
    broken = cg.make_profile(code, loader.next_base)
    broken.edges[1].col = code.cols + 2
    loader.load_profile(1, broken, weights, 4)
    base = case.prof[0][PROF_BASE]
    count = case.prof[0][PROF_COUNT]

    case.comment('profiles 2 to 7 valid on the range of profile 0')
    for p in range(2, 8):
        fields = [z, code.rows, code.cols, int(rng.integers(1, code.cols + 1)),
                  base, count]
        for index, value in enumerate(fields):
            case.wr(prof_addr(p, index), value, OKAY)
        case.wr(prof_addr(p, PROF_VALID), 1, OKAY)

    case.comment('counters off zero')
    case.submit(0, 0, False, resp=SLVERR)
    short = [list(beat) for beat in frames_for(rng, code, 1, 3.5)[0]]
    short = short[:len(short) // 2]
    short[-1][0] = True
    jobs = case.run_jobs(jobs_on(0, 4, True, frames_for(rng, code, 2, 4.0))
                         + jobs_on(0, 4, False, [short]))
    assert jobs[-1].result['length_error']
    assert case.count['conv'] > 0

    # Unmapped neighbours of mapped registers, each one address bit away
    targets = [REG_CTRL, REG_JOB_SUBMIT, REG_IRQ_STATUS, REG_IRQ_ENABLE,
               REG_CNT_DONE, REG_CNT_PROF]
    targets += [prof_addr(int(rng.integers(8)), int(rng.integers(7)))
                for _ in range(8)]
    targets += [prof_addr(0, PROF_VALID), edge_addr(base),
                edge_addr(base + count - 1)]
    targets += [edge_addr(int(rng.integers(MAX_EDGES))) for _ in range(5)]
    writes = []
    for target in targets:
        bits = [b for b in ALIAS_BITS if unmapped(target | (1 << b))]
        for b in rng.permutation(bits)[:ALIAS_PICKS]:
            writes.append((target, target | (1 << int(b))))
    for p in range(8):
        writes.append((None, prof_addr(p, PROF_VALID + 1)))

    def alias_data(target):
        """A word that would show in the target if the write reached it."""
        if target == REG_CTRL:
            return 1
        if target == REG_JOB_SUBMIT:
            return job_word(0xD00, 0, 4, False)
        if target == REG_IRQ_STATUS:
            return 0x1F
        if target == REG_IRQ_ENABLE:
            return ~case.irq_enable & 0x1F
        if target is None or REG_CNT_DONE <= target <= REG_CNT_PROF:
            return 0
        if target >= REG_EDGE_BASE:
            return int(rng.integers(1 << 32))
        index = (target - REG_PROF_BASE) % REG_PROF_STRIDE // 4
        if index == PROF_VALID:
            return 0
        return int(rng.integers(1, PROF_FIELD_MASK[index] + 1))

    # Entries and weights that a stray write could reach are loaded first,
    # so every one of them can be read back
    edges = sorted({(address >> 2) % MAX_EDGES for _, address in writes}
                   | {(t - REG_EDGE_BASE) >> 2 for t in targets
                      if t >= REG_EDGE_BASE})
    words = sorted({divmod((address >> 2) % (MAX_EDGES * MAX_ITER), MAX_EDGES)
                    for _, address in writes})
    case.comment('entries and weights in reach of a stray write')
    for e in edges:
        if e not in case.edges:
            case.wr(edge_addr(e), int(rng.integers(1 << 32)), OKAY)
    for t, e in words:
        if not case.weight_known[t, e]:
            case.wr(weight_addr(t, e), int(rng.integers(1 << 11)), OKAY)

    def read_back():
        case.check_counters()
        case.rd(REG_CTRL)
        case.rd(REG_IRQ_ENABLE)
        case.rd(REG_JOB_SUBMIT)
        for p in range(8):
            for index in range(7):
                case.rd(prof_addr(p, index))

    def counter_writes():
        for addr in (REG_ID, REG_CAP, REG_STATUS, REG_QUEUE, *COUNTER_REGS):
            for value in (0, 0xFFFFFFFF, int(rng.integers(1 << 32))):
                case.wr(addr, value, OKAY)
        for value in (0, 0xFFFFFFFE, 2, int(rng.integers(1 << 31)) << 1):
            case.wr(REG_CTRL, value, OKAY)
        case.wr(REG_IRQ_STATUS, 0, OKAY)

    case.comment('two jobs on profile 0 wait for frames, refused writes')
    held = [case.submit(0, 4, index == 0, resp=OKAY) for index in range(2)]
    case.wr(prof_addr(0, PROF_Z), z, SLVERR)
    case.wr(edge_addr(base), case.edges[base], SLVERR)
    case.enable_irq((1 << IRQ_SUB_REF) | (1 << IRQ_LEN))
    assert all(case.count[name] for name in case.count if name != 'prof')
    read_back()

    case.comment('writes to counters, read-only registers and CTRL without '
                 'CNT_CLEAR')
    counter_writes()
    read_back()

    case.comment('writes to unmapped addresses next to mapped ones')
    for target, address in writes:
        case.wr(address, alias_data(target), SLVERR)
        case.wr(address, 0xFFFFFFFF, SLVERR)
        case.rd(address, resp=SLVERR)
    read_back()
    for e in edges:
        case.rd(edge_addr(e))
    for t, e in words:
        case.rd(weight_addr(t, e))

    case.comment('the held jobs decode')
    case.attach(held, frames_for(rng, code, 2, 3.5))
    for job in held:
        case.queue_job(job)
    case.drain()

    case.comment('PROFILE_ERRORS off zero, then the same writes')
    job = case.run_jobs(jobs_on(1, 4, False, frames_for(rng, code, 1, 3.5)))[0]
    assert job.result['profile_error']
    counter_writes()
    read_back()
    case.finish()
    return case


# =============================================================================
# Error bits and counters against a clear
# =============================================================================

ERROR_RACE_DELAYS = 14


def expect_masked(case, job, count=None, status=True):
    """Expected beats of a job on a malformed profile, data not compared."""
    r = job.result
    assert r['profile_error']
    for last, keep, _ in data_beats(r['bits'])[:count]:
        case.emit(f'out {last} {keep:02x} {0:016x} {0:016x}')
    if status:
        word = status_word(job.tag, r['iterations'], r['converged'],
                           r['length_error'], True, r['changed'])
        mask = 0x0600FFFF
        case.emit(f'out 1 ff {word & mask:016x} {mask:016x}')


@test
def test_error_races(args, rng):
    case = new_case(args, 'test_error_races: retirements with LENGTH_ERR and '
                    'PROFILE_ERR against counter reads, counter clear and '
                    'interrupt clear')
    code = cg.random_code(rng, 2, 6, 16)
    weights = cg.trained_weights(rng, case.cfg)
    cap = 2

    def reload():
        loader = Loader(case)
        profile = cg.make_profile(code, 0)
        profile.edges[1].col = code.cols + 1
        loader.load_profile(0, profile, weights, cap)

    def short_frames(count):
        frames = []
        for beats in frames_for(rng, code, count, 3.0):
            beats = [list(beat) for beat in beats]
            beats = beats[:int(rng.integers(1, len(beats)))]
            beats[-1][0] = True
            frames.append(beats)
        return frames

    def park(count):
        """Run count jobs with both error flags, hold the last status beat."""
        jobs = [case.submit(0, cap, False, resp=OKAY) for _ in range(count)]
        case.attach(jobs, short_frames(count))
        held = jobs[-1]
        beats = sum(output_beats(job) for job in jobs)
        case.sinkstop(beats - 1)
        for job in jobs[:-1]:
            case.queue_job(job)
        queue_input(case, held.beats)
        expect_masked(case, held, status=False)
        case.drain()
        assert all(job.result['length_error'] for job in jobs)
        return held

    reload()

    # Two retirements precede the one that meets the clear, so a clear that
    # loses to the increment in its cycle reads 3 where only 0 or 1 may show
    for delay in range(ERROR_RACE_DELAYS):
        case.comment(f'counter clear, retirement released after {delay}')
        held = park(3)
        expect_masked(case, held, 0)
        case.sinkhold(delay)
        case.mark(f'clear_{delay}')
        case.emit(f'wr {REG_CTRL:05x} 00000001 0')
        case.mark(f'clear_{delay}_done')
        case.emit('drain')
        case.wait(8)
        for addr in (REG_CNT_DONE, REG_CNT_LEN, REG_CNT_PROF):
            case.rd(addr, data=[0, 1])
        for addr in (REG_CNT_WR_REF, REG_CNT_SUB_REF):
            case.rd(addr, data=0)
        held.state = 'running'
        case.retire(held)
        case.wr(REG_CTRL, 1, OKAY)
        case.clear_irq()

    # A read that meets the increment returns the count before or after it
    names = [(REG_CNT_DONE, 'done'), (REG_CNT_LEN, 'len'),
             (REG_CNT_PROF, 'prof')]
    for delay in range(ERROR_RACE_DELAYS):
        case.comment(f'counter reads, retirement released after {delay}')
        held = park(3)
        expect_masked(case, held, 0)
        case.sinkhold(delay)
        case.mark(f'read_{delay}')
        for addr, name in names[delay % 3:] + names[:delay % 3]:
            case.rd(addr, data=[case.count[name], case.count[name] + 1])
        case.mark(f'read_{delay}_done')
        case.emit('drain')
        case.wait(8)
        held.state = 'running'
        case.retire(held)
        for addr, _ in names:
            case.rd(addr)
        case.wr(REG_CTRL, 1, OKAY)
        case.clear_irq()

    # The set wins over a write of 1 in the same cycle, so irq_o must rise
    # with only the raced bit enabled
    for bit in (IRQ_LEN, IRQ_PROF):
        case.enable_irq(1 << bit)
        for delay in range(ERROR_RACE_DELAYS):
            case.comment(f'interrupt bit {bit} clear, retirement released '
                         f'after {delay}')
            held = park(3)
            case.clear_irq()
            case.wait(4)
            case.irq(0)
            case.emit('irqwatch')
            expect_masked(case, held, 0)
            case.sinkhold(delay)
            case.mark(f'irq{bit}_{delay}')
            case.emit(f'wr {REG_IRQ_STATUS:05x} {1 << bit:08x} 0')
            case.mark(f'irq{bit}_{delay}_done')
            case.emit('drain')
            case.wait(8)
            held.state = 'running'
            case.retire(held)
            case.emit('irqseen 1')
            case.rd(REG_IRQ_STATUS,
                    data=[case.irq_status, case.irq_status & ~(1 << bit)])
            case.rd(REG_CNT_LEN)
            case.rd(REG_CNT_PROF)
            case.clear_irq()
            case.wr(REG_CTRL, 1, OKAY)
    case.enable_irq(0)
    case.finish()
    return case


# =============================================================================
# Dropped tail with both channel slots taken
# =============================================================================

DROP_TAIL = 48


@test
def test_drop_full(args, rng):
    case = new_case(args, 'test_drop_full: tail of an overlong frame dropped '
                    'while both channel slots are taken')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 12, 24, z, circulants=160)
    Loader(case).load(0, code, cg.trained_weights(rng, case.cfg), MAX_ITER)
    count = case.prof[0][PROF_COUNT]
    n = code.cols * z // 8
    busy, decode, output = 1, 4, 8

    # The first frame decodes for at least MAX_ITER * count cycles, because
    # every iteration reads each entry once. The second frame and its tail
    # arrive well within that at a source gap of 50 %, so a drop that waited
    # for a free slot would end only once the first result is out.
    assert MAX_ITER * count >= 3 * (n + DROP_TAIL) + 1000

    def overlong(beats):
        out = [list(beat) for beat in beats]
        out[-1][0] = False
        out += [[k == DROP_TAIL - 1, int(rng.integers(1 << 63))]
                for k in range(DROP_TAIL)]
        return out

    for waiting in (True, False):
        case.comment('second frame overlong, '
                     + ('a third job waits' if waiting else 'no job waits'))
        case.sinkhold(1000000)
        total = 3 if waiting else 2
        jobs = [case.submit(0, MAX_ITER, False, resp=OKAY)
                for _ in range(total)]
        frames = frames_for(rng, code, total, 2.0)
        frames[1] = overlong(frames[1])
        case.attach(jobs, frames)
        assert jobs[1].result['length_error']
        queue_input(case, frames[0])
        queue_input(case, frames[1])
        case.drain()
        case.mark('tail_dropped' if waiting else 'tail_dropped_alone')
        case.rd(REG_STATUS, mask=decode | output, data=decode)
        case.rd(REG_QUEUE)
        if waiting:
            case.comment('the third frame waits for a slot')
            queue_input(case, frames[2])
            case.wait(100)
            case.inleft(n)
            case.rd(REG_STATUS, mask=busy | decode | output,
                    data=busy | decode)
        for job in jobs:
            case.queue_job(job, inputs=False)
        case.sinkhold(0)
        case.drain()
    case.finish()
    return case


# =============================================================================
# Writes around a submission
# =============================================================================

ORDER_ROUNDS = 8
ORDER_CAP = 6


@test
def test_submit_order(args, rng):
    case = new_case(args, 'test_submit_order: entries and weights of a valid '
                    'profile rewritten between jobs')
    cfg = case.cfg
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    other = cg.random_code(rng, 3, 10, lifting(args, args.zmax // 2))
    weights = cg.trained_weights(rng, cfg)
    loader = Loader(case)
    loader.load(0, code, weights, ORDER_CAP)
    loader.load(1, other, weights, ORDER_CAP)
    base = case.prof[0][PROF_BASE]
    count = case.prof[0][PROF_COUNT]
    spare = case.prof[1][PROF_BASE]

    def layer_of(k):
        starts = layer_starts(case.snapshot(0)[0]) + [count]
        for index in range(len(starts) - 1):
            if starts[index] <= k < starts[index + 1]:
                return range(starts[index], starts[index + 1])
        raise ValueError('entry outside the range')

    def change(kind):
        """One rewrite of profile 0 as (address, word) pairs."""
        k = int(rng.integers(count))
        e = base + k
        entry = Edge.from_word(case.edges[e], cfg)
        if kind == 'shift':
            entry.shift = (entry.shift + int(rng.integers(1, z))) % z
            return [(edge_addr(e), entry.word(cfg))]
        if kind == 'column':
            used = {Edge.from_word(case.edges[base + j], cfg).col
                    for j in layer_of(k)}
            free = [c for c in range(code.cols) if c not in used]
            if free:
                entry.col = int(rng.choice(free))
                return [(edge_addr(e), entry.word(cfg))]
            return change('shift')
        pairs = []
        for t in rng.choice(ORDER_CAP, size=2, replace=False):
            for j in rng.choice(count, size=4, replace=False):
                w = int(case.weights[t, base + j])
                o = int(case.offsets[t, base + j])
                if kind == 'weight':
                    w = int(rng.integers(cfg.weight_mask + 1))
                else:
                    o = (o + int(rng.integers(1, 8))) % 8
                address = weight_addr(int(t), base + int(j))
                pairs.append((address, w | (o << 8)))
        return pairs

    def outcome(snapshot, llr, et_en):
        profile, w, o = snapshot
        result = decode(profile, w, o, llr[None, :], ORDER_CAP, et_en, cfg)
        return (result.bits[0].tobytes(), int(result.iterations[0]),
                bool(result.converged[0]), int(result.changed[0]))

    kinds = ('shift', 'column', 'weight', 'offset')
    for round_index in range(ORDER_ROUNDS):
        kind = kinds[round_index % len(kinds)]
        et_en = round_index % 3 == 0
        case.comment(f'round {round_index}: {kind} rewritten')

        # The job on profile 1 gets its frame last, so the queue reads one
        # job once the first job has retired
        first = case.submit(0, ORDER_CAP, et_en, resp=OKAY)
        waiting = case.submit(1, ORDER_CAP, True, resp=OKAY)
        frame = frames_for(rng, code, 1, 3.0)[0]
        llr, _ = ingest(frame, case.snapshot(0)[0].frame_beats)
        old = first.snapshot
        for _ in range(20):
            pairs = change(kind)
            trial = case.snapshot(0)
            edges = dict(case.edges)
            for address, word in pairs:
                if address >= REG_WEIGHT_BASE:
                    t, e = divmod((address - REG_WEIGHT_BASE) // 4, MAX_EDGES)
                    trial[1][t, e] = word & cfg.weight_mask
                    trial[2][t, e] = word >> 8
                else:
                    edges[(address - REG_EDGE_BASE) // 4] = word
            profile = trial[0]
            profile.edges = [Edge.from_word(edges[base + j], cfg)
                             for j in range(count)]
            if outcome(trial, llr, et_en) != outcome(old, llr, et_en):
                break
        else:
            raise RuntimeError('no rewrite changes the result')

        case.attach([first], [frame])
        case.queue_job(first)

        # Writes issued once QUEUE_STATUS shows the retirement are accepted,
        # and the submission right after them sees every one
        case.poll(REG_QUEUE, 0x001, 0x3FF)
        case.retire(first)
        case.mark(f'rewrite{round_index}')
        for address, word in pairs:
            case.wr(address, word, OKAY)
        case.rd(prof_addr(0, PROF_VALID))
        second = case.submit(0, ORDER_CAP, et_en, resp=OKAY)
        case.wr(pairs[0][0], case.model_read(pairs[0][0])[0] ^ 0x0101, SLVERR)
        case.wr(edge_addr(base + int(rng.integers(count))), 0, SLVERR)
        case.wr(edge_addr(spare), 0, SLVERR)
        for address, _ in pairs:
            case.rd(address)

        case.attach([waiting, second],
                    [frames_for(rng, other, 1, 3.0)[0], frame])
        assert not second.result['profile_error']
        case.queue_job(waiting)
        case.queue_job(second)
        case.drain()
    case.finish()
    return case


@test
def test_reset_one_edge(args, rng):
    """Power-up reset and resets in traffic held for one rising edge.

    The resets come at spread cycles after four jobs are submitted, so that
    they fall while input frames are taken and results are sent.
    """
    case = new_case(args, 'test_reset_one_edge: power-up reset and resets in '
                    'traffic of one rising edge')
    case.emit('powerup 1')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 4, 16, z)
    weights = cg.trained_weights(rng, case.cfg)
    cap = 2

    def reload():
        Loader(case).load(0, code, weights, cap)

    case.comment('jobs from the power-up release')
    reload()
    case.run_jobs(jobs_on(0, cap, False, frames_for(rng, code, 2, 3.0)))
    case.check_counters()

    case.comment('resets while frames are taken and results sent')
    case.emit('traffic 0 0')
    for cycles in range(100, 1400, 75):
        case.run_jobs(jobs_on(0, cap, False, frames_for(rng, code, 4, 3.0)),
                      drain=False)
        case.wait(cycles)
        case.reset(1)
        reload()
    case.emit('traffic')

    case.comment('jobs from the last release')
    case.run_jobs(jobs_on(0, cap, False, frames_for(rng, code, 2, 3.0)))
    case.finish()
    return case


# =============================================================================
# Command line
# =============================================================================

def main(argv=None):
    parser = argparse.ArgumentParser(description='Build a named test case.')
    parser.add_argument('name', help='test name, "all" or "list"')
    parser.add_argument('outdir', nargs='?', help='case folder to write')
    parser.add_argument('--zmax', type=int, default=128)
    parser.add_argument('--app-width', type=int, default=8)
    parser.add_argument('--weight-width', type=int, default=6)
    parser.add_argument('--frames', type=int, default=None,
                        help='frame count where the test takes one')
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args(argv)

    if args.name == 'list':
        print('\n'.join(TESTS))
        return 0
    if args.name == 'all' and args.outdir:
        for name in TESTS:
            main([name, os.path.join(args.outdir, name)] + (argv or sys.argv[1:])[2:])
        return 0
    if args.name not in TESTS or args.outdir is None:
        parser.error(f'unknown test or no folder; tests: {" ".join(TESTS)}')
    rng = np.random.default_rng([args.seed, zlib.crc32(args.name.encode())])
    case = TESTS[args.name](args, rng)
    case.write(args.outdir)
    lines = len(case.lines)
    jobs = len(case.jobs)
    print(f'{args.name}: {jobs} jobs, {lines} lines in {args.outdir}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
