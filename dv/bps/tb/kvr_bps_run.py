#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_bps_run.py : generates and runs the Kinvara-BPS cases
# -----------------------------------------------------------------------------

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, 'kvr_bps_cases.py')
ACCURACY = os.path.join(os.path.dirname(HERE), 'model', 'accuracy.py')

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(HERE)), 'tb'))
from kvr_run import (STATUS, TRAFFIC, Bench, FAILURE_MARKS, Run,
                     apply_options, named_tests, run_all)

# =============================================================================
# Settings
# =============================================================================

MODEL_SEEDS  = (1, 2)
SINGLE_SEED  = ('index_saturation',)
RUN_TIMEOUT  = 900
PERF_SYMBOLS = 4096
PERF_HALF    = 15
PERF_SLACK   = 16

COVER   = re.compile(r'^cover (\w+) (\d+)', re.MULTILINE)
FIELDS  = ('b', 'g', 'w', 'd', 'n')
OPTIONS = ('--phases', '--per-cycle', '--sample-width', '--dist-width', '--max-half-window')


def config_values(config):
    values = dict((part[0], int(part[1:])) for part in config.split('_'))
    return [values[name] for name in FIELDS]


def config_args(config):
    args = []
    for option, value in zip(OPTIONS, config_values(config)):
        args += [option, str(value)]
    return args


# Assertion messages of the checkers start with a bracket
BPS = Bench(CASES, config_args, RUN_TIMEOUT, FAILURE_MARKS + ('[',), 24, 7, True)


# =============================================================================
# Commands
# =============================================================================

def command_test(args):
    names = named_tests(CASES)
    runs = []
    seeds = range(1, args.model_seeds + 1) if args.model_seeds else MODEL_SEEDS
    for index, name in enumerate(names):
        for model_seed in list(seeds)[:1] if name in SINGLE_SEED else seeds:
            gap, stall = TRAFFIC[(2 * index + model_seed) % len(TRAFFIC)]
            runs.append(Run(name, model_seed, 10 * index + model_seed, gap, stall))
    if args.only:
        runs = [r for r in runs if r.name in args.only.split(',') or r.label == args.only]
    if not apply_options(runs, args):
        return 1
    status, outputs = run_all(runs, args, BPS)
    return status if args.only else status | check_cover(outputs)


def check_cover(outputs):
    """Every port cover point must be hit by some run of the full set."""
    totals = {}
    for text in outputs:
        for name, count in COVER.findall(text):
            totals[name] = totals.get(name, 0) + int(count)
    if not totals:
        print('cover: FAIL no cover report in any run')
        return 1
    missed = [name for name, count in totals.items() if count == 0]
    print('cover: ' + ', '.join(f'{name} {count}' for name, count in totals.items()))
    if missed:
        print(f'cover: FAIL never hit: {", ".join(missed)}')
        return 1
    print(f'cover: all {len(totals)} points hit')
    return 0


def command_smoke(args):
    names = args.only.split(',')
    runs = [Run(name, 1, 7 + index, *TRAFFIC[(index + 1) % len(TRAFFIC)])
            for index, name in enumerate(names)]
    return run_all(runs, args, BPS)[0]


def command_perf(args):
    cycles_per_slot = config_values(args.config)[0] // config_values(args.config)[1]
    target = (PERF_SYMBOLS + PERF_HALF) * cycles_per_slot + PERF_SLACK
    runs = [Run('perf', 1, 1, 0, 0)]
    status, outputs = run_all(runs, args, BPS)
    if not outputs:
        return 1
    lasts = [int(m.group(2)) for m in STATUS.finditer(outputs[0])]
    spans = [b - a for a, b in zip(lasts, lasts[1:])]
    if not spans:
        print('perf: FAIL too few bursts to measure')
        return 1
    worst = max(spans)
    verdict = 'met' if worst <= target else 'MISSED'
    print(f'perf: {sum(spans) / len(spans):.1f} cycles per burst on average, worst {worst}, '
          f'over {len(spans)} back-to-back bursts (target {target}, {verdict})')
    return status or (0 if worst <= target else 1)


def command_accuracy(args):
    folder = os.path.join(args.build, 'accuracy')
    os.makedirs(folder, exist_ok=True)
    case = os.path.join(folder, 'case')
    dump = os.path.join(folder, 'beats.txt')
    built = subprocess.run([sys.executable, ACCURACY, 'build', case,
                            '--bursts', str(args.bursts)] + config_args(args.config))
    if built.returncode != 0:
        print('accuracy: FAIL case not built')
        return 1
    runs = [Run('accuracy', 0, 1, 0, 0, folder=case, extra=[f'+dump={dump}', '+watchdog=400000'])]
    status, outputs = run_all(runs, args, BPS)
    report = subprocess.run([sys.executable, ACCURACY, 'report', case, '--dump', dump]
                            + config_args(args.config))
    return 1 if status or report.returncode else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description='Run Kinvara-BPS top-level cases.')
    parser.add_argument('command', choices=['test', 'smoke', 'perf', 'accuracy'])
    parser.add_argument('--sim', required=True, help='Verilator model of kvr_bps_tb')
    parser.add_argument('--build', required=True, help='folder for cases and logs')
    parser.add_argument('--config', default='b32_g8_w8_d6_n31')
    parser.add_argument('--jobs', type=int, default=4)
    parser.add_argument('--only', help='cases to run, joined by commas')
    parser.add_argument('--seed', type=int)
    parser.add_argument('--gap', type=int)
    parser.add_argument('--stall', type=int)
    parser.add_argument('--model-seeds', type=int, help='run model seeds 1 to this')
    parser.add_argument('--bursts', type=int, default=64)
    parser.add_argument('--cases', help='shared case folder, whose finished cases are reused')
    parser.add_argument('--fail-fast', action='store_true', help='stop at the first failed run')
    args = parser.parse_args(argv)
    commands = {'test': command_test, 'smoke': command_smoke, 'perf': command_perf,
                'accuracy': command_accuracy}
    return commands[args.command](args)


if __name__ == '__main__':
    sys.exit(main())
