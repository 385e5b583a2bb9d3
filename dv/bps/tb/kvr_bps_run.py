#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_bps_run.py : generates and runs the Kinvara-BPS cases
# -----------------------------------------------------------------------------

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, 'kvr_bps_cases.py')
ACCURACY = os.path.join(os.path.dirname(HERE), 'model', 'accuracy.py')

# =============================================================================
# Settings
# =============================================================================

# Source gap and sink stall percentages, taken in turn
TRAFFIC      = [(0, 0), (20, 20), (50, 0), (0, 50), (30, 70), (10, 10)]
MODEL_SEEDS  = (1, 2)
SINGLE_SEED  = ('index_saturation',)
RUN_TIMEOUT  = 900
PERF_SYMBOLS = 4096
PERF_HALF    = 15
PERF_SLACK   = 16

SUMMARY = re.compile(r'^(\d+) passed, (\d+) failed', re.MULTILINE)
STATUS  = re.compile(r'^status ([0-9a-f]+) (\d+)', re.MULTILINE)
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


def case_names():
    out = subprocess.run([sys.executable, CASES, 'list'], check=True,
                         capture_output=True, text=True).stdout
    return out.split()


# =============================================================================
# Generation and runs
# =============================================================================

class Run:
    def __init__(self, name, model_seed, seed, gap, stall, folder=None, extra=()):
        self.name = name
        self.model_seed = model_seed
        self.seed = seed
        self.gap = gap
        self.stall = stall
        self.folder = folder
        self.extra = list(extra)
        self.label = f'{name}-m{model_seed}' if model_seed else name

    def log_name(self):
        return f'{self.label}-s{self.seed}-g{self.gap}-k{self.stall}.log'


def generate(run, config, cases):
    if run.folder is not None:
        return None
    run.folder = os.path.join(cases, run.label)
    command = [sys.executable, CASES, run.name, run.folder,
               '--seed', str(run.model_seed)] + config_args(config)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        return f'kvr_bps_cases.py {run.name} failed:\n{result.stderr.strip()}'
    return None


def simulate(run, sim, logs):
    log = os.path.join(logs, run.log_name())
    command = [sim, f'+case={run.folder}', f'+seed={run.seed}',
               f'+src_gap={run.gap}', f'+sink_stall={run.stall}',
               '+verilator+rand+reset+2', f'+verilator+seed+{run.seed}'] + run.extra
    start = time.monotonic()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=RUN_TIMEOUT)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b'').decode(errors='replace')
        text += f'\ntime-out after {RUN_TIMEOUT} s\n'
        code = -1
    seconds = time.monotonic() - start
    with open(log, 'w') as handle:
        handle.write(text)

    # A run passes only with a clean exit and a summary without failures
    tally = SUMMARY.findall(text)
    passed = code == 0 and bool(tally) and int(tally[-1][1]) == 0
    checks = int(tally[-1][0]) if tally else 0
    failures = [line for line in text.splitlines()
                if line.startswith(('FAIL', '%Error', '%Fatal', 'time-out', '[')) ]
    return passed, checks, seconds, failures, log, text


def run_all(runs, args):
    cases = os.path.join(args.build, 'cases', args.config)
    logs = os.path.join(args.build, 'logs', args.config)
    os.makedirs(cases, exist_ok=True)
    os.makedirs(logs, exist_ok=True)
    if not os.access(args.sim, os.X_OK):
        print(f'FAIL simulator {args.sim} missing')
        print(f'0 passed, {len(runs)} failed')
        return 1, []

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        errors = list(pool.map(lambda r: generate(r, args.config, cases), runs))
        ready = [r for r, e in zip(runs, errors) if e is None]
        results = dict(zip(ready, pool.map(lambda r: simulate(r, args.sim, logs), ready)))

    passed = failed = 0
    outputs = []
    for run, error in zip(runs, errors):
        where = f'{run.label:24s} seed {run.seed:<4d} gap {run.gap:<3d} stall {run.stall:<3d}'
        if error is not None:
            failed += 1
            print(f'FAIL {where} {error}')
            continue
        ok, checks, seconds, failures, log, text = results[run]
        outputs.append(text)
        if ok:
            passed += 1
            print(f'pass {where} {checks:7d} checks {seconds:6.1f} s')
        else:
            failed += 1
            print(f'FAIL {where} {checks:7d} checks {seconds:6.1f} s  {log}')
            for line in failures[:6]:
                print(f'     {line}')
    print(f'{args.config}: {passed} passed, {failed} failed')
    return (1 if failed else 0), outputs


# =============================================================================
# Commands
# =============================================================================

def command_test(args):
    names = case_names()
    runs = []
    seeds = range(1, args.model_seeds + 1) if args.model_seeds else MODEL_SEEDS
    for index, name in enumerate(names):
        for model_seed in list(seeds)[:1] if name in SINGLE_SEED else seeds:
            gap, stall = TRAFFIC[(2 * index + model_seed) % len(TRAFFIC)]
            runs.append(Run(name, model_seed, 10 * index + model_seed, gap, stall))
    if args.only:
        runs = [r for r in runs if r.name in args.only.split(',') or r.label == args.only]
    for run in runs:
        run.seed = args.seed if args.seed is not None else run.seed
        run.gap = args.gap if args.gap is not None else run.gap
        run.stall = args.stall if args.stall is not None else run.stall
    if not runs:
        print(f'FAIL no case named {args.only}')
        print('0 passed, 1 failed')
        return 1
    status, outputs = run_all(runs, args)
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
    return run_all(runs, args)[0]


def command_perf(args):
    cycles_per_slot = config_values(args.config)[0] // config_values(args.config)[1]
    target = (PERF_SYMBOLS + PERF_HALF) * cycles_per_slot + PERF_SLACK
    runs = [Run('perf', 1, 1, 0, 0)]
    status, outputs = run_all(runs, args)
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
    status, outputs = run_all(runs, args)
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
    args = parser.parse_args(argv)
    commands = {'test': command_test, 'smoke': command_smoke, 'perf': command_perf,
                'accuracy': command_accuracy}
    return commands[args.command](args)


if __name__ == '__main__':
    sys.exit(main())
