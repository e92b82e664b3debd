#!/usr/bin/env python3

import os
import random
import sys

if not __debug__:
    sys.exit("gen.py: assertions are disabled (python3 -O or PYTHONOPTIMIZE), and the "
             "generator's checks rely on them")

NUM_PHI = 72
MAX_SEEDS = 64
NONE = -1
ET_MAX = 8191
SLOT = 90
BREAKS = (0, 30, 66, 30)  # first row of each pass
PASSES = ((True, False), (False, True), (True, True), (False, True))  # forward, seam


# MODEL

def find_seeds(et, ne, seed_thr, nbr_thr):
    def at(r, e):
        return et[r % NUM_PHI][e] if 0 <= e < ne else 0

    # An earlier neighbour in raster order must be strictly lower, a later one lower or equal.
    # The row of a neighbour is taken modulo 72, so row 71 is later than row 0.
    def beats(r, e):
        c = et[r][e]
        for dr in (-1, 0, 1):
            for de in (-1, 0, 1):
                if dr == 0 and de == 0:
                    continue
                x = at(r + dr, e + de)
                if ((r + dr) % NUM_PHI, e + de) < (r, e):
                    if not c > x:
                        return False
                elif not c >= x:
                    return False
        return True

    mask = [[et[r][e] > nbr_thr for e in range(ne)] for r in range(NUM_PHI)]
    labels = [[NONE] * ne for _ in range(NUM_PHI)]
    count = 0
    for r in range(NUM_PHI):
        for e in range(ne):
            if not (mask[r][e] and et[r][e] > seed_thr):
                continue
            if beats(r, e):
                if count < MAX_SEEDS:
                    labels[r][e] = count
                count += 1
    return mask, labels, count


def dilate(row):
    ne = len(row)
    return [max(row[max(e - 1, 0):e + 2]) for e in range(ne)]


def run_max(value, mask_row):
    ne = len(value)
    out = [NONE] * ne
    e = 0
    while e < ne:
        if not mask_row[e]:
            e += 1
            continue
        end = e
        while end < ne and mask_row[end]:
            end += 1
        top = max(value[e:end])
        for k in range(e, end):
            out[k] = top
        e = end
    return out


def pass_order(start, forward):
    step = 1 if forward else -1
    return [(start + step * k) % NUM_PHI for k in range(NUM_PHI)]


def sweep(inp, mask, forward, use_seam, start):
    ne = len(inp[0])
    order = pass_order(start, forward)
    out = [None] * NUM_PHI
    for k, r in enumerate(order):
        if k == 0:
            wrap = dilate(inp[order[-1]]) if use_seam else [NONE] * ne
        else:
            wrap = dilate(out[order[k - 1]])
            if k == NUM_PHI - 1:
                wrap = [max(a, b) for a, b in zip(wrap, dilate(out[order[0]]))]
        value = [max(inp[r][e], wrap[e]) if mask[r][e] else NONE for e in range(ne)]
        out[r] = run_max(value, mask[r])
    return out


def settled(labels, mask):
    ne = len(labels[0])
    for r in range(NUM_PHI):
        for e in range(ne):
            if not mask[r][e]:
                continue
            for dr in (0, 1):
                for de in (-1, 0, 1):
                    rr, ee = (r + dr) % NUM_PHI, e + de
                    if (dr or de > 0) and 0 <= ee < ne and mask[rr][ee] and \
                            labels[rr][ee] != labels[r][e]:
                        return False
    return True


# ENCODING

def label_row_hex(labels, mask_row):
    value = 0
    for e, (label, m) in enumerate(zip(labels, mask_row)):
        assert label == NONE or m
        byte = (int(m) << 7) | ((label != NONE) << 6) | (label if label != NONE else 0)
        value |= byte << (8 * e)
    return format(value, "0{}x".format(2 * len(labels)))


def tower_row_hex(et_row, sat_row):
    value = 0
    for e, (et, sat) in enumerate(zip(et_row, sat_row)):
        value |= ((int(sat) << 13) | et) << (14 * e)
    return format(value, "0{}x".format((14 * len(et_row) + 3) // 4))


# IMAGES

def blank(ne):
    return [[0] * ne for _ in range(NUM_PHI)]


def add_noise(rng, et, top):
    for row in et:
        for e in range(len(row)):
            row[e] = max(row[e], rng.randint(0, top))


def add_blob(et, r0, e0, peak, falloff):
    ne = len(et[0])
    for dr in range(-4, 5):
        for de in range(-4, 5):
            e = e0 + de
            if 0 <= e < ne:
                r = (r0 + dr) % NUM_PHI
                value = int(peak * falloff ** max(abs(dr), abs(de)))
                et[r][e] = max(et[r][e], min(value, ET_MAX))


def image_random(rng, ne, clusters, seam=False):
    et = blank(ne)
    add_noise(rng, et, rng.choice((0, 6, 12, 30)))
    for _ in range(clusters):
        r0 = rng.choice((70, 71, 0, 1, 69, 2)) if seam else rng.randrange(NUM_PHI)
        add_blob(et, r0, rng.randrange(ne), rng.randint(40, 3000), rng.uniform(0.3, 0.8))
    return et


def image_plateau(rng, ne):
    et = blank(ne)
    add_noise(rng, et, 5)
    for _ in range(rng.randint(2, 8)):
        value = rng.choice((60, 60, 100, rng.randint(41, 500)))
        height = rng.randint(1, 8)
        width = rng.randint(1, min(ne, 10))
        r0 = rng.choice((rng.randrange(NUM_PHI), 68, 70, 71))
        e0 = rng.choice((0, ne - width, rng.randrange(ne - width + 1)))
        for dr in range(height):
            for de in range(width):
                et[(r0 + dr) % NUM_PHI][e0 + de] = value
    if rng.random() < 0.3:
        ring = rng.randrange(ne)
        for r in range(NUM_PHI):
            et[r][ring] = 80  # closed round phi
    return et


def image_serpentine(rng, ne, vertical):
    et = blank(ne)
    level = 20
    if vertical:
        columns = list(range(0, ne, 2))
        top, bottom = rng.randint(0, 4), rng.randint(60, 71)
        for i, col in enumerate(columns):
            for r in range(top, bottom + 1):
                et[r][col] = level
            if i + 1 < len(columns):
                et[bottom if i % 2 == 0 else top][col + 1] = level
        path = []
        for i, col in enumerate(columns):
            rows = range(top, bottom + 1) if i % 2 == 0 else range(bottom, top - 1, -1)
            path.extend((r, col) for r in rows)
    else:
        rows = list(range(0, NUM_PHI, 2))
        for i, r in enumerate(rows):
            for e in range(ne):
                et[r][e] = level
            edge = ne - 1 if i % 2 == 0 else 0
            et[(r + 1) % NUM_PHI][edge] = level
        path = [(r, e) for i, r in enumerate(rows)
                for e in (range(ne) if i % 2 == 0 else range(ne - 1, -1, -1))]
    peaks = rng.sample(range(0, len(path), 3), k=min(rng.randint(2, 12), len(path) // 3))
    for p in peaks:
        r, e = path[p]
        et[r][e] = rng.randint(60, 400)
    return et


def image_dense(rng, ne, seeds):
    et = blank(ne)
    grid = [(r, e) for r in range(0, NUM_PHI, 2) for e in range(0, ne, 2)]
    if rng.random() < 0.5:
        for r in range(NUM_PHI):
            for e in range(ne):
                et[r][e] = 20  # mask between the peaks joins them into one component
    for r, e in rng.sample(grid, min(seeds, len(grid))):
        et[r][e] = rng.randint(41, 2000)
    return et


def image_full(ne, value):
    return [[value] * ne for _ in range(NUM_PHI)]


def image_saturated(rng, ne):
    et = image_random(rng, ne, 6)
    sat = [[False] * ne for _ in range(NUM_PHI)]
    for _ in range(rng.randint(1, 10)):
        r, e = rng.randrange(NUM_PHI), rng.randrange(ne)
        et[r][e] = ET_MAX
        sat[r][e] = True
    return et, sat


def image_ring(ne, eta, value, row=0, step=0):
    et = blank(ne)
    for r in range(NUM_PHI):
        et[r][eta] = value
    et[row][eta] += step
    return et


def image_column(ne, eta, rows, value):
    et = blank(ne)
    for r in rows:
        et[r][eta] = value
    return et


def image_band(ne, eta):
    et = blank(ne)
    sat = [[False] * ne for _ in range(NUM_PHI)]
    for r in range(NUM_PHI):
        for e in (eta, eta + 1):
            et[r][e] = ET_MAX
            sat[r][e] = True
    return et, sat


# SEAM CASES
# Plateaus that close round phi or cross the seam, with the seeds worked out by hand from the
# raster order rule as (row, eta).

def seam_cases(ne):
    inner, last = ne // 3, ne - 1
    no_sat = [[False] * ne for _ in range(NUM_PHI)]
    cases = [("saturated_all", image_full(ne, ET_MAX), [[True] * ne for _ in range(NUM_PHI)],
              [(0, 0)])]
    for eta in (0, inner, last):
        cases.append(("ring", image_ring(ne, eta, 80), no_sat, [(0, eta)]))
    for eta, row, step, seeds in ((inner, 35, 1, [(0, inner), (35, inner)]),
                                  (0, 71, 1, [(71, 0)]),
                                  (last, 0, -1, [(1, last)]),
                                  (inner, 35, -1, [(0, inner), (36, inner)]),
                                  (last, 70, -1, [(0, last)])):
        cases.append(("ring_step", image_ring(ne, eta, 80, row, step), no_sat, seeds))
    cases.append(("seam_column", image_column(ne, last - 4, (70, 71, 0, 1), 60), no_sat,
                  [(0, last - 4), (70, last - 4)]))
    for eta in (ne // 2, last - 1):
        et, sat = image_band(ne, eta)
        cases.append(("band", et, sat, [(0, eta)]))
    return cases


# CHAIN EVENTS

def chain_event(rng, first, kind, et, sat, seed_thr, nbr_thr, seq):
    ne = len(et[0])
    mask, seeds, count = find_seeds(et, ne, seed_thr, nbr_thr)
    passes = []
    labels = seeds
    for (forward, use_seam), start in zip(PASSES, BREAKS):
        labels = sweep(labels, mask, forward, use_seam, start)
        passes.append(labels)
    gap = SLOT if first or rng.random() < 0.75 else rng.randint(SLOT + 1, 2 * SLOT)
    tag = (gap, seq, rng.randrange(1 << 12), 0, rng.randrange(2), seed_thr, nbr_thr,
           rng.randrange(1 << 13), rng.randrange(1 << 16), rng.randrange(1 << 16),
           rng.randrange(1 << 12), rng.randrange(1 << 12), int(count > MAX_SEEDS))
    return (kind, count, tag, et, sat, mask, seeds, passes)


def chain_events(rng, ne):
    plan = []
    plan += [("random", {})] * 8
    plan += [("seam", {})] * 4
    plan += [("plateau", {})] * 6
    plan += [("serpentine_v", {}), ("serpentine_h", {})] * 2
    plan += [("dense", {"seeds": n}) for n in (63, 64, 65, 66, 400)]
    plan += [("empty", {}), ("full", {}), ("saturated", {}), ("saturated", {})]
    plan += [("thresholds", {})] * 6
    rng.shuffle(plan)
    events = []
    seq = rng.randrange(1 << 16)
    for i, (kind, args) in enumerate(plan):
        seed_thr, nbr_thr = 40, 8
        sat = [[False] * ne for _ in range(NUM_PHI)]
        if kind == "random":
            et = image_random(rng, ne, rng.randint(1, 25))
        elif kind == "seam":
            et = image_random(rng, ne, rng.randint(1, 6), seam=True)
        elif kind == "plateau":
            et = image_plateau(rng, ne)
        elif kind.startswith("serpentine"):
            et = image_serpentine(rng, ne, kind.endswith("v"))
        elif kind == "dense":
            et = image_dense(rng, ne, args["seeds"])
        elif kind == "empty":
            et = blank(ne)
        elif kind == "full":
            et = image_full(ne, 50)
        elif kind == "saturated":
            et, sat = image_saturated(rng, ne)
            if rng.random() < 0.5:
                seed_thr, nbr_thr = ET_MAX - 1, ET_MAX - 1
        else:
            et = image_random(rng, ne, rng.randint(5, 30))
            seed_thr = rng.choice((0, 1, rng.randint(0, 300)))
            nbr_thr = rng.choice((0, rng.randint(0, 100), seed_thr + rng.randint(1, 50)))
        events.append(chain_event(rng, i == 0, kind, et, sat, seed_thr, nbr_thr, seq))
        seq = (seq + 1) % (1 << 16)

    # The seam cases draw their tags from a generator of their own and go after the random
    # events, which then keep their stimulus.
    seam_rng = random.Random(2000 + ne)
    for kind, et, sat, want in seam_cases(ne):
        event = chain_event(seam_rng, False, kind, et, sat, 40, 8, seq)
        seeds = event[6]
        got = [(r, e) for r in range(NUM_PHI) for e in range(ne) if seeds[r][e] != NONE]
        if got != want:
            sys.exit("{} x {} {}: model seeds {}, worked out {}".format(NUM_PHI, ne, kind, got,
                                                                       want))
        events.append(event)
        seq = (seq + 1) % (1 << 16)
    return events


# One count line, then per event a line with the gap and tag fields and the overflow flag,
# 72 tower rows, 72 seed label rows and 4 x 72 pass rows, phi 0 first. Tower e of a tower
# row sits at hex bits [14e+13:14e] as {sat, et}, and of a label row at [8e+7:8e] as
# {mask, valid, id}.
def write_chain(path, events):
    with open(path, "w") as f:
        f.write("{}\n".format(len(events)))
        for kind, count, tag, et, sat, mask, seeds, passes in events:
            f.write(" ".join(str(x) for x in tag) + "\n")
            for r in range(NUM_PHI):
                f.write(tower_row_hex(et[r], sat[r]) + "\n")
            for r in range(NUM_PHI):
                f.write(label_row_hex(seeds[r], mask[r]) + "\n")
            for labels in passes:
                for r in range(NUM_PHI):
                    f.write(label_row_hex(labels[r], mask[r]) + "\n")


# SINGLE-PASS EVENTS

def random_labels(rng, ne, density, labelled, serpentine=False):
    if serpentine:
        et = image_serpentine(rng, ne, rng.random() < 0.5)
        mask = [[v > 0 for v in row] for row in et]
    else:
        mask = [[rng.random() < density for _ in range(ne)] for _ in range(NUM_PHI)]
    labels = [[NONE] * ne for _ in range(NUM_PHI)]
    for r in range(NUM_PHI):
        for e in range(ne):
            if mask[r][e] and rng.random() < labelled:
                labels[r][e] = rng.choice((0, 63, rng.randrange(MAX_SEEDS)))
    return mask, labels


def pass_events(rng, ne, forward, use_seam, start):
    events = []
    seq = rng.randrange(1 << 16)
    cases = [(d, q) for d in (0.2, 0.5, 0.8, 0.95, 1.0) for q in (0.02, 0.1, 0.5)]
    cases += [(0.0, 0.0), (1.0, 0.0), ("serpentine", 0.05), ("serpentine", 0.02)]
    rng.shuffle(cases)
    for i, (density, labelled) in enumerate(cases):
        if density == "serpentine":
            mask, inp = random_labels(rng, ne, 0.0, labelled, serpentine=True)
        else:
            mask, inp = random_labels(rng, ne, density, labelled)
        out = sweep(inp, mask, forward, use_seam, start)
        if use_seam:
            last = pass_order(start, forward)[-1]
            seam = label_row_hex(inp[last], mask[last])
        else:
            junk_mask, junk = random_labels(rng, ne, 0.7, 0.5)
            seam = label_row_hex(junk[0], junk_mask[0])  # must be ignored
        gap = SLOT if i == 0 or rng.random() < 0.75 else rng.randint(SLOT + 1, 2 * SLOT)
        events.append(((gap, seq, rng.randrange(1 << 12)), mask, inp, seam, out))
        seq = (seq + 1) % (1 << 16)
    return events


# One count line, then per event a line "gap seq bcid", 72 input rows, the seam row and 72
# expected rows, phi 0 first.
def write_pass(path, events):
    with open(path, "w") as f:
        f.write("{}\n".format(len(events)))
        for head, mask, inp, seam, out in events:
            f.write(" ".join(str(x) for x in head) + "\n")
            for r in range(NUM_PHI):
                f.write(label_row_hex(inp[r], mask[r]) + "\n")
            f.write(seam + "\n")
            for r in range(NUM_PHI):
                f.write(label_row_hex(out[r], mask[r]) + "\n")


# Name, direction, seam, first row, and the first row of the pass that reads the buffer
VARIANTS = (("FNB", True, False, 0, 30), ("RSB", False, True, 30, 66), ("FSB", True, True, 66, 30),
            ("RSU", False, True, 30, 0), ("FSB", True, True, 0, 35), ("RSB", False, True, 35, 0))


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    for ne in (40, 16):
        rng = random.Random(1000 + ne)
        events = chain_events(rng, ne)
        write_chain(os.path.join(outdir, "chain_{}.txt".format(ne)), events)
        over = sum(1 for e in events if e[1] > MAX_SEEDS)
        unsettled = sum(1 for e in events if not settled(e[7][3], e[5]))
        print("chain {}: {} events, {} with seed overflow, {} not settled after four passes"
              .format(ne, len(events), over, unsettled))
        for name, forward, use_seam, start, following in VARIANTS:
            events = pass_events(rng, ne, forward, use_seam, start)
            variant = "{}_{}_{}".format(name, start, following)
            write_pass(os.path.join(outdir, "pass_{}_{}.txt".format(ne, variant)), events)
            print("pass {} {}: {} events".format(ne, variant, len(events)))


if __name__ == "__main__":
    main()
