#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# cov_run.py : coverage builds and runs of every testbench
# -----------------------------------------------------------------------------

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
UNIT_DIR = os.path.join(ROOT, 'dv', 'unit')
TB_DIR = os.path.join(ROOT, 'dv', 'tb')
COVER_SV = os.path.join(HERE, 'kvr_cover.sv')
SIM_WRAPPER = os.path.join(HERE, 'cov_sim.sh')
COVER_VLT = os.path.join(HERE, 'cov.vlt')

# Expression points name the internal events of the test plan. They are taken
# from the top-level build only, which keeps the unit builds short.
COVERAGE_FLAGS = ['--coverage-line', '--coverage-user']
TOP_FLAGS = ['--coverage-expr']
SUMMARY = re.compile(r'^(\d+) passed, (\d+) failed$', re.MULTILINE)
ERRORS = re.compile(r'Assertion failed|%Error')
UNIT_TIMEOUT = 600
RAM_TIMEOUT = 120


# =============================================================================
# Makefile variables
# =============================================================================

def make_vars(folder, names, extra=()):
    """Reads variables of a testbench Makefile without running its recipes."""
    rule = 'cov-print: ; @' + ' ; '.join(f"echo '{name}=$({name})'" for name in names)
    command = ['make', '-s', '--no-print-directory', '-C', folder, '--eval', rule,
               'cov-print', *extra]
    out = subprocess.run(command, capture_output=True, text=True)
    if out.returncode != 0:
        raise RuntimeError(f'cannot read variables of {folder}: {out.stderr.strip()}')
    values = {}
    for line in out.stdout.splitlines():
        name, _, value = line.partition('=')
        values[name] = value.split()
    missing = [name for name in names if name not in values]
    if missing:
        raise RuntimeError(f'{folder}: no value for {" ".join(missing)}')
    return values


def absolute(folder, paths):
    return [p if os.path.isabs(p) else os.path.join(folder, p) for p in paths]


def defines(**values):
    return [f'+define+{name}={value}' for name, value in values.items()]


# =============================================================================
# Build and run records
# =============================================================================

class Build:
    def __init__(self, name, folder, command, binary):
        self.name = name
        self.folder = folder
        self.command = command
        self.binary = binary
        self.ok = False


class Run:
    def __init__(self, name, build, args, dat, timeout=UNIT_TIMEOUT):
        self.name = name
        self.build = build
        self.args = args
        self.dat = dat
        self.timeout = timeout


def verilator(flags, folder, binary, sources, jobs, extra=()):
    """Command line of one build, with its own thread count."""
    kept = []
    skip = False
    for flag in flags:
        if skip:
            skip = False
        elif flag in ('-j', '--build-jobs', '--verilate-jobs'):
            skip = True
        else:
            kept.append(flag)
    return ['verilator', *kept, *COVERAGE_FLAGS, '-j', str(jobs), *extra,
            '-Mdir', folder, '-o', binary, COVER_VLT, *sources]


# =============================================================================
# Unit testbenches
# =============================================================================

# Each recipe mirrors the test target of the unit Makefile, whose configuration
# and run lists are read from the Makefile itself.

def unit_cnu(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'CONFIGS', 'SEEDS', 'CODES'])
    builds, runs = [], []
    for config in v['CONFIGS']:
        zmax, app, weight = config.split(':')
        name = f'z{zmax}_a{app}_w{weight}'
        target = os.path.join(out, name)
        build = Build(f'cnu {name}', target, verilator(
            v['VERILATOR_FLAGS'], target, 'tb', absolute(folder, v['SOURCES']),
            jobs, defines(KVR_ZMAX=zmax, KVR_APP_WIDTH=app, KVR_WEIGHT_WIDTH=weight)), 'tb')
        builds.append(build)
        for seed in v['SEEDS']:
            runs.append(Run(f'cnu {name} seed {seed}', build,
                            ['+verilator+rand+reset+2', f'+verilator+seed+{seed}',
                             f'+seed={seed}', f'+codes={v["CODES"][0]}'],
                            f'cnu_{name}_s{seed}.dat'))
    return builds, runs


def unit_csr(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'CONFIGS', 'SEEDS', 'SEED'])
    configs = []
    for config in v['CONFIGS']:
        zmax, width = config.split(':')
        configs.append((f'z{zmax}_w{width}', defines(KVR_ZMAX=zmax, KVR_WEIGHT_WIDTH=width)))
    return seeded_configs('csr', folder, out, jobs, v, configs)


def unit_ram(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'WRAPPERS', 'TILING', 'TB', 'SEEDS'])
    builds, runs = [], []
    for name, extra, sources in (('behav', [], v['WRAPPERS'] + v['TB']),
                                 ('macros', ['+define+KVR_USE_MACROS'],
                                  v['TILING'] + v['WRAPPERS'] + v['TB'])):
        target = os.path.join(out, name)
        build = Build(f'ram {name}', target, verilator(
            v['VERILATOR_FLAGS'], target, 'Vkvr_ram_tb', sources, jobs, extra), 'Vkvr_ram_tb')
        builds.append(build)
        for seed in v['SEEDS']:
            runs.append(Run(f'ram {name} seed {seed}', build,
                            ['+verilator+rand+reset+2', f'+verilator+seed+{seed}'],
                            f'ram_{name}_s{seed}.dat', RAM_TIMEOUT))
    return builds, runs


def unit_rot(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'CONFIGS', 'SEEDS', 'SEED'])
    configs = []
    for config in v['CONFIGS']:
        zmax, app = (part[1:] for part in config.split('_'))
        configs.append((config, defines(KVR_ZMAX=zmax, KVR_APP_WIDTH=app)))
    return seeded_configs('rot', folder, out, jobs, v, configs)


def unit_sched(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'RUNS', 'ZMAXES'])
    builds = {}
    for zmax in v['ZMAXES']:
        target = os.path.join(out, f'z{zmax}')
        builds[zmax] = Build(f'sched z{zmax}', target, verilator(
            v['VERILATOR_FLAGS'], target, 'tb', absolute(folder, v['SOURCES']),
            jobs, defines(KVR_ZMAX=zmax)), 'tb')
    runs = []
    for entry in v['RUNS']:
        zmax, name, seed, check, flip, extra = entry.split(':', 5)
        if zmax not in builds:
            raise ValueError(f'run {entry} names a ZMax without a build')
        args = ['+verilator+rand+reset+2', f'+verilator+seed+{seed}', f'+test={name}',
                f'+seed={seed}', f'+chk_latency={check}', f'+flip_latency={flip}']
        args += ['+' + part for part in extra.split('+') if part]
        runs.append(Run(f'sched z{zmax} {name} seed {seed}', builds[zmax], args,
                        f'sched_z{zmax}_{name}_s{seed}.dat'))
    return list(builds.values()), runs


def unit_wram(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'CONFIGS', 'SEEDS', 'SEED'])
    configs = [(config, defines(KVR_WEIGHT_WIDTH=config[1:])) for config in v['CONFIGS']]
    return seeded_configs('wram', folder, out, jobs, v, configs)


def unit_ingest(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'CONFIGS', 'SEEDS', 'SEED'])
    return seeded_configs('ingest', folder, out, jobs, v,
                          [(f'z{zmax}', defines(KVR_ZMAX=zmax)) for zmax in v['CONFIGS']])


def unit_egress(folder, out, jobs):
    v = make_vars(folder, ['VERILATOR_FLAGS', 'SOURCES', 'CONFIGS', 'SEEDS', 'SEED'])
    configs = []
    for config in v['CONFIGS']:
        zmax, app = config.split(':')
        configs.append((f'z{zmax}_a{app}', defines(KVR_ZMAX=zmax, KVR_APP_WIDTH=app)))
    return seeded_configs('egress', folder, out, jobs, v, configs)


def seeded_configs(unit, folder, out, jobs, v, configs):
    """One build per configuration and one run per seed of the Makefile."""
    seeds = v['SEEDS'] or v['SEED']
    if not seeds:
        raise ValueError(f'no SEEDS or SEED in dv/unit/{unit}/Makefile')
    builds, runs = [], []
    for name, config_defines in configs:
        target = os.path.join(out, name)
        build = Build(f'{unit} {name}', target, verilator(
            v['VERILATOR_FLAGS'], target, 'tb', absolute(folder, v['SOURCES']),
            jobs, config_defines), 'tb')
        builds.append(build)
        for seed in seeds:
            runs.append(Run(f'{unit} {name} seed {seed}', build,
                            ['+verilator+rand+reset+2', f'+verilator+seed+{seed}',
                             f'+seed={seed}'],
                            f'{unit}_{name}_s{seed}.dat'))
    return builds, runs


RECIPES = {'cnu': unit_cnu, 'csr': unit_csr, 'egress': unit_egress, 'ingest': unit_ingest,
           'ram': unit_ram, 'rot': unit_rot, 'sched': unit_sched, 'wram': unit_wram}


# =============================================================================
# Top-level testbench
# =============================================================================

def top_build(out, jobs):
    v = make_vars(TB_DIR, ['VERILATOR_FLAGS', 'CONFIG', 'RTL_F'])
    config = v['CONFIG'][0]
    zmax, app, weight = (part[1:] for part in config.split('_'))
    target = os.path.join(out, config)
    sources = [os.path.join(TB_DIR, 'kvr_tb.vlt'), '-F', v['RTL_F'][0],
               '-F', os.path.join(TB_DIR, 'kvr_tb.f'), COVER_SV]
    command = verilator(v['VERILATOR_FLAGS'], target, 'Vkvr_tb', sources, jobs,
                        TOP_FLAGS + defines(KVR_ZMAX=zmax, KVR_APP_WIDTH=app,
                                            KVR_WEIGHT_WIDTH=weight))
    return Build(f'tb {config}', target, command, 'Vkvr_tb'), config


# =============================================================================
# Execution
# =============================================================================

def run_build(build):
    os.makedirs(build.folder, exist_ok=True)
    log = os.path.join(build.folder, 'build.log')
    start = time.monotonic()
    with open(log, 'w') as handle:
        handle.write(' '.join(shlex.quote(part) for part in build.command) + '\n')
        handle.flush()
        result = subprocess.run(build.command, stdout=handle, stderr=subprocess.STDOUT,
                                cwd=build.folder)
    build.ok = result.returncode == 0 and os.access(
        os.path.join(build.folder, build.binary), os.X_OK)
    seconds = time.monotonic() - start
    return build.ok, f'{seconds:6.1f} s  {log}'


def run_unit(run, dat_dir):
    if not run.build.ok:
        return False, 'build failed'
    dat = os.path.join(dat_dir, run.dat)
    log = os.path.splitext(dat)[0] + '.log'
    command = [os.path.join(run.build.folder, run.build.binary), *run.args,
               f'+verilator+coverage+file+{dat}']
    try:
        result = subprocess.run(command, capture_output=True, text=True,
                                timeout=run.timeout, cwd=dat_dir)
        text = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        text, code = f'time-out after {run.timeout} s\n', -1
    with open(log, 'w') as handle:
        handle.write(text)
    tally = SUMMARY.findall(text)
    if not tally:
        return False, f'no result, see {log}'
    passed, failed = (int(x) for x in tally[-1])
    if failed or code != 0 or ERRORS.search(text):
        return False, f'{passed} passed, {failed} failed, exit {code}, see {log}'
    if not os.path.isfile(dat):
        return False, f'no coverage data {dat}'
    return True, f'{passed} passed'


def run_top(build, config, out, dat_dir, jobs):
    if not build.ok:
        return False, 'build failed'
    env = dict(os.environ, KVR_COV_SIM=os.path.join(build.folder, build.binary),
               KVR_COV_DIR=dat_dir)
    log = os.path.join(out, 'run.log')
    command = [sys.executable, os.path.join(TB_DIR, 'kvr_run.py'), 'test', '--sim', SIM_WRAPPER,
               '--build', out, '--config', config, '--jobs', str(jobs)]
    with open(log, 'w') as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env)
    with open(log) as handle:
        text = handle.read()
    tally = SUMMARY.findall(text)
    if not tally:
        return False, f'no result, see {log}'
    passed, failed = (int(x) for x in tally[-1])
    missing = passed - len([n for n in os.listdir(dat_dir) if n.endswith('.dat')])
    if failed or result.returncode != 0:
        return False, f'{passed} cases passed, {failed} failed, see {log}'
    if missing > 0:
        return False, f'{missing} cases without coverage data'
    return True, f'{passed} cases passed'


def rtl_digest(folder):
    digest = {}
    for name in sorted(os.listdir(folder)):
        with open(os.path.join(folder, name), 'rb') as handle:
            digest[name] = hashlib.sha1(handle.read()).hexdigest()
    return digest


def main(argv=None):
    parser = argparse.ArgumentParser(description='Coverage builds and runs.')
    parser.add_argument('--build', required=True, help='coverage build folder')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--units', help='unit list, by default UNITS of the top Makefile')
    args = parser.parse_args(argv)
    units = args.units.split() if args.units else make_vars(ROOT, ['UNITS'])['UNITS']

    build_root = os.path.abspath(args.build)
    dat_root = os.path.join(build_root, 'dat')
    runs_file = os.path.join(build_root, 'runs.txt')
    results = []

    # A crash before the end must not leave the result list of an older run
    if os.path.exists(runs_file):
        os.remove(runs_file)

    # The report reads exclusions and line numbers from this copy, because
    # the coverage data refer to the sources as they were built
    snapshot = os.path.join(build_root, 'snapshot', 'rtl')
    shutil.rmtree(snapshot, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, 'rtl'), snapshot)
    before = rtl_digest(snapshot)

    # Recipes
    builds, runs = [], []
    top = None
    try:
        top, config = top_build(os.path.join(build_root, 'tb'), args.jobs)
        builds.append(top)
    except RuntimeError as error:
        results.append((False, 'tb', str(error)))
    for unit in units:
        folder = os.path.join(UNIT_DIR, unit)
        if not os.path.isfile(os.path.join(folder, 'Makefile')):
            results.append((False, f'unit {unit}', f'no testbench in dv/unit/{unit}'))
            continue
        if unit not in RECIPES:
            results.append((False, f'unit {unit}', 'no coverage recipe in cov_run.py'))
            continue
        try:
            unit_builds, unit_runs = RECIPES[unit](
                folder, os.path.join(build_root, 'unit', unit), 2)
        except (RuntimeError, ValueError) as error:
            results.append((False, f'unit {unit}', str(error)))
            continue
        builds += unit_builds
        runs += unit_runs

    unit_dat = os.path.join(dat_root, 'unit')
    top_dat = os.path.join(dat_root, 'tb')
    for folder in (unit_dat, top_dat):
        os.makedirs(folder, exist_ok=True)
        for name in os.listdir(folder):
            os.remove(os.path.join(folder, name))

    # Runs start as soon as their build is done. The top-level build goes
    # first because its cases take longest.
    def report(ok, kind, name, detail):
        print(f'{"pass" if ok else "FAIL"} {kind:5s} {name:24s} {detail}', flush=True)
        results.append((ok, f'{kind} {name}', detail))

    workers = max(1, args.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(workers) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as run_pool:
        pending = {build_pool.submit(run_build, build): build for build in builds}
        started = []
        for future in concurrent.futures.as_completed(pending):
            build = pending[future]
            ok, detail = future.result()
            report(ok, 'build', build.name, detail)
            if build is top:
                started.append((f'tb {config}', run_pool.submit(
                    run_top, top, config, os.path.join(build_root, 'tb'), top_dat,
                    max(1, args.jobs - 2))))
            for run in runs:
                if run.build is build:
                    started.append((run.name, run_pool.submit(run_unit, run, unit_dat)))
        for name, future in started:
            ok, detail = future.result()
            report(ok, 'run', name, detail)

    after = rtl_digest(os.path.join(ROOT, 'rtl'))
    changed = sorted(name for name, value in after.items() if before.get(name) != value)
    for name in changed:
        report(False, 'rtl', name, 'changed during the run, so line numbers may not match')

    with open(runs_file, 'w') as handle:
        for ok, name, detail in results:
            handle.write(f'{"pass" if ok else "FAIL"} | {name} | {detail}\n')
    passed = sum(1 for ok, _, _ in results if ok)
    print(f'{passed} passed, {len(results) - passed} failed')
    return 0 if passed == len(results) else 1


if __name__ == '__main__':
    sys.exit(main())
