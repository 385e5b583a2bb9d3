# -----------------------------------------------------------------------------
# kvr_bps_model.py : fixed-point reference model of Kinvara-BPS
# -----------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Configuration and run-time registers
# =============================================================================

ID_VALUE   = 0x4B425053
INDEX_MAX  = 65535
LFSR_MASK  = 0x7FFF


@dataclass(frozen=True)
class BpsConfig:
    phases: int = 32
    per_cycle: int = 8
    sample_width: int = 8
    dist_width: int = 6
    max_half_window: int = 31
    event_depth: int = 8

    @property
    def cycles(self):
        return self.phases // self.per_cycle

    @property
    def turn(self):
        return 4 * self.phases

    @property
    def grid_shift(self):
        return self.sample_width - 4

    @property
    def dist_shift(self):
        return 2 * (self.sample_width - 8) + 7 - self.dist_width

    @property
    def sample_min(self):
        return -(1 << (self.sample_width - 1))

    @property
    def sample_max(self):
        return (1 << (self.sample_width - 1)) - 1

    @property
    def corner(self):
        return 56 << (self.sample_width - 8)

    def cap_value(self):
        return (self.phases | (self.per_cycle << 8) | (self.sample_width << 16)
                | (self.dist_width << 20) | (self.max_half_window << 24))

    def reset_half_window(self):
        return min(15, self.max_half_window)


@dataclass
class BpsRegs:
    half_window: int
    period: int = 32
    seed_x: int = 0x0001
    seed_y: int = 0x7FFF
    jump: int | None = None

    @staticmethod
    def reset(cfg):
        return BpsRegs(cfg.reset_half_window(), 32, 0x0001, 0x7FFF,
                       cfg.phases // 4)

    def jump_value(self, cfg):
        return cfg.phases // 4 if self.jump is None else self.jump

    def seed_word(self):
        return ((self.seed_y & LFSR_MASK) << 16) | (self.seed_x & LFSR_MASK)


def limit_half_window(cfg, written_value):
    return max(1, min(cfg.max_half_window, written_value & 0x3F))


# =============================================================================
# Arithmetic of one symbol
# =============================================================================

def saturate_input(cfg, container):
    value = np.asarray(container, dtype=np.int64)
    value = ((value + 0x8000) & 0xFFFF) - 0x8000
    result = np.clip(value, cfg.sample_min, cfg.sample_max)
    return int(result) if result.ndim == 0 else result


def cos_table(cfg):
    k = np.arange(cfg.turn)
    return np.floor(256.0 * np.cos(k * np.pi / (2 * cfg.phases)) + 0.5).astype(np.int64)


def sin_table(cfg):
    cos = cos_table(cfg)
    return cos[(np.arange(cfg.turn) + 3 * cfg.phases) % cfg.turn]


def products(cfg, x, y, k):
    cos = cos_table(cfg)
    sin = sin_table(cfg)
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    k = np.asarray(k, dtype=np.int64) % cfg.turn
    return x * cos[k] + y * sin[k], y * cos[k] - x * sin[k]


def rotate(cfg, x, y, k):
    a, b = products(cfg, x, y, k)
    return (a + 128) >> 8, (b + 128) >> 8


def quarter_turn(x, y, q):
    """(x, y) turned by -q quarter turns, q per element."""
    q = np.asarray(q) % 4
    turned_x = np.select([q == 0, q == 1, q == 2], [x, y, -x], -y)
    turned_y = np.select([q == 0, q == 1, q == 2], [y, -x, -y], x)
    return turned_x, turned_y


def level_index(cfg, v, fraction=0):
    """j(v) of a value with the given number of fraction bits."""
    v = np.asarray(v, dtype=np.int64)
    s = cfg.grid_shift + fraction
    positive = 4 + np.minimum(3, np.maximum(v - 1, 0) >> s)
    negative = 3 - np.minimum(3, np.maximum(-v - 1, 0) >> s)
    return np.where(v >= 0, positive, negative)


def clamped_error(cfg, v):
    v = np.asarray(v, dtype=np.int64)
    s = cfg.grid_shift
    j = level_index(cfg, v)
    half = 1 << (s - 1)
    return np.minimum(np.abs(v - (2 * j - 7) * half), half)


def distances(cfg, x, y):
    """d_b of one polarization, shape (L, B), or (B,) for scalars."""
    scalar = np.ndim(x) == 0
    x = np.atleast_1d(np.asarray(x, dtype=np.int64))
    y = np.atleast_1d(np.asarray(y, dtype=np.int64))
    limit = 1 << cfg.sample_width
    result = np.empty((x.size, cfg.phases), dtype=np.int64)
    for b in range(cfg.phases):
        c, i = divmod(b, cfg.per_cycle)
        x1, y1 = rotate(cfg, x, y, c * cfg.per_cycle - cfg.phases // 2)
        x2, y2 = rotate(cfg, x1, y1, i)
        for value in (x1, y1, x2, y2):
            assert np.all((value >= -limit) & (value < limit)), "rotation leaves W + 1 bits"
        square = clamped_error(cfg, x2) ** 2 + clamped_error(cfg, y2) ** 2
        result[:, b] = np.minimum((1 << cfg.dist_width) - 1, square >> cfg.dist_shift)
    return result[0] if scalar else result


# =============================================================================
# Window, unwrapping and pilots
# =============================================================================

def window_sums(dists, n):
    dists = np.asarray(dists, dtype=np.int64)
    length = dists.shape[0]
    total = np.vstack([np.zeros((1, dists.shape[1]), dtype=np.int64),
                       np.cumsum(dists, axis=0)])
    k = np.arange(length)
    low = np.maximum(k - n, 0)
    high = np.minimum(k + n + 1, length)
    return total[high] - total[low]


def window_estimates(cfg, dists, n):
    return np.argmin(window_sums(dists, n), axis=1)


def unwrap(cfg, b, jump):
    b = np.asarray(b, dtype=np.int64)
    half = cfg.phases // 2
    phase = np.empty(b.size, dtype=np.int64)
    flags = np.zeros(b.size, dtype=bool)
    if b.size == 0:
        return phase, flags
    phase[0] = (b[0] - half) % cfg.turn
    for k in range(1, b.size):
        delta = ((b[k] - b[k - 1] + half) % cfg.phases) - half
        phase[k] = (phase[k - 1] + delta) % cfg.turn
        flags[k] = jump != 0 and abs(delta) >= jump
    return phase, flags


def lfsr_step(state):
    return ((state << 1) & LFSR_MASK) | (((state >> 14) ^ (state >> 13)) & 1)


def lfsr_quadrants(seed, count):
    state = seed & LFSR_MASK
    quadrants = []
    for _ in range(count):
        quadrants.append(state & 3)
        state = lfsr_step(state)
    return quadrants


def quadrant_of(x, y):
    if x >= 0:
        return 0 if y >= 0 else 3
    return 1 if y >= 0 else 2


def corner_levels(quadrant):
    return {0: (7, 7), 1: (0, 7), 2: (0, 0), 3: (7, 0)}[quadrant % 4]


# =============================================================================
# Beats and results
# =============================================================================

def pack_components(values):
    word = 0
    for position, value in enumerate(values):
        word |= (int(value) & 0xFFFF) << (16 * position)
    return word


@dataclass
class InBeat:
    xi: int
    xq: int
    yi: int
    yq: int
    start: bool = False
    last: bool = False

    def tdata(self):
        return pack_components((self.xi, self.xq, self.yi, self.yq))


@dataclass
class OutBeat:
    tdata: int
    tuser: int
    tlast: bool


@dataclass
class Event:
    pol: int
    quarters: int
    index: int

    def word(self):
        return (1 << 31) | (self.pol << 24) | (self.quarters << 16) | min(self.index, INDEX_MAX)


@dataclass
class BpsResult:
    beats: list = field(default_factory=list)
    events: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    status_bits: int = 0
    bursts: list = field(default_factory=list)


COUNTERS = ('BURSTS', 'SYMBOLS', 'PILOTS', 'SLIPS_X', 'SLIPS_Y', 'FRAMING_ERRORS')


def fifo_view(cfg, events):
    """Events kept and the count dropped when nothing is read in between."""
    kept = list(events[:cfg.event_depth])
    return kept, max(0, len(events) - cfg.event_depth)


def tuser_fields(tuser):
    return {
        'start': tuser & 1, 'pilot': (tuser >> 1) & 1,
        'jump_x': (tuser >> 2) & 1, 'jump_y': (tuser >> 3) & 1,
        'slip_x': (tuser >> 4) & 1, 'slip_y': (tuser >> 5) & 1,
        'levels': [(tuser >> (8 + 3 * i)) & 7 for i in range(4)],
        'phase_x': (tuser >> 24) & 0xFF, 'phase_y': (tuser >> 32) & 0xFF,
    }


# =============================================================================
# Burst processing
# =============================================================================

class BpsModel:
    def __init__(self, cfg=BpsConfig()):
        self.cfg = cfg

    def burst(self, samples, regs, closed=True):
        """samples: (L, 4) containers. Returns (beats, events, pilots checked, slips)."""
        cfg = self.cfg
        sym = saturate_input(cfg, np.asarray(samples, dtype=np.int64).reshape(-1, 4))
        length = sym.shape[0]
        n = regs.half_window
        assert 1 <= n <= cfg.max_half_window
        period = regs.period & 0xFFFF
        jump = regs.jump_value(cfg) & 0x3F
        leaving = length if closed else max(0, length - n)

        # Estimates per polarization
        phase = np.zeros((2, length), dtype=np.int64)
        jumps = np.zeros((2, length), dtype=bool)
        for pol in range(2):
            dists = distances(cfg, sym[:, 2 * pol], sym[:, 2 * pol + 1])
            estimate = window_estimates(cfg, dists, n)
            phase[pol], jumps[pol] = unwrap(cfg, estimate, jump)

        # Derotation before the quadrant offset
        full = np.zeros((length, 4), dtype=np.int64)
        rotated = np.zeros((length, 4), dtype=np.int64)
        for pol in range(2):
            a, b = products(cfg, sym[:, 2 * pol], sym[:, 2 * pol + 1], phase[pol])
            full[:, 2 * pol] = a
            full[:, 2 * pol + 1] = b
            rotated[:, 2 * pol] = np.clip((a + 128) >> 8, -cfg.sample_max, cfg.sample_max)
            rotated[:, 2 * pol + 1] = np.clip((b + 128) >> 8, -cfg.sample_max, cfg.sample_max)

        # Pilots and quadrant offsets
        seeds = (regs.seed_x, regs.seed_y)
        lfsr = [s & LFSR_MASK for s in seeds]
        offset = [0, 0]
        offsets = np.zeros((leaving, 2), dtype=np.int64)
        slip_flags = np.zeros((leaving, 2), dtype=np.int64)
        events = []
        pilots = 0
        slips = [0, 0]
        positions = range(0, leaving, period) if period else []
        previous = 0
        for k in positions:
            offsets[previous:k] = offset
            pilots += 1
            for pol in range(2):
                expected = lfsr[pol] & 3
                lfsr[pol] = lfsr_step(lfsr[pol])
                observed = quadrant_of(rotated[k, 2 * pol], rotated[k, 2 * pol + 1])
                if k == 0:
                    offset[pol] = (observed - expected) % 4
                else:
                    q = (observed - offset[pol] - expected) % 4
                    if q != 0:
                        offset[pol] = (offset[pol] + q) % 4
                        slip_flags[k, pol] = 1
                        slips[pol] += 1
                        events.append(Event(pol, q, min(k, INDEX_MAX)))
            previous = k
        offsets[previous:] = offset

        # Output beats, decided before the rounding
        out = np.zeros((leaving, 4), dtype=np.int64)
        out_full = np.zeros((leaving, 4), dtype=np.int64)
        for pol in range(2):
            pair = slice(2 * pol, 2 * pol + 2)
            q = offsets[:, pol]
            out[:, pair] = np.stack(quarter_turn(*rotated[:leaving, pair].T, q), axis=1)
            out_full[:, pair] = np.stack(quarter_turn(*full[:leaving, pair].T, q), axis=1)
        levels = level_index(cfg, out_full, fraction=8)
        phases = (phase[:, :leaving].T + cfg.phases * offsets) % cfg.turn
        index = np.arange(leaving)
        tuser = ((index == 0).astype(np.int64)
                 | ((np.isin(index, list(positions))).astype(np.int64) << 1)
                 | (jumps[0, :leaving].astype(np.int64) << 2)
                 | (jumps[1, :leaving].astype(np.int64) << 3)
                 | (slip_flags[:, 0] << 4) | (slip_flags[:, 1] << 5))
        for position in range(4):
            tuser |= levels[:, position] << (8 + 3 * position)
        tuser |= phases[:, 0] << 24
        tuser |= phases[:, 1] << 32
        words = out & 0xFFFF
        tdata = words[:, 0] | (words[:, 1] << 16) | (words[:, 2] << 32)
        beats = [OutBeat(int(tdata[k]) | (int(words[k, 3]) << 48), int(tuser[k]),
                         closed and k == length - 1) for k in range(leaving)]
        return beats, events, pilots, slips

    def split(self, beats):
        """Bursts of a beat stream: (list of beat indices, closed) and framing errors."""
        bursts, current, framing = [], None, 0
        for position, beat in enumerate(beats):
            if beat.start and current is not None:
                framing += 1
                bursts.append((current, True))
                current = None
            if current is None:
                if not beat.start:
                    framing += 1
                current = []
            current.append(position)
            if beat.last:
                bursts.append((current, True))
                current = None
        if current is not None:
            bursts.append((current, False))
        return bursts, framing

    def run(self, beats, regs):
        cfg = self.cfg
        result = BpsResult()
        counters = dict.fromkeys(COUNTERS, 0)
        bursts, framing = self.split(beats)
        for number, (positions, closed) in enumerate(bursts):
            burst_regs = regs[min(number, len(regs) - 1)]
            samples = [(beats[p].xi, beats[p].xq, beats[p].yi, beats[p].yq) for p in positions]
            out, events, pilots, slips = self.burst(samples, burst_regs, closed)
            result.beats += out
            result.events += events
            result.bursts.append((len(positions), closed, len(out)))
            counters['PILOTS'] += pilots
            counters['SLIPS_X'] += slips[0]
            counters['SLIPS_Y'] += slips[1]
        counters['BURSTS'] = len(bursts)
        counters['SYMBOLS'] = len(beats)
        counters['FRAMING_ERRORS'] = framing
        result.counters = counters
        result.status_bits = ((1 if result.events else 0) | (4 if framing else 0)
                              | (2 if len(result.events) > cfg.event_depth else 0))
        return result
