# -----------------------------------------------------------------------------
# kvr_float.py : floating-point weighted min-sum decoder
# -----------------------------------------------------------------------------

import numpy as np

from kvr_model import parse_profile, OFFSET_MAX


def decode_float(profile, weights, offsets, llr, cap, et_en, cfg, batch=256):
    """Same schedule as the fixed-point decoder on real LLRs.

    llr is in container units before rounding. The weight is the stored value
    over 2^(WeightWidth-1) and the offset is subtracted as a real number.
    Returns (info bits, iterations, converged).
    """
    sched = parse_profile(profile, cfg)
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    frames = llr.shape[0]
    w_all = (np.asarray(weights, dtype=np.int64) & cfg.weight_mask) \
        / float(cfg.weight_one)
    o_all = (np.asarray(offsets, dtype=np.int64) & OFFSET_MAX).astype(float)
    bits = np.zeros((frames, profile.info_bits), dtype=np.uint8)
    iterations = np.zeros(frames, dtype=np.int64)
    converged = np.zeros(frames, dtype=bool)
    for start in range(0, frames, batch):
        chunk = slice(start, min(frames, start + batch))
        app = _decode_batch(sched, profile.z, profile.cols, w_all, o_all,
                            llr[chunk], cap, et_en, iterations[chunk],
                            converged[chunk])
        hard = (app < 0).reshape(app.shape[0], -1)
        bits[chunk] = hard[:, :profile.info_bits]
    return bits, iterations, converged


def _decode_batch(sched, z, cols, w_all, o_all, llr, cap, et_en,
                  iterations_out, converged_out):
    frames = llr.shape[0]
    app = llr.reshape(frames, cols, z).copy()
    edge_lo = min(int(layer.edge_ids.min()) for layer in sched.layers)
    edge_hi = max(int(layer.edge_ids.max()) for layer in sched.layers) + 1
    c2v = np.zeros((frames, edge_hi - edge_lo, z))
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
            v2c = read - c2v[:, slots]

            # two minima
            magnitude = np.abs(v2c)
            idx = np.argmin(magnitude, axis=1)
            min1 = magnitude.min(axis=1)
            others = magnitude.copy()
            np.put_along_axis(others, idx[:, None, :], np.inf, axis=1)
            min2 = others.min(axis=1)
            sign = v2c < 0
            sign_all = np.bitwise_xor.reduce(sign, axis=1)

            # write side
            position = np.arange(degree)[None, :, None]
            m = np.where(position == idx[:, None, :], min2[:, None, :],
                         min1[:, None, :])
            m = np.where(np.isinf(m), 0.0, m)
            w = w_all[t, layer.edge_ids][None, :, None]
            o = o_all[t, layer.edge_ids][None, :, None]
            c2v_mag = np.maximum(0.0, w * m - o)
            c2v_new = np.where(sign ^ sign_all[:, None, :], -c2v_mag, c2v_mag)
            app_new = v2c + c2v_new
            verdict &= ~np.any((app_new < 0) != read_hard, axis=(1, 2))
            c2v[:, slots] = c2v_new
            for pos in layer.write_order:
                app[:, layer.cols[pos], lane_map[pos]] = app_new[:, pos]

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
