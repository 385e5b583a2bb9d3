# -----------------------------------------------------------------------------
# kvr_model.py : fixed-point reference decoder
# -----------------------------------------------------------------------------

from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Fixed sizes
# =============================================================================

LLR_WIDTH    = 6
LLR_MIN      = -(1 << (LLR_WIDTH - 1))
LLR_MAX      = (1 << (LLR_WIDTH - 1)) - 1
MAG_MAX      = 31
OFFSET_MAX   = 7
MAX_ITER     = 32
MAX_LAYERS   = 12
MAX_COLS     = 48
MAX_DEGREE   = 32
MAX_EDGES    = 512
PROFILES     = 8
QUEUE_DEPTH  = 8
STREAM_BYTES = 8


@dataclass(frozen=True)
class Config:
    zmax: int = 128
    app_width: int = 8
    weight_width: int = 6

    @property
    def app_max(self):
        return (1 << (self.app_width - 1)) - 1

    @property
    def frac_bits(self):
        return self.weight_width - 1

    @property
    def weight_one(self):
        return 1 << self.frac_bits

    @property
    def weight_mask(self):
        return (1 << self.weight_width) - 1

    @property
    def shift_mask(self):
        return self.zmax - 1


# =============================================================================
# Profiles and edge entries
# =============================================================================

@dataclass
class Edge:
    col: int
    shift: int
    last: bool = False
    worder: int = 0

    def word(self, cfg):
        return ((self.col & 0x3F)
                | ((self.shift & cfg.shift_mask) << 8)
                | ((self.worder & 0x1F) << 16)
                | (int(bool(self.last)) << 24))

    @staticmethod
    def from_word(word, cfg):
        return Edge(word & 0x3F, (word >> 8) & cfg.shift_mask,
                    bool((word >> 24) & 1), (word >> 16) & 0x1F)


@dataclass
class Profile:
    z: int
    layers: int
    cols: int
    info_cols: int
    edge_base: int
    edges: list = field(default_factory=list)

    @property
    def edge_count(self):
        return len(self.edges)

    @property
    def frame_beats(self):
        return self.cols * self.z // STREAM_BYTES

    @property
    def info_bits(self):
        return self.info_cols * self.z

    def fields(self):
        return [self.z, self.layers, self.cols, self.info_cols,
                self.edge_base, self.edge_count]


def descriptor_ok(z, layers, cols, info_cols, edge_base, edge_count, cfg):
    """Field checks made when VALID is set."""
    return (z % 8 == 0 and 16 <= z <= cfg.zmax
            and 1 <= layers <= MAX_LAYERS
            and 1 <= cols <= MAX_COLS
            and 1 <= info_cols <= cols
            and edge_count >= 1
            and edge_base + edge_count <= MAX_EDGES)


@dataclass
class Layer:
    cols: np.ndarray
    shifts: np.ndarray
    edge_ids: np.ndarray
    write_order: np.ndarray
    repeated: bool


@dataclass
class Schedule:
    layers: list
    error: bool


def parse_profile(profile, cfg):
    """Split the stored edge range into layers and apply the error rules."""
    entries = [Edge.from_word(edge.word(cfg), cfg) for edge in profile.edges]
    error = False

    # layer boundaries
    groups = []
    current = []
    for index, entry in enumerate(entries):
        current.append(index)
        if entry.last:
            groups.append(current)
            current = []
        elif len(current) == MAX_DEGREE:
            groups.append(current)
            current = []
            error = True
    if current:
        groups.append(current)
        error = True
    if len(groups) != profile.layers:
        error = True

    # replacements inside each layer
    layers = []
    for group in groups:
        cols = []
        shifts = []
        for index in group:
            entry = entries[index]
            col = entry.col
            shift = entry.shift
            if col >= profile.cols:
                col = 0
                error = True
            if shift >= profile.z:
                shift = 0
                error = True
            cols.append(col)
            shifts.append(shift)
        degree = len(group)
        order = [entries[index].worder for index in group]
        if sorted(order) != list(range(degree)):
            order = list(range(degree))
            error = True
        repeated = len(set(cols)) != degree
        if repeated:
            error = True
        layers.append(Layer(np.array(cols), np.array(shifts),
                            np.array(group) + profile.edge_base,
                            np.array(order), repeated))
    return Schedule(layers, error)


# =============================================================================
# Stream ingest
# =============================================================================

def ingest(beats, frame_beats):
    """LLR containers of one frame and its length-error flag.

    beats holds the (last, data) pairs that the frame consumes, up to the one
    with tlast, including beats dropped after a missing tlast.
    """
    if not beats or not beats[-1][0]:
        raise ValueError('a frame ends with tlast')
    if any(last for last, _ in beats[:-1]):
        raise ValueError('tlast inside a frame')
    llr = np.zeros(frame_beats * STREAM_BYTES, dtype=np.int64)
    for index in range(min(len(beats), frame_beats)):
        raw = int(beats[index][1]).to_bytes(STREAM_BYTES, 'little')
        llr[index * STREAM_BYTES:(index + 1) * STREAM_BYTES] = \
            np.frombuffer(raw, dtype=np.int8)
    return llr, len(beats) != frame_beats


def saturate_llr(llr):
    return np.clip(np.asarray(llr, dtype=np.int64), LLR_MIN, LLR_MAX)


# =============================================================================
# Decoder
# =============================================================================

@dataclass
class Result:
    bits: np.ndarray
    iterations: np.ndarray
    converged: np.ndarray
    changed: np.ndarray
    profile_error: bool


def weighted_magnitude(m, w, o, cfg):
    frac = cfg.frac_bits
    value = ((w * m + (1 << (frac - 1))) >> frac) - o
    return np.clip(value, 0, MAG_MAX)


def decode(profile, weights, offsets, llr, cap, et_en, cfg, batch=256):
    """Decode frames of channel containers (F x COLS*Z) on one profile.

    weights and offsets are indexed [iteration, edge] with the stored
    register values.
    """
    sched = parse_profile(profile, cfg)
    llr = saturate_llr(np.atleast_2d(llr))
    frames = llr.shape[0]
    z = profile.z
    bits = np.zeros((frames, profile.info_bits), dtype=np.uint8)
    iterations = np.zeros(frames, dtype=np.int64)
    converged = np.zeros(frames, dtype=bool)
    changed = np.zeros(frames, dtype=np.int64)
    w_all = np.asarray(weights, dtype=np.int64) & cfg.weight_mask
    o_all = np.asarray(offsets, dtype=np.int64) & OFFSET_MAX

    for start in range(0, frames, batch):
        chunk = slice(start, min(frames, start + batch))
        app = _decode_batch(sched, z, profile.cols, w_all, o_all,
                            llr[chunk], cap, et_en, cfg,
                            iterations[chunk], converged[chunk])
        hard = (app < 0).reshape(app.shape[0], -1)
        channel = (llr[chunk] < 0)
        changed[chunk] = np.count_nonzero(hard != channel, axis=1)
        bits[chunk] = hard[:, :profile.info_bits]
    return Result(bits, iterations, converged, changed, sched.error)


def decode_job(profile, weights, offsets, beats, cap, et_en, cfg):
    """Outcome of one job from the input beats its frame consumes."""
    llr, length_error = ingest(beats, profile.frame_beats)
    result = decode(profile, weights, offsets, llr[None, :], cap, et_en, cfg)
    return {'bits': result.bits[0],
            'iterations': int(result.iterations[0]),
            'converged': bool(result.converged[0]),
            'changed': int(result.changed[0]),
            'length_error': length_error,
            'profile_error': result.profile_error}


def _decode_batch(sched, z, cols, w_all, o_all, llr, cap, et_en, cfg,
                  iterations_out, converged_out):
    amax = cfg.app_max
    frames = llr.shape[0]
    app = llr.reshape(frames, cols, z).astype(np.int32)
    edge_lo = min(int(layer.edge_ids.min()) for layer in sched.layers)
    edge_hi = max(int(layer.edge_ids.max()) for layer in sched.layers) + 1
    c2v = np.zeros((frames, edge_hi - edge_lo, z), dtype=np.int32)
    lanes = np.arange(z)
    lane_maps = [(lanes[None, :] + layer.shifts[:, None]) % z
                 for layer in sched.layers]

    live = np.arange(frames)
    final_app = np.empty_like(app)
    for t in range(cap):
        verdict = np.ones(live.size, dtype=bool)
        for layer, lane_map in zip(sched.layers, lane_maps):
            degree = layer.cols.size
            slots = layer.edge_ids - edge_lo

            # read side
            read = app[:, layer.cols[:, None], lane_map]
            read_hard = read < 0
            verdict &= ~np.any(np.bitwise_xor.reduce(read_hard, axis=1),
                               axis=1)
            v2c = np.clip(read - c2v[:, slots], -amax, amax)

            # two minima, strict less, start at the largest magnitude
            magnitude = np.abs(v2c)
            first = np.argmin(magnitude, axis=1)
            min1 = np.minimum(magnitude.min(axis=1), amax)
            idx = np.where(min1 < amax, first, 0)
            others = magnitude.copy()
            np.put_along_axis(others, idx[:, None, :], amax, axis=1)
            min2 = np.minimum(others.min(axis=1), amax)
            sign = v2c < 0
            sign_all = np.bitwise_xor.reduce(sign, axis=1)

            # write side
            position = np.arange(degree)[None, :, None]
            m = np.where(position == idx[:, None, :], min2[:, None, :],
                         min1[:, None, :])
            w = w_all[t, layer.edge_ids][None, :, None]
            o = o_all[t, layer.edge_ids][None, :, None]
            c2v_mag = weighted_magnitude(m, w, o, cfg)
            c2v_new = np.where(sign ^ sign_all[:, None, :], -c2v_mag,
                               c2v_mag).astype(np.int32)
            app_new = np.clip(v2c + c2v_new, -amax, amax)
            verdict &= ~np.any((app_new < 0) != read_hard, axis=(1, 2))
            c2v[:, slots] = c2v_new
            if layer.repeated:
                for pos in layer.write_order:
                    app[:, layer.cols[pos], lane_map[pos]] = app_new[:, pos]
            else:
                order = layer.write_order
                app[:, layer.cols[order][:, None], lane_map[order]] = \
                    app_new[:, order]

        iterations_out[live] = t + 1
        converged_out[live] = verdict
        if et_en:
            done = verdict
            final_app[live[done]] = app[done]
            keep = ~done
            live = live[keep]
            app = app[keep]
            c2v = c2v[keep]
            if live.size == 0:
                break
    final_app[live] = app
    return final_app


# =============================================================================
# Output beats
# =============================================================================

def status_word(tag, iterations, converged, length_error, profile_error,
                changed):
    return ((tag & 0xFFFF)
            | ((iterations & 0x3F) << 16)
            | (int(bool(converged)) << 24)
            | (int(bool(length_error)) << 25)
            | (int(bool(profile_error)) << 26)
            | ((changed & 0xFFFF) << 32))


def data_beats(bits):
    """Pack decided bits into (last, keep, data) output beats."""
    bits = np.asarray(bits, dtype=np.uint8)
    count = bits.size
    beats = []
    for start in range(0, count, 64):
        chunk = bits[start:start + 64]
        data = int.from_bytes(np.packbits(chunk, bitorder='little').tobytes(),
                              'little')
        keep = (1 << ((chunk.size + 7) // 8)) - 1
        beats.append((0, keep, data))
    return beats
