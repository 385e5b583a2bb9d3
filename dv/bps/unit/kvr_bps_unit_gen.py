# -----------------------------------------------------------------------------
# kvr_bps_unit_gen.py : command line of the unit case generators
# -----------------------------------------------------------------------------

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / 'model'))

from kvr_bps_model import BpsConfig  # noqa: E402


def parse_config(name):
    fields = {part[0]: int(part[1:]) for part in name.split('_')}
    return BpsConfig(phases=fields['b'], per_cycle=fields['g'], sample_width=fields['w'],
                     dist_width=fields['d'], max_half_window=fields['n'])


def main(cases, scope, write_case):
    """Writes case --case of cases, made by scope['case_<name>'], to --out."""
    parser = argparse.ArgumentParser()
    parser.add_argument('--config', required=True)
    parser.add_argument('--case')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', type=pathlib.Path)
    parser.add_argument('--list', action='store_true')
    args = parser.parse_args()

    if args.list:
        print(' '.join(cases))
        return
    if args.case not in cases or args.out is None:
        sys.exit(f'gen.py: unknown case {args.case} or no output folder')

    cfg = parse_config(args.config)
    rng = np.random.default_rng(args.seed)
    stimulus = scope['case_' + args.case](cfg, rng)
    write_case(cfg, stimulus, args.out)
