#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# check_frm_regs.py : compare kvr_frm_regs.h with the kvr_frm_pkg register map
# -----------------------------------------------------------------------------

import argparse
import re
import sys
from pathlib import Path

from check_regs import Tally, check_map, gcc, header_defines, mask_width, sv_number

ROOT = Path(__file__).resolve().parent.parent

# Package constant or enum value -> header define with the same value
SAME_VALUE = {
    'RegId': 'KVR_FRM_REG_ID',
    'RegCap': 'KVR_FRM_REG_CAP',
    'RegCtrl': 'KVR_FRM_REG_CTRL',
    'RegCntClear': 'KVR_FRM_REG_CNT_CLEAR',
    'RegStartMode': 'KVR_FRM_REG_START_MODE',
    'RegSwitchCfg': 'KVR_FRM_REG_SWITCH_CFG',
    'RegSwitch': 'KVR_FRM_REG_SWITCH',
    'RegStatus': 'KVR_FRM_REG_STATUS',
    'RegIrqEnable': 'KVR_FRM_REG_IRQ_ENABLE',
    'RegTxState': 'KVR_FRM_REG_TX_STATE',
    'RegRxState': 'KVR_FRM_REG_RX_STATE',
    'RegProtect': 'KVR_FRM_REG_PROTECT',
    'RegModeTable': 'KVR_FRM_REG_MODE_TABLE',
    'RegLaneStatus': 'KVR_FRM_REG_LANE_STATUS',
    'RegBipErrors': 'KVR_FRM_REG_BIP_ERRORS',
    'RegLockLosses': 'KVR_FRM_REG_LOCK_LOSSES',
    'RegCrcErrors': 'KVR_FRM_REG_CRC_ERRORS',
    'RegFcErrors': 'KVR_FRM_REG_FC_ERRORS',
    'RegSkewErrors': 'KVR_FRM_REG_SKEW_ERRORS',
    'RegAlignLosses': 'KVR_FRM_REG_ALIGN_LOSSES',
    'RegMismatches': 'KVR_FRM_REG_MISMATCHES',
    'RegDropFrames': 'KVR_FRM_REG_DROPPED_FRAMES',
    'RegTxSwitches': 'KVR_FRM_REG_TX_SWITCHES',
    'RegRxSwitches': 'KVR_FRM_REG_RX_SWITCHES',
    'RegFailSwitch': 'KVR_FRM_REG_FAILED_SWITCH',
    'RegUnderruns': 'KVR_FRM_REG_UNDERRUN_ROWS',
    'RegDropRows': 'KVR_FRM_REG_DROPPED_ROWS',
    'RegRefused': 'KVR_FRM_REG_REFUSED_WRITES',
    'IdValue': 'KVR_FRM_ID_VALUE',
    'StatusLockLost': 'KVR_FRM_STATUS_LOCK_LOST_BIT',
    'StatusAlignLost': 'KVR_FRM_STATUS_ALIGN_LOST_BIT',
    'StatusMismatch': 'KVR_FRM_STATUS_MISMATCH_BIT',
    'StatusUnderrun': 'KVR_FRM_STATUS_UNDERRUN_BIT',
    'StatusOverflow': 'KVR_FRM_STATUS_OVERFLOW_BIT',
    'StatusTxSwitch': 'KVR_FRM_STATUS_TX_SWITCH_BIT',
    'StatusRxSwitch': 'KVR_FRM_STATUS_RX_SWITCH_BIT',
    'StatusSwitchFail': 'KVR_FRM_STATUS_SWITCH_FAIL_BIT',
    'StatusRefused': 'KVR_FRM_STATUS_REFUSED_BIT',
    'StatusDropFrame': 'KVR_FRM_STATUS_DROP_FRAME_BIT',
    'StatusBits': 'KVR_FRM_STATUS_BITS',
    'RespOkay': 'KVR_FRM_RESP_OKAY',
    'RespSlverr': 'KVR_FRM_RESP_SLVERR',
    'AxiAddrWidth': 'KVR_FRM_ADDR_WIDTH',
    'NumModes': 'KVR_FRM_MODES',
    'MaxLanes': 'KVR_FRM_MAX_LANES',
    'HeaderRows': 'KVR_FRM_HEADER_ROWS',
    'SwitchIdle': 'KVR_FRM_SWITCH_IDLE',
    'SwitchRequest': 'KVR_FRM_SWITCH_REQUEST',
    'SwitchCountdown': 'KVR_FRM_SWITCH_COUNTDOWN',
    'AckNone': 'KVR_FRM_ACK_NONE',
    'AckAccept': 'KVR_FRM_ACK_ACCEPT',
    'AckRefuse': 'KVR_FRM_ACK_REFUSE',
    'LaneHunt': 'KVR_FRM_LANE_HUNT',
    'LaneVerify': 'KVR_FRM_LANE_VERIFY',
    'LaneLocked': 'KVR_FRM_LANE_LOCKED',
}

# Package field width -> header masks that must be that many bits wide
FIELD_WIDTH = {
    'ModeWidth': ['KVR_FRM_START_MODE_MODE_MASK', 'KVR_FRM_SWITCH_MODE_MASK',
                  'KVR_FRM_TX_STATE_TX_MODE_MASK', 'KVR_FRM_TX_STATE_REQ_MODE_MASK',
                  'KVR_FRM_RX_STATE_RX_MODE_MASK', 'KVR_FRM_RX_STATE_SCHED_MODE_MASK',
                  'KVR_FRM_RX_STATE_ACCEPT_MODE_MASK'],
    'NumModes': ['KVR_FRM_PROTECT_ENTRIES_MASK'],
    'RowsWidth': ['KVR_FRM_MODE_TABLE_ROWS_MASK'],
    'CdWidth': ['KVR_FRM_SWITCH_CFG_COUNTDOWN_MASK', 'KVR_FRM_TX_STATE_CD_MASK'],
    'TimeoutWidth': ['KVR_FRM_SWITCH_CFG_TIMEOUT_MASK'],
    'OffsetWidth': ['KVR_FRM_LANE_OFFSET_MASK'],
    'CounterWidth': ['KVR_FRM_COUNTER_MASK'],
    'StatusBits': ['KVR_FRM_STATUS_ALL'],
}

# Every package constant with one of these prefixes belongs in the header
MAP_PREFIXES = ('Reg', 'Status', 'Resp', 'IdValue')

# Fields of each register, which must not overlap
REGISTER_FIELDS = {
    'CAP': ['FRAME_WORDS', 'LANES', 'DESKEW_LOG', 'IN_FIFO_LOG', 'OUT_FIFO_LOG'],
    'SWITCH_CFG': ['COUNTDOWN', 'TIMEOUT'],
    'TX_STATE': ['TX_MODE', 'STATE', 'REQ_MODE', 'REQ_ID', 'CD', 'ANSWERED'],
    'RX_STATE': ['RX_MODE', 'MODE_VALID', 'ALIGNED', 'SCHED_MODE', 'SCHED_VALID',
                 'ACCEPT_MODE', 'ACCEPT_VALID', 'ANSWER'],
    'LANE': ['STATE', 'NUMBER_VALID', 'NUMBER', 'OFFSET', 'SKEW'],
}


def package_values(path):
    text = re.sub(r'//[^\n]*', '', path.read_text())
    values = {}
    for stmt in re.findall(r'\blocalparam\b(.*?);', text, re.S):
        match = re.search(r'(\w+)\s*=\s*(.*)$', stmt, re.S)
        if match:
            values[match.group(1)] = sv_number(match.group(2))
    for body in re.findall(r'\btypedef\s+enum\b[^{]*\{(.*?)\}', text, re.S):
        for name, value in re.findall(r'(\w+)\s*=\s*([^,]+)', body):
            values[name] = sv_number(value)
    return values


def package_defaults(path):
    text = path.read_text()
    macros = {name: int(value) for name, value in
              re.findall(r'`define\s+(\w+)\s+(\d+)', text)}
    match = re.search(r'KvrFrmDefaultCfg\s*=\s*\'\{(.*?)\};', text, re.S)
    if match is None:
        return None
    cfg = {}
    for name, value in re.findall(r'(\w+)\s*:\s*([`\w]+)', match.group(1)):
        cfg[name] = macros.get(value.lstrip('`')) if value.startswith('`') \
            else sv_number(value)
    return cfg


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--pkg', type=Path, default=ROOT / 'rtl' / 'kvr_frm_pkg.sv')
    parser.add_argument('--header', type=Path, default=ROOT / 'sw' / 'kvr_frm_regs.h')
    args = parser.parse_args()

    tally = Tally()
    values = package_values(args.pkg)
    defines = header_defines(args.header)

    check_map(tally, values, defines, SAME_VALUE, FIELD_WIDTH, MAP_PREFIXES)

    # Every mask sits at its shift, and the fields of a register are disjoint
    for register, fields in REGISTER_FIELDS.items():
        used = 0
        for field in fields:
            prefix = 'KVR_FRM_%s_%s' % (register, field)
            mask = defines.get(prefix + '_MASK')
            shift = defines.get(prefix + '_SHIFT')
            if mask is None or shift is None:
                tally.check(False, '%s: mask or shift missing' % prefix)
                continue
            tally.check(mask_width(mask) > 0 and mask & -mask == 1 << shift,
                        '%s_MASK 0x%X does not start at bit %d' % (prefix, mask, shift))
            tally.check(mask & used == 0, '%s overlaps another field' % prefix)
            used |= mask

    # Reset values
    countdown = values.get('DefaultCountdown')
    timeout = values.get('DefaultTimeout')
    if None in (countdown, timeout) or 'KVR_FRM_SWITCH_CFG_TIMEOUT_SHIFT' not in defines:
        tally.check(False, 'SWITCH_CFG reset: package default or header shift missing')
    else:
        expected = countdown | timeout << defines['KVR_FRM_SWITCH_CFG_TIMEOUT_SHIFT']
        tally.check(defines.get('KVR_FRM_SWITCH_CFG_RESET') == expected,
                    'KVR_FRM_SWITCH_CFG_RESET differs from 0x%08X' % expected)

    cfg = package_defaults(args.pkg)
    cap_fields = {
        'FRAME_WORDS': lambda c: c['LaneFrameWords'],
        'LANES': lambda c: c['NumLanes'],
        'DESKEW_LOG': lambda c: c['DeskewDepth'].bit_length() - 1,
        'IN_FIFO_LOG': lambda c: c['InFifoDepth'].bit_length() - 1,
        'OUT_FIFO_LOG': lambda c: c['OutFifoDepth'].bit_length() - 1,
    }
    try:
        expected = 0
        for field, value in cap_fields.items():
            expected |= value(cfg) << defines['KVR_FRM_CAP_%s_SHIFT' % field]
        tally.check(defines.get('KVR_FRM_CAP_DEFAULT') == expected,
                    'KVR_FRM_CAP_DEFAULT differs from 0x%08X' % expected)
    except (KeyError, TypeError, AttributeError):
        tally.check(False, 'CAP default: package default build or header field missing')

    # Header compiles on its own
    gcc(args.header, '#include "%s"\nint kvr_frm_regs_unused;\n' % args.header.name,
        tally, 'header syntax')

    # Address and value macros against the package
    stride = 4
    checks = [
        ('KVR_FRM_MODE_TABLE_ADDR(7)', values.get('RegModeTable', 0) + 7 * stride),
        ('KVR_FRM_LANE_STATUS_ADDR(7)', values.get('RegLaneStatus', 0) + 7 * stride),
        ('KVR_FRM_BIP_ERRORS_ADDR(7)', values.get('RegBipErrors', 0) + 7 * stride),
        ('KVR_FRM_LOCK_LOSSES_ADDR(7)', values.get('RegLockLosses', 0) + 7 * stride),
        ('KVR_FRM_SWITCH_CFG(7, 255)', 7 | 255 << 8),
    ]
    lines = ['#include "%s"' % args.header.name]
    for number, (expr, value) in enumerate(checks):
        lines.append('typedef char kvr_frm_check_%d[((%s) == 0x%Xu) ? 1 : -1];'
                     % (number, expr, value))
    gcc(args.header, '\n'.join(lines) + '\n', tally, 'address and value macros')

    print('%d passed, %d failed' % (tally.passed, tally.failed))
    return 1 if tally.failed else 0


if __name__ == '__main__':
    sys.exit(main())
