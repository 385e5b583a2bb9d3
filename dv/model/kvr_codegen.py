# -----------------------------------------------------------------------------
# kvr_codegen.py : random QC codes, encoding and noisy frames
# -----------------------------------------------------------------------------

from dataclasses import dataclass

import numpy as np

from kvr_model import (Edge, Profile, MAX_DEGREE, MAX_ITER, MAX_EDGES,
                       OFFSET_MAX)

# =============================================================================
# Channel quantization
# =============================================================================

# Containers hold round(3 L), L = 2y/sigma^2 in nats, clipped to the 8-bit
# container, and ingest saturates them to -32..31. A smaller scale makes the
# offsets coarse against the LLRs and costs more than the clipping does.
LLR_SCALE = 3.0


# =============================================================================
# Base matrices
# =============================================================================

@dataclass
class Code:
    rows: int
    cols: int
    z: int
    shifts: dict

    @property
    def info_cols(self):
        return self.cols - self.rows

    @property
    def rate(self):
        return self.info_cols / self.cols

    @property
    def circulants(self):
        return len(self.shifts)

    def layer_cols(self, row):
        return sorted(c for (r, c) in self.shifts if r == row)


def _has_four_cycle(shifts, z, row, col, shift):
    for (r1, c1), s1 in shifts.items():
        if r1 != row or c1 == col:
            continue
        for (r2, c2), s2 in shifts.items():
            if c2 != col or r2 == row or (r2, c1) not in shifts:
                continue
            if (shift - s1 + shifts[(r2, c1)] - s2) % z == 0:
                return True
    return False


def _parity_part(rows, info_cols, z, side_shift):
    """Staircase parity columns, encodable row by row."""
    shifts = {}
    first = info_cols
    if rows == 1:
        shifts[(0, first)] = 0
        return shifts
    if rows == 2:
        shifts[(0, first)] = 0
        shifts[(1, first)] = 0
        shifts[(1, first + 1)] = 0
        return shifts
    middle = rows // 2
    shifts[(0, first)] = side_shift
    shifts[(middle, first)] = 0
    shifts[(rows - 1, first)] = side_shift
    for j in range(1, rows):
        shifts[(j - 1, first + j)] = 0
        shifts[(j, first + j)] = 0
    return shifts


def random_code(rng, rows, cols, z, circulants=None, col_degree=3,
                shift_choices=None, side_shift=1):
    """Random QC code with a staircase parity part."""
    info_cols = cols - rows
    side_shift %= z
    shifts = _parity_part(rows, info_cols, z, side_shift)
    if circulants is None:
        circulants = len(shifts) + info_cols * min(col_degree, rows)
    extra = circulants - len(shifts)
    if not info_cols <= extra <= info_cols * rows:
        raise ValueError('circulant count does not fit the base matrix')

    # column degrees as even as possible
    degrees = np.full(info_cols, extra // info_cols)
    degrees[rng.permutation(info_cols)[:extra % info_cols]] += 1
    row_degree = np.zeros(rows, dtype=int)
    for (r, _c) in shifts:
        row_degree[r] += 1
    for col in rng.permutation(info_cols):
        noise = rng.random(rows) * 0.5
        order = np.argsort(row_degree + noise)
        chosen = [r for r in order if row_degree[r] < MAX_DEGREE]
        for row in chosen[:degrees[col]]:
            row_degree[row] += 1
            for _ in range(30):
                if shift_choices is None:
                    shift = int(rng.integers(z))
                else:
                    shift = int(rng.choice(shift_choices))
                if not _has_four_cycle(shifts, z, row, col, shift):
                    break
            shifts[(int(row), int(col))] = shift
    return Code(rows, cols, z, shifts)


def throughput_code(rng, z):
    """The 8 x 40 rate-0.8 code of 140 circulants."""
    return random_code(rng, 8, 40, z, circulants=140)


# =============================================================================
# Encoding
# =============================================================================

def _circulant(vectors, shift):
    # lane i of the check row sees bit (i + s) mod Z
    return np.roll(vectors, -shift, axis=-1)


def encode(code, info):
    """Codewords (F x COLS*Z, column-major) from info bits (F x K)."""
    info = np.atleast_2d(np.asarray(info, dtype=np.uint8))
    frames = info.shape[0]
    z = code.z
    kb = code.info_cols
    word = np.zeros((frames, code.cols, z), dtype=np.uint8)
    word[:, :kb] = info.reshape(frames, kb, z)

    # info part of every row
    lam = np.zeros((frames, code.rows, z), dtype=np.uint8)
    for (row, col), shift in code.shifts.items():
        if col < kb:
            lam[:, row] ^= _circulant(word[:, col], shift)

    rows = code.rows
    if rows == 1:
        word[:, kb] = lam[:, 0]
    elif rows == 2:
        word[:, kb] = lam[:, 0]
        word[:, kb + 1] = lam[:, 1] ^ word[:, kb]
    else:
        middle = rows // 2
        side = code.shifts[(0, kb)]
        p0 = np.bitwise_xor.reduce(lam, axis=1)
        word[:, kb] = p0
        word[:, kb + 1] = lam[:, 0] ^ _circulant(p0, side)
        for row in range(1, rows - 1):
            value = lam[:, row] ^ word[:, kb + row]
            if row == middle:
                value ^= p0
            word[:, kb + row + 1] = value
    return word.reshape(frames, -1)


def syndrome(code, words):
    words = np.atleast_2d(words).reshape(-1, code.cols, code.z)
    checks = np.zeros((words.shape[0], code.rows, code.z), dtype=np.uint8)
    for (row, col), shift in code.shifts.items():
        checks[:, row] ^= _circulant(words[:, col], shift)
    return checks.reshape(words.shape[0], -1)


# =============================================================================
# Channel
# =============================================================================

def awgn_llr(rng, words, ebn0_db, rate):
    """BPSK over AWGN. Returns LLRs in container units, unrounded."""
    sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))
    symbols = 1.0 - 2.0 * np.asarray(words, dtype=np.float64)
    received = symbols + sigma * rng.standard_normal(symbols.shape)
    return LLR_SCALE * 2.0 * received / sigma ** 2


def quantize(llr):
    return np.clip(np.floor(np.asarray(llr) + 0.5), -128, 127).astype(np.int64)


def random_frames(rng, code, frames, ebn0_db, zero_words=False):
    """Encoded random frames. Returns (containers, words, float LLRs)."""
    if zero_words:
        words = np.zeros((frames, code.cols * code.z), dtype=np.uint8)
    else:
        info = rng.integers(0, 2, size=(frames, code.info_cols * code.z),
                            dtype=np.uint8)
        words = encode(code, info)
    llr = awgn_llr(rng, words, ebn0_db, code.rate)
    return quantize(llr), words, llr


# =============================================================================
# Edge order
# =============================================================================

def plan_order(code):
    """Read and write orders of every layer by the shared-column rule.

    Columns a layer shares with its two predecessors are read last, those
    shared with the one just before last of all. Write order puts columns
    shared with the successor first, then those shared with the layer after
    next, each group in the order the reading layer reads them.
    """
    rows = code.rows
    sets = [set(code.layer_cols(r)) for r in range(rows)]
    reads = []
    for row in range(rows):
        prev1 = sets[(row - 1) % rows]
        prev2 = sets[(row - 2) % rows]
        own = code.layer_cols(row)
        free = [c for c in own if c not in prev1 and c not in prev2]
        late = [c for c in own if c in prev2 and c not in prev1]
        last = [c for c in own if c in prev1]
        reads.append(free + late + last)
    writes = []
    for row in range(rows):
        read = reads[row]
        next1 = reads[(row + 1) % rows]
        next2 = reads[(row + 2) % rows]
        first = [c for c in next1 if c in read]
        second = [c for c in next2 if c in read and c not in first]
        rest = [c for c in read if c not in first and c not in second]
        writes.append([read.index(c) for c in first + second + rest])
    return reads, writes


def random_order(rng, code):
    reads = []
    writes = []
    for row in range(code.rows):
        cols = code.layer_cols(row)
        reads.append([cols[i] for i in rng.permutation(len(cols))])
        writes.append([int(i) for i in rng.permutation(len(cols))])
    return reads, writes


def natural_order(code):
    reads = [code.layer_cols(r) for r in range(code.rows)]
    writes = [list(range(len(r))) for r in reads]
    return reads, writes


def make_profile(code, edge_base, order=None):
    reads, writes = order if order is not None else plan_order(code)
    edges = []
    for row in range(code.rows):
        read = reads[row]
        for k, col in enumerate(read):
            edges.append(Edge(col, code.shifts[(row, col)],
                              k == len(read) - 1, writes[row][k]))
    return Profile(code.z, code.rows, code.cols, code.info_cols,
                   edge_base, edges)


# =============================================================================
# Weights
# =============================================================================

def plain_weights(cfg):
    weights = np.full((MAX_ITER, MAX_EDGES), cfg.weight_one, dtype=np.int64)
    offsets = np.zeros((MAX_ITER, MAX_EDGES), dtype=np.int64)
    return weights, offsets


def trained_weights(rng, cfg):
    """Smooth per-iteration trend with per-edge spread, like a trained set."""
    t = np.arange(MAX_ITER)[:, None]
    trend = 0.70 + 0.22 * (1.0 - np.exp(-t / 3.0))
    edge_bias = rng.normal(0.0, 0.04, size=(1, MAX_EDGES))
    jitter = rng.normal(0.0, 0.03, size=(MAX_ITER, MAX_EDGES))
    factor = np.clip(trend + edge_bias + jitter, 0.3, 1.2)
    weights = np.clip(np.round(factor * cfg.weight_one), 0, cfg.weight_mask)
    offsets = rng.choice([0, 0, 0, 1, 1, 2], size=(MAX_ITER, MAX_EDGES))
    return weights.astype(np.int64), offsets.astype(np.int64)


def wild_weights(rng, cfg):
    weights = rng.integers(0, cfg.weight_mask + 1, size=(MAX_ITER, MAX_EDGES))
    offsets = rng.integers(0, OFFSET_MAX + 1, size=(MAX_ITER, MAX_EDGES))
    return weights.astype(np.int64), offsets.astype(np.int64)


# =============================================================================
# Issue estimate
# =============================================================================

def issue_cycles(profile, iterations, latency=9, slots=3):
    """Cycles from the first read to the last APP write of one frame.

    One read and one write step per cycle, write-backs in layer order, a read
    of a column waits for the cycle after its pending write, and a layer
    needs a free slot. Returns (cycles, stall cycles).
    """
    layers = []
    reads = []
    for edge in profile.edges:
        reads.append(edge)
        if edge.last:
            layers.append(reads)
            reads = []
    cycle = 0
    write_free = 0
    slot_free = [0] * slots
    written = {}
    stalls = 0
    for _ in range(iterations):
        for layer in layers:
            slot = slot_free.index(min(slot_free))
            if slot_free[slot] > cycle:
                stalls += slot_free[slot] - cycle
                cycle = slot_free[slot]
            for edge in layer:
                ready = written.get(edge.col, -1) + 1
                if ready > cycle:
                    stalls += ready - cycle
                    cycle = ready
                cycle += 1
            start = max(cycle - 1 + latency, write_free)
            for k in range(len(layer)):
                written[layer[layer[k].worder].col] = start + k
            write_free = start + len(layer)
            slot_free[slot] = write_free
    return write_free, stalls
