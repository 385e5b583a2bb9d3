# -----------------------------------------------------------------------------
# kvr_frm_model.py : Kinvara-FRM transaction-level reference model
# -----------------------------------------------------------------------------

import bisect
import os
from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Constants
# =============================================================================

ALIGN_PATTERN   = 0x34811E8E
ALIGN_TOLERANCE = 3
FRAME_TOLERANCE = 6
LOCK_MISSES     = 4
HEADER_ROWS     = 4
NUM_MODES       = 8
COUNTER_MAX     = 0xFFFF
ID_VALUE        = 0x4B46524D
WORD_MASK       = 0xFFFFFFFF

KIND_ALIGN    = 0
KIND_MARKER   = 1
KIND_OVERHEAD = 2
KIND_PAYLOAD  = 3
KIND_FEC      = 4
KIND_IDLE     = 5

ACK_NONE   = 0
ACK_ACCEPT = 1
ACK_REFUSE = 2

HUNT   = 0
VERIFY = 1
LOCKED = 2

TX_IDLE      = 0
TX_REQUEST   = 1
TX_COUNTDOWN = 2

USER_FIRST = 0x01
USER_LOSS  = 0x02
USER_FEC   = 0x04

# Register map
REG_ID          = 0x00
REG_CAP         = 0x04
REG_CTRL        = 0x08
REG_CNT_CLEAR   = 0x0C
REG_START_MODE  = 0x10
REG_SWITCH_CFG  = 0x14
REG_SWITCH      = 0x18
REG_STATUS      = 0x1C
REG_IRQ_ENABLE  = 0x20
REG_TX_STATE    = 0x24
REG_RX_STATE    = 0x28
REG_PROTECT     = 0x2C
REG_MODE_TABLE  = 0x30
REG_LANE_STATUS = 0x50
REG_BIP_ERRORS  = 0x70
REG_LOCK_LOSSES = 0x90
REG_CRC_ERRORS  = 0xB0
REG_FC_ERRORS   = 0xB4
REG_SKEW_ERRORS = 0xB8
REG_ALIGN_LOSS  = 0xBC
REG_MISMATCHES  = 0xC0
REG_DROP_FRAMES = 0xC4
REG_TX_SWITCHES = 0xC8
REG_RX_SWITCHES = 0xCC
REG_FAIL_SWITCH = 0xD0
REG_UNDERRUNS   = 0xD4
REG_DROP_ROWS   = 0xD8
REG_REFUSED     = 0xDC

SWITCH_CFG_RESET = 0x00001004

# STATUS bits
ST_LOCK_LOST   = 0
ST_ALIGN_LOST  = 1
ST_MISMATCH    = 2
ST_UNDERRUN    = 3
ST_OVERFLOW    = 4
ST_TX_SWITCH   = 5
ST_RX_SWITCH   = 6
ST_SWITCH_FAIL = 7
ST_REFUSED     = 8
ST_DROP_FRAME  = 9
STATUS_BITS    = 10

# Single counters and the STATUS bit that each event sets
COUNTERS = {
    'crc':         (REG_CRC_ERRORS,  None),
    'fc':          (REG_FC_ERRORS,   None),
    'skew':        (REG_SKEW_ERRORS, None),
    'align_loss':  (REG_ALIGN_LOSS,  ST_ALIGN_LOST),
    'mismatch':    (REG_MISMATCHES,  ST_MISMATCH),
    'drop_frame':  (REG_DROP_FRAMES, ST_DROP_FRAME),
    'tx_switch':   (REG_TX_SWITCHES, ST_TX_SWITCH),
    'rx_switch':   (REG_RX_SWITCHES, ST_RX_SWITCH),
    'fail_switch': (REG_FAIL_SWITCH, ST_SWITCH_FAIL),
    'underrun':    (REG_UNDERRUNS,   ST_UNDERRUN),
    'drop_row':    (REG_DROP_ROWS,   ST_OVERFLOW),
    'refused':     (REG_REFUSED,     ST_REFUSED),
}

# Cycles within which the design may show an event, a decision or a state
# change after the model's earliest cycle for it
EVENT_MARGIN = 24

# Cycles from the last lane's number to the first row 0 that the deskew takes
ALIGN_DELAY = 1


# =============================================================================
# Configuration
# =============================================================================

@dataclass
class FrmConfig:
    lanes: int = 4
    frame_words: int = 1024
    deskew_depth: int = 128
    in_fifo: int = 8
    out_fifo: int = 8

    @property
    def data_rows(self):
        return self.frame_words - HEADER_ROWS

    def cap(self):
        log2 = lambda value: value.bit_length() - 1
        return (self.frame_words
                | self.lanes << 13
                | log2(self.deskew_depth) << 17
                | log2(self.in_fifo) << 21
                | log2(self.out_fifo) << 25)


# =============================================================================
# Frame arithmetic
# =============================================================================

def _crc_table():
    table = np.zeros(256, dtype=np.uint8)
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) if crc & 0x80 else (crc << 1)
            crc &= 0xFF
        table[byte] = crc
    return table


CRC_TABLE = _crc_table()


def crc8(overheads):
    """CRC-8 of overhead bits 63 to 8, per element of an array of overheads."""
    values = np.asarray(overheads, dtype=np.uint64)
    crc = np.full(values.shape, 0xFF, dtype=np.uint8)
    for shift in range(56, 0, -8):
        byte = ((values >> np.uint64(shift)) & np.uint64(0xFF)).astype(np.uint8)
        crc = CRC_TABLE[crc ^ byte]
    return crc


def crc8_int(overhead):
    return int(crc8(np.array([overhead], dtype=np.uint64))[0])


def payload_mask(rows, data_rows):
    """True at every data row that carries a payload beat in a frame of P rows."""
    index = np.arange(data_rows, dtype=np.int64)
    return ((index + 1) * rows) // data_rows > (index * rows) // data_rows


def word_bip(words, axis=0):
    """BIP-8 over 32-bit words along an axis."""
    folded = np.bitwise_xor.reduce(np.asarray(words, dtype=np.uint32), axis=axis)
    return ((folded >> 24) ^ (folded >> 16) ^ (folded >> 8) ^ folded) & 0xFF


def frame_bip(frame, kinds):
    """BIP-8 of each lane of a frame (M rows by L lanes), FEC rows left out."""
    covered = np.ones(len(frame), dtype=bool)
    covered[0] = False
    covered[np.asarray(kinds) == KIND_FEC] = False
    return word_bip(frame[covered], axis=0).astype(np.int64)


def marker_word(lane, bip):
    return (lane << 24) | ((~lane & 0xFF) << 16) | (bip << 8) | (~bip & 0xFF)


def popcount(value):
    return int(value).bit_count()


def data_kinds(rows, data_rows):
    return np.where(payload_mask(rows, data_rows), KIND_PAYLOAD, KIND_FEC)


# =============================================================================
# Overhead
# =============================================================================

@dataclass
class Overhead:
    fc: int = 0
    mode: int = 0
    rows: int = 0
    req: int = 0
    req_id: int = 0
    req_mode: int = 0
    req_rows: int = 0
    cd: int = 0
    ack: int = 0
    ack_id: int = 0
    ack_mode: int = 0
    reserved: int = 0
    crc: int = 0

    def body(self):
        return ((self.fc & 0xFF) << 56 | (self.mode & 7) << 53 | (self.rows & 0xFFF) << 41
                | (self.req & 1) << 40 | (self.req_id & 1) << 39 | (self.req_mode & 7) << 36
                | (self.req_rows & 0xFFF) << 24 | (self.cd & 7) << 21 | (self.ack & 3) << 19
                | (self.ack_id & 1) << 18 | (self.ack_mode & 7) << 15
                | (self.reserved & 0x7F) << 8)

    def pack(self):
        """The 64-bit overhead with its CRC filled in."""
        body = self.body()
        return body | crc8_int(body)

    @staticmethod
    def unpack(value):
        value = int(value)
        return Overhead(fc=value >> 56 & 0xFF, mode=value >> 53 & 7, rows=value >> 41 & 0xFFF,
                        req=value >> 40 & 1, req_id=value >> 39 & 1, req_mode=value >> 36 & 7,
                        req_rows=value >> 24 & 0xFFF, cd=value >> 21 & 7, ack=value >> 19 & 3,
                        ack_id=value >> 18 & 1, ack_mode=value >> 15 & 7,
                        reserved=value >> 8 & 0x7F, crc=value & 0xFF)

    def crc_good(self):
        return crc8_int(self.body()) == self.crc


def build_frame(cfg, overhead, bips, beats, idle=None):
    """Lane words and row kinds of one frame.

    beats holds one L-word beat per payload row. Rows listed in idle (data
    row numbers) go out as idle rows instead and take no beat.
    """
    data_rows = cfg.data_rows
    frame = np.zeros((cfg.frame_words, cfg.lanes), dtype=np.uint32)
    kinds = np.zeros(cfg.frame_words, dtype=np.int64)
    value = overhead.pack()
    frame[0] = ALIGN_PATTERN
    frame[1] = [marker_word(lane, int(bips[lane])) for lane in range(cfg.lanes)]
    frame[2] = value >> 32
    frame[3] = value & WORD_MASK
    kinds[1] = KIND_MARKER
    kinds[2:4] = KIND_OVERHEAD
    kinds[HEADER_ROWS:] = data_kinds(overhead.rows, data_rows)
    payload_rows = np.flatnonzero(kinds == KIND_PAYLOAD)
    idle = set() if idle is None else set(idle)
    taken = 0
    for row in payload_rows:
        if row - HEADER_ROWS in idle:
            kinds[row] = KIND_IDLE
            continue
        frame[row] = beats[taken]
        taken += 1
    return frame, kinds, taken


# =============================================================================
# Traces
# =============================================================================

class TraceError(Exception):
    pass


def beat_text(words):
    return ''.join(f'{int(word):08x}' for word in reversed(list(words)))


def parse_beats(texts, lanes, name, first_line=1):
    """Array (N, L) of lane words from tdata hex strings, lane L-1 first."""
    width = lanes * 8
    for index, text in enumerate(texts):
        if len(text) != width:
            raise TraceError(f'{name} line {first_line + index}: beat of {len(text)} digits, '
                             f'expected {width}')
    if not texts:
        return np.zeros((0, lanes), dtype=np.uint32)
    try:
        raw = bytes.fromhex(''.join(texts))
    except ValueError:
        for index, text in enumerate(texts):
            try:
                bytes.fromhex(text)
            except ValueError:
                raise TraceError(f'{name} line {first_line + index}: bad hex "{text}"') from None
        raise
    words = np.frombuffer(raw, dtype='>u4').astype(np.uint32).reshape(len(texts), lanes)
    return words[:, ::-1].copy()


def read_records(path, fields):
    """Lines of a trace file split into fields."""
    name = os.path.basename(path)
    if not os.path.isfile(path):
        raise TraceError(f'{name}: missing')
    with open(path) as handle:
        text = handle.read()
    tokens = text.split()
    lines = text.count('\n') + (1 if text and not text.endswith('\n') else 0)
    if len(tokens) == lines * fields:
        return name, [tokens[index::fields] for index in range(fields)]
    records = []
    for number, line in enumerate(text.splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        if len(parts) != fields:
            raise TraceError(f'{name} line {number}: {len(parts)} fields, expected {fields}')
        records.append(parts)
    return name, [[record[index] for record in records] for index in range(fields)]


def _column(records, index, base, name):
    column = records[index]
    try:
        if base == 10:
            return np.array(column, dtype=np.int64) if column else np.zeros(0, np.int64)
        return np.array([int(value, base) for value in column], dtype=np.int64)
    except ValueError:
        for number, value in enumerate(column, 1):
            try:
                if not value.isdigit() and base == 10:
                    raise ValueError
                int(value, base)
            except ValueError:
                raise TraceError(f'{name} line {number}: bad number "{value}"') from None
        raise


def _check_cycles(cycles, name):
    if len(cycles) and np.any(np.diff(cycles) < 0):
        index = int(np.flatnonzero(np.diff(cycles) < 0)[0])
        raise TraceError(f'{name} line {index + 2}: cycle {cycles[index + 1]} before '
                         f'{cycles[index]}')


@dataclass
class HostAccess:
    cycle: int
    write: bool
    addr: int
    data: int
    resp: int


def read_host(path):
    name, columns = read_records(path, 5)
    accesses = []
    for number, record in enumerate(zip(*columns), 1):
        try:
            cycle = int(record[0], 10)
            kind = record[1]
            addr = int(record[2], 16)
            data = int(record[3], 16)
            resp = int(record[4], 16)
        except ValueError:
            raise TraceError(f'{name} line {number}: cannot parse "{" ".join(record)}"') \
                from None
        if kind not in ('W', 'R') or resp not in (0, 2) or addr > 0xFF or data > WORD_MASK:
            raise TraceError(f'{name} line {number}: bad access "{" ".join(record)}"')
        accesses.append(HostAccess(cycle, kind == 'W', addr, data, resp))
    _check_cycles(np.array([access.cycle for access in accesses]), name)
    return accesses


def read_client(path, lanes):
    name, records = read_records(path, 2)
    cycles = _column(records, 0, 10, name)
    _check_cycles(cycles, name)
    return cycles, parse_beats(records[1], lanes, name)


def read_line_tx(path, lanes):
    name, records = read_records(path, 4)
    cycles = _column(records, 0, 10, name)
    kinds = _column(records, 1, 16, name)
    modes = _column(records, 2, 16, name)
    _check_cycles(cycles, name)
    if np.any(kinds > 5) or np.any(modes > 7):
        raise TraceError(f'{name}: kind above 5 or mode above 7')
    return cycles, kinds, modes, parse_beats(records[3], lanes, name)


def read_line_rx(path, lanes):
    name, records = read_records(path, 3)
    cycles = _column(records, 0, 10, name)
    masks = _column(records, 1, 16, name)
    _check_cycles(cycles, name)
    if np.any(masks >= (1 << lanes)) or np.any(masks == 0):
        raise TraceError(f'{name}: valid mask out of range')
    return cycles, masks, parse_beats(records[2], lanes, name)


def read_m_axis(path, lanes):
    name, records = read_records(path, 4)
    cycles = _column(records, 0, 10, name)
    users = _column(records, 1, 16, name)
    lasts = _column(records, 2, 16, name)
    _check_cycles(cycles, name)
    if np.any(users > 0x3F) or np.any(lasts > 1):
        raise TraceError(f'{name}: tuser or tlast out of range')
    return cycles, users, lasts, parse_beats(records[3], lanes, name)


def read_irq(path):
    name, records = read_records(path, 2)
    cycles = _column(records, 0, 10, name)
    levels = _column(records, 1, 16, name)
    _check_cycles(cycles, name)
    if np.any(levels > 1):
        raise TraceError(f'{name}: level out of range')
    return cycles, levels


def read_meta(path):
    name = os.path.basename(path)
    if not os.path.isfile(path):
        raise TraceError(f'{name}: missing')
    meta = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split(None, 1)
            if not parts:
                continue
            if len(parts) != 2:
                raise TraceError(f'{name} line {number}: expected "key value"')
            meta[parts[0]] = parts[1].strip()
    for key in ('lanes', 'frame_words', 'deskew_depth', 'in_fifo', 'out_fifo', 'topology'):
        if key not in meta:
            raise TraceError(f'{name}: no {key}')
    try:
        cfg = FrmConfig(int(meta['lanes']), int(meta['frame_words']),
                        int(meta['deskew_depth']), int(meta['in_fifo']), int(meta['out_fifo']))
    except ValueError:
        raise TraceError(f'{name}: a size is not a decimal number') from None
    if meta['topology'] not in ('link', 'loopback'):
        raise TraceError(f'{name}: topology "{meta["topology"]}"')
    return cfg, meta


def write_lines(path, lines):
    with open(path, 'w') as handle:
        handle.write(''.join(line + '\n' for line in lines))


# =============================================================================
# Timelines
# =============================================================================

class Timeline:
    """A value that changes at known cycles, the new value from that cycle on."""

    def __init__(self, initial):
        self.cycles = [-1]
        self.values = [initial]

    def set(self, cycle, value):
        if cycle < self.cycles[-1]:
            raise ValueError('timeline set out of order')
        if cycle == self.cycles[-1]:
            self.values[-1] = value
        elif value != self.values[-1]:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[max(bisect.bisect_right(self.cycles, cycle) - 1, 0)]

    def during(self, first, last):
        """Every value held at some cycle from first to last."""
        start = max(bisect.bisect_right(self.cycles, first) - 1, 0)
        stop = max(bisect.bisect_right(self.cycles, last), start + 1)
        return self.values[start:stop]


@dataclass
class Event:
    """An event that the design shows in some cycle from early to late.

    An optional event may also never be shown, because its cause depends on
    a cycle that the specification leaves free.
    """
    early: int
    late: int
    count: int = 1
    optional: bool = False


# =============================================================================
# Host register state
# =============================================================================

@dataclass
class HostState:
    """Register values as set by the writes that the host trace shows served."""
    cfg: FrmConfig
    ctrl: Timeline = None
    start_mode: Timeline = None
    switch_cfg: Timeline = None
    irq_enable: Timeline = None
    table: list = None
    clears: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    status_clears: list = field(default_factory=list)
    switches: list = field(default_factory=list)

    def __post_init__(self):
        self.ctrl = Timeline(0)
        self.start_mode = Timeline(0)
        self.switch_cfg = Timeline(SWITCH_CFG_RESET)
        self.irq_enable = Timeline(0)
        self.table = [Timeline(0) for _ in range(NUM_MODES)]

    def table_at(self, cycle):
        return [entry.at(cycle) for entry in self.table]

    def tx_periods(self):
        return self._periods(0)

    def rx_periods(self):
        return self._periods(1)

    def _periods(self, bit):
        """(first, last) cycles of every enable of one direction, last None if open."""
        periods = []
        first = None
        for cycle, value in zip(self.ctrl.cycles, self.ctrl.values):
            enabled = bool(value >> bit & 1)
            if enabled and first is None:
                first = cycle
            elif not enabled and first is not None:
                periods.append((first, cycle - 1))
                first = None
        if first is not None:
            periods.append((first, None))
        return periods


def apply_host(cfg, accesses, resets=()):
    """Register timelines from the served writes, trusting each response.

    resets holds the cycles in which rst_ni falls, when the trace has them.
    """
    host = HostState(cfg)
    host.resets = sorted(resets)
    steps = sorted([(access.cycle, 1, access) for access in accesses if access.write]
                   + [(cycle, 0, None) for cycle in resets], key=lambda step: step[:2])
    for cycle, kind, access in steps:
        if kind == 0:
            host.ctrl.set(cycle, 0)
            host.start_mode.set(cycle, 0)
            host.switch_cfg.set(cycle, SWITCH_CFG_RESET)
            host.irq_enable.set(cycle, 0)
            for entry in host.table:
                entry.set(cycle, 0)
            host.clears.append(cycle - 1)
            host.status_clears.append((cycle - 1, (1 << STATUS_BITS) - 1))
            continue
        if access.resp != 0:
            continue
        cycle = access.cycle + 1
        addr = access.addr & 0xFC
        data = access.data
        if addr == REG_CTRL:
            host.ctrl.set(cycle, data & 7)
        elif addr == REG_START_MODE:
            host.start_mode.set(cycle, data & 7)
        elif addr == REG_SWITCH_CFG:
            host.switch_cfg.set(cycle, data & 0xFF07)
        elif addr == REG_IRQ_ENABLE:
            host.irq_enable.set(cycle, data & 0x3FF)
        elif addr == REG_CNT_CLEAR and data & 1:
            host.clears.append(access.cycle)
        elif addr == REG_STATUS:
            host.status_clears.append((access.cycle, data & 0x3FF))
        elif addr == REG_SWITCH:
            host.switches.append((access.cycle, data & 7))
        elif REG_MODE_TABLE <= addr < REG_MODE_TABLE + 4 * NUM_MODES:
            host.table[(addr - REG_MODE_TABLE) // 4].set(cycle, data & 0xFFF)
    return host


def read_resets(path):
    """Cycles in which rst_ni falls, from an optional reset trace."""
    if not os.path.isfile(path):
        return []
    cycles, levels = read_irq(path)
    return [int(cycle) for cycle, level in zip(cycles, levels) if level == 0]


# =============================================================================
# Receiver lanes
# =============================================================================

class LaneRun:
    """One physical lane over one receive enable: lock, offset and number."""

    def __init__(self, cfg, words, cycles, start):
        self.cfg = cfg
        self.words = np.asarray(words, dtype=np.uint32)
        self.cycles = np.asarray(cycles, dtype=np.int64)
        self.start = start
        self.states = Timeline((HUNT, 0))
        self.numbers = Timeline(None)
        self.states.set(start, (HUNT, 0))
        self.numbers.set(start, None)
        self.lock_losses = []
        self.locks = []
        if len(self.words) > 1:
            self._lock()
            self._number()

    def realigned(self, index, offset):
        """Words at a bit offset, for word indices of at least 1."""
        index = np.asarray(index, dtype=np.int64)
        window = (self.words[index - 1].astype(np.uint64) << np.uint64(32)) \
            | self.words[index].astype(np.uint64)
        return ((window >> np.uint64(32 - offset)) & np.uint64(WORD_MASK)).astype(np.uint32)

    def shown(self, index, offset):
        """Cycle in which the last bit of a realigned word was on the port."""
        index = np.asarray(index, dtype=np.int64)
        return self.cycles[index - 1] if offset == 0 else self.cycles[index]

    def _lock(self):
        frame_words = self.cfg.frame_words
        count = len(self.words)
        words = self.words.astype(np.uint64)
        window = (words[:-1] << np.uint64(32)) | words[1:]
        first = np.full(count, -1, dtype=np.int64)
        for offset in range(31, -1, -1):
            word = (window >> np.uint64(32 - offset)) & np.uint64(WORD_MASK)
            first[1:][word == ALIGN_PATTERN] = offset
        hits = np.flatnonzero(first >= 0)

        state = HUNT
        position = 1
        base = offset = found = misses = lock_start = 0
        while True:
            if state == HUNT:
                slot = int(np.searchsorted(hits, position))
                if slot == len(hits):
                    break
                base = int(hits[slot])
                offset = int(first[base])
                state, found = VERIFY, 0
                self.states.set(int(self.cycles[base]), (VERIFY, offset))
                continue

            following = base + frame_words
            if following >= count:
                break
            word = int(self.realigned([following], offset)[0])
            present = popcount(word ^ ALIGN_PATTERN) <= ALIGN_TOLERANCE
            cycle = int(self.cycles[following])
            base = following
            if state == VERIFY:
                if not present:
                    state, position = HUNT, following + 1
                    self.states.set(cycle, (HUNT, offset))
                    continue
                found += 1
                if found == 2:
                    state, misses, lock_start = LOCKED, 0, following
                    self.states.set(cycle, (LOCKED, offset))
            elif present:
                misses = 0
            else:
                misses += 1
                if misses == LOCK_MISSES:
                    state, position = HUNT, following + 1
                    self.states.set(cycle, (HUNT, offset))
                    self.lock_losses.append(cycle)
                    self.locks.append((lock_start, following, offset))
        if state == LOCKED:
            self.locks.append((lock_start, count, offset))

    def _number(self):
        frame_words = self.cfg.frame_words
        for start, end, offset in self.locks:
            index = np.arange(start + 1, end, frame_words)
            markers = self.realigned(index, offset) if len(index) else np.zeros(0, np.uint32)
            lane = (markers >> 24) & 0xFF
            valid = lane == (~(markers >> 16) & 0xFF)
            number = candidate = None
            for position, is_valid, value in zip(index, valid, lane):
                if not is_valid:
                    candidate = None
                    continue
                value = int(value)
                cycle = int(self.cycles[position])
                if number is None or (value != number and candidate == value):
                    number, candidate = value, None
                    self.numbers.set(cycle, number)
                elif value == number:
                    candidate = None
                else:
                    candidate = value
            if end < len(self.words):
                self.numbers.set(int(self.cycles[end]), None)

    def lock_at(self, cycle):
        """(start, end, offset) of the LOCKED span that holds a cycle."""
        for start, end, offset in self.locks:
            last = self.cycles[end] if end < len(self.words) else np.iinfo(np.int64).max
            if self.cycles[start] <= cycle < last:
                return start, end, offset
        return None


# =============================================================================
# Receiver frames
# =============================================================================

@dataclass
class ReadOverhead:
    early: int
    late: int
    overhead: Overhead


@dataclass
class Delivery:
    """Beats that one alignment delivers, and how many must be seen."""
    data: np.ndarray
    user: np.ndarray
    last: np.ndarray
    shown: np.ndarray
    frame: np.ndarray
    row: np.ndarray
    required: int
    cut: str


class Receiver:
    """The receive direction of one instance over a whole trace."""

    def __init__(self, cfg, host):
        self.cfg = cfg
        self.host = host
        self.events = {name: [] for name in COUNTERS}
        self.bip_events = [[] for _ in range(cfg.lanes)]
        self.lock_events = [[] for _ in range(cfg.lanes)]
        self.reads = []
        self.deliveries = []
        self.lanes = [[] for _ in range(cfg.lanes)]
        self.aligned = Timeline(False)
        self.mode = Timeline(None)
        self.mode_unknown = Timeline(False)
        self.schedule = Timeline(None)
        self.accept = Timeline(None)
        self.answer = Timeline((ACK_NONE, 0, 0))
        self.skews = [Timeline(0) for _ in range(cfg.lanes)]
        self.aligned_skews = [Timeline(0) for _ in range(cfg.lanes)]
        self.evaluations = []
        self.frames = []
        self.end_cycle = 0

    # -------------------------------------------------------------------------
    # Whole trace
    # -------------------------------------------------------------------------

    def run(self, cycles, masks, data, end_cycle):
        self.end_cycle = end_cycle
        for first, last in self.host.rx_periods():
            stop = end_cycle if last is None else last
            select = (cycles >= first) & (cycles <= stop)
            self._period(first, last, cycles[select], masks[select], data[select])
        return self

    def _period(self, first, last, cycles, masks, data):
        cfg = self.cfg
        runs = []
        for lane in range(cfg.lanes):
            valid = (masks >> lane & 1).astype(bool)
            run = LaneRun(cfg, data[valid, lane], cycles[valid], first)
            if last is not None:
                run.states.set(last + 1, (HUNT, 0))
                run.numbers.set(last + 1, None)
            runs.append(run)
            self.lanes[lane].append(run)
            for cycle in run.lock_losses:
                self.lock_events[lane].append(Event(cycle, cycle + EVENT_MARGIN))
        held = self.answer.values[-1][1:]
        self.state = dict(expected=None, schedule=None, answer=(ACK_NONE,) + held,
                          accept=None, zeros=0, idle_read=False)
        self.answer.set(first, (ACK_NONE,) + self.answer.values[-1][1:])
        self.accept.set(first, None)
        self.schedule.set(first, None)
        self.mode.set(first, None)
        self.mode_unknown.set(first, False)
        self.pending_loss = False
        for interval in self._intervals(runs, first, last):
            self._align(runs, *interval, last)
        if last is not None:
            self.aligned.set(last + 1, False)
            self.mode.set(last + 1, None)
            self.mode_unknown.set(last + 1, False)
            self.schedule.set(last + 1, None)
            self.accept.set(last + 1, None)
            self.answer.set(last + 1, (ACK_NONE,) + self.answer.values[-1][1:])

    def _intervals(self, runs, first, last):
        """Spans (on, off, numbers) in which the lanes may be aligned."""
        cfg = self.cfg
        cycles = sorted({cycle for run in runs for cycle in run.states.cycles + run.numbers.cycles
                         if cycle >= first})
        intervals = []
        current = None
        for cycle in cycles:
            numbers = tuple(run.numbers.at(cycle) for run in runs)
            locked = all(run.states.at(cycle)[0] == LOCKED for run in runs)
            good = (locked and None not in numbers and len(set(numbers)) == cfg.lanes
                    and max(numbers) < cfg.lanes)
            if current is not None and (not good or numbers != current[2]):
                intervals.append((current[0], cycle, current[2], True))
                current = None
            if good and current is None:
                current = (cycle, None, numbers)
        if current is not None:
            intervals.append((current[0], None, current[2], False))
        if last is not None:
            intervals = [(on, off, numbers, lost and off <= last)
                         for on, off, numbers, lost in intervals if on <= last]
        return intervals

    # -------------------------------------------------------------------------
    # Deskew
    # -------------------------------------------------------------------------

    def _align(self, runs, on, off, numbers, lost, last):
        cfg = self.cfg
        frame_words = cfg.frame_words
        spans = [run.lock_at(on) for run in runs]
        never = np.iinfo(np.int64).max
        off_cycle = never if off is None else off
        if last is not None:
            off_cycle = min(off_cycle, last + 1)
        start = on + ALIGN_DELAY
        while True:
            start = self._attempt_start(runs, spans, start, off_cycle)
            if start is None:
                return
            heads = []
            for run, (span_start, span_end, offset) in zip(runs, spans):
                after = int(np.searchsorted(run.cycles, start, 'left'))
                steps = max(0, -(-(after - span_start) // frame_words))
                heads.append(span_start + steps * frame_words)
            ends = [min(span_end, len(run.words)) for run, (_, span_end, _) in zip(runs, spans)]
            last_head = max(int(run.cycles[head]) if head < end else never
                            for run, head, end in zip(runs, heads, ends))

            # A lane that has written more than half a store before the last
            # lane's row 0 ends the attempt in the next cycle, which empties
            # the stores with any row 0 of that cycle, and the retry starts
            # after it, so lanes split across two frames pair up next time.
            # This holds also when the last lane's row 0 comes only after the
            # lanes stop qualifying or the trace ends.
            limit = cfg.deskew_depth // 2
            overrun = min((int(run.cycles[head + limit]) for run, head, end
                           in zip(runs, heads, ends) if head + limit < end), default=never)
            if overrun < min(last_head, off_cycle):
                self.events['skew'].append(Event(overrun, overrun + EVENT_MARGIN,
                                                 optional=overrun + 2 >= off_cycle))
                for lane, (run, head) in enumerate(zip(runs, heads)):
                    written = int(np.searchsorted(run.cycles, overrun, 'right')) - head
                    self.skews[lane].set(overrun, max(written, 0))
                start = overrun + 2
                continue
            if last_head >= off_cycle:
                return
            skews = [int(np.searchsorted(run.cycles, last_head, 'left')) - head
                     for run, head in zip(runs, heads)]
            for lane, skew in enumerate(skews):
                self.skews[lane].set(last_head, skew)
                self.aligned_skews[lane].set(last_head, skew)

            # Rows in lockstep
            rows = min(min(span_end, len(run.words)) - head
                       for run, head, (_, span_end, _) in zip(runs, heads, spans))
            written = np.stack([run.cycles[head:head + rows] for run, head in zip(runs, heads)],
                               axis=1)
            complete = written.max(axis=1)
            steps = np.arange(rows, dtype=np.int64)
            read = steps + np.maximum.accumulate(complete + 1 - steps)
            # A lane that runs ahead of a stalled one fills its store
            full_cycle = never
            for run, head, (_, span_end, _) in zip(runs, heads, spans):
                writes = run.cycles[head:min(span_end, len(run.words))]
                done = np.searchsorted(read, writes, 'left')
                full = np.flatnonzero(np.arange(len(writes)) - done >= cfg.deskew_depth)
                if len(full):
                    full_cycle = min(full_cycle, int(writes[full[0]]))
            cut = min(full_cycle, off_cycle)
            keep = int(np.searchsorted(read, cut, 'left')) if cut < never else rows

            order = np.argsort(numbers)
            words = np.zeros((keep, cfg.lanes), dtype=np.uint32)
            shown = np.zeros((keep, cfg.lanes), dtype=np.int64)
            for logical, lane in enumerate(order):
                run = runs[lane]
                index = np.arange(heads[lane], heads[lane] + keep)
                offset = spans[lane][2]
                words[:, logical] = run.realigned(index, offset)
                shown[:, logical] = run.shown(index, offset)

            self.aligned.set(last_head + 1, True)
            if cut == never:
                reason = 'end'
            elif cut == full_cycle or (lost and cut == off):
                reason = 'loss'
            else:
                reason = 'disable'
            self._frames(words, shown.max(axis=1), read[:keep], reason,
                         self.end_cycle + 1 if cut == never else cut)
            if reason == 'loss':
                self.events['align_loss'].append(Event(cut, cut + EVENT_MARGIN))
                self.aligned.set(cut, False)
                self.mode_unknown.set(cut, True)
                self.pending_loss = True

                # The row 0 that ends a lock may still reach the frame check
                if self.state['expected'] is not None:
                    self.events['drop_frame'].append(Event(cut - 2, cut + EVENT_MARGIN,
                                                           optional=True))
            if reason == 'loss' and cut == full_cycle and cut < off_cycle:
                start = cut + 1
                continue
            if reason != 'end':
                self.aligned.set(cut, False)
            return

    def _attempt_start(self, runs, spans, start, off_cycle):
        """First cycle from start in which the last word of every lane is of a
        row above DeskewDepth/2, or else the cycle in which physical lane 0
        passes on its second row 0 from start. None when the lanes stop
        qualifying first."""
        frame_words = self.cfg.frame_words
        half = self.cfg.deskew_depth // 2
        never = np.iinfo(np.int64).max

        # Second row 0 of physical lane 0
        run, (span_start, span_end, _) = runs[0], spans[0]
        after = max(int(np.searchsorted(run.cycles, start, 'left')), span_start)
        second = span_start + (-(-(after - span_start) // frame_words) + 1) * frame_words
        fallback = int(run.cycles[second]) if second < min(span_end, len(run.words)) else never

        # Row rule
        cycle = start
        while cycle < min(off_cycle, fallback):
            later = cycle
            for run, (span_start, span_end, _) in zip(runs, spans):
                last = int(np.searchsorted(run.cycles, cycle, 'left')) - 1
                row = (last - span_start) % frame_words
                if last >= span_start and row > half:
                    continue
                needed = span_start + half + 1 if last < span_start else last + half + 1 - row
                if needed >= min(span_end, len(run.words)):
                    later = never
                    break
                later = max(later, int(run.cycles[needed]) + 1)
            if later == cycle:
                return cycle
            cycle = later
        return fallback if fallback < off_cycle else None

    # -------------------------------------------------------------------------
    # Frame checks, mode and delivery
    # -------------------------------------------------------------------------

    def _frames(self, words, shown, read, reason, cut):
        cfg = self.cfg
        frame_words = cfg.frame_words
        data_rows = cfg.data_rows
        lanes = cfg.lanes
        state = self.state
        state['expected'] = None
        count = len(words)
        if not count:
            return
        if state['schedule'] is not None:
            state['schedule'] = None
            self.schedule.set(int(shown[0]), None)
        frames = -(-count // frame_words)

        # Overheads and alignment words of every frame at once
        full_rows = frames * frame_words
        padded = np.zeros((full_rows, lanes), dtype=np.uint32)
        padded[:count] = words
        framed = padded.reshape(frames, frame_words, lanes)
        overheads = (framed[:, 2].astype(np.uint64) << np.uint64(32)) | framed[:, 3]
        crc_good = crc8(overheads) == (overheads & np.uint64(0xFF)).astype(np.uint8)
        align_errors = popcount32(framed[:, 0] ^ np.uint32(ALIGN_PATTERN))

        fc_ref = None
        previous_bip = None
        beats = []
        for frame in range(frames):
            base = frame * frame_words
            available = min(frame_words, count - base)
            if available < HEADER_ROWS:
                break
            early = int(shown[base + 3])
            late = int(read[base + 3]) + EVENT_MARGIN
            values = [int(value) for value in overheads[frame]]
            lane_overheads = [Overhead.unpack(value) for value in values]
            named = {item.mode for item in lane_overheads} | {item.req_mode
                                                               for item in lane_overheads}

            # Take a write that lands while the overhead is evaluated as served
            # before the comparison, which then read the new value. The cycle of
            # the comparison is not known, and one served in it is refused.
            table = self.host.table_at(early)
            for entry in named:
                landed = self.host.table[entry].during(early - 1, min(late + 1, cut - 1))
                table[entry] = landed[-1]
            good = [bool(flag) for flag in crc_good[frame]]
            align_present = bool(np.all(align_errors[frame] <= FRAME_TOLERANCE))

            # BIP of the previous frame
            bip_checked = previous_bip is not None
            bip_wrong = False
            if previous_bip is not None:
                marker = framed[frame, 1].astype(np.int64)
                bip = (marker >> 8) & 0xFF
                bip_n = marker & 0xFF
                wrong = (bip != previous_bip) | (bip_n != (~previous_bip & 0xFF))
                bip_wrong = bool(np.any(wrong))
                for logical in np.flatnonzero(wrong):
                    self.bip_events[logical].append(Event(int(shown[base + 1]), late))

            # Overhead CRC and the read overhead
            # A frame that misses its alignment word may or may not have its
            # overheads checked, so its CRC and FC errors are optional.
            failures = lanes - sum(good)
            if failures:
                self.events['crc'].append(Event(early, late, failures,
                                                optional=not align_present))
            chosen = None
            for first in range(lanes):
                if chosen is not None:
                    break
                for second in range(first + 1, lanes):
                    if good[first] and good[second] and values[first] == values[second]:
                        chosen = lane_overheads[first]
                        break
            self.evaluations.append((early, late, named))

            # Expected mode
            expected = state['expected']

            # Rule 3 waits for a schedule while an accept is held, and also after
            # an enable until an overhead with REQ = 0 is read, because the far
            # end may be counting down on an accept that was cleared.
            held_off = state['schedule'] is None and (state['accept'] is not None
                                                      or not state['idle_read'])
            scheduled = False
            if state['schedule'] is not None and state['schedule'][1] == frame:
                expected = state['schedule'][0]
                scheduled = True
                state['schedule'] = None
                self.schedule.set(early, None)

            def confirms(item, mode):
                return item.mode == mode and table[mode] != 0 and item.rows == table[mode]

            # Frame mode
            rule = 5
            mode = None
            if expected is not None and any(flag and confirms(item, expected)
                                            for flag, item in zip(good, lane_overheads)):
                rule, mode = 1, expected
            elif chosen is not None and confirms(chosen, chosen.mode):
                rule, mode = 2, chosen.mode
            elif expected is not None and not any(good) and not held_off:
                rule, mode = 3, expected
            elif expected is not None:
                rule = 4
            dropped = False
            if not align_present:
                mode = expected
                dropped = expected is not None
            elif rule == 4:
                dropped = True
            else:
                if rule == 2 and expected is not None:
                    self.events['mismatch'].append(Event(early, late))
                if rule == 1 and scheduled:
                    self.events['rx_switch'].append(Event(early, late))
            if dropped:
                self.events['drop_frame'].append(Event(early, late))
                self.pending_loss = True
            state['expected'] = mode
            self.mode.set(early, mode)
            self.mode_unknown.set(early, False)
            if mode is not None and state['accept'] == mode:
                state['accept'] = None
                self.accept.set(early, None)

            # Frame counter
            if chosen is not None:
                if fc_ref is not None and (fc_ref[0] + frame - fc_ref[1]) % 256 != chosen.fc:
                    self.events['fc'].append(Event(early, late, optional=not align_present))
                fc_ref = (chosen.fc, frame)
                self.reads.append(ReadOverhead(early, late, chosen))
                self._protocol(chosen, table, frame, early)

            self.frames.append(dict(early=early, late=late, rule=rule, mode=mode,
                                    dropped=dropped, align=align_present, read=chosen,
                                    fc=chosen.fc if chosen else None, bip_checked=bip_checked,
                                    bip_wrong=bip_wrong))

            # BIP of this frame for the next
            previous_bip = None
            if mode is not None and available == frame_words:
                kinds = np.concatenate([[KIND_ALIGN, KIND_MARKER, KIND_OVERHEAD, KIND_OVERHEAD],
                                        data_kinds(table[mode], data_rows)])
                previous_bip = frame_bip(framed[frame], kinds)

            # Delivery
            if mode is None or dropped:
                continue
            all_rows = bool(self.host.ctrl.at(int(shown[base])) >> 2 & 1)
            payload = payload_mask(table[mode], data_rows)
            rows = np.arange(available - HEADER_ROWS)
            if not all_rows:
                rows = rows[payload[:len(rows)]]
            if not len(rows):
                continue
            user = np.full(len(rows), mode << 3, dtype=np.int64)
            if all_rows:
                user[~payload[rows]] |= USER_FEC
            user[0] |= USER_FIRST
            if self.pending_loss:
                user[0] |= USER_LOSS
                self.pending_loss = False
            positions = base + HEADER_ROWS + rows
            number = np.full(len(rows), len(self.frames) - 1)
            beats.append((words[positions], user, (rows == data_rows - 1).astype(np.int64),
                          shown[positions], read[positions], number, rows))

        self._deliver(beats, reason, cut)

    def _protocol(self, overhead, table, frame, early):
        state = self.state
        loaded = table[overhead.req_mode] != 0 and table[overhead.req_mode] == overhead.req_rows
        if overhead.req:
            state['zeros'] = 0
            state['answer'] = (ACK_ACCEPT if loaded else ACK_REFUSE, overhead.req_id,
                               overhead.req_mode)
            state['accept'] = overhead.req_mode if loaded else None
            self.accept.set(early, state['accept'])
        else:
            state['idle_read'] = True
            state['zeros'] += 1
            if state['zeros'] >= 2 and state['answer'][0] != ACK_NONE:
                state['answer'] = (ACK_NONE,) + state['answer'][1:]
                state['accept'] = None
                self.accept.set(early, None)
        self.answer.set(early, state['answer'])
        if overhead.cd and state['schedule'] is None and loaded:
            state['schedule'] = (overhead.req_mode, frame + overhead.cd)
            self.schedule.set(early, overhead.req_mode)

    def _deliver(self, beats, reason, cut):
        cfg = self.cfg
        if beats:
            data, user, last, shown, reads, frame, row = (np.concatenate(part)
                                                          for part in zip(*beats))
        else:
            data = np.zeros((0, cfg.lanes), dtype=np.uint32)
            user = last = shown = reads = frame = row = np.zeros(0, dtype=np.int64)
        if reason == 'loss':
            required = int(np.sum(reads < cut - EVENT_MARGIN))
        else:
            required = max(0, int(np.sum(reads < cut - EVENT_MARGIN)) - cfg.out_fifo - 2)
        self.deliveries.append(Delivery(data, user, last, shown, frame, row, required, reason))


def popcount32(values):
    value = np.asarray(values, dtype=np.uint64)
    value = value - ((value >> np.uint64(1)) & np.uint64(0x55555555))
    value = (value & np.uint64(0x33333333)) + ((value >> np.uint64(2)) & np.uint64(0x33333333))
    value = (value + (value >> np.uint64(4))) & np.uint64(0x0F0F0F0F)
    return ((value * np.uint64(0x01010101)) & np.uint64(WORD_MASK)) >> np.uint64(24)


# =============================================================================
# Transmitter check
# =============================================================================

class Mismatch(Exception):
    pass


@dataclass
class TxFrame:
    period: int
    first: int
    overhead: Overhead
    complete: bool
    state: tuple = None


class TransmitCheck:
    """Checks the transmitted rows of one instance against its inputs."""

    def __init__(self, cfg, host, receiver):
        self.cfg = cfg
        self.host = host
        self.receiver = receiver
        self.events = {'underrun': [], 'tx_switch': [], 'fail_switch': []}
        self.frames = []
        self.req_id = 0
        self.period_end = -1

    def run(self, client_cycles, client_beats, cycles, kinds, modes, rows, end_cycle):
        periods = self.host.tx_periods()
        inside = np.zeros(len(cycles), dtype=bool)
        client_inside = np.zeros(len(client_cycles), dtype=bool)
        for number, (first, last) in enumerate(periods):
            stop = end_cycle if last is None else last
            select = (cycles >= first) & (cycles <= stop)
            client = (client_cycles >= first) & (client_cycles <= stop)
            inside |= select
            client_inside |= client
            self._period(number, first, last, client_cycles[client], client_beats[client],
                         cycles[select], kinds[select], modes[select], rows[select])
        if not np.all(inside):
            cycle = int(cycles[np.flatnonzero(~inside)[0]])
            raise Mismatch(f'line_tx cycle {cycle}: row transferred while TX_EN is 0')
        if not np.all(client_inside):
            cycle = int(client_cycles[np.flatnonzero(~client_inside)[0]])
            raise Mismatch(f'client cycle {cycle}: beat transferred while TX_EN is 0')
        return self

    # -------------------------------------------------------------------------
    # One enable
    # -------------------------------------------------------------------------

    def _period(self, number, first, last, client_cycles, client_beats, cycles, kinds, modes,
                rows):
        cfg = self.cfg
        frame_words = cfg.frame_words
        data_rows = cfg.data_rows
        count = len(cycles)
        payload_beats = []
        payload_cycles = []
        idle_rows = []
        sent_count = 0
        frames = []
        bip = np.zeros(cfg.lanes, dtype=np.int64)
        for start in range(0, count, frame_words):
            stop = min(start + frame_words, count)
            frame = rows[start:stop]
            kind = kinds[start:stop]
            cycle = int(cycles[start])

            def where(row):
                return f'line_tx cycle {int(cycles[start + row])} frame at {cycle} row {row}'

            # Header rows
            expected_kinds = np.array([KIND_ALIGN, KIND_MARKER, KIND_OVERHEAD, KIND_OVERHEAD])
            header = min(HEADER_ROWS, len(frame))
            wrong = np.flatnonzero(kind[:header] != expected_kinds[:header])
            if len(wrong):
                row = int(wrong[0])
                raise Mismatch(f'{where(row)}: kind expected {expected_kinds[row]} '
                               f'got {kind[row]}')
            if np.any(frame[0] != ALIGN_PATTERN):
                pattern = beat_text([ALIGN_PATTERN] * cfg.lanes)
                raise Mismatch(f'{where(0)}: alignment word expected {pattern} '
                               f'got {beat_text(frame[0])}')
            if len(frame) > 1:
                marker = np.array([marker_word(lane, int(bip[lane])) for lane in range(cfg.lanes)],
                                  dtype=np.uint32)
                if np.any(frame[1] != marker):
                    raise Mismatch(f'{where(1)}: marker expected {beat_text(marker)} '
                                   f'got {beat_text(frame[1])}')
            if len(frame) < HEADER_ROWS:
                break
            if np.any(frame[2] != frame[2][0]) or np.any(frame[3] != frame[3][0]):
                raise Mismatch(f'{where(2)}: overhead differs between lanes')
            value = int(frame[2][0]) << 32 | int(frame[3][0])
            overhead = Overhead.unpack(value)
            if not overhead.crc_good():
                raise Mismatch(f'{where(3)}: overhead CRC expected '
                               f'{crc8_int(overhead.body()):02x} got {overhead.crc:02x}')
            if overhead.reserved:
                raise Mismatch(f'{where(3)}: reserved bits {overhead.reserved:02x}')
            table = self.host.table_at(cycle)
            if overhead.rows != table[overhead.mode] or not 1 <= overhead.rows <= data_rows:
                raise Mismatch(f'{where(2)}: ROWS expected {table[overhead.mode]} (entry '
                               f'{overhead.mode}) got {overhead.rows}')
            wrong = np.flatnonzero(modes[start:stop] != overhead.mode)
            if len(wrong):
                row = int(wrong[0])
                raise Mismatch(f'{where(row)}: mode side band expected {overhead.mode} '
                               f'got {modes[start + row]}')

            # Data rows
            payload = payload_mask(overhead.rows, data_rows)[:len(frame) - HEADER_ROWS]
            data_kind = kind[HEADER_ROWS:]
            carries = (data_kind == KIND_PAYLOAD) | (data_kind == KIND_IDLE)
            bad = np.flatnonzero(np.where(payload, ~carries, data_kind != KIND_FEC))
            if len(bad):
                row = int(bad[0]) + HEADER_ROWS
                expected = 'payload or idle' if payload[row - HEADER_ROWS] else 'FEC'
                raise Mismatch(f'{where(row)}: kind expected {expected} got {kind[row]}')
            zero = (data_kind == KIND_FEC) | (data_kind == KIND_IDLE)
            nonzero = np.flatnonzero(zero & np.any(frame[HEADER_ROWS:] != 0, axis=1))
            if len(nonzero):
                row = int(nonzero[0]) + HEADER_ROWS
                raise Mismatch(f'{where(row)}: FEC or idle row expected 0 '
                               f'got {beat_text(frame[row])}')
            taken = np.flatnonzero(data_kind == KIND_PAYLOAD) + HEADER_ROWS
            done = sent_count
            available = min(len(taken), len(client_beats) - done)
            differ = np.flatnonzero(np.any(frame[taken[:available]]
                                           != client_beats[done:done + available], axis=1))
            if len(differ):
                row = int(taken[differ[0]])
                index = done + int(differ[0])
                raise Mismatch(f'{where(row)}: payload beat {index} of the enable expected '
                               f'{beat_text(client_beats[index])} (client cycle '
                               f'{int(client_cycles[index])}) got {beat_text(frame[row])}')
            payload_beats.append(frame[taken])
            payload_cycles.append(cycles[start + taken])
            sent_count += len(taken)
            for row in np.flatnonzero(data_kind == KIND_IDLE) + HEADER_ROWS:
                idle_rows.append(start + row)
                presented = int(cycles[start + row - 1]) + 1
                self.events['underrun'].append(Event(presented,
                                                     int(cycles[start + row]) + EVENT_MARGIN))
            complete = len(frame) == frame_words
            if complete:
                bip = frame_bip(frame, kind)
            frames.append(TxFrame(number, cycle, overhead, complete))

        # Client beats in order, exactly once
        sent = np.concatenate(payload_beats + [np.zeros((0, cfg.lanes), np.uint32)])
        sent_cycles = np.concatenate(payload_cycles + [np.zeros(0, np.int64)])
        if len(sent) > len(client_beats):
            raise Mismatch(f'line_tx cycle {int(sent_cycles[len(client_beats)])}: payload row '
                           f'with no client beat left')
        differ = np.flatnonzero(np.any(sent != client_beats[:len(sent)], axis=1))
        if len(differ):
            index = int(differ[0])
            raise Mismatch(f'line_tx cycle {int(sent_cycles[index])}: payload beat {index} of the '
                           f'enable expected {beat_text(client_beats[index])} (client cycle '
                           f'{int(client_cycles[index])}) got {beat_text(sent[index])}')
        early = np.flatnonzero(client_cycles[:len(sent)] >= sent_cycles)
        if len(early):
            index = int(early[0])
            raise Mismatch(f'line_tx cycle {int(sent_cycles[index])}: payload beat {index} sent '
                           f'before its client transfer at {int(client_cycles[index])}')
        left = len(client_beats) - len(sent)
        if left > cfg.in_fifo + 2:
            raise Mismatch(f'client: {left} beats of the enable from cycle {first} never sent, '
                           f'at most {cfg.in_fifo + 2} may wait or be discarded')

        # A row withdrawn at the disable may have been counted as idle
        if last is not None:
            self.events['underrun'].append(Event(last - 2, last + EVENT_MARGIN, optional=True))

        # Idle rows only at an empty FIFO, and the FIFO within its depth
        idle_index = np.array(idle_rows, dtype=np.int64)
        if len(idle_index):
            presented = cycles[idle_index - 1] + 1
            taken_before = np.searchsorted(sent_cycles, cycles[idle_index], 'left')
            waiting = np.searchsorted(client_cycles, presented - 2, 'left') - taken_before
            wrong = np.flatnonzero(waiting > 0)
            if len(wrong):
                index = idle_index[wrong[0]]
                raise Mismatch(f'line_tx cycle {int(cycles[index])}: idle row while '
                               f'{waiting[wrong[0]]} client beats waited')
        if len(client_cycles):
            row_index = np.searchsorted(cycles, sent_cycles)
            presented = np.where(row_index > 0, cycles[np.maximum(row_index - 1, 0)] + 1, first)
            taken = np.searchsorted(np.sort(presented), client_cycles, 'right')
            held = np.arange(1, len(client_cycles) + 1) - taken
            over = np.flatnonzero(held > cfg.in_fifo + 1)
            if len(over):
                index = int(over[0])
                raise Mismatch(f'client cycle {int(client_cycles[index])}: {held[index]} beats '
                               f'in a FIFO of {cfg.in_fifo}')

        self._protocol(number, first, last, frames)
        self.frames.extend(frames)

    # -------------------------------------------------------------------------
    # Switch protocol
    # -------------------------------------------------------------------------

    def _protocol(self, number, first, last, frames):
        host = self.host
        reads = self.receiver.reads if self.receiver is not None else []
        answer = self.receiver.answer if self.receiver is not None else Timeline((0, 0, 0))
        read_early = [read.early for read in reads]
        writes = [(cycle, mode) for cycle, mode in host.switches if cycle >= first - 1
                  and (last is None or cycle <= last)]
        mode = host.start_mode.at(first - 1)
        state = TX_IDLE
        if any(self.period_end <= cycle < first for cycle in host.resets):
            self.req_id = 0
        req_id = self.req_id
        req_mode = req_rows = sent = countdown = 0
        req_start = None
        req_reads = [[]]
        previous = first - 1
        used = 0

        def answers(kind, after, before):
            """(possible, sure) that a read answer of a kind was taken in (after, before)."""
            possible = False
            sure = True
            for taken in req_reads:
                found_possible = found_sure = False
                for read in taken:
                    if read.early >= before:
                        break
                    item = read.overhead
                    if item.ack == kind and item.ack_id == req_id and item.ack_mode == req_mode:
                        found_possible = True
                        if read.late < before:
                            found_sure = True
                possible |= found_possible
                sure &= found_sure
            return possible, sure

        for index, frame in enumerate(frames):
            item = frame.overhead
            cycle = frame.first
            where = f'line_tx cycle {cycle} frame {index} of the enable'
            window = [write for write in writes[used:] if write[0] < cycle]
            used += len(window)

            if item.fc != index % 256:
                raise Mismatch(f'{where}: FC expected {index % 256:02x} got {item.fc:02x}')
            choices = answer.during(cycle - EVENT_MARGIN - 1, cycle)
            # Clearing RX_EN may also zero the held ACK_ID and ACK_MODE
            if (item.ack, item.ack_id, item.ack_mode) not in choices and not (
                    (item.ack, item.ack_id, item.ack_mode) == (ACK_NONE, 0, 0)
                    and any(choice[0] == ACK_NONE for choice in choices)
                    and self._cleared_answer(cycle)):
                raise Mismatch(f'{where}: ACK/ACK_ID/ACK_MODE expected one of {choices} got '
                               f'{(item.ack, item.ack_id, item.ack_mode)}')

            def expect(**fields):
                for name, value in fields.items():
                    if getattr(item, name) != value:
                        phase = ('idle', 'request', 'countdown')[state]
                        raise Mismatch(f'{where}: {name.upper()} expected {value} got '
                                       f'{getattr(item, name)} (state {phase})')

            def start_request(write):
                nonlocal state, req_id, req_mode, req_rows, sent, req_start, req_reads
                req_id ^= 1
                req_mode = write[1]
                req_rows = host.table[req_mode].at(write[0] + 1)
                expect(req=1, req_id=req_id, req_mode=req_mode, req_rows=req_rows, cd=0, mode=mode)
                state, sent, req_start = TX_REQUEST, 1, write[0]
                req_reads = self._request_reads(reads, read_early, write[0], req_id, req_mode)

            if state == TX_REQUEST:
                accept_possible, accept_sure = answers(ACK_ACCEPT, req_start, cycle)
                refuse_possible, refuse_sure = answers(ACK_REFUSE, req_start, cycle)
                limits = [value >> 8 & 0xFF for value in
                          host.switch_cfg.during(previous - EVENT_MARGIN, cycle)]
                timeout_possible = sent >= min(limits) and not accept_sure
                timeout_sure = sent >= max(limits) and not accept_possible
                if item.req and item.cd:
                    if not accept_possible:
                        raise Mismatch(f'{where}: countdown CD={item.cd} started with no accept '
                                       f'for REQ_ID {req_id} mode {req_mode} read before')
                    counts = [value & 7 for value in host.switch_cfg.during(req_start, cycle)]
                    if item.cd not in counts:
                        raise Mismatch(f'{where}: CD expected {counts} got {item.cd}')
                    expect(req_id=req_id, req_mode=req_mode, req_rows=req_rows, mode=mode)
                    state, countdown = TX_COUNTDOWN, item.cd
                elif item.req and item.req_id == req_id:
                    if accept_sure:
                        raise Mismatch(f'{where}: accept for REQ_ID {req_id} read before, '
                                       f'expected a countdown, got CD 0')
                    if refuse_sure or timeout_sure:
                        reason = ('refuse read' if refuse_sure
                                  else f'{sent} frames sent (T {limits})')
                        raise Mismatch(f'{where}: request expected to end ({reason}), got REQ 1')
                    expect(req_mode=req_mode, req_rows=req_rows, cd=0, mode=mode)
                    sent += 1
                else:
                    if not (refuse_possible or timeout_possible):
                        reason = ('an accept taken' if accept_sure
                                  else f'{sent} of T {limits} frames')
                        raise Mismatch(f'{where}: request ended with no refuse and {reason}')
                    self.events['fail_switch'].append(Event(previous, cycle + EVENT_MARGIN))
                    state = TX_IDLE
                    if item.req:
                        if not window:
                            raise Mismatch(f'{where}: new REQ_ID with no accepted SWITCH write')
                        start_request(window[-1])
                    else:
                        expect(req_id=req_id, req_mode=0, req_rows=0, cd=0, mode=mode)
            elif state == TX_COUNTDOWN:
                if countdown > 1:
                    countdown -= 1
                    expect(req=1, req_id=req_id, req_mode=req_mode, req_rows=req_rows,
                           cd=countdown, mode=mode)
                else:
                    mode = req_mode
                    expect(req=0, req_id=req_id, req_mode=0, req_rows=0, cd=0, mode=mode)
                    self.events['tx_switch'].append(Event(previous, cycle + EVENT_MARGIN))
                    state = TX_IDLE
            elif window:
                start_request(window[0])
            else:
                if index == 0:
                    expect(mode=mode)
                expect(req=0, req_id=req_id, req_mode=0, req_rows=0, cd=0, mode=mode)

            shown_count = countdown if state == TX_COUNTDOWN else 0
            frame.state = (mode, state, req_mode, req_id, shown_count)
            previous = cycle

        # Requests after the last frame still toggle REQ_ID
        for write in writes[used:]:
            req_id ^= 1
        self.req_id = req_id
        self.period_end = first if last is None else last

    def _request_reads(self, reads, read_early, start, req_id, req_mode):
        """The reads that a request started in a cycle may take, once for each
        order of a read that may fall on either side of that cycle.

        The transmitter keeps the answer of the last read overhead. When that
        answer names the new request it is stale, and the request skips every
        read that repeats it until one carries a different answer."""
        resets = [reset for reset in self.host.resets if reset <= start]
        floor = resets[-1] if resets else -1
        begin = bisect.bisect_left(read_early, floor + 1)
        before = [read for read in reads[begin:] if read.late <= start]
        around = [read for read in reads[begin:] if read.early <= start < read.late]
        after = [read for read in reads[begin:] if read.early > start]
        if len(before) > 1:
            before = before[-1:]
        splits = [(before + around, after)]
        if around:
            splits.append((before, around + after))
        variants = []
        for kept_reads, following in splits:
            kept = ((ACK_NONE, 0, 0) if not kept_reads else
                    (kept_reads[-1].overhead.ack, kept_reads[-1].overhead.ack_id,
                     kept_reads[-1].overhead.ack_mode))
            stale = kept if (kept[0] != ACK_NONE and kept[1] == req_id
                             and kept[2] == req_mode) else None
            taken = list(following)
            if stale is not None:
                skip = 0
                while skip < len(taken) and (taken[skip].overhead.ack, taken[skip].overhead.ack_id,
                                             taken[skip].overhead.ack_mode) == stale:
                    skip += 1
                taken = taken[skip:]
            variants.append(taken)
        return variants

    def _cleared_answer(self, cycle):
        return any(last is not None and last < cycle for _, last in self.host.rx_periods()) \
            or any(reset < cycle for reset in self.host.resets)


# =============================================================================
# Register check
# =============================================================================

def counter_bounds(events, clears, cycle):
    """Lowest and highest counter value that a read in a cycle may return."""
    clear = max((value for value in clears if value < cycle), default=-1)
    low = high = 0
    for event in events:
        if event.early > cycle:
            continue
        if event.late >= clear + 1 or event.early > clear:
            high += event.count
        if event.early > clear + 1 and event.late < cycle and not event.optional:
            low += event.count
    return min(low, COUNTER_MAX), min(high, COUNTER_MAX)


class HostCheck:
    """Checks every register access of one instance against the model."""

    def __init__(self, cfg, host, receiver, transmit):
        self.cfg = cfg
        self.host = host
        self.receiver = receiver
        self.transmit = transmit
        self.events = {name: [] for name in COUNTERS}
        for name in self.events:
            self.events[name].extend(receiver.events.get(name, []))
            self.events[name].extend(transmit.events.get(name, []))
        self.frames = transmit.frames
        self.frame_cycles = [frame.first for frame in self.frames]

    # -------------------------------------------------------------------------
    # Transmit state around a cycle
    # -------------------------------------------------------------------------

    def _carried(self, frame):
        item = frame.overhead
        state = TX_IDLE if not item.req else (TX_COUNTDOWN if item.cd else TX_REQUEST)
        return (item.mode, state, item.req_mode, item.req_id, item.cd)

    def tx_choices(self, cycle):
        """TX_STATE tuples (mode, state, req_mode, req_id, cd) the design may show."""
        period = None
        for number, (first, last) in enumerate(self.host.tx_periods()):
            if first <= cycle and (last is None or cycle <= last + 1):
                period = number
        if period is None:
            return []
        slot = bisect.bisect_left(self.frame_cycles, cycle)
        previous = self.frames[slot - 1] if slot > 0 else None
        following = self.frames[slot] if slot < len(self.frames) else None
        if previous is not None and previous.period != period:
            previous = None
        if following is not None and following.period != period:
            following = None
        choices = []
        if following is not None:
            choices.append(self._carried(following))
        if previous is not None:
            mode, state, req_mode, req_id, cd = self._carried(previous)
            choices.append((mode, state, req_mode, req_id, cd))
            if state == TX_COUNTDOWN and cd > 1:
                choices.append((mode, state, req_mode, req_id, cd - 1))
            elif state == TX_COUNTDOWN:
                choices.append((req_mode, TX_IDLE, req_mode, req_id, 0))
                choices.append((mode, TX_COUNTDOWN, req_mode, req_id, 0))
            elif state == TX_REQUEST:
                choices.append((mode, TX_IDLE, req_mode, req_id, 0))
                for value in self.host.switch_cfg.during(previous.first - EVENT_MARGIN, cycle):
                    choices.append((mode, TX_COUNTDOWN, req_mode, req_id, value & 7))
        start = previous.first if previous is not None else self.host.tx_periods()[period][0] - 1
        for write_cycle, mode in self.host.switches:
            if start <= write_cycle < cycle and choices:
                base = self._carried(previous) if previous is not None else choices[0]
                choices.append((base[0], TX_REQUEST, mode, base[3] ^ 1, 0))
        return choices

    def tx_enabled(self, cycle):
        return bool(self.host.ctrl.at(cycle) & 1)

    def answered(self, cycle):
        """(possible, sure) that the last request was answered by a cycle.

        The trace starts in reset, and a reset leaves the last request
        unanswered with no read able to answer it until a wait ends."""
        host = self.host
        begin = max([reset for reset in host.resets if reset <= cycle], default=-1)
        requests = [write for write, _ in host.switches if begin <= write < cycle]
        start = requests[-1] if requests else begin
        possible = sure = False

        # REQ_ID of the request, counted from the last reset
        req_id = len(requests) & 1
        for read in self.receiver.reads if requests else []:
            item = read.overhead
            if item.ack == ACK_NONE or item.ack_id != req_id or read.late <= start:
                continue
            if read.early <= cycle:
                possible = True
            if read.early > start and read.late < cycle:
                sure = True

        # An enable after the request or reset answers it from the first read
        # after the row 0 of its T-th frame, unless TX_EN is cleared before
        # that read
        for number, (first, last) in enumerate(host.tx_periods()):
            if not start < first - 1 < cycle:
                continue
            rows = [frame.first for frame in self.frames if frame.period == number]
            for read in self.receiver.reads:
                if read.early >= cycle or read.late <= first:
                    continue
                limits = {value >> 8 & 0xFF for value in host.switch_cfg.during(read.early,
                                                                               read.late)}
                heads = [rows[limit - 1] if limit <= len(rows) else None for limit in limits]
                if any(head is not None and read.late > head and (last is None
                                                                 or read.early <= last)
                       for head in heads):
                    possible = True
                if all(head is not None and read.early > head and read.late < cycle
                       and (last is None or read.late <= last) for head in heads):
                    sure = True
        return possible, sure

    def running(self, cycle):
        """(possible, sure) that a request or countdown runs in a cycle."""
        choices = self.tx_choices(cycle)
        if not self.tx_enabled(cycle) or not choices:
            return False, False
        states = [choice[1] != TX_IDLE for choice in choices]
        return any(states), all(states)

    # -------------------------------------------------------------------------
    # Protection
    # -------------------------------------------------------------------------

    def protection(self, cycle):
        """(sure, possible) masks of the protected table entries in a cycle."""
        receiver = self.receiver
        first, last = cycle - EVENT_MARGIN, cycle + 1
        sure = possible = 0

        def add(values, stable):
            nonlocal sure, possible
            marks = [value for value in values if value is not None]
            for value in marks:
                possible |= 1 << value
            if stable and len(values) == 1 and marks:
                sure |= 1 << marks[0]

        if self.tx_enabled(first) or self.tx_enabled(last):
            choices = self.tx_choices(cycle)
            stable = self.tx_enabled(first) and self.tx_enabled(last)
            if not choices:
                enables = [start for start, _ in self.host.tx_periods() if start <= last]
                choices = [(self.host.start_mode.at(enables[-1] - 1), TX_IDLE, 0, 0, 0)]
            add(list({choice[0] for choice in choices}), stable)
            for choice in choices:
                if choice[1] != TX_IDLE:
                    possible |= 1 << choice[2]
            requests = {choice[2] if choice[1] != TX_IDLE else None for choice in choices}
            add(list(requests), stable)
        add(receiver.mode.during(first, last), not any(receiver.mode_unknown.during(first, last)))
        add(receiver.schedule.during(first, last), True)
        add(receiver.accept.during(first, last), True)
        for early, late, named in receiver.evaluations:
            if early - 2 <= last and late >= first:
                for value in named:
                    possible |= 1 << value
        return sure & 0xFF, possible & 0xFF

    # -------------------------------------------------------------------------
    # Accesses
    # -------------------------------------------------------------------------

    def writes(self, accesses):
        for access in accesses:
            if access.write:
                self._write(access)
        self._index_status()
        return self

    def reads(self, accesses):
        self._index_status()
        for access in accesses:
            if not access.write:
                self._read(access)
        return self

    def _fail(self, access, text):
        kind = 'W' if access.write else 'R'
        raise Mismatch(f'host cycle {access.cycle}: {kind} {access.addr:02x} {access.data:08x}: '
                       f'{text}')

    def _write(self, access):
        cfg = self.cfg
        cycle = access.cycle
        addr = access.addr & 0xFC
        data = access.data
        refused = False
        either = False
        if addr > REG_REFUSED:
            if access.resp != 2:
                self._fail(access, f'resp expected 2 (unmapped) got {access.resp}')
            return
        if addr == REG_CTRL:
            rising = data & 1 and not self.host.ctrl.at(cycle) & 1
            entry = self.host.table[self.host.start_mode.at(cycle)]
            refused = bool(rising and entry.at(cycle) == 0)
        elif addr == REG_SWITCH_CFG:
            refused = (data & 7) == 0 or (data >> 8 & 0xFF) == 0
        elif addr == REG_SWITCH:
            mode = data & 7
            possible, sure = self.running(cycle)
            modes = {choice[0] for choice in self.tx_choices(cycle)}
            fixed = (not self.tx_enabled(cycle) or self.host.table[mode].at(cycle) == 0)
            answered_possible, answered_sure = self.answered(cycle)
            refused = fixed or sure or modes == {mode} or not answered_possible
            either = not refused and (possible or mode in modes or not answered_sure)
        elif REG_MODE_TABLE <= addr < REG_LANE_STATUS:
            entry = (addr - REG_MODE_TABLE) // 4
            sure, possible = self.protection(cycle)
            refused = (data & 0xFFF) > cfg.data_rows or bool(sure >> entry & 1)
            either = not refused and bool(possible >> entry & 1)
        expected = 2 if refused else 0
        if access.resp != expected and not either:
            self._fail(access, f'resp expected {expected} got {access.resp}')
        if access.resp == 2:
            self.events['refused'].append(Event(cycle, cycle + EVENT_MARGIN))

    def _read(self, access):
        cfg = self.cfg
        cycle = access.cycle
        addr = access.addr & 0xFC
        data = access.data
        if addr > REG_REFUSED:
            if access.resp != 2 or data != 0:
                self._fail(access, 'unmapped read, expected SLVERR with data 0')
            return
        if access.resp != 0:
            self._fail(access, 'resp expected 0')
        exact = None
        host = self.host
        if addr == REG_ID:
            exact = ID_VALUE
        elif addr == REG_CAP:
            exact = cfg.cap()
        elif addr == REG_CTRL:
            exact = host.ctrl.at(cycle)
        elif addr in (REG_CNT_CLEAR, REG_SWITCH):
            exact = 0
        elif addr == REG_START_MODE:
            exact = host.start_mode.at(cycle)
        elif addr == REG_SWITCH_CFG:
            exact = host.switch_cfg.at(cycle)
        elif addr == REG_IRQ_ENABLE:
            exact = host.irq_enable.at(cycle)
        elif REG_MODE_TABLE <= addr < REG_LANE_STATUS:
            exact = host.table[(addr - REG_MODE_TABLE) // 4].at(cycle)
        if exact is not None:
            if data != exact:
                self._fail(access, f'expected {exact:08x}')
            return

        if addr == REG_STATUS:
            sure, possible = self.status(cycle)
            if data & ~possible or ~data & sure:
                self._fail(access, f'expected {sure:03x} with bits {possible & ~sure:03x} free')
        elif addr == REG_TX_STATE:
            self._tx_state(access)
        elif addr == REG_RX_STATE:
            self._rx_state(access)
        elif addr == REG_PROTECT:
            sure, possible = self.protection(cycle)
            if data & ~possible or ~data & sure:
                self._fail(access, f'PROTECT expected {sure:02x} with bits '
                                   f'{possible & ~sure:02x} free')
        elif REG_LANE_STATUS <= addr < REG_BIP_ERRORS:
            self._lane_status(access, (addr - REG_LANE_STATUS) // 4)
        elif REG_BIP_ERRORS <= addr < REG_LOCK_LOSSES:
            lane = (addr - REG_BIP_ERRORS) // 4
            events = self.receiver.bip_events[lane] if lane < cfg.lanes else []
            self._counter(access, events, f'BIP_ERRORS[{lane}]')
        elif REG_LOCK_LOSSES <= addr < REG_CRC_ERRORS:
            lane = (addr - REG_LOCK_LOSSES) // 4
            events = self.receiver.lock_events[lane] if lane < cfg.lanes else []
            self._counter(access, events, f'LOCK_LOSSES[{lane}]')
        else:
            for name, (register, _) in COUNTERS.items():
                if register == addr:
                    self._counter(access, self.events[name], name.upper())

    def _counter(self, access, events, name):
        low, high = counter_bounds(events, self.host.clears, access.cycle)
        if not low <= access.data <= high:
            self._fail(access, f'{name} expected {low}' + (f' to {high}' if high != low else ''))

    def status_events(self, bit):
        found = []
        for name, (_, status_bit) in COUNTERS.items():
            if status_bit == bit:
                found.extend(self.events[name])
        if bit == ST_LOCK_LOST:
            for events in self.receiver.lock_events:
                found.extend(events)
        return found

    def _index_status(self):
        self.status_index = []
        for bit in range(STATUS_BITS):
            events = self.status_events(bit)
            by_early = sorted(events, key=lambda event: event.early)
            by_late = sorted(events, key=lambda event: event.late)
            early = [event.early for event in by_early]
            late_max = list(np.maximum.accumulate([event.late for event in by_early])) \
                if events else []
            late = [event.late for event in by_late]
            early_max = list(np.maximum.accumulate([-1 if event.optional else event.early
                                                    for event in by_late])) if events else []
            clears = sorted(write for write, mask in self.host.status_clears if mask >> bit & 1)
            self.status_index.append((early, late_max, late, early_max, clears))

    def status(self, cycle):
        """(sure, possible) STATUS bits in a cycle."""
        sure = possible = 0
        for bit, (early, late_max, late, early_max, clears) in enumerate(self.status_index):
            slot = bisect.bisect_left(clears, cycle)
            clear = clears[slot - 1] if slot else -1
            count = bisect.bisect_right(early, cycle)
            if count and late_max[count - 1] >= clear:
                possible |= 1 << bit
            count = bisect.bisect_left(late, cycle)
            if count and early_max[count - 1] > clear + 1:
                sure |= 1 << bit
        return sure, possible

    def _tx_state(self, access):
        data = access.data
        shown = (data & 7, data >> 4 & 3, data >> 8 & 7, data >> 11 & 1, data >> 12 & 7)
        cycle = access.cycle
        possible, sure = self.answered(cycle)
        if data >> 15 & 1 and not possible or not data >> 15 & 1 and sure:
            self._fail(access, f'TX_STATE ANSWERED expected {int(sure)}')
        if not self.tx_enabled(cycle - EVENT_MARGIN) and not self.tx_enabled(cycle):
            if shown[1] != TX_IDLE or shown[4] != 0:
                self._fail(access, 'TX_STATE expected idle with TX_EN at 0')
            return
        choices = self.tx_choices(cycle)
        if not choices:
            return
        for choice in choices:
            same = (choice[0] == shown[0] and choice[1] == shown[1] and choice[3] == shown[3]
                    and choice[4] == shown[4] and (choice[1] == TX_IDLE or choice[2] == shown[2]))
            if same:
                return
        self._fail(access, f'TX_STATE (mode, state, req_mode, req_id, cd) expected one of '
                           f'{choices} got {shown}')

    def _rx_state(self, access):
        receiver = self.receiver
        data = access.data
        first, last = access.cycle - EVENT_MARGIN, access.cycle
        mode = receiver.mode.during(first, last)
        if any(receiver.mode_unknown.during(first, last)):
            mode = mode + [None]
        shown_mode = (data & 7) if data >> 3 & 1 else None
        if shown_mode not in mode:
            self._fail(access, f'RX_STATE mode expected one of {mode} got {shown_mode}')
        aligned = receiver.aligned.during(first, last)
        if bool(data >> 4 & 1) not in aligned:
            self._fail(access, f'RX_STATE ALIGNED expected one of {aligned}')
        schedule = receiver.schedule.during(first, last)
        shown_schedule = (data >> 8 & 7) if data >> 11 & 1 else None
        if shown_schedule not in schedule:
            self._fail(access, f'RX_STATE schedule expected one of {schedule}')
        accept = receiver.accept.during(first, last)
        shown_accept = (data >> 12 & 7) if data >> 15 & 1 else None
        if shown_accept not in accept:
            self._fail(access, f'RX_STATE accepted mode expected one of {accept}')
        answers = {choice[0] for choice in receiver.answer.during(first, last)}
        if data >> 16 & 3 not in answers:
            self._fail(access, f'RX_STATE ANSWER expected one of {sorted(answers)}')

    def _lane_status(self, access, lane):
        data = access.data
        if lane >= self.cfg.lanes:
            if data:
                self._fail(access, 'expected 0 for a lane at or above L')
            return
        first, last = access.cycle - EVENT_MARGIN, access.cycle
        runs = self.receiver.lanes[lane]
        states = [(HUNT, 0)]
        numbers = [None]
        for run in runs:
            if run.start <= last:
                states = run.states.during(first, last)
                numbers = run.numbers.during(first, last)
        skews = (self.receiver.skews[lane].during(first, last)
                 + self.receiver.aligned_skews[lane].during(first, last))
        shown_state = data & 3
        offset = data >> 16 & 0x1F
        if not any(state == shown_state and (state == HUNT or value == offset)
                   for state, value in states):
            self._fail(access, f'LANE_STATUS[{lane}] (state, offset) expected one of {states}')
        shown_number = (data >> 8 & 0xFF) if data >> 2 & 1 else None
        if shown_number not in numbers:
            self._fail(access, f'LANE_STATUS[{lane}] number expected one of {numbers}')
        if data >> 24 & 0xFF not in [min(skew, 0xFF) for skew in skews]:
            self._fail(access, f'LANE_STATUS[{lane}] SKEW expected one of {skews}')


# =============================================================================
# Transmitter
# =============================================================================

class SwitchProtocol:
    """Transmit side of the switch protocol: request, countdown and timeout."""

    def __init__(self):
        self.state = TX_IDLE
        self.req_id = 0
        self.req_mode = 0
        self.req_rows = 0
        self.countdown = 0
        self.sent = 0
        self.mode = 0
        self.switch_next = False
        self.answered = False
        self.after_reset = True
        self.kept = (ACK_NONE, 0, 0)
        self.stale = None
        self.waited = None
        self.tx_switches = 0
        self.failed = 0

    def start(self, mode):
        self.state = TX_IDLE
        self.mode = mode
        self.countdown = self.sent = 0
        self.switch_next = False
        self.waited = None if self.answered else 0

    def stop(self):
        self.state = TX_IDLE
        self.switch_next = False
        self.waited = None

    def running(self):
        return self.state != TX_IDLE or self.switch_next

    def request(self, mode, table, enabled):
        """A SWITCH write, True when accepted."""
        if (not enabled or self.running() or table[mode] == 0 or mode == self.mode
                or not self.answered):
            return False
        self.answered = False
        self.req_id ^= 1
        self.req_mode = mode
        self.req_rows = table[mode]
        self.state = TX_REQUEST
        self.sent = 0
        names = self.kept[0] != ACK_NONE and self.kept[1:] == (self.req_id, mode)
        self.stale = self.kept if names else None
        return True

    def answer(self, ack, ack_id, ack_mode, countdown, timeout=None):
        """An answer from a read overhead of the local receiver, read before
        any row 0 transfer of the same cycle."""
        if self.waited is not None and timeout is not None and self.waited >= timeout:
            self.answered = True
            self.after_reset = False

        # The REQ_ID of the request before a reset is lost
        if ack != ACK_NONE and ack_id == self.req_id and not self.after_reset:
            self.answered = True
        if self.answered:
            self.waited = None
        self.kept = (ack, ack_id, ack_mode)
        if self.stale is not None:
            if self.kept == self.stale:
                return
            self.stale = None
        if self.state != TX_REQUEST or ack_id != self.req_id or ack_mode != self.req_mode:
            return
        if ack == ACK_ACCEPT:
            self.state = TX_COUNTDOWN
            self.countdown = countdown
        elif ack == ACK_REFUSE:
            self.state = TX_IDLE
            self.failed += 1

    def frame(self, timeout):
        """Fields (mode, req, req_id, req_mode, req_rows, cd) of a frame at its row 0."""
        if self.switch_next:
            self.switch_next = False
            self.tx_switches += 1
        if self.waited is not None:
            self.waited += 1
        if self.state == TX_REQUEST and self.sent >= timeout:
            self.state = TX_IDLE
            self.failed += 1
        if self.state == TX_IDLE:
            return (self.mode, 0, self.req_id, 0, 0, 0)
        fields = (self.mode, 1, self.req_id, self.req_mode, self.req_rows,
                  self.countdown if self.state == TX_COUNTDOWN else 0)
        if self.state == TX_REQUEST:
            self.sent += 1
        elif self.countdown > 1:
            self.countdown -= 1
        else:
            self.state = TX_IDLE
            self.mode = self.req_mode
            self.countdown = 0
            self.switch_next = True
        return fields


class Transmitter:
    """Cycle model of the transmit direction: input FIFO, rows and frames."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.enabled = False
        self.fifo = []
        self.tready = False
        self.protocol = SwitchProtocol()
        self.presented = None
        self.row = 0
        self.fc = 0
        self.bip = np.zeros(cfg.lanes, dtype=np.int64)
        self.bip_sum = np.zeros(cfg.lanes, dtype=np.uint32)
        self.overhead = None
        self.mask = None
        self.underruns = 0

    def enable(self, start_mode):
        self.enabled = True
        self.fifo = []
        self.presented = None
        self.row = 0
        self.fc = 0
        self.bip[:] = 0
        self.bip_sum[:] = 0
        self.protocol.start(start_mode)

    def disable(self):
        self.enabled = False
        self.fifo = []
        self.presented = None
        self.tready = False
        self.protocol.stop()

    def present(self):
        """Row presented in this cycle as (kind, mode, words), or None."""
        if not self.enabled:
            return None
        if self.presented is None:
            cfg = self.cfg
            mode = self.overhead.mode if self.overhead is not None else self.protocol.mode
            words = np.zeros(cfg.lanes, dtype=np.uint32)
            if self.row == 0:
                kind = KIND_ALIGN
                words[:] = ALIGN_PATTERN
                mode = self.protocol.mode
            elif self.row == 1:
                kind = KIND_MARKER
                words[:] = [marker_word(lane, int(self.bip[lane])) for lane in range(cfg.lanes)]
            elif self.row < HEADER_ROWS:
                kind = KIND_OVERHEAD
                value = self.overhead.pack()
                words[:] = value >> 32 if self.row == 2 else value & WORD_MASK
            elif self.mask[self.row - HEADER_ROWS]:
                if self.fifo:
                    kind = KIND_PAYLOAD
                    words[:] = self.fifo.pop(0)
                else:
                    kind = KIND_IDLE
                    self.underruns += 1
            else:
                kind = KIND_FEC
            self.presented = (kind, mode, words)
        return self.presented

    def transfer(self, table, answer, switch_cfg):
        """The presented row leaves. At row 0 the frame's fields are fixed."""
        kind, mode, words = self.presented
        cfg = self.cfg
        if self.row == 0:
            fields = self.protocol.frame(switch_cfg >> 8 & 0xFF)
            mode, req, req_id, req_mode, req_rows, cd = fields
            rows = table[mode]
            self.overhead = Overhead(fc=self.fc, mode=mode, rows=rows, req=req, req_id=req_id,
                                     req_mode=req_mode, req_rows=req_rows, cd=cd, ack=answer[0],
                                     ack_id=answer[1], ack_mode=answer[2])
            self.mask = payload_mask(rows, cfg.data_rows)
            self.presented = (kind, mode, words)
        elif kind != KIND_FEC:
            self.bip_sum ^= words
        row = self.presented
        self.presented = None
        self.row += 1
        if self.row == cfg.frame_words:
            self.row = 0
            self.fc = (self.fc + 1) & 0xFF
            self.bip = word_bip(self.bip_sum[None, :], axis=0).astype(np.int64)
            self.bip_sum[:] = 0
        return row

    def end_cycle(self, pushed):
        if pushed is not None:
            self.fifo.append(pushed)
        self.tready = self.enabled and len(self.fifo) < self.cfg.in_fifo
