#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# report.py : RTL coverage figures, exclusions and cover point checks
# -----------------------------------------------------------------------------

import argparse
import collections
import os
import re
import sys

THRESHOLD = 90.0
RTL = 'rtl/'
PLAN_POINT = re.compile(r'``(cov_\w+)``')


class Failure(Exception):
    pass


# =============================================================================
# Coverage data
# =============================================================================

Point = collections.namedtuple('Point', 'file line column type comment lines count')


def parse_lines(text):
    """Line numbers of an S field such as 12-14,17."""
    lines = set()
    for part in text.split(','):
        first, _, last = part.partition('-')
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_dat(path, root):
    """Points of the merged data, with file names relative to the root."""
    if not os.path.isfile(path):
        raise Failure(f'coverage data {path} missing')
    points = []
    with open(path, errors='replace') as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip('\n')
            if not line or line.startswith('#'):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise Failure(f'{path}:{number}: cannot parse "{line[:60]}"')
            fields = {}
            for item in match.group(1).split('\x01'):
                if item:
                    key, _, value = item.partition('\x02')
                    fields[key] = value
            try:
                name = os.path.relpath(os.path.realpath(os.path.join(root, fields['f'])), root)
                lines = parse_lines(fields['S']) if fields.get('S') else {int(fields['l'])}
                points.append(Point(name, int(fields['l']), int(fields.get('n', 0)),
                                    fields['t'], fields.get('o', ''), lines,
                                    int(match.group(2))))
            except (KeyError, ValueError) as error:
                raise Failure(f'{path}:{number}: field missing or malformed ({error})')
    if not points:
        raise Failure(f'{path} holds no coverage points')
    return points


# =============================================================================
# Exclusions
# =============================================================================

Exclusion = collections.namedtuple('Exclusion', 'file what reason lines')


def read_exclusions(path, root):
    """Rows of file | lines or /pattern/ or /start/../end/ | reason."""
    if not os.path.isfile(path):
        raise Failure(f'exclusion list {path} missing')
    out = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith('#'):
                continue
            # A pattern may hold a bar, so the file and the reason are cut off
            # at the first and the last separator
            name, _, rest = text.partition(' | ')
            what, _, reason = rest.rpartition(' | ')
            name, what, reason = name.strip(), what.strip(), reason.strip()
            if not (name and what and reason):
                raise Failure(f'{path}:{number}: expected "file | lines | reason"')
            source = os.path.join(root, name)
            if not os.path.isfile(source):
                raise Failure(f'{path}:{number}: {name} missing')
            with open(source) as src:
                body = src.read().splitlines()
            lines = select_lines(body, what)
            if lines is None:
                raise Failure(f'{path}:{number}: cannot read "{what}"')
            if not lines:
                raise Failure(f'{path}:{number}: "{what}" matches nothing in {name}')
            out.append(Exclusion(name, what, reason, lines))
    return out


def select_lines(body, what):
    match = re.fullmatch(r'(\d+)(?:-(\d+))?', what)
    if match:
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first or last > len(body):
            return set()
        return set(range(first, last + 1))
    match = re.fullmatch(r'/(.+)/\.\./(.+)/', what)
    if match:
        start, end = re.compile(match.group(1)), re.compile(match.group(2))
        lines, inside = set(), False
        for number, text in enumerate(body, 1):
            if not inside and start.search(text):
                inside = True
            if inside:
                lines.add(number)
                if number != min(lines) and end.search(text):
                    inside = False
        return set() if inside else lines
    match = re.fullmatch(r'/(.+)/', what)
    if match:
        pattern = re.compile(match.group(1))
        return {number for number, text in enumerate(body, 1) if pattern.search(text)}
    return None


# =============================================================================
# Figures
# =============================================================================

def is_arm(point):
    return point.type == 'branch' or (point.type == 'line' and point.comment != 'block')


def figures(points, exclusions):
    excluded = collections.defaultdict(set)
    for exclusion in exclusions:
        excluded[exclusion.file] |= exclusion.lines

    line_hits = collections.defaultdict(dict)
    arm_hits = collections.defaultdict(dict)
    for point in points:
        if not point.file.startswith(RTL) or point.type not in ('line', 'branch'):
            continue
        if point.line in excluded[point.file]:
            continue
        for number in point.lines - excluded[point.file]:
            table = line_hits[point.file]
            table[number] = table.get(number, 0) + point.count
        if is_arm(point):
            key = (point.line, point.column, point.comment)
            arm_hits[point.file][key] = arm_hits[point.file].get(key, 0) + point.count
    return line_hits, arm_hits


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def gaps(lines):
    """Uncovered line numbers as ranges."""
    ranges = []
    for number in sorted(lines):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ', '.join(f'{a}' if a == b else f'{a}-{b}' for a, b in ranges)


# =============================================================================
# Cover points
# =============================================================================

def read_points(path):
    """Rows of name | file | comment of an RTL coverage point."""
    if not os.path.isfile(path):
        raise Failure(f'cover point list {path} missing')
    out = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith('#'):
                continue
            name, _, rest = text.partition(' | ')
            file, _, point = rest.partition(' | ')
            parts = [name.strip(), file.strip(), point.strip()]
            if not all(parts):
                raise Failure(f'{path}:{number}: expected "name | file | point"')
            if parts[0] in out:
                raise Failure(f'{path}:{number}: {parts[0]} listed twice')
            if len(parts[2]) > 2 and parts[2].startswith('/') and parts[2].endswith('/'):
                try:
                    re.compile(parts[2][1:-1])
                except re.error as error:
                    raise Failure(f'{path}:{number}: bad pattern ({error})')
            out[parts[0]] = (parts[1], parts[2])
    return out


def plan_points(path):
    if not os.path.isfile(path):
        raise Failure(f'test plan {path} missing')
    with open(path) as handle:
        names = list(dict.fromkeys(PLAN_POINT.findall(handle.read())))
    if not names:
        raise Failure(f'{path} names no cover point')
    return names


def cover_count(name, points, rtl_points, sources):
    if name in rtl_points:
        file, comment = rtl_points[name]
        lines = None
        file, _, anchor = file.partition(':')
        if anchor:
            # The anchor picks the source lines whose points count
            path = os.path.join(sources, file)
            if not os.path.isfile(path):
                raise Failure(f'{name}: {file} missing')
            with open(path) as handle:
                lines = select_lines(handle.read().splitlines(), anchor)
            if not lines:
                raise Failure(f'{name}: anchor {anchor} matches nothing in {file}')
        if len(comment) > 2 and comment.startswith('/') and comment.endswith('/'):
            pattern = re.compile(comment[1:-1])
            matches = lambda text: bool(pattern.search(text))
        else:
            matches = lambda text: text == comment
        found = [p for p in points if p.file == file and matches(p.comment)
                 and p.type in ('expr', 'line', 'branch')
                 and (lines is None or p.line in lines)]
        where = f'{file}, {len(found)} points'
    else:
        found = [p for p in points if p.type == 'user' and p.comment == name]
        where = 'cover property'
    if not found:
        return None, where
    return sum(p.count for p in found), where


# =============================================================================
# Report
# =============================================================================

def main(argv=None):
    parser = argparse.ArgumentParser(description='RTL coverage report.')
    parser.add_argument('--root', required=True)
    parser.add_argument('--dat', required=True)
    parser.add_argument('--runs', required=True)
    parser.add_argument('--exclusions', required=True)
    parser.add_argument('--points', required=True)
    parser.add_argument('--plan', required=True)
    parser.add_argument('--sources', help='copy of the sources as built, by default the root')
    parser.add_argument('--out')
    args = parser.parse_args(argv)
    root = os.path.abspath(args.root)
    sources = os.path.abspath(args.sources or root)

    out = []
    passed = failed = 0

    def emit(text=''):
        out.append(text)
        print(text)

    def check(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
        emit(f'{"pass" if ok else "FAIL"} {text}')

    # Runs
    if not os.path.isfile(args.runs):
        check(False, f'runs: {args.runs} missing')
    else:
        with open(args.runs) as handle:
            rows = [line.rstrip('\n') for line in handle if line.strip()]
        bad = [row for row in rows if not row.startswith('pass | ')]
        for row in bad:
            emit(f'     {row}')
        check(bool(rows) and not bad, f'runs: {len(rows) - len(bad)} of {len(rows)} builds '
              'and runs passed')

    try:
        points = read_dat(args.dat, root)
        exclusions = read_exclusions(args.exclusions, sources)
        rtl_points = read_points(args.points)
        names = plan_points(args.plan)
    except Failure as error:
        check(False, str(error))
        emit(f'{passed} passed, {failed} failed')
        return 1

    # Per file figures
    line_hits, arm_hits = figures(points, exclusions)
    files = sorted(set(line_hits) | set(arm_hits))
    rtl_files = sorted(n for n in os.listdir(os.path.join(root, RTL)) if n.endswith('.sv'))
    emit()
    emit(f'{"File":28s} {"Lines":>13s} {"%":>6s} {"Branches":>13s} {"%":>6s}')
    totals = [0, 0, 0, 0]
    for name in files:
        lines = line_hits[name]
        arms = arm_hits[name]
        line_hit = sum(1 for c in lines.values() if c)
        arm_hit = sum(1 for c in arms.values() if c)
        totals = [totals[0] + line_hit, totals[1] + len(lines),
                  totals[2] + arm_hit, totals[3] + len(arms)]
        emit(f'{name[len(RTL):]:28s} {line_hit:6d}/{len(lines):<6d} '
             f'{percent(line_hit, len(lines)):6.1f} {arm_hit:6d}/{len(arms):<6d} '
             f'{percent(arm_hit, len(arms)):6.1f}')
    line_total = percent(totals[0], totals[1])
    arm_total = percent(totals[2], totals[3])
    emit(f'{"Total":28s} {totals[0]:6d}/{totals[1]:<6d} {line_total:6.1f} '
         f'{totals[2]:6d}/{totals[3]:<6d} {arm_total:6.1f}')
    for name in rtl_files:
        if RTL + name not in files:
            emit(f'note {RTL}{name} has no line or branch point in any build')

    # Uncovered code
    emit()
    emit('Uncovered lines and branches')
    for name in files:
        lines = sorted(n for n, c in line_hits[name].items() if not c)
        arms = sorted(k for k, c in arm_hits[name].items() if not c)
        if lines:
            emit(f'  {name} lines {gaps(lines)}')
        if arms:
            emit(f'  {name} branches ' + ', '.join(f'{l} {o}' for l, _, o in arms))

    # Exclusions
    emit()
    emit('Exclusions')
    for exclusion in exclusions:
        emit(f'  {exclusion.file} {exclusion.what} ({gaps(exclusion.lines)}): {exclusion.reason}')

    # Thresholds
    emit()
    check(totals[1] > 0 and line_total >= THRESHOLD,
          f'line coverage {line_total:.1f}% of {totals[1]} lines, target {THRESHOLD:.0f}%')
    check(totals[3] > 0 and arm_total >= THRESHOLD,
          f'branch coverage {arm_total:.1f}% of {totals[3]} branches, target {THRESHOLD:.0f}%')

    # Cover points of the test plan
    for name in names:
        try:
            count, where = cover_count(name, points, rtl_points, sources)
        except Failure as error:
            check(False, str(error))
            continue
        if count is None:
            check(False, f'{name}: not in the coverage data ({where})')
        else:
            check(count > 0, f'{name}: hit {count} times ({where})')
    for name in sorted(set(rtl_points) - set(names)):
        emit(f'note {name} is listed in {os.path.basename(args.points)} but not in the test plan')
    labels = {p.comment for p in points if p.type == 'user' and p.comment.startswith('cov_')}
    for name in sorted(labels - set(names)):
        emit(f'note cover property {name} is not in the test plan')

    emit(f'{passed} passed, {failed} failed')
    if args.out:
        with open(args.out, 'w') as handle:
            handle.write('\n'.join(out) + '\n')
    return 0 if failed == 0 else 1


if __name__ == '__main__':
    sys.exit(main())
