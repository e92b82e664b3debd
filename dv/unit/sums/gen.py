#!/usr/bin/env python3
import math
import os
import sys

import numpy as np

if not __debug__:
    sys.exit("gen.py: assertions are disabled (python3 -O or PYTHONOPTIMIZE), and the "
             "generator's checks rely on them")

NUM_PHI = 72
HALO = 8
REPLAY_ROWS = NUM_PHI + 2 * HALO
SLOT = 90
ET_MAX = 8191
NUM_JETS = 12
JET_SUM_MAX = (1 << 20) - 1
OBJ_MAX = 65535
SEQ_BASE = 0xFFF6  # the event number wraps during the run
FIRST_START = 20
JETS_LATEST = 510  # T0+L-24 less the replay start at T0+96, with a margin
MAG_TARGET = 2.0
ANGLE_TARGET = 1024 / NUM_PHI
CORDIC_MAG = 0.6  # of the exact polar form of the integer X and Y
CORDIC_ANGLE = 0.6



# SPECIFICATION MODEL
def round_half_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


TRIG_SCALE = 1 << 22

COS = [round_half_away(TRIG_SCALE * math.cos(2 * math.pi * p / NUM_PHI)) for p in range(NUM_PHI)]
SIN = [round_half_away(TRIG_SCALE * math.sin(2 * math.pi * p / NUM_PHI)) for p in range(NUM_PHI)]
ARCTAN = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5]
GAIN = 636751


def check_constants():
    gain = 1.0
    for i, value in enumerate(ARCTAN):
        assert value == round(65536 * math.atan(2.0**-i) / (2 * math.pi))
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    assert GAIN == round((1 << 20) / gain)


def polar(x, y):
    x >>= 6
    y >>= 6
    if x == 0 and y == 0:
        return 0, 0
    a, b = abs(x), abs(y)
    swap = b > a
    cx, cy = (b, a) if swap else (a, b)
    z = 0
    for i, step in enumerate(ARCTAN):
        if cy >= 0:
            cx, cy, z = cx + (cy >> i), cy - (cx >> i), z + step
        else:
            cx, cy, z = cx - (cy >> i), cy + (cx >> i), z - step
    t = z
    if swap:
        t = 16384 - t
    if x < 0:
        t = 32768 - t
    if y < 0:
        t = -t
    angle = ((t % 65536) + 32) >> 6
    if angle == 1024:
        angle = 0
    magnitude = ((cx >> 8) * GAIN + (1 << 27)) >> 28
    return min(OBJ_MAX, magnitude), angle


def missing_et(et):
    rows = [int(v) for v in et.sum(axis=1)]
    x = -sum(r * c for r, c in zip(rows, COS))
    y = -sum(r * s for r, s in zip(rows, SIN))
    met, angle = polar(x, y)
    return met, angle, rows, x, y


def scalar_ht(jets, threshold):
    total = sum(j["full"] for j in jets if j["valid"] and j["full"] > threshold)
    return min(OBJ_MAX, total)


# FLOAT CHECK
def float_errors(rows, met, angle):
    xf = -sum(r * math.cos(2 * math.pi * p / NUM_PHI) for p, r in enumerate(rows))
    yf = -sum(r * math.sin(2 * math.pi * p / NUM_PHI) for p, r in enumerate(rows))
    length = math.hypot(xf, yf)
    mag_error = abs(met - min(float(OBJ_MAX), length))
    if length < 1.0:
        return mag_error, None, length
    reference = (math.atan2(yf, xf) / (2 * math.pi) * 1024) % 1024
    difference = (angle - reference) % 1024
    return mag_error, min(difference, 1024 - difference), length


def cordic_errors(x, y, met, angle):
    # The CORDIC alone against the exact polar form of the integer vector
    length = math.hypot(x, y) / TRIG_SCALE
    mag_error = abs(met - min(float(OBJ_MAX), length))
    if length < 1.0:
        return mag_error, 0.0
    reference = (math.atan2(y, x) / (2 * math.pi) * 1024) % 1024
    difference = (angle - reference) % 1024
    return mag_error, min(difference, 1024 - difference)


# EVENTS
class Builder:
    def __init__(self, ne, rng):
        self.ne = ne
        self.rng = rng
        self.events = []

    def towers(self):
        return np.zeros((NUM_PHI, self.ne), dtype=np.int64), np.zeros((NUM_PHI, self.ne), bool)

    def jets(self, count=None, threshold=120):
        rng = self.rng
        count = int(rng.integers(0, NUM_JETS + 1)) if count is None else count
        values = sorted((int(v) for v in rng.integers(0, 4 * threshold + 400, count)), reverse=True)
        return [self.jet(v) for v in values]

    def jet(self, full, valid=True):
        rng = self.rng
        return dict(full=full, valid=valid, sat=int(full > OBJ_MAX or rng.random() < 0.05),
                    phi=int(rng.integers(0, NUM_PHI)), eta=int(rng.integers(0, self.ne)),
                    et=min(OBJ_MAX, full))

    def add(self, group, et, sat, jets=None, threshold=None, gap=SLOT, delay=None):
        rng = self.rng
        threshold = int(rng.integers(0, 400)) if threshold is None else threshold
        jets = self.jets(threshold=threshold) if jets is None else jets
        et = np.where(sat, ET_MAX, et)
        self.events.append(dict(group=group, et=et, sat=sat, jets=jets, threshold=threshold,
                                gap=gap, delay=delay))

    def random_towers(self, occupancy, saturate=0.0, soft=True):
        rng = self.rng
        et, sat = self.towers()
        hit = rng.random(et.shape) < occupancy
        values = np.exp(rng.uniform(0, math.log(ET_MAX), et.shape)).astype(np.int64)
        et = np.where(hit, values, 0)
        if soft:
            et += np.where(rng.random(et.shape) < 0.3, rng.integers(0, 4, et.shape), 0)
        sat = hit & (rng.random(et.shape) < saturate)
        return np.minimum(et, ET_MAX), sat


def build_events(ne, rng):
    b = Builder(ne, rng)

    # Zero event and all-saturated events
    et, sat = b.towers()
    b.add("zero", et, sat, jets=[])
    b.add("zero", et, sat, jets=b.jets())
    b.add("saturated", et, ~sat)

    # One row at each phi, a single tower and a full saturated row
    for p in range(NUM_PHI):
        et, sat = b.towers()
        et[p, int(rng.integers(0, ne))] = 1 if p % 2 == 0 else int(rng.integers(1, ET_MAX + 1))
        b.add("single_row", et, sat)
    for p in range(0, NUM_PHI, 5):
        et, sat = b.towers()
        sat[p, :] = True
        b.add("single_row", et, sat)

    # Saturated halves, all rows but one, and three rows 120 degrees apart (float vector zero)
    for start in range(0, NUM_PHI, 9):
        et, sat = b.towers()
        sat[[(start + k) % NUM_PHI for k in range(36)], :] = True
        b.add("saturated", et, sat)
        et, sat = b.towers()
        sat[:, :] = True
        sat[start, :] = False
        b.add("saturated", et, sat)
    for start in (1, 5, 10):
        et, sat = b.towers()
        sat[[start, start + 24, start + 48], :] = True
        b.add("triple", et, sat)

    # Tiny and cancelling vectors, an axis, and the angle wrap near 0
    for first, second in ((0, 35), (7, 43), (18, 54), (3, 40)):
        et, sat = b.towers()
        et[first, 0] = 1
        et[second, ne - 1] = 1
        b.add("tiny", et, sat)
    et, sat = b.towers()
    et[18, 2] = 5
    b.add("tiny", et, sat)
    # Eight or nine equal rows around the circle leave an integer vector of a few table units
    for step in (8, 9):
        for value in (1, 3, ET_MAX):
            et, sat = b.towers()
            et[1::step, 0] = value
            b.add("tiny", et, sat)
    et, sat = b.towers()
    sat[36, :] = True
    et[35, 0] = 1
    b.add("wrap", et, sat)
    et, sat = b.towers()
    et[36, 0] = 4000
    et[37, 0] = 1
    b.add("wrap", et, sat)

    # Random events: sparse showers, moderate occupancy, and dense rows
    for _ in range(40):
        b.add("sparse", *b.random_towers(0.02, saturate=0.02))
    for _ in range(20):
        b.add("moderate", *b.random_towers(0.1, saturate=0.01))
    for _ in range(10):
        b.add("dense", *b.random_towers(0.6, saturate=0.1, soft=False))
    for _ in range(10):
        et, sat = b.towers()
        et[:, :] = rng.integers(2000, 6001, et.shape)
        b.add("balanced", et, sat)

    # Rows of saturated towers drawn until the vector falls below the magnitude clamp. These
    # large cancelling sums expose the rounding of the tables.
    cosines = np.cos(2 * np.pi * np.arange(NUM_PHI) / NUM_PHI)
    sines = np.sin(2 * np.pi * np.arange(NUM_PHI) / NUM_PHI)
    kept = 0
    while kept < 8:
        counts = rng.integers(0, ne + 1, NUM_PHI)
        rows = counts * ET_MAX
        if math.hypot(rows @ cosines, rows @ sines) < 60000:
            et, sat = b.towers()
            sat[:, :] = np.arange(ne)[None, :] < counts[:, None]
            b.add("cancelling", et, sat)
            kept += 1

    # HT threshold edges, invalid slots, saturation of the sum
    for threshold in (0, 120, 65535):
        jets = [b.jet(threshold + 1), b.jet(threshold), b.jet(max(0, threshold - 1)),
                b.jet(threshold + 2, valid=False)]
        jets.sort(key=lambda j: -j["full"])
        b.add("ht_edge", *b.random_towers(0.02), jets=jets, threshold=threshold)
    b.add("ht_saturate", *b.random_towers(0.02),
          jets=[b.jet(JET_SUM_MAX) for _ in range(NUM_JETS)], threshold=0)
    b.add("ht_saturate", *b.random_towers(0.02),
          jets=[b.jet(5462) for _ in range(NUM_JETS)], threshold=5000)
    b.add("ht_saturate", *b.random_towers(0.02),
          jets=[b.jet(5461) for _ in range(NUM_JETS)], threshold=5000)
    # Single jets and groups of four whose sums sit on powers of two above the clamp
    for values in ([1 << 18], [1 << 16], [1 << 17] * 2, [1 << 16] * 4, [(1 << 20) - 1, 1],
                   [65535], [65534, 1], [16384] * 4, [1 << 19] * 12):
        b.add("ht_saturate", *b.random_towers(0.02), jets=[b.jet(v) for v in values],
              threshold=0)

    # Jets as late as allowed, and jets right after the replay, before the missing ET is ready
    for delay in (JETS_LATEST, JETS_LATEST - 1, 400, 300):
        b.add("late", *b.random_towers(0.05))
        b.events[-1]["delay"] = delay
    for _ in range(4):
        b.add("early", *b.random_towers(0.05))
        b.events[-1]["delay"] = REPLAY_ROWS + 1
        b.add("early", *b.random_towers(0.05))
    for gap in (91, 150, 400):
        b.add("gap", *b.random_towers(0.03), gap=gap)
    return b.events


def schedule(events, rng):
    start = FIRST_START
    previous_jets = -1
    for index, event in enumerate(events):
        if index > 0:
            start += event["gap"]
        event["start"] = start
        delay = event["delay"]
        if delay is None:
            delay = int(rng.integers(REPLAY_ROWS + 1, JETS_LATEST + 1))
        # Jets keep event order.
        event["jets_at"] = max(start + delay, previous_jets + 1)
        previous_jets = event["jets_at"]


def write_build(path, ne, rng, reset_after, failures):
    events = build_events(ne, rng)
    schedule(events, rng)

    # A reset lands in the middle of the replay of one event while the jets of earlier events
    # are still due, and traffic starts again with the next event in the first cycle after it.
    reset_index = reset_after
    reset_at = events[reset_index]["start"] + 40
    reset_cycles = 3
    second = events[reset_index + 1:]
    shift = reset_at + reset_cycles - second[0]["start"]
    previous_jets = -1
    for event in second:
        event["start"] += shift
        event["jets_at"] = max(event["jets_at"] + shift, previous_jets + 1)
        previous_jets = event["jets_at"]

    lines = [f"N {ne} {len(events)} {reset_at} {reset_cycles}"]
    worst = {}
    for index, event in enumerate(events):
        after_reset = index > reset_index
        seq = (SEQ_BASE + index) & 0xFFFF if not after_reset else index - reset_index - 1
        met, angle, rows, x, y = missing_et(event["et"])
        cordic_mag, cordic_angle = cordic_errors(x, y, met, angle)
        record = worst.setdefault("(cordic only)", [0.0, 0.0])
        record[0] = max(record[0], cordic_mag)
        record[1] = max(record[1], cordic_angle)
        if cordic_mag > CORDIC_MAG or cordic_angle > CORDIC_ANGLE:
            failures.append(f"ne={ne} event {index}: CORDIC {met} {angle} against exact "
                            f"({x}, {y}), errors {cordic_mag:.3f} counts {cordic_angle:.3f} units")
        ht = scalar_ht(event["jets"], event["threshold"])
        cut = not after_reset and event["jets_at"] >= reset_at - 8
        if not cut:
            mag_error, angle_error, length = float_errors(rows, met, angle)
            group = event["group"]
            fails = mag_error > MAG_TARGET or (angle_error is not None
                                               and angle_error > ANGLE_TARGET)
            record = worst.setdefault(group, [0.0, 0.0])
            record[0] = max(record[0], mag_error)
            record[1] = max(record[1], angle_error or 0.0)
            if fails:
                message = (f"ne={ne} event {index} ({group}): met {met} angle {angle}, "
                           f"float {length:.3f}, errors {mag_error:.3f} counts "
                           f"{angle_error if angle_error is None else round(angle_error, 3)} units")
                failures.append(message)
        bcid = int(rng.integers(0, 4096))
        lines.append(f"E {event['group']} {seq} {event['start']} {event['jets_at']} "
                     f"{event['threshold']} {bcid} {int(not cut)} {int(after_reset)} "
                     f"{ht} {met} {angle}")
        for p in range(NUM_PHI):
            word = 0
            for e in reversed(range(ne)):
                word = (word << 14) | (int(event["sat"][p, e]) << 13) | int(event["et"][p, e])
            lines.append(f"R {p} {word:x}")
        for j in range(NUM_JETS):
            if j < len(event["jets"]):
                jet = event["jets"][j]
                lines.append(f"J {jet['full']} {int(jet['valid'])} {jet['sat']} {jet['phi']} "
                             f"{jet['eta']} {jet['et']}")
            else:
                lines.append("J 0 0 0 0 0 0")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return worst


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py <outdir>")
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    check_constants()
    rng = np.random.default_rng(2027)
    failures = []
    for name, ne, reset_after in (("large", 40, 150), ("small", 16, 120)):
        worst = write_build(os.path.join(outdir, f"sums_{name}.txt"), ne, rng, reset_after,
                            failures)
        for group, (mag, angle) in sorted(worst.items()):
            print(f"gen: {name} {group:14s} worst error {mag:6.3f} counts {angle:6.3f} units")
    for message in failures:
        print(f"gen: FAIL accuracy target: {message}")
    if failures:
        sys.exit(f"gen: {len(failures)} events miss the accuracy target")


if __name__ == "__main__":
    main()
