#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# accuracy.py : error-rate point of the 8 x 40 code
# -----------------------------------------------------------------------------

import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_codegen as cg  # noqa: E402
from kvr_case import Case, beats_of  # noqa: E402
from kvr_float import decode_float  # noqa: E402
from kvr_model import Config, decode  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

FRAMES       = 4000
TARGET_FLOAT = 0.05
LIMIT_RTL    = 0.075
ITERATIONS   = 10
CODE_SEED    = 2027
WEIGHT_SEED  = 2028
NOISE_SEED   = 2029


class Experiment:
    def __init__(self, frames, cfg):
        self.cfg = cfg
        z = min(128, cfg.zmax)
        self.code = cg.throughput_code(np.random.default_rng(CODE_SEED), z)
        self.profile = cg.make_profile(self.code, 0)
        self.weights, self.offsets = cg.trained_weights(
            np.random.default_rng(WEIGHT_SEED), cfg)

        # one draw of bits and unit noise, scaled per Eb/N0
        rng = np.random.default_rng(NOISE_SEED)
        k = self.code.info_cols * z
        self.info = rng.integers(0, 2, size=(frames, k), dtype=np.uint8)
        self.words = cg.encode(self.code, self.info)
        self.noise = rng.standard_normal(self.words.shape)

    def llr(self, ebn0_db):
        rate = self.code.rate
        sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
        received = 1.0 - 2.0 * self.words + sigma * self.noise
        return cg.LLR_SCALE * 2.0 * received / sigma ** 2

    def float_fer(self, ebn0_db):
        bits, _, _ = decode_float(self.profile, self.weights, self.offsets,
                                  self.llr(ebn0_db), ITERATIONS, True,
                                  self.cfg)
        return np.mean(np.any(bits != self.info, axis=1))

    def fixed(self, ebn0_db):
        containers = cg.quantize(self.llr(ebn0_db))
        result = decode(self.profile, self.weights, self.offsets, containers,
                        ITERATIONS, True, self.cfg)
        fer = np.mean(np.any(result.bits != self.info, axis=1))
        return containers, result, fer

    def search(self, low=2.0, high=4.0, steps=12):
        """Bisection for the float error rate of TARGET_FLOAT."""
        best = None
        for _ in range(steps):
            middle = 0.5 * (low + high)
            fer = self.float_fer(middle)
            print(f'  Eb/N0 {middle:.4f} dB: float FER {fer:.4f}', flush=True)
            if best is None or abs(fer - TARGET_FLOAT) < abs(best[1] -
                                                             TARGET_FLOAT):
                best = (middle, fer)
            if fer > TARGET_FLOAT:
                low = middle
            else:
                high = middle
        return best


# =============================================================================
# Build
# =============================================================================

def build(args):
    cfg = Config(args.zmax, args.app_width, args.weight_width)
    experiment = Experiment(args.frames, cfg)
    label = 'full' if args.frames == FRAMES else 'short CI check'
    print(f'accuracy ({label}): {args.frames} frames, 8 x 40 code, '
          f'Z {experiment.code.z}, {ITERATIONS} iterations with ET')
    ebn0, float_fer = experiment.search()
    containers, result, fixed_fer = experiment.fixed(ebn0)
    print(f'Eb/N0 {ebn0:.4f} dB: float FER {float_fer:.4f}, '
          f'fixed-point FER {fixed_fer:.4f}')

    case = Case(cfg, f'accuracy: {args.frames} frames at Eb/N0 {ebn0:.4f} dB')
    case.load_profile(0, experiment.profile, experiment.weights,
                      experiment.offsets, ITERATIONS)
    specs = [(0, ITERATIONS, True, beats_of(row)) for row in containers]
    case.run_jobs(specs)
    case.finish()
    case.write(args.outdir)
    summary = {'frames': args.frames, 'ebn0_db': ebn0,
               'float_fer': float_fer, 'fixed_fer': fixed_fer,
               'short': args.frames != FRAMES, 'zmax': cfg.zmax,
               'app_width': cfg.app_width, 'weight_width': cfg.weight_width}
    with open(os.path.join(args.outdir, 'accuracy.json'), 'w') as handle:
        json.dump(summary, handle, indent=2)
    np.save(os.path.join(args.outdir, 'info.npy'),
            np.packbits(experiment.info, axis=1))
    return 0 if fixed_fer <= LIMIT_RTL else 1


# =============================================================================
# Report
# =============================================================================

def read_dump(path, frames, k):
    """Decided bits of every frame from the received beats."""
    per_frame = (k + 63) // 64 + 1
    beats = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                beats.append(int(fields[2], 16))
    if len(beats) != frames * per_frame:
        raise ValueError(f'{len(beats)} beats in {path}, '
                         f'{frames * per_frame} expected')
    bits = np.zeros((frames, k), dtype=np.uint8)
    for f in range(frames):
        words = beats[f * per_frame:(f + 1) * per_frame - 1]
        raw = b''.join(w.to_bytes(8, 'little') for w in words)
        unpacked = np.unpackbits(np.frombuffer(raw, dtype=np.uint8),
                                 bitorder='little')
        bits[f] = unpacked[:k]
    return bits


def report(args):
    with open(os.path.join(args.outdir, 'accuracy.json')) as handle:
        summary = json.load(handle)
    frames = summary['frames']
    info = np.unpackbits(np.load(os.path.join(args.outdir, 'info.npy')),
                         axis=1)
    with open(args.log) as handle:
        log = handle.read()
    statuses = len(re.findall(r'^status ', log, re.MULTILINE))
    tally = re.findall(r'^(\d+) passed, (\d+) failed', log, re.MULTILINE)
    label = 'short CI check' if summary['short'] else 'full'
    print(f'accuracy ({label}): {frames} frames at Eb/N0 '
          f'{summary["ebn0_db"]:.4f} dB')
    print(f'float FER {summary["float_fer"]:.4f} '
          f'(target {TARGET_FLOAT:.3f})')

    if args.dump:
        k = info.shape[1] // 8 * 8
        bits = read_dump(args.dump, frames, k)
        rtl_fer = np.mean(np.any(bits != info[:, :k], axis=1))
        source = 'received beats'
    elif tally and int(tally[-1][1]) == 0 and statuses == frames:
        rtl_fer = summary['fixed_fer']
        source = 'bit-exact run, model error rate'
    else:
        print('RTL FER unknown: the run failed or is incomplete '
              f'({statuses} of {frames} status beats)')
        return 1
    verdict = 'pass' if rtl_fer <= LIMIT_RTL else 'FAIL'
    print(f'RTL FER {rtl_fer:.4f} from {source} '
          f'(limit {LIMIT_RTL:.3f}): {verdict}')
    return 0 if rtl_fer <= LIMIT_RTL else 1


def main(argv=None):
    parser = argparse.ArgumentParser(
        description='Float against fixed-point error rate on the 8 x 40 code.')
    sub = parser.add_subparsers(dest='command', required=True)
    make = sub.add_parser(
        'build', help='find the 5%% float point and write the case for it')
    make.add_argument('outdir')
    make.add_argument('--frames', type=int, default=FRAMES)
    make.add_argument('--zmax', type=int, default=128)
    make.add_argument('--app-width', type=int, default=8)
    make.add_argument('--weight-width', type=int, default=6)
    check = sub.add_parser(
        'report', help='error rates from the testbench run of that case')
    check.add_argument('outdir')
    check.add_argument('log', help='testbench log of the case')
    check.add_argument('--dump', help='received beats, one "LAST KEEP DATA" '
                       'line each')
    args = parser.parse_args(argv)
    return build(args) if args.command == 'build' else report(args)


if __name__ == '__main__':
    sys.exit(main())
