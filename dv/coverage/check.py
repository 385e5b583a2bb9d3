#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check.py : coverage targets on the lcov summary and annotated sources
# -----------------------------------------------------------------------------

import argparse
import collections
import os
import re
import sys

TARGET = 90.0
SUMMARY = re.compile(r'^\s*(lines|branches)\.+: ([\d.]+)% \((\d+) of (\d+) ', re.MULTILINE)
POINT = re.compile(r'^[+-](\d+)\s+point: type=(\S+) comment=(.*) hier=(\S*)$')
COUNT = re.compile(r'^[ %~]\d+ ')
PLAN_NAME = re.compile(r'``(cov_\w+)``')


def read_points(folder):
    """Points of the annotated sources as (file, source line, type, comment, hier, count).

    A point that spans several lines is listed under each of them.
    """
    points = []
    for name in sorted(os.listdir(folder)):
        source = ''
        with open(os.path.join(folder, name), errors='replace') as handle:
            for line in handle:
                match = POINT.match(line)
                if match:
                    count, kind, comment, hier = match.groups()
                    points.append((name, source, kind, comment, hier, int(count)))
                elif line.startswith(('+', '-')):
                    sys.exit(f'{name}: cannot read point "{line.strip()}"')
                else:
                    source = COUNT.sub('', line, count=1)
    return points


def matcher(text):
    if not text:
        return lambda value: True
    if len(text) > 2 and text.startswith('/') and text.endswith('/'):
        pattern = re.compile(text[1:-1])
        return lambda value: bool(pattern.search(value))
    return lambda value: value == text


def read_list(path):
    """Rows of name | file[:/line pattern/] | point comment."""
    rows = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if not raw.strip() or raw.lstrip().startswith('#'):
                continue
            fields = [field.strip() for field in raw.split(' | ', 2)]
            if len(fields) != 3 or not all(fields):
                sys.exit(f'{path}:{number}: expected "name | file | point"')
            name, where, comment = fields
            file, _, anchor = where.partition(':')
            rows[name] = (os.path.basename(file), matcher(anchor), matcher(comment))
    return rows


def main():
    parser = argparse.ArgumentParser(description='Checks the coverage targets.')
    parser.add_argument('--summary', required=True, help='output of lcov --summary')
    parser.add_argument('--annotated', required=True, help='verilator_coverage --annotate folder')
    parser.add_argument('--points', required=True, help='RTL cover point list')
    parser.add_argument('--plan', required=True, help='test plan naming the cover points')
    args = parser.parse_args()
    failed = 0

    def check(ok, text):
        nonlocal failed
        failed += not ok
        print(f'{"pass" if ok else "FAIL"} {text}')

    # Line and branch figures
    with open(args.summary) as handle:
        figures = {kind: values for kind, *values in SUMMARY.findall(handle.read())}
    for kind in ('lines', 'branches'):
        if kind not in figures:
            check(False, f'{kind}: no figure in {args.summary}')
            continue
        # The printed percentage is rounded, so the target is checked on the counts
        percent, hit, total = figures[kind]
        check(int(total) > 0 and 100 * int(hit) >= TARGET * int(total),
              f'{kind}: {percent}% ({hit} of {total}), target {TARGET:.0f}%')

    # Cover points of the test plan
    points = read_points(args.annotated)
    rtl_points = read_list(args.points)
    with open(args.plan) as handle:
        names = list(dict.fromkeys(PLAN_NAME.findall(handle.read())))
    check(bool(names), f'{len(names)} cover points named in {os.path.basename(args.plan)}')
    found = collections.defaultdict(set)
    for file, source, kind, comment, hier, count in points:
        if kind == 'user' and comment.startswith('cov_'):
            found[comment].add((file, comment, hier, count))
        for name, (where, anchor, expression) in rtl_points.items():
            if kind != 'user' and file == where and anchor(source) and expression(comment):
                found[name].add((file, comment, hier, count))
    for name in names:
        hits = sum(point[-1] for point in found[name])
        if not found[name]:
            check(False, f'{name}: not in the coverage data')
        else:
            check(hits > 0, f'{name}: hit {hits} times in {len(found[name])} points')
    for name in sorted(set(found) - set(names)):
        print(f'note {name} is not in the test plan')

    print(f'coverage: {"FAILED" if failed else "met"}, {failed} checks failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
