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

from kvr_model import Config, Edge, decode, MAX_ITER  # noqa: E402
import kvr_codegen as cg  # noqa: E402
from kvr_case import (Case, beats_of, OKAY, SLVERR, prof_addr, edge_addr,  # noqa: E402
                      weight_addr, PROF_Z, PROF_LAYERS, PROF_COLS,
                      PROF_INFO, PROF_BASE, PROF_COUNT, PROF_VALID,
                      REG_ID, REG_CAP, REG_CTRL, REG_STATUS, REG_JOB_SUBMIT,
                      REG_QUEUE, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                      COUNTER_REGS, REG_CNT_WR_REF)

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
    case = new_case(args, 'test_caps: iteration caps 1 and 32')
    z = lifting(args, args.zmax)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
    loader.load(0, code, cg.trained_weights(rng, case.cfg), MAX_ITER)
    case.submit(0, 0, False, resp=SLVERR)
    case.submit(0, 33, True, resp=SLVERR)
    good = frames_for(rng, code, 2, 4.0)
    bad = frames_for(rng, code, 2, -1.0)
    specs = [(0, 1, False, good[0]), (0, 1, True, bad[0]),
             (0, 32, False, good[1]), (0, 32, True, bad[1])]
    jobs = case.run_jobs(specs)
    assert jobs[3].result['iterations'] == 32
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
def test_profile_errors(args, rng):
    case = new_case(args, 'test_profile_errors: one malformed profile of each '
                    'kind')
    z = lifting(args, args.zmax)
    weights = cg.trained_weights(rng, case.cfg)
    code = cg.random_code(rng, 3, 10, z)
    loader = Loader(case)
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
