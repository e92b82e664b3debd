from dataclasses import dataclass, field

import numpy as np

from .build import (ET_MAX, FAR_LABELS_PER_ROW, FRAME_BEATS, FRAME_MARKER, MAX_SEEDS, NUM_PHI,
                    NUM_SEGMENTS, POP_BUDGET, POP_PUSH_DELAY, PUSHES_PER_CYCLE, QUEUE_DEADLINE,
                    QUEUE_DEPTH, SIDE_DEPTH, SIDE_RELEASE_CYCLE, SLOT_CYCLES, STAGING_ROWS,
                    SWEEP_BREAKS, SWEEP_DEPTH, SWEEP_STARTS, TOWERS_PER_LANE, WEIGHT_SCALE,
                    wrap_phi)

from .jets import find_jets, scalar_ht
from .sums import missing_components, polar, row_sums

NO_LABEL = -1
JET_FIRST_BEAT = 34
ISSUE_STOP = POP_PUSH_DELAY + 3  # the last pop's pushes land three cycles before the deadline
RECIPROCAL = [0] + [65536 // n for n in range(1, NUM_PHI + 1)]
NEIGHBOUR_ORDER = ((-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1))
QUEUE_BUFFERS = ("staging", "fifo", "side")


@dataclass
class EventSettings:
    seed_thr: int
    nbr_thr: int
    pu_cut: int
    gain: np.ndarray      # (NE, 16), unsigned 8.8
    offset: np.ndarray    # (NE, 16), signed
    tower_mask: np.ndarray  # (72, NE) bool
    jet_thr: int = 200
    ht_thr: int = 120

    @classmethod
    def identity(cls, num_eta):
        return cls(40, 8, 16, np.full((num_eta, NUM_SEGMENTS), 0x100, dtype=np.int64),
                   np.zeros((num_eta, NUM_SEGMENTS), dtype=np.int64),
                   np.zeros((NUM_PHI, num_eta), dtype=bool))


@dataclass
class Cluster:
    label: int
    phi: int
    eta: int
    energy: int
    et: int
    eta16: int
    phi16: int
    shape: int
    iso: int
    sat: bool
    weight: int = 0
    meta: int = 0
    mphi: int = 0

    @property
    def word(self):
        return (self.et | (self.eta16 << 16) | (self.phi16 << 26) | (self.shape << 37)
                | (self.iso << 45) | (int(self.sat) << 62) | (1 << 63))


@dataclass
class EventResult:
    sub_et: np.ndarray
    sub_sat: np.ndarray
    rho: np.ndarray
    mask: np.ndarray
    seed_positions: list
    seed_overflow: bool
    initial: np.ndarray
    passes: list
    final: np.ndarray
    unconverged: bool
    queue_pops: int
    queue_drop: bool
    clusters: list
    far_drop: bool
    total_et: int
    unclustered_et: int
    sat_flag: bool
    orphan_pools: int = 0
    far_records: int = 0
    shared_towers: int = 0
    stats: dict = field(default_factory=dict)
    raw_et: np.ndarray = None
    raw_sat: np.ndarray = None
    far: np.ndarray = None
    jets: list = field(default_factory=list)
    jet_candidates: int = 0
    window: np.ndarray = None
    ht: int = 0
    met_x: int = 0
    met_y: int = 0
    met: int = 0
    met_angle: int = 0


# CALIBRATION AND PILE-UP

def calibrate(raw, settings):
    num_eta = raw.shape[1]
    x = (raw & ET_MAX).astype(np.int64)
    s = ((raw >> 13) & 1).astype(bool)
    seg = x >> 9
    rings = np.broadcast_to(np.arange(num_eta), x.shape)
    v = ((x * settings.gain[rings, seg]) >> 8) + settings.offset[rings, seg]
    et = np.where(s, ET_MAX, np.clip(v, 0, ET_MAX))
    sat = s | (v > ET_MAX)
    et = np.where(settings.tower_mask, 0, et)
    sat = sat & ~settings.tower_mask
    return et.astype(np.int64), sat


def failed_rings(lane_fail, num_eta):
    rings = np.zeros(num_eta, dtype=bool)
    for lane in range(num_eta // TOWERS_PER_LANE):
        if lane_fail >> lane & 1:
            rings[lane * TOWERS_PER_LANE:(lane + 1) * TOWERS_PER_LANE] = True
    return rings


def subtract(cal_et, cal_sat, failed, pu_cut):
    et = np.where(failed[None, :], 0, cal_et)
    sat = cal_sat & ~failed[None, :]
    below = (et < pu_cut) & ~sat
    total = np.where(below, et, 0).sum(axis=0)
    count = below.sum(axis=0)
    rho = np.array([(int(total[e]) * RECIPROCAL[count[e]]) >> 16 for e in range(et.shape[1])],
                   dtype=np.int64)
    rho[failed] = 0
    sub = np.where(sat, ET_MAX, np.maximum(0, et - rho[None, :]))
    return sub.astype(np.int64), sat, rho


# SEEDS

def beats_row(et, row, strict):
    beats = np.ones(et.shape, dtype=bool)
    for part in (row[:, :-2], row[:, 1:-1], row[:, 2:]):
        beats &= np.where(strict, part < et, part <= et)
    return beats


def find_seeds(et, nbr_thr, seed_thr):
    mask = et > nbr_thr
    padded = np.pad(et, ((0, 0), (1, 1)))
    above = np.roll(padded, 1, axis=0)
    below = np.roll(padded, -1, axis=0)

    # Ties go by raster order, so row 0 takes row 71 as later and row 71 takes row 0 as earlier
    rows = np.arange(et.shape[0])[:, None]
    upper = beats_row(et, above, rows != 0)
    lower = beats_row(et, below, rows == NUM_PHI - 1)
    seeds = mask & (et > seed_thr) & (padded[:, :-2] < et) & (padded[:, 2:] <= et) & upper & lower
    num_eta = et.shape[1]
    positions = [(int(i) // num_eta, int(i) % num_eta) for i in np.flatnonzero(seeds)]
    return (mask, *label_seeds(positions, et.shape))


def label_seeds(positions, shape):
    initial = np.full(shape, NO_LABEL, dtype=np.int64)
    for label, (phi, eta) in enumerate(positions[:MAX_SEEDS]):
        initial[phi, eta] = label
    return positions, initial, len(positions) > MAX_SEEDS


# SWEEPS

def mask_runs(mask):
    runs = []
    for row in mask:
        idx = np.flatnonzero(row)
        if len(idx) == 0:
            runs.append(None)
            continue
        breaks = np.flatnonzero(np.diff(idx) > 1) + 1
        starts = np.concatenate(([0], breaks))
        lengths = np.diff(np.concatenate((starts, [len(idx)])))
        runs.append((idx, starts, lengths))
    return runs


def dilate(row):
    out = row.copy()
    np.maximum(out[1:], row[:-1], out=out[1:])
    np.maximum(out[:-1], row[1:], out=out[:-1])
    return out


def pass_order(pass_index, start):
    step = 1 if pass_index % 2 == 1 else -1
    return [(start + step * k) % NUM_PHI for k in range(NUM_PHI)]


def sweep(labels_in, runs, pass_index, start):
    order = pass_order(pass_index, start)
    out = np.full(labels_in.shape, NO_LABEL, dtype=np.int64)
    last = NUM_PHI - 1
    for i, r in enumerate(order):
        if i == 0:
            d = None if pass_index == 1 else dilate(labels_in[order[last]])
        else:
            d = dilate(out[order[i - 1]])
            if i == last:
                d = np.maximum(d, dilate(out[order[0]]))
        if runs[r] is None:
            continue
        idx, starts, lengths = runs[r]
        v = labels_in[r, idx]
        if d is not None:
            v = np.maximum(v, d[idx])
        out[r, idx] = np.repeat(np.maximum.reduceat(v, starts), lengths)
    return out


class ScheduleError(AssertionError):
    pass


def sweep_schedule(breaks=SWEEP_BREAKS, starts=SWEEP_STARTS, depth=SWEEP_DEPTH):
    """Write cycle of every row of every pass, relative to the first seed row, and the number of
    cycles by which each pass reads its input ahead of the next event's overwrite.

    Every read is checked against the write of the same event (the row must have been written in
    an earlier cycle) and against the next event's write 90 cycles later (the read must come
    first). The seam row of passes 2 to 4 is taken from the input's write port, so it only has to
    be written before the pass's first read."""
    written = list(range(NUM_PHI))
    first_write = 0
    schedule = []
    margins = []
    for p, (start_row, offset) in enumerate(zip(breaks, starts), 1):
        order = pass_order(p, start_row)
        read_start = first_write + offset
        margin = SLOT_CYCLES
        for k, r in enumerate(order):
            read = read_start + k
            if written[r] >= read:
                raise ScheduleError(f"pass {p} reads row {r} in cycle {read}, written in "
                                    f"{written[r]}")
            if written[r] + SLOT_CYCLES <= read:
                raise ScheduleError(f"pass {p} reads row {r} in cycle {read}, after the next "
                                    f"event writes it in {written[r] + SLOT_CYCLES}")
            margin = min(margin, written[r] + SLOT_CYCLES - read)
        if p > 1 and written[order[-1]] >= read_start:
            raise ScheduleError(f"pass {p} needs seam row {order[-1]} in cycle {read_start}, "
                                f"written in {written[order[-1]]}")
        written = [0] * NUM_PHI
        for k, r in enumerate(order):
            written[r] = read_start + k + depth
        first_write = read_start + depth
        schedule.append(list(written))
        margins.append(margin)
    return schedule, margins


SCHEDULE, READ_MARGINS = sweep_schedule()


# QUEUE

def queue_candidates(p4, mask, order):
    big = MAX_SEEDS + 1
    neighbour = np.pad(np.where(mask, p4, big), ((0, 0), (1, 1)), constant_values=big)
    window = np.minimum(np.minimum(neighbour[:, :-2], neighbour[:, 1:-1]), neighbour[:, 2:])
    candidates = {order[0]: []}
    for c in range(1, NUM_PHI):
        r = order[c]
        lowest = window[order[c - 1]]
        if c == NUM_PHI - 1:
            lowest = np.minimum(lowest, window[order[0]])
        hits = (p4[r] >= 0) & (lowest < p4[r])
        candidates[r] = [int(e) for e in np.flatnonzero(hits)]
    return candidates


@dataclass(frozen=True)
class QueueVariant:
    """Queue rules other than the specification's, for the study in queue_study.py."""
    queued: bool = False        # queued bit suppresses a push of a tower already waiting
    covered: bool = False       # no push of a tower whose neighbours the pop has all read
    by_label: bool = False      # the highest current label among ready FIFO entries issues
    suppressed_free: bool = False  # a suppressed push takes none of the eight of the cycle
    free_empty: bool = False    # bound only: a pop that would raise nothing costs no budget
    raising_budget: bool = False  # a pop that raises nothing takes its cycle but no budget
    staged: bool = False        # with queued: bits set at staging entry, pop acts after the
                                # end-of-cycle updates, a drop clears its whole row


SPECIFIED = QueueVariant()


@dataclass
class PopRecord:
    cycle: int
    tower: tuple
    candidate: bool       # entry came from the staging buffer
    raised: int
    duplicate: bool       # pushed while the same tower waited in the FIFO or side buffer
    neighbour_raised: bool  # a mask neighbour held a label raised by an earlier pop
    repeat: bool          # the tower was popped before in the same event


class QueueTrace:
    def __init__(self):
        self.pops = 0
        self.issued = []  # (cycle, tower)
        self.drop = False
        self.max_fifo = 0
        self.max_staging = 0
        self.side_used = 0
        self.dropped = dict.fromkeys(QUEUE_BUFFERS, 0)  # rows for the staging, else pushes
        self.left = 0
        self.suppressed = 0
        self.covered = 0
        self.skipped = 0
        self.records = []
        self.log = []  # (what, cycle, tower, detail)


def covers(pusher, tower, num_eta):
    """True when every neighbour of tower lies in the 3x3 neighbourhood of pusher."""
    phi, eta = tower
    for dphi, deta in NEIGHBOUR_ORDER:
        neta = eta + deta
        if 0 <= neta < num_eta and (abs(wrap_phi(phi + dphi - pusher[0])) > 1
                                    or abs(neta - pusher[1]) > 1):
            return False
    return True


def run_queue(p4, mask, first_row=SWEEP_BREAKS[3], deadline=QUEUE_DEADLINE, variant=SPECIFIED):
    num_eta = p4.shape[1]
    order = pass_order(4, first_row)
    presented = {r: c for c, r in enumerate(order)}
    frame = p4.tolist()
    in_mask = mask.tolist()
    fifo = []  # (tower, from staging, duplicate)
    side = []
    staging = []
    pending = {}
    queued = set()
    waiting = {}
    popped_before = set()
    trace = QueueTrace()
    candidates = queue_candidates(p4, mask, order)

    def written(r, c):
        return c >= presented[r] + 1

    def ready(tower, c):
        return all(written((tower[0] + d) % NUM_PHI, c) for d in (-1, 0, 1))

    def push(tower, c, from_staging):
        if from_staging and variant.queued and not variant.staged and tower in queued:
            trace.suppressed += 1
            return not variant.suppressed_free
        duplicate = waiting.get(tower, 0) > 0
        entry = (tower, from_staging, duplicate)
        if tower[0] == first_row and c < SIDE_RELEASE_CYCLE:
            buffer, kind, depth = side, "side", SIDE_DEPTH
        else:
            buffer, kind, depth = fifo, "fifo", QUEUE_DEPTH
        if len(buffer) >= depth:
            trace.drop = True
            trace.dropped[kind] += 1
            trace.log.append(("drop", c, tower, kind))
            if variant.staged:
                queued.difference_update([(tower[0], e) for e in range(num_eta)])
            else:
                queued.discard(tower)
        else:
            buffer.append(entry)
            trace.log.append(("push", c, tower, from_staging))
            if not variant.staged:
                queued.add(tower)
            waiting[tower] = waiting.get(tower, 0) + 1
            if buffer is fifo:
                trace.max_fifo = max(trace.max_fifo, len(fifo))
            else:
                trace.side_used += 1
        return True

    def raises(tower):
        phi, eta = tower
        label = frame[phi][eta]
        for dphi, deta in NEIGHBOUR_ORDER:
            nphi = (phi + dphi) % NUM_PHI
            neta = eta + deta
            if 0 <= neta < num_eta and in_mask[nphi][neta] and frame[nphi][neta] < label:
                return True
        return False

    def take(c):
        if variant.free_empty:
            # Entries that would raise nothing leave without a pop, any number per cycle
            while True:
                if c >= SIDE_RELEASE_CYCLE and side:
                    buffer = side
                elif fifo and ready(fifo[0][0], c):
                    buffer = fifo
                else:
                    return None
                if raises(buffer[0][0]):
                    return buffer.pop(0)
                tower = buffer.pop(0)[0]
                waiting[tower] -= 1
                queued.discard(tower)
                trace.skipped += 1
        if c >= SIDE_RELEASE_CYCLE and side:
            return side.pop(0)
        if not variant.by_label:
            if fifo and ready(fifo[0][0], c):
                return fifo.pop(0)
            return None
        best = None
        for k, (tower, _, _) in enumerate(fifo):
            if ready(tower, c) and (best is None
                                    or frame[tower[0]][tower[1]] > frame[fifo[best][0][0]][fifo[best][0][1]]):
                best = k
        return None if best is None else fifo.pop(best)

    def act(entry, c):
        popped, from_staging, duplicate = entry
        phi, eta = popped
        label = frame[phi][eta]
        raised = []
        count = 0
        neighbour_raised = False
        for dphi, deta in NEIGHBOUR_ORDER:
            nphi = (phi + dphi) % NUM_PHI
            neta = eta + deta
            if neta < 0 or neta >= num_eta or not in_mask[nphi][neta]:
                continue
            neighbour_raised |= frame[nphi][neta] != p4[nphi, neta]
            if frame[nphi][neta] < label:
                frame[nphi][neta] = label
                count += 1
                tower = (nphi, neta)
                staged = any(r == nphi and neta in etas for r, etas in staging)
                trace.log.append(("raise", c, tower, (popped, tower in queued, staged)))
                if variant.covered and covers(popped, tower, num_eta):
                    trace.covered += 1
                elif variant.queued and tower in queued:
                    trace.suppressed += 1
                else:
                    queued.add(tower)
                    raised.append(tower)
        if raised:
            pending[c + POP_PUSH_DELAY] = raised
        if variant.raising_budget and not count:
            trace.pops -= 1
            trace.skipped += 1
        trace.records.append(PopRecord(c, popped, from_staging, count, duplicate,
                                       neighbour_raised, popped in popped_before))
        popped_before.add(popped)

    for c in range(deadline):
        # Issue
        entry = None
        if c <= deadline - ISSUE_STOP and trace.pops < POP_BUDGET:
            entry = take(c)
        if entry is not None:
            popped, from_staging, _ = entry
            waiting[popped] -= 1
            queued.discard(popped)
            trace.pops += 1
            trace.issued.append((c, popped))
            trace.log.append(("issue", c, popped, from_staging))
            if not variant.staged:
                act(entry, c)

        # Pushes at the end of the cycle
        made = 0
        for tower in pending.pop(c, []):
            push(tower, c, False)
            made += 1
        while made < PUSHES_PER_CYCLE and staging:
            phi, etas = staging[0]
            made += push((phi, etas.pop(0)), c, True)
            if not etas:
                staging.pop(0)

        # Staging entry of the row presented in the previous cycle
        if 1 <= c <= NUM_PHI:
            r = order[c - 1]
            if candidates[r]:
                if len(staging) >= STAGING_ROWS:
                    trace.drop = True
                    trace.dropped["staging"] += 1
                else:
                    staging.append((r, list(candidates[r])))
                    trace.max_staging = max(trace.max_staging, len(staging))
                    if variant.staged:
                        queued.update((r, e) for e in candidates[r])

        if entry is not None and variant.staged:
            act(entry, c)

    final = np.array(frame, dtype=np.int64)
    trace.left = len(fifo) + len(side) + sum(len(etas) for _, etas in staging)
    return final, not is_fixed_point(mask, final), trace


def is_fixed_point(mask, labels):
    """True when no mask tower has a mask neighbour with a higher label (or a label where it
    has none), phi wrapping."""
    num_eta = mask.shape[1]
    padded = np.pad(np.where(mask, labels, NO_LABEL), ((0, 0), (1, 1)), constant_values=NO_LABEL)
    for dphi in (-1, 0, 1):
        rows = np.roll(padded, -dphi, axis=0)
        for deta in (-1, 0, 1):
            if (dphi, deta) != (0, 0):
                other = rows[:, 1 + deta:1 + deta + num_eta]
                if np.any(mask & (other > labels)):
                    return False
    return True


# SPLIT AND PROPERTIES

def box_sums(et, phi, eta, half):
    num_eta = et.shape[1]
    rows = [(phi + d) % NUM_PHI for d in range(-half, half + 1)]
    lo = max(0, eta - half)
    hi = min(num_eta, eta + half + 1)
    return int(et[rows, lo:hi].sum())


def far_runs(far, final):
    """Records of every row as (label, first eta, last eta), from eta 0 upwards."""
    rows = []
    for phi in range(far.shape[0]):
        row = []
        idx = np.flatnonzero(far[phi])
        if len(idx):
            labels = final[phi, idx]
            breaks = np.flatnonzero((np.diff(idx) > 1) | (np.diff(labels) != 0)) + 1
            starts = np.concatenate(([0], breaks))
            ends = np.concatenate((breaks, [len(idx)])) - 1
            row = [(int(labels[a]), int(idx[a]), int(idx[b])) for a, b in zip(starts, ends)]
        rows.append(row)
    return rows


def row_labels(row):
    """Far labels of a row in the order of their first far tower, each with its runs."""
    labels = {}
    for label, first, last in row:
        labels.setdefault(label, []).append((first, last))
    return list(labels.items())


def split_and_collect(sub_et, sub_sat, final, seeds):
    num_eta = sub_et.shape[1]
    count = len(seeds)
    seed_et = [int(sub_et[p, e]) for p, e in seeds]
    seed_final = [int(final[p, e]) for p, e in seeds]

    # Two best candidates per tower
    key1 = np.full(sub_et.shape, -1, dtype=np.int64)
    key2 = np.full(sub_et.shape, -1, dtype=np.int64)
    best1 = np.full(sub_et.shape, -1, dtype=np.int64)
    best2 = np.full(sub_et.shape, -1, dtype=np.int64)
    for s, (phi, eta) in enumerate(seeds):
        key = seed_et[s] * MAX_SEEDS + (MAX_SEEDS - 1 - s)
        rows = np.array([(phi + d) % NUM_PHI for d in range(-2, 3)])
        cols = np.arange(max(0, eta - 2), min(num_eta, eta + 3))
        ix = np.ix_(rows, cols)
        sel = final[ix] == seed_final[s]
        k1 = key1[ix]
        k2 = key2[ix]
        b1 = best1[ix]
        b2 = best2[ix]
        first = sel & (key > k1)
        second = sel & ~first & (key > k2)
        key2[ix] = np.where(first, k1, np.where(second, key, k2))
        best2[ix] = np.where(first, b1, np.where(second, s, b2))
        key1[ix] = np.where(first, key, k1)
        best1[ix] = np.where(first, s, b1)

    energy = [0] * count
    weight = [0] * count
    meta = [0] * count
    mphi = [0] * count
    sat = [False] * count
    labelled = final >= 0
    shared = 0

    for phi, eta in zip(*np.nonzero(labelled & (best1 >= 0))):
        phi = int(phi)
        eta = int(eta)
        t_et = int(sub_et[phi, eta])
        a = int(best1[phi, eta])
        b = int(best2[phi, eta])
        whole = WEIGHT_SCALE * t_et
        if b < 0:
            parts = ((a, t_et, whole),)
        else:
            part_b = t_et * seed_et[b] // (seed_et[a] + seed_et[b])
            weight_b = whole * seed_et[b] // (seed_et[a] + seed_et[b])
            assert part_b == weight_b // WEIGHT_SCALE
            parts = ((a, t_et - part_b, whole - weight_b), (b, part_b, weight_b))
            shared += 1
        for s, part, w in parts:
            energy[s] += part
            weight[s] += w
            meta[s] += w * eta
            mphi[s] += w * wrap_phi(phi - seeds[s][0])
            if sub_sat[phi, eta]:
                sat[s] = True

    # Far records
    far = labelled & (best1 < 0)
    pools = {}
    far_drop = False
    dropped_et = 0
    records = 0
    for phi, row in enumerate(far_runs(far, final)):
        for slot, (label, runs) in enumerate(row_labels(row)):
            etas = [eta for first, last in runs for eta in range(first, last + 1)]
            rec_et = int(sub_et[phi, etas].sum())
            rec_eta = sum(int(sub_et[phi, eta]) * eta for eta in etas)
            rec_phi = rec_et * wrap_phi(phi - seeds[label][0])
            rec_sat = bool(sub_sat[phi, etas].any())
            records += 1
            if slot < FAR_LABELS_PER_ROW:
                pool = pools.setdefault(label, [0, 0, 0, False])
                pool[0] += rec_et
                pool[1] += rec_eta
                pool[2] += rec_phi
                pool[3] = pool[3] or rec_sat
            else:
                far_drop = True
                dropped_et += rec_et

    # Pools to leading seeds
    orphan = 0
    for label, (p_et, p_eta, p_phi, p_sat) in pools.items():
        carriers = [s for s in range(count) if seed_final[s] == label]
        if carriers:
            receiver = min(carriers, key=lambda s: (-seed_et[s], s))
        else:
            receiver = label
            orphan += 1
        energy[receiver] += p_et
        weight[receiver] += WEIGHT_SCALE * p_et
        meta[receiver] += WEIGHT_SCALE * p_eta
        mphi[receiver] += WEIGHT_SCALE * (p_phi + p_et * wrap_phi(seeds[label][0]
                                                                 - seeds[receiver][0]))
        sat[receiver] = sat[receiver] or p_sat

    clusters = []
    for s, (phi, eta) in enumerate(seeds):
        e = energy[s]
        w = weight[s]
        if w > 0:
            eta16 = (32 * meta[s] + w) // (2 * w)
            phi16 = (16 * phi + (32 * mphi[s] + w) // (2 * w)) % (16 * NUM_PHI)
        else:
            eta16 = 16 * eta
            phi16 = 16 * phi
        shape = min(255, 128 * box_sums(sub_et, phi, eta, 1) // e) if e > 0 else 0
        iso = min(16383, box_sums(sub_et, phi, eta, 4) - box_sums(sub_et, phi, eta, 2))
        clusters.append(Cluster(s, phi, eta, e, min(65535, e), eta16, phi16, shape, iso,
                                sat[s] or e > 65535, w, meta[s], mphi[s]))
    clusters.sort(key=lambda c: (-c.energy, c.label))

    unclustered = int(sub_et[~labelled].sum()) + dropped_et
    return clusters, far_drop, unclustered, orphan, records, shared, far


# WHOLE EVENT

def process_event(raw, lane_fail, settings, seeds=None):
    num_eta = raw.shape[1]
    cal_et, cal_sat = calibrate(raw, settings)
    failed = failed_rings(lane_fail, num_eta)
    sub_et, sub_sat, rho = subtract(cal_et, cal_sat, failed, settings.pu_cut)

    mask, positions, initial, overflow = find_seeds(sub_et, settings.nbr_thr, settings.seed_thr)
    if seeds is not None:
        # Seeds given by the caller, to see whether other seeds would change the frame
        positions, initial, overflow = label_seeds(sorted(seeds), sub_et.shape)
    runs = mask_runs(mask)
    passes = []
    labels = initial
    for p in range(1, 5):
        labels = sweep(labels, runs, p, SWEEP_BREAKS[p - 1])
        passes.append(labels)
    final, unconverged, trace = run_queue(labels, mask)

    seeds = positions[:MAX_SEEDS]
    clusters, far_drop, unclustered, orphan, records, shared, far = split_and_collect(
        sub_et, sub_sat, final, seeds)

    result = EventResult(sub_et, sub_sat, rho, mask, positions, overflow, initial, passes,
                         final, unconverged, trace.pops, trace.drop, clusters, far_drop,
                         int(sub_et.sum()), unclustered, bool(sub_sat.any()), orphan, records,
                         shared, {"max_fifo": trace.max_fifo, "side": trace.side_used,
                                  "max_staging": trace.max_staging, "left": trace.left,
                                  **{f"{k}_drops": v for k, v in trace.dropped.items()}})
    result.far = far

    # Jets on the unsubtracted stream, sums on the subtracted one
    result.raw_et = np.where(failed[None, :], 0, cal_et)
    result.raw_sat = sub_sat
    result.jets, result.jet_candidates, result.window = find_jets(
        result.raw_et, result.raw_sat, rho, settings.jet_thr)
    result.ht = scalar_ht(result.jets, settings.ht_thr)
    result.met_x, result.met_y = missing_components(row_sums(sub_et))
    result.met, result.met_angle = polar(result.met_x, result.met_y)
    return result


def frame_beats(result, seq, bcid, lane_fail, resync, dropped_before):
    header = (bcid & 0xFFF) | ((seq & 0xFFFF) << 12) | (int(dropped_before) << 43)
    header |= FRAME_MARKER << 120
    beats = [0] * FRAME_BEATS
    if resync or result is None:
        header |= 1 << 42
        beats[0] = header
        return beats
    header |= (lane_fail & 0x3FF) << 28
    header |= int(result.seed_overflow) << 38
    header |= int(result.unconverged) << 39
    header |= int(result.far_drop) << 40
    header |= int(result.sat_flag) << 41
    header |= len(result.clusters) << 44
    header |= len(result.jets) << 51
    beats[0] = header
    beats[1] = (result.total_et | (result.unclustered_et << 25) | (result.ht << 50)
                | (result.met << 66) | (result.met_angle << 82))
    for i, cluster in enumerate(result.clusters):
        beats[2 + i // 2] |= cluster.word << (64 * (i % 2))
    for i, jet in enumerate(result.jets):
        beats[JET_FIRST_BEAT + i // 2] |= jet.word << (64 * (i % 2))
    return beats
