#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# kvr_frm_perf.py : rate and latency figures from perf traces
# -----------------------------------------------------------------------------

import sys
from pathlib import Path

LATENCY_LIMIT = 16
KIND_PAYLOAD = 3
KIND_IDLE = 5


def records(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def meta(folder):
    return dict(line.split(None, 1) for line in Path(folder, "meta.txt").read_text().splitlines())


def figures(folder):
    info = meta(folder)
    words = int(info["frame_words"])
    tx = records(Path(folder, "line_tx_A.txt"))
    rx = records(Path(folder, "line_rx_B.txt"))
    out = records(Path(folder, "m_axis_B.txt"))

    # Payload rows taken per whole frame of the transmitter
    frames = [tx[i:i + words] for i in range(0, len(tx) - words + 1, words)]
    taken = [sum(int(row[1], 16) == KIND_PAYLOAD for row in frame) for frame in frames]
    idle = sum(int(row[1], 16) == KIND_IDLE for row in tx)

    # Beats delivered per frame, between two tlast beats
    per_frame = []
    count = 0
    started = False
    for record in out:
        count += 1
        if record[2] == "1":
            if started:
                per_frame.append(count)
            started = True
            count = 0

    # Every lane is valid in every cycle and unskewed, so a beat's row is the
    # received row with the same data
    arrival = {}
    for record in rx:
        if int(record[1], 16) == (1 << int(info["lanes"])) - 1:
            arrival.setdefault(record[2], int(record[0]))
    latency = [int(record[0]) - arrival[record[3]] for record in out if record[3] in arrival]
    if not per_frame or not latency or len(latency) != len(out):
        raise SystemExit(f"FAIL perf {folder}: traces hold no measurable frame")
    return taken, idle, per_frame, latency


# Lock time: from the first received lane word to the first delivered beat,
# in frame periods of the far transmitter
LOCK_LIMIT = 5.0


def lock_periods(folder, near, far):
    rx = records(Path(folder, f"line_rx_{near}.txt"))
    out = records(Path(folder, f"m_axis_{near}.txt"))
    starts = [int(row[0]) for row in records(Path(folder, f"line_tx_{far}.txt")) if row[1] == "0"]
    if not rx or not out or len(starts) < 3:
        raise SystemExit(f"FAIL lock {folder}: traces hold no measurable lock")
    period = (starts[-1] - starts[0]) / (len(starts) - 1)
    return (int(out[0][0]) - int(rx[0][0])) / period


def lock(folders):
    status = 0
    worst = 0.0
    for folder in folders:
        topology = meta(folder)["topology"]
        pairs = [("A", "A")] if topology == "loopback" else [("A", "B"), ("B", "A")]
        for near, far in pairs:
            periods = lock_periods(folder, near, far)
            worst = max(worst, periods)
            if periods > LOCK_LIMIT:
                status = 1
                print(f"FAIL lock {folder} end {near}: {periods:.2f} frame periods")
    print(f"lock: {len(folders)} runs, worst {worst:.2f} frame periods, "
          f"{'target met' if status == 0 else 'target missed'}")
    sys.exit(status)


def main():
    if sys.argv[1] == "--lock":
        lock(sys.argv[2:])
    status = 0
    print(f"{'P':>6}  {'frames':>6}  {'taken':>11}  {'delivered':>11}  {'idle':>4}  {'latency':>7}")
    for folder in sys.argv[1:]:
        rows = int(folder.rsplit("~", 1)[1])
        taken, idle, per_frame, latency = figures(folder)
        steady = taken[1:]
        ok = (all(t == rows for t in steady) and idle == 0 and all(p == rows for p in per_frame)
              and max(latency) <= LATENCY_LIMIT)
        status |= not ok
        print(f"{rows:>6}  {len(per_frame):>6}  {min(steady):>5}-{max(steady):<5}  "
              f"{min(per_frame):>5}-{max(per_frame):<5}  {idle:>4}  {max(latency):>7}"
              f"  {'met' if ok else 'MISSED'}")
    print(f"perf: {'targets met' if status == 0 else 'targets missed'}")
    sys.exit(status)


if __name__ == "__main__":
    main()
