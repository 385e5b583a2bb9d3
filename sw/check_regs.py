#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_regs.py : compare kvr_regs.h with the register map of kvr_pkg
# -----------------------------------------------------------------------------

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Package localparam -> header define with the same value
SAME_VALUE = {
    'RegId': 'KVR_REG_ID',
    'RegCap': 'KVR_REG_CAP',
    'RegCtrl': 'KVR_REG_CTRL',
    'RegStatus': 'KVR_REG_STATUS',
    'RegJobSubmit': 'KVR_REG_JOB_SUBMIT',
    'RegQueueStatus': 'KVR_REG_QUEUE_STATUS',
    'RegIrqStatus': 'KVR_REG_IRQ_STATUS',
    'RegIrqEnable': 'KVR_REG_IRQ_ENABLE',
    'RegCntDone': 'KVR_REG_JOBS_DONE',
    'RegCntConv': 'KVR_REG_JOBS_CONVERGED',
    'RegCntWrRefuse': 'KVR_REG_WRITES_REFUSED',
    'RegCntSubRefuse': 'KVR_REG_SUBMITS_REFUSED',
    'RegCntLenErr': 'KVR_REG_LENGTH_ERRORS',
    'RegCntProfErr': 'KVR_REG_PROFILE_ERRORS',
    'RegProfBase': 'KVR_PROF_BASE',
    'RegProfStride': 'KVR_PROF_STRIDE',
    'ProfZ': 'KVR_PROF_Z',
    'ProfLayers': 'KVR_PROF_LAYERS',
    'ProfCols': 'KVR_PROF_COLS',
    'ProfInfoCols': 'KVR_PROF_INFO_COLS',
    'ProfEdgeBase': 'KVR_PROF_EDGE_BASE',
    'ProfEdgeCount': 'KVR_PROF_EDGE_COUNT',
    'ProfValid': 'KVR_PROF_VALID',
    'RegEdgeBase': 'KVR_EDGE_WINDOW',
    'RegWeightBase': 'KVR_WEIGHT_WINDOW',
    'KvrIdValue': 'KVR_ID_VALUE',
    'IrqJobDone': 'KVR_IRQ_JOB_DONE_BIT',
    'IrqSubmitRefuse': 'KVR_IRQ_SUBMIT_REFUSED_BIT',
    'IrqWriteRefuse': 'KVR_IRQ_WRITE_REFUSED_BIT',
    'IrqLengthErr': 'KVR_IRQ_LENGTH_ERR_BIT',
    'IrqProfileErr': 'KVR_IRQ_PROFILE_ERR_BIT',
    'IrqBits': 'KVR_IRQ_BITS',
    'RespOkay': 'KVR_RESP_OKAY',
    'RespSlvErr': 'KVR_RESP_SLVERR',
    'AxiAddrWidth': 'KVR_ADDR_WIDTH',
}

# Package field width -> header masks that must be that many bits wide
FIELD_WIDTH = {
    'TagWidth': ['KVR_JOB_TAG_MASK', 'KVR_RESULT_TAG_MASK'],
    'ProfWidth': ['KVR_JOB_PROFILE_MASK'],
    'CapWidth': ['KVR_JOB_CAP_MASK', 'KVR_RESULT_ITERATIONS_MASK'],
    'ZFieldWidth': ['KVR_PROF_Z_MASK'],
    'LayersWidth': ['KVR_PROF_LAYERS_MASK'],
    'ColsWidth': ['KVR_PROF_COLS_MASK', 'KVR_PROF_INFO_COLS_MASK'],
    'BaseWidth': ['KVR_PROF_EDGE_BASE_MASK'],
    'CountWidth': ['KVR_PROF_EDGE_COUNT_MASK'],
    'ChangedWidth': ['KVR_RESULT_BITS_CHANGED_MASK'],
}

# Every package localparam with one of these prefixes is part of the map
MAP_PREFIXES = ('Reg', 'Prof', 'Irq', 'KvrId', 'Resp')


def sv_number(text):
    text = text.strip().replace('_', '')
    match = re.fullmatch(r"(\d+)?'([sS]?)([hHdDbBoO])([0-9a-fA-FxXzZ]+)", text)
    if match:
        base = {'h': 16, 'd': 10, 'b': 2, 'o': 8}[match.group(3).lower()]
        return int(match.group(4), base)
    if re.fullmatch(r'\d+', text):
        return int(text)
    return None


def package_params(path):
    text = re.sub(r'//[^\n]*', '', path.read_text())
    params = {}
    for stmt in re.findall(r'\blocalparam\b(.*?);', text, re.S):
        match = re.search(r'(\w+)\s*=\s*(.*)$', stmt, re.S)
        if match:
            params[match.group(1)] = sv_number(match.group(2))
    return params


def header_defines(path):
    text = re.sub(r'//[^\n]*', '', path.read_text())
    text = text.replace('\\\n', ' ')
    defines = {}
    for name, body in re.findall(r'^\s*#define\s+(\w+)(?!\()\s+(.*)$', text, re.M):
        expr = re.sub(r'\b(0[xX][0-9a-fA-F]+|\d+)([uUlL]+)\b', r'\1', body.strip())
        for known, value in defines.items():
            expr = re.sub(r'\b%s\b' % known, str(value), expr)
        if re.fullmatch(r'[0-9a-fA-FxX()<>|&~+*\s-]+', expr):
            defines[name] = eval(expr, {'__builtins__': {}})
    return defines


def mask_width(mask):
    if mask == 0:
        return 0
    low = mask & -mask
    if (mask + low) & mask:
        return -1
    return bin(mask).count('1')


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print('FAIL ' + message)


def gcc(header, source, tally, label):
    compiler = shutil.which('gcc')
    if compiler is None:
        tally.check(False, '%s: gcc not found' % label)
        return
    command = [compiler, '-std=c99', '-Wall', '-Wextra', '-pedantic', '-Werror',
               '-fsyntax-only', '-I', str(header.parent), '-x', 'c', '-']
    result = subprocess.run(command, input=source, text=True,
                            capture_output=True, check=False)
    if result.returncode != 0:
        sys.stdout.write(result.stderr)
    tally.check(result.returncode == 0, '%s: gcc returned %d' % (label, result.returncode))


def check_map(tally, values, defines, same_value, field_width, prefixes):
    """Package constants against the header defines of the same value, and
    field widths against the widths of their masks."""
    # Offsets and constants
    for name in values:
        if name.startswith(prefixes) and name not in same_value and name not in field_width:
            tally.check(False, '%s: constant of the package has no header define' % name)
    for name, define in same_value.items():
        if name not in values:
            tally.check(False, '%s: missing from the package' % name)
        elif values[name] is None:
            tally.check(False, '%s: value not understood' % name)
        elif define not in defines:
            tally.check(False, '%s: %s missing from the header' % (name, define))
        else:
            tally.check(values[name] == defines[define],
                        '%s = 0x%X but %s = 0x%X' % (name, values[name], define,
                                                     defines[define]))

    # Field widths
    for name, masks in field_width.items():
        for define in masks:
            if values.get(name) is None or define not in defines:
                tally.check(False, '%s or %s missing' % (name, define))
                continue
            width = mask_width(defines[define])
            tally.check(width == values[name],
                        '%s is %d bits but %s is %d' % (define, width, name, values[name]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--pkg', type=Path, default=ROOT / 'rtl' / 'kvr_pkg.sv')
    parser.add_argument('--header', type=Path, default=ROOT / 'sw' / 'kvr_regs.h')
    args = parser.parse_args()

    tally = Tally()
    params = package_params(args.pkg)
    defines = header_defines(args.header)

    check_map(tally, params, defines, SAME_VALUE, FIELD_WIDTH, MAP_PREFIXES)

    # Header compiles on its own
    gcc(args.header, '#include "%s"\nint kvr_regs_unused;\n' % args.header.name,
        tally, 'header syntax')

    # Address macros against the package
    checks = [
        ('KVR_PROF_ADDR(7, KVR_PROF_VALID)',
         params.get('RegProfBase', 0) + 7 * params.get('RegProfStride', 0)
         + params.get('ProfValid', 0)),
        ('KVR_EDGE_ADDR(511)', params.get('RegEdgeBase', 0) + 4 * 511),
        ('KVR_WEIGHT_ADDR(31, 511)', params.get('RegWeightBase', 0) + 4 * (512 * 31 + 511)),
        ('KVR_JOB(0xBEEF, 5, 1, 32)', 0xBEEF | 5 << 16 | 1 << 19 | 32 << 20),
        ('KVR_EDGE(47, 127, 31, 1)', 47 | 127 << 8 | 31 << 16 | 1 << 24),
        ('KVR_WEIGHT(32, 7)', 32 | 7 << 8),
    ]
    lines = ['#include "%s"' % args.header.name]
    for number, (expr, value) in enumerate(checks):
        lines.append('typedef char kvr_check_%d[((%s) == 0x%Xu) ? 1 : -1];'
                     % (number, expr, value))
    gcc(args.header, '\n'.join(lines) + '\n', tally, 'address and value macros')

    print('%d passed, %d failed' % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


if __name__ == '__main__':
    sys.exit(main())
