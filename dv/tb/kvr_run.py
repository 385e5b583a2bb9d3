#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_run.py : generates and runs the top-level test cases
# -----------------------------------------------------------------------------

import argparse
import concurrent.futures
import dataclasses
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
MAKE_CASE = os.path.join(ROOT, 'dv', 'model', 'make_case.py')
DIRECTED = os.path.join(ROOT, 'dv', 'tests', 'cases')

# =============================================================================
# Settings
# =============================================================================

# Source gap and sink stall percentages, taken in turn by the CI runs
TRAFFIC = [(0, 0), (20, 20), (50, 0), (0, 50), (30, 70), (10, 10)]
MODEL_SEEDS = (1, 2, 3)
RUN_TIMEOUT = 600
PERF_TARGET = 1800
PERF_SKIP = 2

SUMMARY = re.compile(r'^(\d+) passed, (\d+) failed', re.MULTILINE)
STATUS = re.compile(r'^status ([0-9a-f]+) (\d+)', re.MULTILINE)
FAILURE_MARKS = ('FAIL', '%Error', '%Fatal', 'time-out')


def config_args(config):
    zmax, app, weight = (int(part[1:]) for part in config.split('_'))
    return ['--zmax', str(zmax), '--app-width', str(app),
            '--weight-width', str(weight)]


def named_tests(script=MAKE_CASE):
    out = subprocess.run([sys.executable, script, 'list'], check=True,
                         capture_output=True, text=True).stdout
    return out.split()


# =============================================================================
# Case generation and runs
# =============================================================================

@dataclasses.dataclass
class Bench:
    script: str
    options: object
    timeout: int
    failure_marks: tuple
    label_width: int
    check_width: int
    config_in_summary: bool


DECODER = Bench(MAKE_CASE, config_args, RUN_TIMEOUT, FAILURE_MARKS, 32, 6, False)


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


def generate(run, config, cases, bench=DECODER, reuse=False):
    if run.folder is not None:
        return None
    run.folder = os.path.join(cases, run.label)

    # A case folder appears only once it is complete, so builds that share
    # a case folder (reuse) take a finished case or make their own
    if os.path.isdir(run.folder):
        if reuse:
            return None
        shutil.rmtree(run.folder)
    scratch = f'{run.folder}.{os.getpid()}.{threading.get_ident()}'
    shutil.rmtree(scratch, ignore_errors=True)
    command = [sys.executable, bench.script, run.name, scratch,
               '--seed', str(run.model_seed)] + bench.options(config)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        shutil.rmtree(scratch, ignore_errors=True)
        script = os.path.basename(bench.script)
        return f'{script} {run.name} failed:\n{result.stderr.strip()}'
    try:
        os.rename(scratch, run.folder)
    except OSError:
        shutil.rmtree(scratch, ignore_errors=True)
        if not os.path.isdir(run.folder):
            return f'case folder {run.folder} not created'
    return None


def simulate(run, sim, logs, bench=DECODER):
    log = os.path.join(logs, run.log_name())
    command = [sim, f'+case={run.folder}', f'+seed={run.seed}',
               f'+src_gap={run.gap}', f'+sink_stall={run.stall}',
               '+verilator+rand+reset+2', f'+verilator+seed+{run.seed}'] + run.extra
    start = time.monotonic()
    try:
        result = subprocess.run(command, capture_output=True, text=True,
                                timeout=bench.timeout)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b'').decode(errors='replace')
        text += f'\ntime-out after {bench.timeout} s\n'
        code = -1
    seconds = time.monotonic() - start
    with open(log, 'w') as handle:
        handle.write(text)

    # A run passes only with a clean exit and a summary without failures
    tally = SUMMARY.findall(text)
    passed = code == 0 and bool(tally) and int(tally[-1][1]) == 0
    checks = int(tally[-1][0]) if tally else 0
    failures = [line for line in text.splitlines()
                if line.startswith(bench.failure_marks)]
    return passed, checks, seconds, failures, log, text


def run_all(runs, args, bench=DECODER):
    # Only the Kinvara-BPS runner has these options
    reuse = bool(getattr(args, 'cases', None))
    fail_fast = getattr(args, 'fail_fast', False)
    cases = os.path.join(args.cases if reuse else os.path.join(args.build, 'cases'), args.config)
    logs = os.path.join(args.build, 'logs', args.config)
    os.makedirs(cases, exist_ok=True)
    os.makedirs(logs, exist_ok=True)
    if not os.access(args.sim, os.X_OK):
        print(f'FAIL simulator {args.sim} missing')
        print(f'0 passed, {len(runs)} failed')
        return 1, []

    # With fail_fast, a mutant copy for example, the first failure ends the
    # runs that have not started
    stop = threading.Event()

    def checked(run):
        if stop.is_set():
            return False, 0, 0.0, ['not run after an earlier failure'], '', ''
        result = simulate(run, args.sim, logs, bench)
        if not result[0] and fail_fast:
            stop.set()
        return result

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        errors = list(pool.map(lambda r: generate(r, args.config, cases, bench, reuse), runs))
        ready = [r for r, e in zip(runs, errors) if e is None]
        if fail_fast and len(ready) < len(runs):
            stop.set()
        results = dict(zip(ready, pool.map(checked, ready)))

    passed = failed = 0
    outputs = []
    for run, error in zip(runs, errors):
        where = (f'{run.label:{bench.label_width}s} seed {run.seed:<4d} '
                 f'gap {run.gap:<3d} stall {run.stall:<3d}')
        if error is not None:
            failed += 1
            print(f'FAIL {where} {error}')
            continue
        ok, checks, seconds, failures, log, text = results[run]
        outputs.append(text)
        if ok:
            passed += 1
            print(f'pass {where} {checks:{bench.check_width}d} checks {seconds:6.1f} s')
        else:
            failed += 1
            print(f'FAIL {where} {checks:{bench.check_width}d} checks {seconds:6.1f} s  {log}')
            for line in failures[:6]:
                print(f'     {line}')
    prefix = f'{args.config}: ' if bench.config_in_summary else ''
    print(f'{prefix}{passed} passed, {failed} failed')
    return (1 if failed else 0), outputs


# =============================================================================
# Commands
# =============================================================================

def ci_runs(only):
    runs = []
    tests = named_tests()
    for index, name in enumerate(tests):
        for model_seed in MODEL_SEEDS:
            gap, stall = TRAFFIC[(2 * index + model_seed) % len(TRAFFIC)]
            runs.append(Run(name, model_seed, 10 * index + model_seed, gap, stall))
    if os.path.isdir(DIRECTED):
        for index, name in enumerate(sorted(os.listdir(DIRECTED))):
            folder = os.path.join(DIRECTED, name)
            if os.path.isfile(os.path.join(folder, 'script.txt')):
                gap, stall = TRAFFIC[index % len(TRAFFIC)]
                runs.append(Run(name, 0, 500 + index, gap, stall, folder))
    if only:
        runs = [r for r in runs if r.name == only or r.label == only]
    return runs


def apply_options(runs, args):
    for run in runs:
        run.seed = args.seed if args.seed is not None else run.seed
        run.gap = args.gap if args.gap is not None else run.gap
        run.stall = args.stall if args.stall is not None else run.stall
    if not runs:
        print(f'FAIL no case named {args.only}')
        print('0 passed, 1 failed')
    return bool(runs)


def command_test(args):
    runs = ci_runs(args.only)
    if not apply_options(runs, args):
        return 1
    return run_all(runs, args)[0]


def command_smoke(args):
    names = args.only.split(',') if args.only else ['smoke']
    runs = [Run(name, 1, 7 + index, 20, 20) for index, name in enumerate(names)]
    return run_all(runs, args)[0]


def command_perf(args):
    runs = [Run('perf', 1, 1, 0, 0)]
    status, outputs = run_all(runs, args)
    if not outputs:
        return 1
    # Frames are back to back only between two marks of one group
    groups = [[]]
    for line in outputs[0].splitlines():
        if line.startswith('mark '):
            groups.append([])
        match = STATUS.match(line)
        if match:
            groups[-1].append(int(match.group(2)))
    gaps = []
    for cycles in groups:
        gaps += [b - a for a, b in zip(cycles, cycles[1:])][PERF_SKIP - 1:]
    if not gaps:
        print('perf: too few back-to-back frames to measure')
        return 1
    # The target holds for every frame, so the worst interval decides
    average = sum(gaps) / len(gaps)
    worst = max(gaps)
    met = worst <= PERF_TARGET
    print(f'perf: {average:.1f} cycles per frame on average, worst {worst}, over '
          f'{len(gaps)} back-to-back frames (target {PERF_TARGET} for every frame, '
          f'{"met" if met else "MISSED"})')
    return status or (0 if met else 1)


def main(argv=None):
    parser = argparse.ArgumentParser(description='Run top-level test cases.')
    parser.add_argument('command', choices=['test', 'perf', 'smoke'])
    parser.add_argument('--sim', required=True, help='Verilator model of kvr_tb')
    parser.add_argument('--build', required=True, help='folder for cases and logs')
    parser.add_argument('--config', default='z128_a8_w6')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--only', help='run only this case')
    parser.add_argument('--seed', type=int)
    parser.add_argument('--gap', type=int)
    parser.add_argument('--stall', type=int)
    args = parser.parse_args(argv)
    commands = {'test': command_test, 'perf': command_perf, 'smoke': command_smoke}
    return commands[args.command](args)


if __name__ == '__main__':
    sys.exit(main())
