#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_frm_check.py : Kinvara-FRM trace checker against the model
# -----------------------------------------------------------------------------

import os
import sys
import traceback

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_frm_model as km  # noqa: E402
from kvr_frm_model import EVENT_MARGIN, Event, Mismatch, TraceError  # noqa: E402

LATENCY_LIMIT = 16


# =============================================================================
# Traces of one instance
# =============================================================================

class Instance:
    def __init__(self, folder, name, cfg):
        self.name = name
        lanes = cfg.lanes

        def path(stem):
            return os.path.join(folder, f'{stem}_{name}.txt')

        self.accesses = km.read_host(path('host'))
        self.client = km.read_client(path('client'), lanes)
        self.line_tx = km.read_line_tx(path('line_tx'), lanes)
        self.line_rx = km.read_line_rx(path('line_rx'), lanes)
        self.m_axis = km.read_m_axis(path('m_axis'), lanes)
        self.irq = km.read_irq(path('irq'))
        self.resets = km.read_resets(path('reset'))

    def last_cycle(self):
        cycles = [access.cycle for access in self.accesses[-1:]]
        for trace in (self.client, self.line_tx, self.line_rx, self.m_axis, self.irq):
            if len(trace[0]):
                cycles.append(int(trace[0][-1]))
        return max(cycles, default=0)


# =============================================================================
# Delivered beats
# =============================================================================

class DeliveryMatch:
    """Walks the observed m_axis beats along the model's deliveries."""

    def __init__(self, cfg, receiver, m_axis, name):
        self.cfg = cfg
        self.receiver = receiver
        self.cycles, self.users, self.lasts, self.data = m_axis
        self.name = name
        self.drops = []
        self.pairs = []

    def where(self, pointer):
        if pointer < len(self.cycles):
            return f'm_axis_{self.name} cycle {int(self.cycles[pointer])}'
        return f'm_axis_{self.name} after its last beat'

    def observed(self, pointer):
        if pointer >= len(self.cycles):
            return 'no beat'
        return (f'{km.beat_text(self.data[pointer])} tuser {int(self.users[pointer]):02x} '
                f'tlast {int(self.lasts[pointer])}')

    def run(self):
        pointer = 0
        total = len(self.cycles)
        for delivery in self.receiver.deliveries:
            count = len(delivery.data)
            delivery.seen = np.zeros(count, dtype=bool)
            delivery.seen_cycle = np.zeros(count, dtype=np.int64)
            index = 0
            loose_first = False
            while index < count:
                block = min(count - index, total - pointer)
                if block == 0:
                    if index >= delivery.required:
                        break
                    self._missing(delivery, index, pointer)
                expected_user = delivery.user[index:index + block].copy()
                seen_user = self.users[pointer:pointer + block].copy()
                if loose_first:
                    expected_user[0] &= ~km.USER_FIRST
                    seen_user[0] &= ~km.USER_FIRST
                expected = slice(index, index + block)
                seen = slice(pointer, pointer + block)
                same = (np.all(delivery.data[expected] == self.data[seen], axis=1)
                        & (expected_user == seen_user)
                        & (delivery.last[expected] == self.lasts[seen]))
                good = block if np.all(same) else int(np.argmin(same))
                self.pairs.append((delivery.shown[index:index + good],
                                   self.cycles[pointer:pointer + good]))
                delivery.seen[index:index + good] = True
                delivery.seen_cycle[index:index + good] = self.cycles[pointer:pointer + good]
                index += good
                pointer += good
                loose_first = False
                if good == block:
                    continue
                skip = self._dropped(delivery, index, pointer)
                if skip:
                    loose_first = bool(np.any(delivery.user[index:index + skip] & km.USER_FIRST))
                    delivery.user[index + skip] |= km.USER_LOSS
                    index += skip
                    continue
                if index >= delivery.required:
                    break
                self._missing(delivery, index, pointer)

            # Rows dropped at a full FIFO just before a loss of alignment or a
            # disable leave no loss mark behind them, so the unseen tail may
            # have been counted in DROPPED_ROWS.
            if index < count:
                self.drops.append(Event(int(delivery.shown[index]),
                                        int(delivery.shown[-1]) + EVENT_MARGIN,
                                        count - index, optional=True))
        if pointer < total:
            raise Mismatch(f'{self.where(pointer)}: beat not expected, got '
                           f'{self.observed(pointer)}')
        return self

    def _missing(self, delivery, index, pointer):
        frame = self.receiver.frames[int(delivery.frame[index])]
        raise Mismatch(f'{self.where(pointer)}: expected {km.beat_text(delivery.data[index])} '
                       f'tuser {int(delivery.user[index]):02x} tlast {int(delivery.last[index])} '
                       f'(data row {int(delivery.row[index])} of the frame whose overhead arrived '
                       f'at cycle {frame["early"]}, mode {frame["mode"]}) got '
                       f'{self.observed(pointer)}')

    def _dropped(self, delivery, index, pointer):
        """Rows skipped at a full output FIFO before the observed beat, or 0."""
        if pointer >= len(self.cycles) or not self.users[pointer] & km.USER_LOSS:
            return 0
        if delivery.user[index] & km.USER_LOSS:
            return 0
        beat = self.data[pointer]
        candidates = np.flatnonzero(np.all(delivery.data[index + 1:] == beat, axis=1))
        for offset in candidates[:4]:
            skip = int(offset) + 1
            target = index + skip
            user = delivery.user[target] | km.USER_LOSS
            if ((user ^ int(self.users[pointer])) & ~km.USER_FIRST) == 0 \
                    and delivery.last[target] == self.lasts[pointer]:
                start = int(delivery.shown[index])
                waiting = int(np.sum(self.cycles[:pointer] >= start))
                if waiting < self.cfg.out_fifo - 2:
                    raise Mismatch(f'{self.where(pointer)}: {skip} rows missing with a loss mark '
                                   f'while the output FIFO held about {waiting} beats')
                late = int(delivery.shown[target - 1]) + EVENT_MARGIN
                self.drops.append(Event(start, late, skip))
                return skip
        return 0

    def check_latency(self, line_rx, window):
        """Beats whose rows came with every lane valid in every cycle of the window before."""
        cycles, masks, _ = line_rx
        if not len(cycles):
            return
        full = masks == (1 << self.cfg.lanes) - 1
        busy = np.zeros(int(cycles[-1]) + 2, dtype=np.int64)
        busy[cycles[full] + 1] = 1
        busy = np.cumsum(busy)
        for shown, seen in self.pairs:
            start = np.clip(shown - window, 0, len(busy) - 1)
            stop = np.clip(shown + 1, 0, len(busy) - 1)
            steady = (shown >= window) & (busy[stop] - busy[start] == stop - start)
            late = np.flatnonzero(steady & (seen - shown > LATENCY_LIMIT))
            if len(late):
                index = int(late[0])
                raise Mismatch(f'm_axis_{self.name} cycle {int(seen[index])}: latency '
                               f'{int(seen[index] - shown[index])} cycles from the row on the '
                               f'line at cycle {int(shown[index])}, limit {LATENCY_LIMIT}')


# =============================================================================
# End to end
# =============================================================================

def check_end_to_end(cfg, source, sink, match, name):
    """Delivered payload runs must be unbroken stretches of the transmitted rows."""
    rows = source.line_tx
    cycles, kinds, _, data = rows
    select = (kinds == km.KIND_PAYLOAD) | (kinds == km.KIND_IDLE)
    sent = data[select]
    sent_cycles = cycles[select]
    receiver = sink
    bad_frames = {index for index, frame in enumerate(receiver.frames) if not frame.get('clean')}
    position = 0
    for delivery in receiver.deliveries:
        count = len(delivery.data)
        if not count:
            continue
        payload = (delivery.user & km.USER_FEC) == 0
        usable = delivery.seen & ~np.isin(delivery.frame, list(bad_frames))
        loss = (delivery.user & km.USER_LOSS) != 0
        loss[0] = False
        breaks = np.flatnonzero(~usable | loss)
        starts = np.flatnonzero(usable & (np.concatenate([[True], ~usable[:-1]]) | loss))
        for start in starts:
            slot = int(np.searchsorted(breaks, start, 'right'))
            stop = int(breaks[slot]) if slot < len(breaks) else count
            picks = np.flatnonzero(payload[start:stop]) + start
            position = _find_run(delivery.data[picks], sent, sent_cycles, position, name,
                                 delivery, picks, receiver)


def _find_run(run, sent, sent_cycles, position, name, delivery, picks, receiver):
    if not len(run):
        return position
    busy = np.flatnonzero(np.any(run != 0, axis=1))
    if not len(busy):
        return position
    anchor = int(busy[0])
    candidates = np.flatnonzero(np.all(sent[position:] == run[anchor], axis=1)) + position - anchor
    best = None
    for start in candidates[:8]:
        stop = start + len(run)
        if start < position:
            continue
        if stop <= len(sent) and np.array_equal(sent[start:stop], run):
            return stop
        length = min(len(run), len(sent) - start)
        same = np.all(sent[start:start + length] == run[:length], axis=1)
        good = length if np.all(same) else int(np.argmin(same))
        if best is None or good > best[1]:
            best = (start, good)
    if best is None:
        index = anchor
        expected = 'no transmitted row with this data'
    else:
        index = best[1]
        row = best[0] + index
        expected = (km.beat_text(sent[row]) + f' (line_tx cycle {int(sent_cycles[row])})'
                    if row < len(sent) else 'no further transmitted row')
    beat = int(picks[index])
    frame = receiver.frames[int(delivery.frame[beat])]
    raise Mismatch(f'end to end {name}: m_axis cycle {int(delivery.seen_cycle[beat])} '
                   f'(data row {int(delivery.row[beat])} of the frame whose overhead arrived at '
                   f'cycle {frame["early"]}) expected {expected} got {km.beat_text(run[index])}')


# =============================================================================
# Interrupt
# =============================================================================

def check_irq(host, check, irq, end_cycle, name):
    cycles, levels = irq
    samples = set(int(cycle) for cycle in cycles)
    for events in [check.status_events(bit) for bit in range(km.STATUS_BITS)]:
        samples.update(event.late + 2 for event in events)
    for write, _ in host.status_clears:
        samples.update((write + 1, write + 2, write + 3))
    for cycle in host.irq_enable.cycles:
        samples.update((cycle, cycle + 1, cycle + 2))
    for cycle in sorted(sample for sample in samples if 1 <= sample <= end_cycle):
        slot = int(np.searchsorted(cycles, cycle, 'right')) - 1
        level = int(levels[slot]) if slot >= 0 else 0

        # irq_o follows STATUS and IRQ_ENABLE of the cycle before
        sure, possible = check.status(cycle - 1)
        enable = 0 if cycle in host.resets else host.irq_enable.at(cycle - 1)
        if level and not possible & enable:
            raise Mismatch(f'irq_{name} cycle {cycle}: expected 0 (no enabled STATUS bit), got 1')
        if not level and sure & enable:
            raise Mismatch(f'irq_{name} cycle {cycle}: expected 1 (STATUS {sure:03x}, IRQ_ENABLE '
                           f'{enable:03x}), got 0')


# =============================================================================
# Case
# =============================================================================

def check_case(folder):
    cfg, meta = km.read_meta(os.path.join(folder, 'meta.txt'))
    names = ['A'] if meta['topology'] == 'loopback' else ['A', 'B']
    instances = {name: Instance(folder, name, cfg) for name in names}
    end_cycle = max(instance.last_cycle() for instance in instances.values())
    results = {}
    for name, instance in instances.items():
        host = km.apply_host(cfg, instance.accesses, instance.resets)
        receiver = km.Receiver(cfg, host).run(*instance.line_rx, end_cycle)
        mark_clean_frames(receiver)
        transmit = km.TransmitCheck(cfg, host, receiver).run(*instance.client, *instance.line_tx,
                                                             end_cycle)
        check = km.HostCheck(cfg, host, receiver, transmit).writes(instance.accesses)
        match = DeliveryMatch(cfg, receiver, instance.m_axis, name).run()
        check.events['drop_row'].extend(match.drops)
        check.reads(instance.accesses)
        check_irq(host, check, instance.irq, end_cycle, name)
        if sink_always_ready(meta):
            match.check_latency(instance.line_rx, 2 * cfg.frame_words)
        results[name] = (receiver, match)
    for source, sink in ((('A', 'A'),) if len(names) == 1 else (('A', 'B'), ('B', 'A'))):
        receiver, match = results[sink]
        check_end_to_end(cfg, instances[source], receiver, match, f'{source} to {sink}')


def sink_always_ready(meta):
    return meta.get('sink_always_ready') == '1' or meta.get('case') == 'perf'


def mark_clean_frames(receiver):
    """A frame is clean when the BIP of every lane checked good in the next frame."""
    for frame in receiver.frames:
        frame['clean'] = False
    for index, frame in enumerate(receiver.frames[1:], 1):
        if frame.get('bip_checked') and not frame.get('bip_wrong'):
            receiver.frames[index - 1]['clean'] = True


def main(argv):
    if len(argv) != 2:
        print('FAIL: usage kvr_frm_check.py <case folder>')
        return 1
    folder = argv[1].rstrip('/')
    case = os.path.basename(folder)
    try:
        check_case(folder)
    except (Mismatch, TraceError) as error:
        print(f'FAIL {case}: {error}')
        return 1
    except Exception as error:
        traceback.print_exc()
        print(f'FAIL {case}: checker error {type(error).__name__}: {error}')
        return 1
    print(f'PASS {case}')
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv))
