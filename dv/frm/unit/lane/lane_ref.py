#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# lane_ref.py : lane stimulus, reference model and expected outputs
# -----------------------------------------------------------------------------

import argparse
import pathlib
import sys
import zlib

import numpy as np

PATTERN     = 0x34811E8E
WORD_BITS   = 32
WORD_MASK   = (1 << WORD_BITS) - 1
TOLERANCE   = 3
LOCK_MISSES = 4
MAX_LANES   = 8

HUNT, VERIFY, LOCKED = 0, 1, 2

CASES = ('offsets', 'gaps', 'errors_verify', 'errors_locked', 'misses', 'false_pattern',
         'marker', 'ber', 'enable', 'reset')


class ScenarioError(Exception):
    pass


def require(condition, message):
    if not condition:
        raise ScenarioError(message)


# =============================================================================
# Reference lane
# =============================================================================

class LaneModel:
    """One lane of the receiver, stepped once per received word."""

    def __init__(self, frame_words):
        self.frame_words = frame_words
        self.clear()

    def clear(self):
        self.state = HUNT
        self.previous = None
        self.previous_index = None
        self.offset = 0
        self.row = 0
        self.found = 0
        self.misses = 0
        self.number = None
        self.candidate = None

    def lock_view(self):
        known = self.number is not None
        return {
            'state':        self.state,
            'number_valid': int(known),
            'number':       self.number if known else 0,
            'offset':       self.offset,
            'locked':       int(self.state == LOCKED),
            'lock_valid':   int(known and self.number < MAX_LANES),
            'lock_number':  (self.number & 7) if known else 0,
        }

    def read_marker(self, word):
        lane, lane_n = word >> 24, (word >> 16) & 0xFF
        if lane != lane_n ^ 0xFF:
            self.candidate = None
        elif self.number is None:
            self.number = lane
            self.candidate = None
        elif lane == self.number:
            self.candidate = None
        elif lane == self.candidate:
            self.number = lane
            self.candidate = None
        else:
            self.candidate = lane

    def step(self, data, index):
        """Takes one received word. Returns the record of its window or None."""
        if self.previous is None:
            self.previous, self.previous_index = data, index
            return None
        window = (self.previous << WORD_BITS) | data
        window_index = self.previous_index
        self.previous, self.previous_index = data, index

        def word_at(offset):
            return (window >> (WORD_BITS - offset)) & WORD_MASK

        loss = False
        if self.state == HUNT:
            hits = [offset for offset in range(WORD_BITS) if word_at(offset) == PATTERN]
            if hits:
                self.offset = hits[0]
                self.row = 0
                self.found = 0
                self.state = VERIFY
        else:
            self.row = (self.row + 1) % self.frame_words
            word = word_at(self.offset)
            found = bin(word ^ PATTERN).count('1') <= TOLERANCE
            if self.row == 0 and self.state == VERIFY:
                if not found:
                    self.state = HUNT
                else:
                    self.found += 1
                    if self.found == 2:
                        self.state = LOCKED
                        self.misses = 0
            elif self.row == 0:
                if found:
                    self.misses = 0
                else:
                    self.misses += 1
                    if self.misses == LOCK_MISSES:
                        self.state = HUNT
                        loss = True
            elif self.row == 1 and self.state == LOCKED:
                self.read_marker(word)
            if self.state != LOCKED:
                self.number = None
                self.candidate = None

        delivered = self.state == LOCKED
        record = {
            'valid': int(delivered),
            'align': int(delivered and self.row == 0),
            'word':  word_at(self.offset),
            'loss':  int(loss),
            'row':   self.row,
            'pos':   window_index * WORD_BITS + self.offset,
        }
        record.update(self.lock_view())
        return record


# =============================================================================
# Lane frames and line
# =============================================================================

def marker_word(lane, bip, agree=True):
    lane_n = (lane ^ 0xFF) if agree else (lane ^ 0x5A)
    return (lane << 24) | (lane_n << 16) | (bip << 8) | (bip ^ 0xFF)


def frame_words(rng, frame_length, markers):
    """Words of consecutive lane frames. markers holds (lane, agree) per frame."""
    words = rng.integers(0, 1 << WORD_BITS, size=len(markers) * frame_length, dtype=np.uint64)
    bip = 0
    for frame, (lane, agree) in enumerate(markers):
        base = frame * frame_length
        words[base] = PATTERN
        words[base + 1] = marker_word(lane, bip, agree)
        body = words[base + 1:base + frame_length]
        bip = 0
        for shift in (0, 8, 16, 24):
            bip ^= int(np.bitwise_xor.reduce((body >> np.uint64(shift)) & np.uint64(0xFF)))
    return words


def flip_bits(rng, word, count):
    positions = rng.choice(WORD_BITS, size=count, replace=False)
    for position in positions:
        word ^= 1 << int(position)
    return word


def to_bits(words):
    shifts = np.arange(WORD_BITS - 1, -1, -1, dtype=np.uint64)
    return ((words[:, None] >> shifts) & np.uint64(1)).astype(np.uint8).ravel()


def to_words(bits):
    count = len(bits) // WORD_BITS
    weights = np.uint64(1) << np.arange(WORD_BITS - 1, -1, -1, dtype=np.uint64)
    return (bits[:count * WORD_BITS].reshape(count, WORD_BITS).astype(np.uint64) * weights).sum(
        axis=1, dtype=np.uint64)


class Line:
    """A received bit stream whose frame 0 starts at bit start."""

    def __init__(self, rng, frame_length, markers, start, error_ratio=0.0, edits=None):
        self.frame_length = frame_length
        self.start = start
        sent = frame_words(rng, frame_length, markers)
        for (frame, row), edit in (edits or {}).items():
            sent[frame * frame_length + row] = edit(int(sent[frame * frame_length + row]))
        prefix = rng.integers(0, 2, size=start, dtype=np.uint8)
        tail = rng.integers(0, 2, size=2 * WORD_BITS, dtype=np.uint8)
        bits = np.concatenate([prefix, to_bits(sent), tail])
        if error_ratio > 0:
            bits ^= (rng.random(len(bits)) < error_ratio).astype(np.uint8)
        self.bits = bits
        self.words = [int(word) for word in to_words(bits)]

    def bits_at(self, pos):
        weights = np.uint64(1) << np.arange(WORD_BITS - 1, -1, -1, dtype=np.uint64)
        return int(self.bits[pos:pos + WORD_BITS].astype(np.uint64) @ weights)

    def frame_row(self, pos):
        """Row of the word at bit pos, or None when pos is not on the word grid."""
        if pos < self.start or (pos - self.start) % WORD_BITS:
            return None
        return ((pos - self.start) // WORD_BITS) % self.frame_length


# =============================================================================
# Cycles
# =============================================================================

class Stimulus:
    """Cycle list with the model run alongside."""

    def __init__(self, rng, frame_length):
        self.rng = rng
        self.frame_length = frame_length
        self.model = LaneModel(frame_length)
        self.cycles = []

    def cycle(self, rst_n, enable, valid, data, index=None):
        record = None
        if not rst_n or not enable:
            self.model.clear()
        elif valid:
            record = self.model.step(data, index)
        self.cycles.append((rst_n, enable, valid, data, record))

    def junk(self):
        return int(self.rng.integers(0, 1 << WORD_BITS))

    def idle(self, count, rst_n=1, enable=1):
        for _ in range(count):
            self.cycle(rst_n, enable, int(self.rng.integers(0, 2)) if not enable or not rst_n
                       else 0, self.junk())

    def feed(self, line, first=0, last=None, gap_ratio=0.0, enable=1, max_gap=4):
        """Sends words first to last - 1 of line, with random gaps."""
        last = len(line.words) if last is None else last
        segment = {'first': len(self.cycles)}
        for index in range(first, last):
            while gap_ratio > 0 and self.rng.random() < gap_ratio:
                for _ in range(int(self.rng.integers(1, max_gap + 1))):
                    self.cycle(1, enable, 0, self.junk())
            self.cycle(1, enable, 1, line.words[index], index)
        segment['last'] = len(self.cycles)
        return segment

    def records(self, segment):
        return [entry[4] for entry in self.cycles[segment['first']:segment['last']]
                if entry[4] is not None]


# =============================================================================
# Scenario checks on the model trace
# =============================================================================

def transitions(records):
    """(record index, old state, new state) of every state change."""
    changes = []
    state = HUNT
    for position, record in enumerate(records):
        if record['state'] != state:
            changes.append((position, state, record['state']))
            state = record['state']
    return changes


def state_path(records):
    return [new for _, _, new in transitions(records)]


def check_delivery(records, line):
    """Every delivered word lies on the frame grid with the true row."""
    delivered = 0
    for record in records:
        if not record['valid']:
            continue
        row = line.frame_row(record['pos'])
        require(row is not None, f'word delivered at bit {record["pos"]} off the frame grid')
        require(row == record['row'], f'row {record["row"]} delivered where the line has {row}')
        require(record['word'] == line.bits_at(record['pos']), 'delivered word differs from line')
        delivered += 1
    return delivered


def frame_of(record, line):
    return (record['pos'] - line.start) // (WORD_BITS * line.frame_length)


def plain_markers(count, lane):
    return [(lane, True)] * count


def start_bits(rng, offset, words=3):
    return int(rng.integers(0, words + 1)) * WORD_BITS + offset


# =============================================================================
# Cases
# =============================================================================

def case_offsets(stim, rng, frames):
    for offset in range(WORD_BITS):
        lane = offset % MAX_LANES
        line = Line(rng, stim.frame_length, plain_markers(4, lane), start_bits(rng, offset))
        segment = stim.feed(line, gap_ratio=0.05 if offset % 4 == 3 else 0.0)
        records = stim.records(segment)
        require(state_path(records) == [VERIFY, LOCKED], f'offset {offset}: {state_path(records)}')
        require(records[-1]['offset'] == offset, f'offset {offset}: locked at another offset')
        require(records[-1]['number'] == lane, f'offset {offset}: lane number not read')
        require(check_delivery(records, line) > stim.frame_length, f'offset {offset}: few words')
        stim.idle(int(rng.integers(1, 4)), enable=0)
    return 'lock from every offset'


def case_gaps(stim, rng, frames):
    for gap_ratio, max_gap in ((0.3, 3), (0.7, 6), (0.5, 1)):
        offset = int(rng.integers(0, WORD_BITS))
        lane = int(rng.integers(0, MAX_LANES))
        line = Line(rng, stim.frame_length, plain_markers(6, lane), start_bits(rng, offset))
        segment = stim.feed(line, gap_ratio=gap_ratio, max_gap=max_gap)
        records = stim.records(segment)
        require(state_path(records) == [VERIFY, LOCKED], f'gaps {gap_ratio}: {state_path(records)}')
        require(check_delivery(records, line) >= 3 * stim.frame_length, 'gaps: few words')
        stim.idle(3, enable=0)
    return 'lock and delivery with gaps on valid'


def errored(rng, count):
    return lambda word: flip_bits(rng, word, count)


def case_errors_verify(stim, rng, frames):
    # Three errors in either verify pattern still lock
    for frame in (1, 2):
        line = Line(rng, stim.frame_length, plain_markers(5, 1), start_bits(rng, 7),
                    edits={(frame, 0): errored(rng, 3)})
        records = stim.records(stim.feed(line))
        path = state_path(records)
        require(path == [VERIFY, LOCKED], f'3 errors at {frame}: {path}')
        lock = transitions(records)[1][0]
        require(frame_of(records[lock], line) == 2, '3 errors: lock not at frame 2')
        check_delivery(records, line)
        stim.idle(2, enable=0)

    # Four errors return to HUNT, and the next exact pattern starts again
    for frame in (1, 2):
        line = Line(rng, stim.frame_length, plain_markers(7, 2), start_bits(rng, 19),
                    edits={(frame, 0): errored(rng, 4)})
        records = stim.records(stim.feed(line))
        path = state_path(records)
        require(path == [VERIFY, HUNT, VERIFY, LOCKED], f'4 errors at {frame}: {path}')
        back = transitions(records)[1][0]
        require(frame_of(records[back], line) == frame, '4 errors: HUNT not at the errored frame')
        lock = transitions(records)[3][0]
        require(frame_of(records[lock], line) == frame + 3, '4 errors: relock frame')
        check_delivery(records, line)
        stim.idle(2, enable=0)
    return '3 and 4 errors in VERIFY'


def case_errors_locked(stim, rng, frames):
    # Frames 2 on are checked while locked
    edits = {(3, 0): errored(rng, 3), (4, 0): errored(rng, 4)}
    edits.update({(frame, 0): errored(rng, 4) for frame in (6, 7, 8)})
    edits[(9, 0)] = errored(rng, 3)
    edits.update({(frame, 0): errored(rng, 4) for frame in (10, 11, 12, 13)})
    line = Line(rng, stim.frame_length, plain_markers(18, 5), start_bits(rng, 30), edits=edits)
    records = stim.records(stim.feed(line, gap_ratio=0.1))
    path = state_path(records)
    require(path == [VERIFY, LOCKED, HUNT, VERIFY, LOCKED], f'errors locked: {path}')
    losses = [position for position, record in enumerate(records) if record['loss']]
    require(len(losses) == 1 and frame_of(records[losses[0]], line) == 13,
            'errors locked: one loss at frame 13 expected')
    check_delivery(records, line)
    return '3 and 4 errors in LOCKED, loss after four'


def replaced(rng):
    return lambda word: int(rng.integers(0, 1 << WORD_BITS))


def case_misses(stim, rng, frames):
    edits = {(frame, 0): replaced(rng) for frame in (3, 4, 5, 7, 8, 9, 10)}
    line = Line(rng, stim.frame_length, plain_markers(14, 3), start_bits(rng, 12), edits=edits)
    records = stim.records(stim.feed(line, gap_ratio=0.2))
    path = state_path(records)
    require(path == [VERIFY, LOCKED, HUNT, VERIFY, LOCKED], f'misses: {path}')
    losses = [record for record in records if record['loss']]
    require(len(losses) == 1 and frame_of(losses[0], line) == 10, 'misses: one loss at frame 10')
    check_delivery(records, line)
    return 'three misses then a hit, then four misses'


def case_false_pattern(stim, rng, frames):
    length = stim.frame_length

    # An exact pattern in the bits ahead of the frames
    start = 5 * WORD_BITS + 9
    false_at = 2 * WORD_BITS + 20
    line = Line(rng, length, plain_markers(6, 4), start)
    line.bits[false_at:false_at + WORD_BITS] = to_bits(np.array([PATTERN], dtype=np.uint64))
    line.words = [int(word) for word in to_words(line.bits)]
    records = stim.records(stim.feed(line))
    path = state_path(records)
    require(path == [VERIFY, HUNT, VERIFY, LOCKED], f'false pattern: {path}')
    require(records[transitions(records)[0][0]]['offset'] == false_at % WORD_BITS,
            'false pattern not taken first')
    require(records[-1]['offset'] == start % WORD_BITS, 'false pattern: final offset')
    check_delivery(records, line)
    stim.idle(2, enable=0)

    # Two exact patterns in one window, at offsets 0 and 31: the lower wins
    start = 4 * WORD_BITS + 31
    false_at = start - 31
    line = Line(rng, length, plain_markers(6, 6), start)
    line.bits[false_at:false_at + WORD_BITS] = to_bits(np.array([PATTERN], dtype=np.uint64))
    line.words = [int(word) for word in to_words(line.bits)]
    require(line.bits_at(start) == PATTERN, 'overlapping patterns are inconsistent')
    records = stim.records(stim.feed(line, gap_ratio=0.1))
    path = state_path(records)
    require(path == [VERIFY, HUNT, VERIFY, LOCKED], f'two patterns: {path}')
    require(records[transitions(records)[0][0]]['offset'] == 0, 'two patterns: offset 0 not first')
    require(records[-1]['offset'] == 31, 'two patterns: final offset')
    check_delivery(records, line)
    stim.idle(2, enable=0)

    # Payload patterns are not searched while locked
    line = Line(rng, length, plain_markers(6, 1), start_bits(rng, 3),
                edits={(3, 40): lambda word: PATTERN, (4, 9): lambda word: PATTERN})
    records = stim.records(stim.feed(line))
    require(state_path(records) == [VERIFY, LOCKED], 'locked lane left at a payload pattern')
    check_delivery(records, line)
    return 'false exact patterns while hunting and locked'


def case_marker(stim, rng, frames):
    sequence = [
        (2, False), (2, False), (2, False),   # frame 2 locks with a bad marker
        (2, True), (2, True), (5, True), (2, True), (2, True),
        (6, True), (6, True), (6, True),
        (3, False), (6, True),
        (4, True), (4, False), (4, True),
        (4, True), (9, True), (9, True), (9, True),
        (200, True), (3, True), (3, True), (3, True),
    ]
    line = Line(rng, stim.frame_length, sequence, start_bits(rng, 17))
    records = stim.records(stim.feed(line, gap_ratio=0.05))
    require(state_path(records) == [VERIFY, LOCKED], f'marker: {state_path(records)}')
    numbers = {}
    for record in records:
        if record['valid'] and record['row'] == 1:
            numbers[frame_of(record, line)] = (record['number_valid'], record['number'],
                                               record['lock_valid'])
    expected = {2: (0, 0, 0), 3: (1, 2, 1), 5: (1, 2, 1), 9: (1, 6, 1), 11: (1, 6, 1),
                12: (1, 6, 1), 15: (1, 6, 1), 16: (1, 4, 1), 17: (1, 4, 1), 18: (1, 9, 0),
                20: (1, 9, 0), 21: (1, 9, 0), 22: (1, 3, 1), 23: (1, 3, 1)}
    for frame, view in expected.items():
        require(numbers.get(frame) == view, f'marker frame {frame}: {numbers.get(frame)} != {view}')
    check_delivery(records, line)
    return 'lane number rule'


def case_ber(stim, rng, frames):
    line = Line(rng, stim.frame_length, plain_markers(frames, 7), start_bits(rng, 23),
                error_ratio=1e-2)
    records = stim.records(stim.feed(line, gap_ratio=0.1))
    path = state_path(records)
    require(LOCKED in path and HUNT not in path[path.index(LOCKED):], f'ber: {path}')
    require(not any(record['loss'] for record in records), 'ber: lock lost')
    require(records[-1]['number'] == 7, 'ber: lane number')
    check_delivery(records, line)
    return f'bit error ratio 1e-2 over {frames} frames'


def case_enable(stim, rng, frames):
    length = stim.frame_length
    line = Line(rng, length, plain_markers(16, 2), start_bits(rng, 11),
                edits={(3, 0): replaced(rng), (4, 0): replaced(rng)})

    # Cleared in the middle of a locked frame, with two misses counted
    split = line.start // WORD_BITS + 4 * length + length // 2
    first = stim.records(stim.feed(line, 0, split, gap_ratio=0.1))
    require(state_path(first) == [VERIFY, LOCKED], f'enable: {state_path(first)}')
    stim.feed(line, split, split + 37, enable=0)
    stim.idle(3, enable=0)

    # Cleared during VERIFY
    resume = split + 37
    middle = stim.records(stim.feed(line, resume, resume + length + 20))
    require(state_path(middle) == [VERIFY], f'enable verify: {state_path(middle)}')
    stim.feed(line, resume + length + 20, resume + length + 23, enable=0)

    last = stim.records(stim.feed(line, resume + length + 23))
    require(state_path(last) == [VERIFY, LOCKED], f'enable relock: {state_path(last)}')
    for records in (first, middle, last):
        require(not any(record['loss'] for record in records), 'enable: loss counted')
        check_delivery(records, line)
    return 'enable cleared mid-frame and during VERIFY'


def case_reset(stim, rng, frames):
    length = stim.frame_length
    line = Line(rng, length, plain_markers(16, 5), start_bits(rng, 27))

    # Reset while locked
    split = line.start // WORD_BITS + 3 * length + 77
    first = stim.records(stim.feed(line, 0, split, gap_ratio=0.05))
    require(state_path(first) == [VERIFY, LOCKED], f'reset: {state_path(first)}')
    stim.idle(4, rst_n=0)

    # Reset during VERIFY
    resume = split + 9
    middle = stim.records(stim.feed(line, resume, resume + length))
    require(state_path(middle) == [VERIFY], f'reset verify: {state_path(middle)}')
    stim.idle(1, rst_n=0)

    # Reset of one edge while locked, with words on every cycle around it
    again = line.start // WORD_BITS + 10 * length + 5
    last = stim.records(stim.feed(line, resume + length + 3, again, gap_ratio=0.05))
    require(state_path(last) == [VERIFY, LOCKED], f'reset relock: {state_path(last)}')
    stim.cycle(0, 1, 1, stim.junk())

    final = stim.records(stim.feed(line, again + 1))
    require(state_path(final) == [VERIFY, LOCKED], f'reset of one edge: {state_path(final)}')
    for records in (first, middle, last, final):
        check_delivery(records, line)
    return 'reset of one edge from power-up, while locked and during VERIFY'


# =============================================================================
# Files
# =============================================================================

def write_files(stim, folder, summary):
    lines = [f'{stim.frame_length} {len(stim.cycles)}']
    for rst_n, enable, valid, data, record in stim.cycles:
        text = f'{rst_n} {enable} {valid} {data:08x}'
        if record is None:
            text += ' 0 0 0 00000000 0 0 0 0 0 0 0 0'
        else:
            text += (f' 1 {record["valid"]} {record["align"]} {record["word"]:08x}'
                     f' {record["state"]} {record["number_valid"]} {record["number"]}'
                     f' {record["offset"]} {record["loss"]} {record["locked"]}'
                     f' {record["lock_valid"]} {record["lock_number"]}')
        lines.append(text)
    (folder / 'stim.txt').write_text('\n'.join(lines) + '\n')
    (folder / 'summary.txt').write_text(summary + '\n')


def main():
    parser = argparse.ArgumentParser(description='lane testbench stimulus')
    parser.add_argument('--case', choices=CASES)
    parser.add_argument('--frame-words', type=int, default=256)
    parser.add_argument('--frames', type=int, default=200)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', type=pathlib.Path)
    parser.add_argument('--list', action='store_true')
    args = parser.parse_args()
    if args.list:
        print(' '.join(CASES))
        return 0

    seed = zlib.crc32(args.case.encode()) ^ args.seed
    rng = np.random.default_rng(seed)
    stim = Stimulus(rng, args.frame_words)

    # The testbench holds the reset for the first edge, so the reset case
    # adds none and starts from a reset of exactly one edge
    stim.idle(0 if args.case == 'reset' else 3, rst_n=0, enable=0)
    stim.idle(2, enable=0)
    try:
        summary = globals()[f'case_{args.case}'](stim, rng, args.frames)
    except ScenarioError as error:
        print(f'scenario check failed: {error}')
        return 1
    stim.idle(8)
    args.out.mkdir(parents=True, exist_ok=True)
    write_files(stim, args.out, summary)
    print(f'{args.case}: {len(stim.cycles)} cycles, {summary}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
