#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_frm_synth.py : Kinvara-FRM synthetic traces from the model
# -----------------------------------------------------------------------------

import argparse
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kvr_frm_model as km  # noqa: E402

# =============================================================================
# Line
# =============================================================================

@dataclass
class LineSetup:
    offsets: list = None
    skews: list = None
    permutation: list = None
    valid_rate: float = 1.0
    error_ratio: float = 0.0
    delay: int = 3


def apply_line(cfg, setup, cycles, rows, rng):
    """Per-lane bit offset, skew, permutation, gaps and bit errors.

    Returns line_rx records (cycle, mask, words) for the receiving instance.
    """
    lanes = cfg.lanes
    offsets = setup.offsets or [0] * lanes
    skews = setup.skews or [0] * lanes
    permutation = setup.permutation or list(range(lanes))
    count = len(cycles)
    streams = []
    for logical in range(lanes):
        physical = permutation[logical]
        offset = offsets[physical]
        bits = np.unpackbits(rows[:, logical].astype('>u4').view(np.uint8))
        if setup.error_ratio:
            flips = rng.random(len(bits)) < setup.error_ratio
            bits = bits ^ flips.astype(np.uint8)
        prefix = rng.integers(0, 2, offset, dtype=np.uint8)
        stream = np.concatenate([prefix, bits])
        words = len(stream) // 32
        packed = np.packbits(stream[:words * 32]).view('>u4').astype(np.uint32)
        last_bit = np.arange(words) * 32 + 31 - offset
        source = np.clip(last_bit // 32, 0, count - 1)
        streams.append((physical, packed, cycles[source] + setup.delay + skews[physical]))
    streams.sort(key=lambda item: item[0])

    # Lane gaps
    events = {}
    for physical, packed, available in streams:
        cycle = 0
        for index in range(len(packed)):
            cycle = max(cycle, int(available[index]))
            if setup.valid_rate < 1.0:
                while rng.random() >= setup.valid_rate:
                    cycle += 1
            events.setdefault(cycle, {})[physical] = int(packed[index])
            cycle += 1
    records = []
    for cycle in sorted(events):
        lanes_valid = events[cycle]
        mask = 0
        words = np.zeros(lanes, dtype=np.uint32)
        for physical, word in lanes_valid.items():
            mask |= 1 << physical
            words[physical] = word
        records.append((cycle, mask, words))
    return records


# =============================================================================
# Instances
# =============================================================================

@dataclass
class SynthInstance:
    name: str
    cfg: km.FrmConfig
    writes: dict
    client_rate: float = 1.0
    ready_rate: float = 1.0
    poll: int = 0
    tx: km.Transmitter = None
    ctrl: int = 0
    start_mode: int = 0
    switch_cfg: int = km.SWITCH_CFG_RESET
    table: list = field(default_factory=lambda: [0] * km.NUM_MODES)
    answer: tuple = (km.ACK_NONE, 0, 0)
    zeros: int = 0
    refused: int = 0
    host: list = field(default_factory=list)
    client: list = field(default_factory=list)
    line_tx: list = field(default_factory=list)
    overheads: dict = field(default_factory=dict)

    def __post_init__(self):
        self.tx = km.Transmitter(self.cfg)

    def restart(self):
        """The same instance out of reset."""
        return SynthInstance(self.name, self.cfg, self.writes, self.client_rate, self.ready_rate,
                             self.poll)

    def serve(self, cycle, addr, data):
        """A host write: its response now, its effect at the end of the cycle."""
        cfg = self.cfg
        resp = 0
        effect = None
        if addr == km.REG_CTRL:
            if data & 1 and not self.ctrl & 1 and self.table[self.start_mode] == 0:
                resp = 2
            else:
                effect = ('ctrl', data & 7)
        elif addr == km.REG_START_MODE:
            effect = ('start_mode', data & 7)
        elif addr == km.REG_SWITCH_CFG:
            if data & 7 == 0 or data >> 8 & 0xFF == 0:
                resp = 2
            else:
                effect = ('switch_cfg', data & 0xFF07)
        elif addr == km.REG_SWITCH:
            mode = data & 7
            protocol = self.tx.protocol
            if (not self.tx.enabled or protocol.running() or self.table[mode] == 0
                    or mode == protocol.mode or not protocol.answered):
                resp = 2
            else:
                effect = ('switch', mode)
        elif km.REG_MODE_TABLE <= addr < km.REG_LANE_STATUS:
            entry = (addr - km.REG_MODE_TABLE) // 4
            if data & 0xFFF > cfg.data_rows:
                resp = 2
            else:
                effect = ('table', entry, data & 0xFFF)
        if resp:
            self.refused += 1
        self.host.append(f'{cycle} W {addr:02x} {data:08x} {resp:x}')
        return effect

    def apply(self, effect):
        if effect is None:
            return
        if effect[0] == 'ctrl':
            value = effect[1]
            if value & 1 and not self.ctrl & 1:
                self.tx.enable(self.start_mode)
            elif not value & 1 and self.ctrl & 1:
                self.tx.disable()
            if not value & 2:
                self.answer = (km.ACK_NONE,) + self.answer[1:]
                self.zeros = 0
            self.ctrl = value
        elif effect[0] == 'start_mode':
            self.start_mode = effect[1]
        elif effect[0] == 'switch_cfg':
            self.switch_cfg = effect[1]
        elif effect[0] == 'switch':
            self.tx.protocol.request(effect[1], self.table, self.tx.enabled)
        elif effect[0] == 'table':
            self.table[effect[1]] = effect[2]

    def tx_state(self):
        protocol = self.tx.protocol
        state = protocol.state if self.tx.enabled else km.TX_IDLE
        countdown = protocol.countdown if state == km.TX_COUNTDOWN else 0
        return (protocol.mode | state << 4 | protocol.req_mode << 8 | protocol.req_id << 11
                | countdown << 12 | protocol.answered << 15)

    def read_overhead(self, overhead):
        """The local receiver reads a far overhead: answer and countdown."""
        if not self.ctrl & 2:
            return
        loaded = (self.table[overhead.req_mode] != 0
                  and self.table[overhead.req_mode] == overhead.req_rows)
        if overhead.req:
            self.zeros = 0
            self.answer = (km.ACK_ACCEPT if loaded else km.ACK_REFUSE, overhead.req_id,
                           overhead.req_mode)
        else:
            self.zeros += 1
            if self.zeros >= 2:
                self.answer = (km.ACK_NONE,) + self.answer[1:]
        self.tx.protocol.answer(overhead.ack, overhead.ack_id, overhead.ack_mode,
                                self.switch_cfg & 7, self.switch_cfg >> 8 & 0xFF)


# =============================================================================
# Case
# =============================================================================

# Cycles from the deskew output of overhead row 3 to its read
READ_LATENCY = 2

# Passes before the reads must have settled
READ_PASSES = 6


@dataclass
class Pass:
    instances: list
    received: dict
    receivers: dict


def row_arrivals(cfg, setup, records, count):
    """Cycle in which the last bit of each of count transmitted rows was on
    the line, the latest over the lanes, or -1 for a row not yet received."""
    offsets = setup.offsets or [0] * cfg.lanes
    cycles = np.array([record[0] for record in records], dtype=np.int64)
    masks = np.array([record[1] for record in records], dtype=np.int64)
    arrivals = np.zeros(count, dtype=np.int64)
    received = np.ones(count, dtype=bool)
    for physical in range(cfg.lanes):
        words = cycles[(masks >> physical & 1).astype(bool)]
        index = (offsets[physical] + 32 * np.arange(count) + 31) // 32
        received &= index < len(words)
        if len(words):
            arrivals = np.maximum(arrivals, words[np.minimum(index, len(words) - 1)])
    return np.where(received, arrivals, -1)


def simulate(cfg, cycles, templates, lines, seed, schedule):
    """One pass of the transmitters, the line and the receivers, with the far
    overheads read in the cycles that the schedule gives."""
    instances = [template.restart() for template in templates]
    by_name = {instance.name: instance for instance in instances}
    clients = [np.random.default_rng([seed, 0, index]) for index in range(len(instances))]
    readies = [np.random.default_rng([seed, 1, index]) for index in range(len(instances))]

    for cycle in range(cycles):
        # A read comes before the writes and row transfers of its cycle, as
        # the specification orders it against a SWITCH write and a row 0
        for sink, source, row in schedule.get(cycle, ()):
            by_name[sink].read_overhead(by_name[source].overheads[row])
        for instance, client, ready in zip(instances, clients, readies):
            effect = None
            if cycle in instance.writes:
                addr, data = instance.writes[cycle]
                effect = instance.serve(cycle, addr, data)
            elif instance.poll and cycle % instance.poll == instance.poll // 2:
                state = instance.tx_state()
                instance.host.append(f'{cycle} R {km.REG_TX_STATE:02x} {state:08x} 0')
            pushed = None
            if instance.tx.tready and client.random() < instance.client_rate:
                pushed = client.integers(0, 1 << 32, cfg.lanes, dtype=np.uint64).astype(np.uint32)
                instance.client.append(f'{cycle} {km.beat_text(pushed)}')
            row = instance.tx.present()
            if row is not None and ready.random() < instance.ready_rate:
                number = instance.tx.row
                kind, mode, words = instance.tx.transfer(instance.table, instance.answer,
                                                         instance.switch_cfg)
                instance.line_tx.append((cycle, kind, mode, words.copy()))
                if number == 3:
                    instance.overheads[len(instance.line_tx) - 1] = instance.tx.overhead
            instance.tx.end_cycle(pushed)
            instance.apply(effect)

    # Line
    received = {}
    for index, ((source, sink), setup) in enumerate(lines.items()):
        tx = by_name[source].line_tx
        tx_cycles = np.array([item[0] for item in tx], dtype=np.int64)
        tx_rows = np.array([item[3] for item in tx], dtype=np.uint32).reshape(-1, cfg.lanes)
        records = apply_line(cfg, setup, tx_cycles, tx_rows,
                             np.random.default_rng([seed, 2, index]))
        received[sink] = (source, setup, records)

    # Receivers
    receivers = {}
    for instance in instances:
        records = [record for record in received[instance.name][2] if record[0] < cycles]
        rx_cycles = np.array([record[0] for record in records], dtype=np.int64)
        rx_masks = np.array([record[1] for record in records], dtype=np.int64)
        rx_words = np.array([record[2] for record in records], dtype=np.uint32)
        rx_words = rx_words.reshape(-1, cfg.lanes)
        host = km.apply_host(cfg, [km.HostAccess(int(line.split()[0]), True,
                                                 int(line.split()[2], 16),
                                                 int(line.split()[3], 16),
                                                 int(line.split()[4], 16))
                                   for line in instance.host if line.split()[1] == 'W'])
        receivers[instance.name] = km.Receiver(cfg, host).run(rx_cycles, rx_masks, rx_words,
                                                              cycles)
    return Pass(instances, received, receivers)


def read_schedule(cfg, cycles, run):
    """Cycle, sink, source and line_tx row of every overhead that the model's
    receivers read in a pass."""
    by_name = {instance.name: instance for instance in run.instances}
    schedule = {}
    for sink, (source, setup, records) in run.received.items():
        sent = by_name[source].overheads
        arrivals = row_arrivals(cfg, setup, records, len(by_name[source].line_tx))
        frames = {int(arrivals[row]): row for row in sent if arrivals[row] >= 0}
        for read in run.receivers[sink].reads:
            row = frames.get(read.early)
            if row is None or sent[row].pack() != read.overhead.pack():
                raise RuntimeError(f'{sink} reads an overhead at cycle {read.early} that '
                                   f'{source} did not send')
            cycle = read.late - km.EVENT_MARGIN + READ_LATENCY
            if cycle < cycles:
                schedule.setdefault(cycle, []).append((sink, source, row))
    return schedule


def run_case(folder, cfg, cycles, instances, lines, seed, extra_meta=None):
    """Simulates the transmitters, the line and the receivers and writes the traces.

    lines maps (source, sink) names to a LineSetup.
    """
    names = [instance.name for instance in instances]

    # Each pass reads the overheads that the receivers of the pass before
    # read. The cycles of the reads do not depend on what the overheads
    # carry, so the second pass normally settles.
    schedule = {}
    for _ in range(READ_PASSES):
        run = simulate(cfg, cycles, instances, lines, seed, schedule)
        found = read_schedule(cfg, cycles, run)
        if found == schedule:
            break
        schedule = found
    else:
        raise RuntimeError(f'overhead reads still change after {READ_PASSES} passes')

    os.makedirs(folder, exist_ok=True)
    for instance in run.instances:
        name = instance.name
        records = [record for record in run.received[name][2] if record[0] < cycles]
        receiver = run.receivers[name]

        m_axis = []
        last = -1
        for delivery in receiver.deliveries:
            for index in range(len(delivery.data)):
                cycle = max(int(delivery.shown[index]) + 4, last + 1)
                last = cycle
                m_axis.append(f'{cycle} {int(delivery.user[index]):02x} '
                              f'{int(delivery.last[index])} {km.beat_text(delivery.data[index])}')

        # Counters once everything has settled
        final = max(cycles, last) + 200
        totals = {name_: sum(event.count for event in events)
                  for name_, events in receiver.events.items()}
        totals['underrun'] = instance.tx.underruns
        totals['tx_switch'] = instance.tx.protocol.tx_switches
        totals['fail_switch'] = instance.tx.protocol.failed
        totals['refused'] = instance.refused
        totals['drop_row'] = 0
        reads_out = [f'{final} R 00 {km.ID_VALUE:08x} 0', f'{final + 2} R 04 {cfg.cap():08x} 0']
        cycle = final + 4
        for name_, (register, _) in km.COUNTERS.items():
            reads_out.append(f'{cycle} R {register:02x} {min(totals[name_], 0xFFFF):08x} 0')
            cycle += 2
        for lane in range(cfg.lanes):
            count = len(receiver.lock_events[lane])
            reads_out.append(f'{cycle} R {km.REG_LOCK_LOSSES + 4 * lane:02x} {count:08x} 0')
            count = len(receiver.bip_events[lane])
            reads_out.append(f'{cycle + 2} R {km.REG_BIP_ERRORS + 4 * lane:02x} {count:08x} 0')
            cycle += 4

        km.write_lines(os.path.join(folder, f'host_{name}.txt'), instance.host + reads_out)
        km.write_lines(os.path.join(folder, f'client_{name}.txt'), instance.client)
        km.write_lines(os.path.join(folder, f'line_tx_{name}.txt'),
                       [f'{cycle_} {kind:x} {mode:x} {km.beat_text(words)}'
                        for cycle_, kind, mode, words in instance.line_tx])
        km.write_lines(os.path.join(folder, f'line_rx_{name}.txt'),
                       [f'{cycle_} {mask:x} {km.beat_text(words)}'
                        for cycle_, mask, words in records])
        km.write_lines(os.path.join(folder, f'm_axis_{name}.txt'), m_axis)
        km.write_lines(os.path.join(folder, f'irq_{name}.txt'), [])
    meta = [f'lanes {cfg.lanes}', f'frame_words {cfg.frame_words}',
            f'deskew_depth {cfg.deskew_depth}', f'in_fifo {cfg.in_fifo}',
            f'out_fifo {cfg.out_fifo}',
            f'topology {"loopback" if len(names) == 1 else "link"}', 'sink_always_ready 1',
            f'seed {seed}']
    meta += [f'{key} {value}' for key, value in (extra_meta or {}).items()]
    km.write_lines(os.path.join(folder, 'meta.txt'), meta)


# =============================================================================
# Stock cases
# =============================================================================

def setup_writes(table, start_mode=1, enable_at=40, ctrl=3, switch_cfg=None):
    writes = {}
    cycle = 4
    for entry, rows in enumerate(table):
        if rows:
            writes[cycle] = (km.REG_MODE_TABLE + 4 * entry, rows)
            cycle += 2
    writes[cycle] = (km.REG_START_MODE, start_mode)
    cycle += 2
    if switch_cfg is not None:
        writes[cycle] = (km.REG_SWITCH_CFG, switch_cfg)
        cycle += 2
    writes[max(cycle, enable_at)] = (km.REG_CTRL, ctrl)
    return writes


def stock_case(folder, kind, seed, frames=40, lanes=4, frame_words=256, deskew_depth=64,
               loopback=False):
    cfg = km.FrmConfig(lanes, frame_words, deskew_depth, 8, 8)
    rng = np.random.default_rng(seed)
    data_rows = cfg.data_rows
    table = [0, data_rows, data_rows * 3 // 4, data_rows // 8, data_rows // 2, 0, 0, 0]
    cycles = frames * frame_words + 400

    def line():
        return LineSetup(offsets=[int(value) for value in rng.integers(0, 32, lanes)],
                         skews=[int(value)
                                for value in rng.integers(0, deskew_depth // 2 - 4, lanes)],
                         permutation=[int(value) for value in rng.permutation(lanes)],
                         valid_rate=1.0 if kind in ('plain', 'errors') else 0.97,
                         error_ratio=1e-2 if kind == 'errors' else 0.0)

    if kind == 'switch':
        writes_a = setup_writes(table, 2, switch_cfg=0x0803)
        writes_b = setup_writes(table, 2, switch_cfg=0x0802)
        step = frame_words * 6
        loaded = [1, 2, 3, 4]
        modes = []
        for _ in range(max(5, (frames - 10) // 6)):
            modes.append(int(rng.choice([mode for mode in loaded if mode != (modes or [2])[-1]])))
        for index, mode in enumerate(modes):
            writes_a[frame_words * 5 + index * step] = (km.REG_SWITCH, mode)
            writes_b[frame_words * 5 + index * step + 37] = (km.REG_SWITCH, modes[index - 1])
        rate = 1.0
    elif kind == 'toggle':
        writes_a = setup_writes(table, 2)
        writes_b = setup_writes(table, 3)
        writes_b[frame_words * 12 + 77] = (km.REG_CTRL, 2)
        writes_b[frame_words * 13 + 5] = (km.REG_CTRL, 3)
        writes_a[frame_words * 20 + 9] = (km.REG_CTRL, 1)
        writes_a[frame_words * 22 + 9] = (km.REG_CTRL, 7)
        rate = 0.99
    elif kind == 'refuse':
        # B holds another P for mode 4, so A's request to 4 is refused, and
        # B's receiver is off for a while, so A's request to 3 times out.
        table_b = list(table)
        table_b[4] = table[4] - 1
        writes_a = setup_writes(table, 2, switch_cfg=0x0402)
        writes_b = setup_writes(table_b, 2)
        writes_a[frame_words * 5] = (km.REG_SWITCH, 4)
        writes_a[frame_words * 5 + 11] = (km.REG_SWITCH, 3)
        writes_b[frame_words * 9] = (km.REG_CTRL, 1)
        writes_a[frame_words * 12] = (km.REG_SWITCH, 3)
        writes_a[frame_words * 12 + 5] = (km.REG_SWITCH, 2)
        writes_b[frame_words * 20] = (km.REG_CTRL, 3)
        writes_a[frame_words * 30] = (km.REG_SWITCH, 3)
        rate = 1.0
    else:
        writes_a = setup_writes(table, 2)
        writes_b = setup_writes(table, 3)
        rate = 0.99
    # The line must outrun the transmitter, or the lane gaps pile up as delay
    ready = 1.0 if kind in ('plain', 'errors') else 0.9
    poll = frame_words // 4 + 1
    instances = [SynthInstance('A', cfg, writes_a, client_rate=rate, ready_rate=ready, poll=poll),
                 SynthInstance('B', cfg, writes_b, client_rate=rate, ready_rate=ready, poll=poll)]
    lines = {('A', 'B'): line(), ('B', 'A'): line()}
    if loopback:
        instances = instances[:1]
        lines = {('A', 'A'): line()}
    run_case(folder, cfg, cycles, instances, lines, seed)


def main(argv):
    parser = argparse.ArgumentParser(description='Writes a synthetic Kinvara-FRM case.')
    parser.add_argument('folder')
    parser.add_argument('--kind', default='plain',
                        choices=('plain', 'gaps', 'switch', 'refuse', 'errors', 'toggle'))
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--frames', type=int, default=40)
    parser.add_argument('--lanes', type=int, default=4)
    parser.add_argument('--frame-words', type=int, default=256)
    parser.add_argument('--deskew-depth', type=int, default=64)
    parser.add_argument('--loopback', action='store_true')
    options = parser.parse_args(argv[1:])
    stock_case(options.folder, options.kind, options.seed, options.frames, options.lanes,
               options.frame_words, options.deskew_depth, options.loopback)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv))
