# -----------------------------------------------------------------------------
# kvr_bps_case.py : case script writer with the expected register state
# -----------------------------------------------------------------------------

import copy
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), 'model'))

import kvr_bps_model as km  # noqa: E402
from kvr_bps_model import BpsModel, BpsRegs, InBeat  # noqa: E402

# =============================================================================
# Register map
# =============================================================================

OKAY   = 0
SLVERR = 2

ID             = 0x00
CAP            = 0x04
HALF_WINDOW    = 0x08
PILOT_PERIOD   = 0x0C
PILOT_SEED     = 0x10
JUMP_THRESHOLD = 0x14
STATUS         = 0x18
IRQ_ENABLE     = 0x1C
EVENT          = 0x20
EVENT_FILL     = 0x24
CTRL           = 0x28
BURSTS         = 0x40
SYMBOLS        = 0x44
PILOTS         = 0x48
SLIPS_X        = 0x4C
SLIPS_Y        = 0x50
FRAMING_ERRORS = 0x54
DROPPED_EVENTS = 0x58

COUNTER_REGS = {BURSTS: 'BURSTS', SYMBOLS: 'SYMBOLS', PILOTS: 'PILOTS', SLIPS_X: 'SLIPS_X',
                SLIPS_Y: 'SLIPS_Y', FRAMING_ERRORS: 'FRAMING_ERRORS',
                DROPPED_EVENTS: 'DROPPED_EVENTS'}
RUN_TIME = (HALF_WINDOW, PILOT_PERIOD, PILOT_SEED, JUMP_THRESHOLD)
READ_ONLY = (ID, CAP, EVENT, EVENT_FILL) + tuple(COUNTER_REGS)
MAPPED = READ_ONLY + RUN_TIME + (STATUS, IRQ_ENABLE, CTRL)

SLIP_BIT     = 1
OVERFLOW_BIT = 2
FRAMING_BIT  = 4


def beats_of(containers, start=True, last=True):
    beats = [InBeat(*[int(v) for v in row]) for row in np.asarray(containers).reshape(-1, 4)]
    if beats:
        beats[0].start = start
        beats[-1].last = last
    return beats


# =============================================================================
# Case
# =============================================================================

class Case:
    """Script lines plus the block state that they leave behind.

    Expected beats come from the model run over every beat of the current
    reset segment, so a burst split over several sends is still one burst.
    """

    def __init__(self, cfg, title):
        self.cfg = cfg
        self.model = BpsModel(cfg)
        self.lines = [f'# {title}']
        self.outputs = []
        self.power_on()

    def power_on(self):
        self.regs = BpsRegs.reset(self.cfg)
        self.irq_enable = 0
        self.status = 0
        self.segment = []
        self.segment_regs = []
        self.emitted = 0
        self.result = self.model.run([], [self.regs])
        self.counter_base = dict.fromkeys(COUNTER_REGS.values(), 0)
        self.events_seen = 0
        self.fifo = []
        self.dropped = 0
        self.start_pending = False
        self.framing_seen = 0

    def line(self, text):
        self.lines.append(text)

    def comment(self, text):
        self.lines.append(f'# {text}')

    # -------------------------------------------------------------------------
    # Register access
    # -------------------------------------------------------------------------

    def write(self, addr, data, resp=None, strobes=0xF):
        word = addr & 0xFC
        if word in RUN_TIME and self.start_pending:
            self.line('inwait')
            self.start_pending = False
        if resp is None:
            resp = OKAY if word in MAPPED else SLVERR
        self.line(f'wr {addr:02x} {data & 0xFFFFFFFF:08x} {resp:x}'
                  + ('' if strobes == 0xF else f' {strobes:x}'))
        if resp != OKAY:
            return
        if word == HALF_WINDOW:
            self.regs.half_window = km.limit_half_window(self.cfg, data)
        elif word == PILOT_PERIOD:
            self.regs.period = data & 0xFFFF
        elif word == PILOT_SEED:
            self.regs.seed_x = data & 0x7FFF
            self.regs.seed_y = (data >> 16) & 0x7FFF
        elif word == JUMP_THRESHOLD:
            self.regs.jump = data & 0x3F
        elif word == STATUS:
            self.status &= ~data & 7
        elif word == IRQ_ENABLE:
            self.irq_enable = data & 7
        elif word == CTRL and data & 1:
            self.settle()
            for name in COUNTER_REGS.values():
                self.counter_base[name] = self.counter(name, raw=True)

    def read(self, addr, data, mask=0xFFFFFFFF, resp=OKAY):
        choices = data if isinstance(data, (list, tuple)) else [data]
        text = '|'.join(f'{value & 0xFFFFFFFF:08x}' for value in choices)
        self.line(f'rd {addr:02x} {text} {mask:08x} {resp:x}')

    # -------------------------------------------------------------------------
    # Timed accesses and values that depend on the order
    # -------------------------------------------------------------------------

    @staticmethod
    def by_order(before, same, after):
        """Expected values for access first, same cycle and event first."""
        groups = []
        for values in (before, same, after):
            values = values if isinstance(values, (list, tuple)) else [values]
            groups.append('|'.join(f'{value & 0xFFFFFFFF:08x}' for value in values))
        return '/'.join(groups)

    def timed_write(self, kind, count, offset, addr, data):
        self.line(f'timed {kind} {count} {offset} wr {addr:02x} {data & 0xFFFFFFFF:08x} {OKAY:x}')

    def timed_read(self, kind, count, offset, addr, before, same, after):
        self.line(f'timed {kind} {count} {offset} rd {addr:02x} '
                  f'{self.by_order(before, same, after)} ffffffff {OKAY:x}')

    def read_by_order(self, addr, before, same, after, mask=0xFFFFFFFF):
        self.line(f'rd {addr:02x} {self.by_order(before, same, after)} {mask:08x} {OKAY:x}')

    def register_value(self, addr):
        word = addr & 0xFC
        values = {
            ID: km.ID_VALUE, CAP: self.cfg.cap_value(), HALF_WINDOW: self.regs.half_window,
            PILOT_PERIOD: self.regs.period, PILOT_SEED: self.regs.seed_word(),
            JUMP_THRESHOLD: self.regs.jump_value(self.cfg), STATUS: self.status,
            IRQ_ENABLE: self.irq_enable, EVENT_FILL: len(self.fifo), CTRL: 0,
            EVENT: self.fifo[0].word() if self.fifo else 0,
        }
        if word in COUNTER_REGS:
            return self.counter(COUNTER_REGS[word])
        return values[word]

    def check_register(self, addr):
        self.settle()
        self.read(addr, self.register_value(addr))

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------

    def send(self, beats, regs=None):
        """Queue input beats and the output beats that they release."""
        if regs is not None:
            self.regs = copy.copy(regs)
        opened = len(self.segment_regs)
        self.segment += beats
        bursts, _ = self.model.split(self.segment)
        while len(self.segment_regs) < len(bursts):
            self.segment_regs.append(copy.copy(self.regs))
        if len(bursts) > opened or any(b.start for b in beats):
            self.start_pending = True
        previous = self.result.beats
        self.result = self.model.run(self.segment, self.segment_regs)
        assert [(b.tdata, b.tuser, b.tlast) for b in self.result.beats[:len(previous)]] == \
            [(b.tdata, b.tuser, b.tlast) for b in previous], 'model output not prefix-stable'
        for beat in beats:
            self.line(f'in {int(beat.start):x} {int(beat.last):x} {beat.tdata():016x}')
        for beat in self.result.beats[self.emitted:]:
            self.line(f'out {int(beat.tlast):x} {beat.tuser:010x} {beat.tdata:016x}')
            self.outputs.append(beat)
        self.emitted = len(self.result.beats)
        return self.result

    def settle(self):
        """Fold the events of the segment so far into the FIFO and STATUS."""
        events = self.result.events[self.events_seen:]
        self.events_seen = len(self.result.events)
        for event in events:
            self.status |= SLIP_BIT
            if len(self.fifo) < self.cfg.event_depth:
                self.fifo.append(event)
            else:
                self.dropped += 1
                self.status |= OVERFLOW_BIT
        if self.result.counters['FRAMING_ERRORS'] > self.framing_seen:
            self.status |= FRAMING_BIT
        self.framing_seen = self.result.counters['FRAMING_ERRORS']

    def counter(self, name, raw=False):
        value = self.dropped if name == 'DROPPED_EVENTS' else self.result.counters[name]
        return value if raw else (value - self.counter_base[name]) & 0xFFFFFFFF

    def drain(self):
        self.line('drain')
        self.settle()

    def check_counters(self):
        self.drain()
        for addr in COUNTER_REGS:
            self.read(addr, self.counter(COUNTER_REGS[addr]))

    def check_status(self):
        self.settle()
        self.read(STATUS, self.status)
        self.read(EVENT_FILL, len(self.fifo))
        self.line(f'irq {int(bool(self.status & self.irq_enable)):x}')

    def check_events(self):
        """Read the FIFO empty, expecting every event it holds in order."""
        self.settle()
        self.read(EVENT_FILL, len(self.fifo))
        for event in self.fifo:
            self.read(EVENT, event.word())
        self.fifo = []
        self.read(EVENT, 0)
        self.read(EVENT_FILL, 0)

    def power_up(self, edges):
        """Power-up reset of EDGES rising edges, before any other command."""
        assert len(self.lines) == 1, 'powerup must be the first command'
        self.line(f'powerup {edges}')

    def reset(self, cycles=3):
        self.line(f'reset {cycles}')
        self.power_on()

    def write_file(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, 'script.txt'), 'w') as handle:
            handle.write('\n'.join(self.lines) + '\n')
