#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# accuracy.py : symbol error ratio against the floating-point BPS
# -----------------------------------------------------------------------------

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_bps_model as km  # noqa: E402
from kvr_bps_channel import make_bursts  # noqa: E402
from kvr_bps_float import float_bps  # noqa: E402
from kvr_bps_model import BpsConfig, BpsModel, BpsRegs, InBeat  # noqa: E402

# =============================================================================
# Settings
# =============================================================================

LENGTH        = 4096
HALF_WINDOW   = 15
PERIOD        = 32
LINEWIDTH     = 2e-5
XY_PHASE      = 0.7
CHANNEL_SEED  = 2031
TARGET_FLOAT  = 1e-2
LIMIT_FACTOR  = 1.1
SNR_RANGE     = (14.0, 30.0)
SEARCH_STEPS  = 14


class Experiment:
    def __init__(self, cfg, bursts):
        self.cfg = cfg
        self.bursts = bursts
        self.scale = 1 << (cfg.sample_width - 8)
        self.regs = BpsRegs.reset(cfg)
        self.regs.half_window = min(HALF_WINDOW, cfg.max_half_window)

    def channel(self, snr_db):
        return make_bursts(CHANNEL_SEED, self.bursts, LENGTH, snr_db=snr_db,
                           linewidth_time=LINEWIDTH, xy_phase=XY_PHASE, period=PERIOD,
                           seed_x=self.regs.seed_x, seed_y=self.regs.seed_y,
                           sample_width=self.cfg.sample_width)

    def float_ser(self, snr_db, unrounded=False):
        """The floating-point BPS sees the block's own input samples unless unrounded."""
        ch = self.channel(snr_db)
        errors = 0
        for burst in range(self.bursts):
            for pol, seed in enumerate((self.regs.seed_x, self.regs.seed_y)):
                if unrounded:
                    symbols = ch.received[burst, pol]
                else:
                    pair = ch.containers[burst, :, 2 * pol:2 * pol + 2]
                    samples = km.saturate_input(self.cfg, pair)
                    symbols = samples[:, 0] + 1j * samples[:, 1]
                levels = float_bps(symbols, self.cfg.phases,
                                   self.regs.half_window, PERIOD, seed, scale=self.scale)[0]
                sent = ch.sent[burst, :, 2 * pol:2 * pol + 2]
                errors += int(np.count_nonzero(np.any(levels != sent, axis=1)))
        return errors / (2 * self.bursts * LENGTH)

    def find_snr(self):
        """Bisection in dB on the log of the floating-point error ratio."""
        low, high = SNR_RANGE
        for _ in range(SEARCH_STEPS):
            middle = 0.5 * (low + high)
            if self.float_ser(middle) > TARGET_FLOAT:
                low = middle
            else:
                high = middle
        return round(0.5 * (low + high), 3)


def ser_of(levels, sent):
    """Error ratio of (bursts, length, 4) level indices, one symbol per polarization."""
    wrong = np.any(levels.reshape(-1, 2, 2) != sent.reshape(-1, 2, 2), axis=2)
    return float(np.mean(wrong))


def config_of(args):
    return BpsConfig(phases=args.phases, per_cycle=args.per_cycle,
                     sample_width=args.sample_width, dist_width=args.dist_width,
                     max_half_window=args.max_half_window)


# =============================================================================
# Commands
# =============================================================================

def command_build(args):
    cfg = config_of(args)
    experiment = Experiment(cfg, args.bursts)
    snr = experiment.find_snr() if args.snr is None else args.snr
    float_ser = experiment.float_ser(snr)
    unrounded_ser = experiment.float_ser(snr, unrounded=True)
    ch = experiment.channel(snr)

    beats = []
    for burst in range(args.bursts):
        rows = ch.containers[burst]
        part = [InBeat(*[int(v) for v in row]) for row in rows]
        part[0].start = True
        part[-1].last = True
        beats += part
    result = BpsModel(cfg).run(beats, [experiment.regs])
    model_levels = np.array([km.tuser_fields(b.tuser)['levels'] for b in result.beats])
    model_ser = ser_of(model_levels, ch.sent)

    os.makedirs(args.case, exist_ok=True)
    regs = experiment.regs
    with open(os.path.join(args.case, 'script.txt'), 'w') as handle:
        handle.write('# symbol error ratio run, written by accuracy.py\n')
        handle.write(f'wr {0x08:02x} {regs.half_window:08x} 0\n')
        handle.write(f'wr {0x0C:02x} {PERIOD:08x} 0\n')
        handle.write('traffic 0 0\n')
        for beat in beats:
            handle.write(f'in {int(beat.start):x} {int(beat.last):x} {beat.tdata():016x}\n')
        for beat in result.beats:
            handle.write(f'out {int(beat.tlast):x} {beat.tuser:010x} {beat.tdata:016x}\n')
        handle.write('drain\n')
        handle.write(f'rd 44 {len(beats):08x} ffffffff 0\n')
    np.save(os.path.join(args.case, 'sent.npy'), ch.sent)
    summary = {'snr_db': snr, 'float_ser': float_ser, 'unrounded_ser': unrounded_ser,
               'model_ser': model_ser,
               'bursts': args.bursts, 'length': LENGTH}
    with open(os.path.join(args.case, 'summary.json'), 'w') as handle:
        json.dump(summary, handle, indent=2)
    print(f'accuracy: Es/N0 {snr:.3f} dB, floating-point SER {float_ser:.3e} '
          f'({unrounded_ser:.3e} before input rounding), fixed-point model SER {model_ser:.3e}')
    return 0


def command_report(args):
    with open(os.path.join(args.case, 'summary.json')) as handle:
        summary = json.load(handle)
    sent = np.load(os.path.join(args.case, 'sent.npy'))
    levels = []
    try:
        with open(args.dump) as handle:
            for line in handle:
                word = int(line.split()[2], 16)
                tuser = (word >> 64) & ((1 << 40) - 1)
                levels.append(km.tuser_fields(tuser)['levels'])
    except (OSError, IndexError, ValueError) as error:
        print(f'accuracy: FAIL cannot read the beat dump ({error})')
        return 1
    if len(levels) != sent.shape[0] * sent.shape[1]:
        print(f'accuracy: FAIL {len(levels)} beats in the dump, '
              f'{sent.shape[0] * sent.shape[1]} expected')
        return 1
    rtl_ser = ser_of(np.array(levels), sent)
    limit = LIMIT_FACTOR * summary['float_ser']
    verdict = 'met' if rtl_ser <= limit else 'MISSED'
    print(f'accuracy: Es/N0 {summary["snr_db"]:.3f} dB, floating-point SER '
          f'{summary["float_ser"]:.3e}, RTL SER {rtl_ser:.3e}, limit {limit:.3e} ({verdict}), '
          f'fixed-point model SER {summary["model_ser"]:.3e}, floating-point SER before '
          f'input rounding {summary["unrounded_ser"]:.3e}')
    return 0 if rtl_ser <= limit else 1


def main(argv=None):
    parser = argparse.ArgumentParser(description='SER of the RTL against the floating-point BPS.')
    parser.add_argument('command', choices=['build', 'report'])
    parser.add_argument('case')
    parser.add_argument('--dump')
    parser.add_argument('--bursts', type=int, default=64)
    parser.add_argument('--snr', type=float, help='skip the search and use this Es/N0')
    parser.add_argument('--phases', type=int, default=32)
    parser.add_argument('--per-cycle', type=int, default=8)
    parser.add_argument('--sample-width', type=int, default=8)
    parser.add_argument('--dist-width', type=int, default=6)
    parser.add_argument('--max-half-window', type=int, default=31)
    args = parser.parse_args(argv)
    return command_build(args) if args.command == 'build' else command_report(args)


if __name__ == '__main__':
    sys.exit(main())
