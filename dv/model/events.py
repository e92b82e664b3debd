import math

import numpy as np

from .build import ET_MAX, MAX_SEEDS, NUM_PHI, SWEEP_BREAKS


def tower_words(rng, et, sat=None):
    et = np.clip(np.rint(et), 0, ET_MAX).astype(np.int64)
    words = et | (rng.integers(0, 4, size=et.shape) << 14)
    if sat is not None:
        words |= sat.astype(np.int64) << 13
    return words.astype(np.uint16)


def carpet(rng, ne, mean=2.0, forward=1.5):
    position = np.abs(np.arange(ne) - (ne - 1) / 2) / (ne / 2)
    ring_mean = mean * (1 + forward * position ** 2)
    return rng.poisson(rng.exponential(ring_mean[None, :], size=(NUM_PHI, ne))).astype(float)


def _cell_fractions(centre, sigma, lo, hi):
    edges = np.arange(lo, hi + 2) - 0.5
    cdf = np.array([0.5 * (1 + math.erf((x - centre) / (sigma * math.sqrt(2)))) for x in edges])
    return np.diff(cdf)


def add_shower(image, phi, eta, energy, sigma_phi, sigma_eta, reach=4):
    ne = image.shape[1]
    p0 = int(math.floor(phi + 0.5))
    rows = np.arange(p0 - reach, p0 + reach + 1)
    e0 = int(math.floor(eta + 0.5))
    lo = max(0, e0 - reach)
    hi = min(ne - 1, e0 + reach)
    fphi = _cell_fractions(phi, sigma_phi, rows[0], rows[-1])
    feta = _cell_fractions(eta, sigma_eta, lo, hi)
    image[rows % NUM_PHI, lo:hi + 1] += energy * np.outer(fphi, feta)


def random_showers(rng, image, count, energy_mean=250.0, phi_range=None):
    ne = image.shape[1]
    truth = []
    for _ in range(count):
        if phi_range is None:
            phi = rng.uniform(0, NUM_PHI)
        else:
            phi = rng.uniform(*phi_range) % NUM_PHI
        eta = rng.uniform(-0.4, ne - 0.6)
        energy = min(6000.0, 30 + rng.exponential(energy_mean))
        sigma = rng.uniform(0.45, 0.75)
        add_shower(image, phi, eta, energy, sigma, sigma * rng.uniform(0.9, 1.2))
        truth.append((phi, eta, energy))
    return truth


# GENERATORS

def showers_event(rng, ne):
    image = carpet(rng, ne)
    random_showers(rng, image, 1 + rng.poisson(3))
    return tower_words(rng, image)


def occupancy_event(rng, ne, pileup=3.0, showers=20, jets=6):
    image = carpet(rng, ne, mean=pileup, forward=2.0)
    random_showers(rng, image, showers + rng.poisson(showers // 2 + 1), energy_mean=300.0)
    for _ in range(jets):
        sigma = rng.uniform(1.2, 2.5)
        add_shower(image, rng.uniform(0, NUM_PHI), rng.uniform(0, ne - 1),
                   rng.uniform(400, 4000), sigma, sigma * rng.uniform(0.8, 1.3), reach=6)
    return tower_words(rng, image)


def seam_event(rng, ne):
    image = carpet(rng, ne, mean=1.5)
    random_showers(rng, image, 2 + rng.poisson(2), phi_range=(69.5, 74.5))
    style = rng.integers(0, 4)
    eta = int(rng.integers(1, ne - 1))
    if style == 0:
        # Equal towers on both sides of the seam
        value = rng.integers(60, 400)
        image[NUM_PHI - 1, eta] = value
        image[0, eta] = value
    elif style == 1:
        # Band across the seam with the seed below it
        for phi in range(66, 78):
            image[phi % NUM_PHI, max(0, eta - 1):eta + 2] = rng.integers(12, 30)
        image[int(rng.integers(66, 78)) % NUM_PHI, eta] = rng.integers(80, 300)
    elif style == 2:
        # Seeds on both rows of the seam, the lower label winning nothing
        image[0, eta] = rng.integers(100, 300)
        image[NUM_PHI - 1, min(ne - 1, eta + 2)] = rng.integers(100, 300)
        image[0, min(ne - 1, eta + 1)] = 25
        image[NUM_PHI - 1, min(ne - 1, eta + 1)] = 25
    else:
        # Ring around the phi axis
        ring = int(rng.integers(0, ne))
        image[:, ring] = np.maximum(image[:, ring], rng.integers(12, 25, size=NUM_PHI))
        for _ in range(rng.integers(1, 4)):
            image[int(rng.integers(0, NUM_PHI)), ring] = rng.integers(60, 200)
    return tower_words(rng, image)


def plateau_event(rng, ne):
    image = carpet(rng, ne, mean=1.0)
    for _ in range(rng.integers(2, 7)):
        value = int(rng.integers(45, 500))
        height = int(rng.choice([1, 2, 2, 3, 4, 6]))
        width = int(rng.choice([1, 2, 2, 3, 5, 8]))
        phi = int(rng.integers(0, NUM_PHI))
        eta = int(rng.integers(0, ne - width + 1))
        rows = np.arange(phi, phi + height) % NUM_PHI
        image[rows, eta:eta + width] = value
        if rng.random() < 0.5:
            # Skirt below the plateau keeps it in one component
            skirt = np.arange(phi - 1, phi + height + 1) % NUM_PHI
            lo, hi = max(0, eta - 1), min(ne, eta + width + 1)
            block = image[np.ix_(skirt, np.arange(lo, hi))]
            image[np.ix_(skirt, np.arange(lo, hi))] = np.where(block < value, 15, block)
            image[rows, eta:eta + width] = value
    for _ in range(rng.integers(0, 3)):
        # Two equal seeds two towers apart share the middle
        value = int(rng.integers(60, 300))
        phi = int(rng.integers(0, NUM_PHI))
        eta = int(rng.integers(0, ne - 2))
        vertical = rng.random() < 0.5
        first = (phi, eta)
        second = ((phi + 2) % NUM_PHI, eta) if vertical else (phi, eta + 2)
        middle = ((phi + 1) % NUM_PHI, eta) if vertical else (phi, eta + 1)
        image[first] = value
        image[second] = value
        image[middle] = int(rng.integers(20, 40))
    return tower_words(rng, image)


def serpentine_event(rng, ne):
    image = carpet(rng, ne, mean=0.5, forward=0.0)
    image = np.minimum(image, 6)
    columns = int(rng.integers(3, min(14, ne // 2)))
    top = int(rng.integers(0, 20))
    length = int(rng.integers(6, 50))
    bottom = min(NUM_PHI - 2, top + length)
    first_eta = int(rng.integers(0, ne - 2 * columns + 1))
    level = int(rng.integers(12, 30))
    seed_rows = []
    for j in range(columns):
        eta = first_eta + 2 * j
        image[top:bottom + 1, eta] = level
        if j + 1 < columns:
            joint = top if j % 2 == 0 else bottom
            image[joint, eta + 1] = level
        seed_rows.append(eta)
    # Source at the far end of the first column, so that it has the highest label
    image[bottom, first_eta] = 250
    for _ in range(rng.integers(1, 4)):
        j = int(rng.integers(1, columns))
        phi = int(rng.integers(top + 1, bottom))
        image[phi, seed_rows[j]] = int(rng.integers(60, 200))
    if rng.random() < 0.3:
        image = np.roll(image, int(rng.integers(0, NUM_PHI)), axis=0)
    return tower_words(rng, image)


def snake(ne, columns, top, length, first_eta, level=20, source=100, tail=60):
    """Columns two rings apart joined alternately at the bottom and top rows."""
    image = np.zeros((NUM_PHI, ne))
    etas = [first_eta + 2 * (columns - 1 - j) for j in range(columns)]
    bottom = top + length - 1
    for j, eta in enumerate(etas):
        image[top:bottom + 1, eta] = level
        if j + 1 < columns:
            image[bottom if j % 2 == 0 else top, eta - 1] = level
    image[top, etas[0]] = source
    image[top, etas[-1]] = tail
    return image


def side_fan(ne, spine, fan, first_eta=0, first_row=SWEEP_BREAKS[3]):
    """A label reaching the row after pass 4's first row in pass 2, and the row before it only in
    pass 4, fans out into pass 4's first row."""
    image = np.zeros((NUM_PHI, ne))
    rows = [(first_row + 1 + k) % NUM_PHI for k in range(spine + 1)]
    image[rows[-1], first_eta] = 100
    image[rows[:-1], first_eta] = 20
    image[(first_row - 1) % NUM_PHI, :] = 20
    image[first_row, first_eta] = 20
    for j in range(fan):
        eta = first_eta + 2 + 2 * j
        if eta < ne:
            image[first_row, eta] = 20
    return image


# DIRECTED CONVERGENCE IMAGES

def seam_boundaries():
    """Row pairs (before, after) that meet at a pass's seam, once each."""
    pairs = []
    for p, start in enumerate(SWEEP_BREAKS, 1):
        other = (start - 1) % NUM_PHI if p % 2 else (start + 1) % NUM_PHI
        pair = tuple(sorted((start, other), key=lambda r: (r - start - 36) % NUM_PHI))
        if pair not in pairs:
            pairs.append(pair)
    return pairs


def straddle_line(ne, boundary, span, eta, seed_low, level=20, seed=100):
    """Column crossing the seam between boundary rows, seeded at one end."""
    low, high = boundary
    image = np.zeros((NUM_PHI, ne))
    rows = [(low - span + 1 + k) % NUM_PHI for k in range(2 * span)]
    image[rows, eta] = level
    image[rows[0] if seed_low else rows[-1], eta] = seed
    return image


def straddle_hook(ne, boundary, span, eta, join_low, level=20, seed=100, other=60):
    """Two columns joined at one end and seeded at the other, across the seam, so the higher
    label crosses the seam twice."""
    low, high = boundary
    image = np.zeros((NUM_PHI, ne))
    rows = [(low - span + 1 + k) % NUM_PHI for k in range(2 * span)]
    image[rows, eta] = level
    image[rows, eta + 2] = level
    image[rows[0] if join_low else rows[-1], eta + 1] = level
    seed_row = rows[-1] if join_low else rows[0]
    image[seed_row, eta + 2] = seed
    image[seed_row, eta] = other
    return image


def column_line(ne, first, last, seed_row, eta=20, level=20, seed=100):
    image = np.zeros((NUM_PHI, ne))
    image[first:last + 1, eta] = level
    image[seed_row, eta] = seed
    return image


def deadline_snake(ne, extra_rows=0, first_eta=2):
    """Five columns over rows 31 to 57, whose last column the queue fills by a chain of pops.

    The chain's last raising pop issues in the last issue cycle. One more row leaves the event
    unconverged by exactly that row."""
    return snake(ne, 5, 31, 27 + extra_rows, first_eta)


def convergence_images(ne):
    images = []
    for boundary in seam_boundaries():
        images.append(straddle_line(ne, boundary, 6, 5, True))
        images.append(straddle_line(ne, boundary, 6, 9, False))
        images.append(straddle_hook(ne, boundary, 5, 14, False))
        images.append(straddle_hook(ne, boundary, 6, 20, True))
    images.append(column_line(ne, 0, 53, 53))
    images.append(column_line(ne, 0, 53, 53, eta=0))
    images.append(column_line(ne, 0, 53, 53, eta=ne - 1))
    images.append(side_fan(ne, 5, 10))
    images.append(side_fan(ne, 5, 17))
    images.append(deadline_snake(ne))
    images.append(deadline_snake(ne, extra_rows=1))
    return images


def deadline_images(ne, count):
    """Back-to-back events that all run the queue to its deadline, every third one unconverged."""
    images = []
    for i in range(count):
        first_eta = 2 + (3 * i) % (ne - 12)
        images.append(deadline_snake(ne, extra_rows=int(i % 3 == 2), first_eta=first_eta))
    return images


def queue_event(rng, ne):
    style = rng.integers(0, 3)
    if style == 0:
        columns = int(rng.integers(3, 8))
        image = snake(ne, columns, int(rng.integers(8, 30)), int(rng.integers(3, 16)),
                      int(rng.integers(0, ne - 2 * columns + 1)))
    elif style == 1:
        image = side_fan(ne, int(rng.integers(2, 10)), int(rng.integers(1, 25)))
    else:
        image = snake(ne, 5, int(rng.integers(8, 30)), int(rng.integers(4, 12)),
                      int(rng.integers(0, ne - 10)))
        band = image[:, :] > 0
        # Widen the last column into a band so that its turn row has many candidates
        last = np.flatnonzero(band.any(axis=0)).min()
        rows = np.flatnonzero(band[:, last])
        width = int(rng.integers(2, 6))
        image[rows[0] + 1:rows[-1] + 1, max(0, last - width):last] = 20
    image = np.maximum(image, np.minimum(carpet(rng, ne, mean=0.3, forward=0.0), 4))
    return tower_words(rng, image)


def overflow_event(rng, ne):
    image = carpet(rng, ne, mean=0.8)
    target = int(rng.choice([60, 63, 64, 65, 66, 80, 100, 140, 200]))
    sites = [(p, e) for p in range(0, NUM_PHI, 2) for e in range(0, ne, 2)]
    order = rng.permutation(len(sites))[:target]
    for i in order:
        p, e = sites[i]
        image[p, e] = int(rng.integers(60, 400))
    image = np.where(image > 20, image, np.minimum(image, 5))
    return tower_words(rng, image)


def saturation_event(rng, ne):
    image = carpet(rng, ne)
    sat = np.zeros(image.shape, dtype=bool)
    random_showers(rng, image, 2 + rng.poisson(2), energy_mean=1500.0)
    for _ in range(rng.integers(1, 5)):
        phi = int(rng.integers(0, NUM_PHI))
        eta = int(rng.integers(0, ne))
        style = rng.integers(0, 4)
        if style == 0:
            sat[phi, eta] = True
            image[phi, eta] = rng.integers(0, 8192)
        elif style == 1:
            image[phi, eta] = rng.integers(7000, 8192)
        elif style == 2:
            # Block of full-scale towers, E above 65535
            rows = np.arange(phi, phi + 3) % NUM_PHI
            image[rows, max(0, eta - 1):eta + 2] = 8191
            sat[rows, max(0, eta - 1):eta + 2] = rng.random() < 0.5
        else:
            # Saturated tower in a ridge far from the seed
            image[phi, max(0, eta - 8):eta + 1] = np.maximum(image[phi, max(0, eta - 8):eta + 1],
                                                             20)
            image[phi, eta] = 300
            sat[phi, max(0, eta - 7)] = True
    return tower_words(rng, image, sat)


def far_event(rng, ne):
    image = carpet(rng, ne, mean=0.8)
    image = np.minimum(image, 6)
    for _ in range(rng.integers(1, 4)):
        phi = int(rng.integers(0, NUM_PHI))
        level = int(rng.integers(12, 35))
        style = rng.integers(0, 3)
        if style == 0:
            # Comb: one spine row and teeth in the next row
            image[phi, :] = level
            teeth = (phi + 1) % NUM_PHI
            image[teeth, ::2] = level
            image[phi, int(rng.integers(0, ne))] = int(rng.integers(80, 300))
        elif style == 1:
            # Long strip with seeds near its ends
            lo = int(rng.integers(0, ne // 2))
            hi = int(rng.integers(lo + 6, ne))
            rows = np.arange(phi, phi + int(rng.integers(1, 4))) % NUM_PHI
            image[rows, lo:hi] = level
            image[rows[0], lo] = int(rng.integers(80, 300))
            if rng.random() < 0.6:
                image[rows[-1], hi - 1] = int(rng.integers(80, 300))
        else:
            # Ladder of rungs joined at one side
            rungs = np.arange(phi, phi + 12, 2) % NUM_PHI
            rail = np.arange(phi, phi + 11) % NUM_PHI
            image[rail, 0] = level
            for r in rungs:
                image[r, 0:int(rng.integers(5, ne))] = level
            image[rail[int(rng.integers(0, len(rail)))], 0] = int(rng.integers(80, 300))
    return tower_words(rng, image)


# QUEUE OVERFLOW

def turn_unit(image, row, first_eta, last_eta, level=20, seed=100):
    """Seed, bridge two rings on and an upper run from four rings on, over one tower between
    seed and bridge and a wide run from one ring past the bridge.

    The seed's label reaches the lower tower in pass 2, the bridge in pass 3 and the wide run in
    pass 4, so every tower of the wide run under the upper run is a queue candidate, and the upper
    run takes the label only through pops."""
    upper = (row + 1) % NUM_PHI
    image[upper, first_eta] = seed
    image[upper, first_eta + 2] = level
    image[upper, first_eta + 4:last_eta + 1] = level
    image[row, first_eta + 1] = level
    image[row, first_eta + 3:last_eta + 1] = level


def candidate_ladder(ne, units, first_row=1, bands=None):
    """Turn units every third row, in eta bands given as (first eta, last eta, row offset)."""
    image = np.zeros((NUM_PHI, ne))
    for first_eta, last_eta, offset in bands or [(0, ne - 1, 0)]:
        for k in range(units):
            row = first_row + offset + 3 * k
            if row + 1 < NUM_PHI:
                turn_unit(image, row, first_eta, last_eta)
    return image


def overflow_ladders(ne):
    half = ne // 2
    return {
        "ladder": candidate_ladder(ne, 24),
        "ladder_up": candidate_ladder(ne, 24, first_row=2),
        "ladder_down": candidate_ladder(ne, 24, first_row=0),
        "two_bands": candidate_ladder(ne, 24, bands=[(0, half - 1, 0), (half + 1, ne - 1, 1)]),
        "ladder_8": candidate_ladder(ne, 8),
        "ladder_12": candidate_ladder(ne, 12),
        "ladder_20": candidate_ladder(ne, 20),
        "one_unit": candidate_ladder(ne, 1, first_row=0),
        "two_units": candidate_ladder(ne, 2, first_row=0),
        "four_units": candidate_ladder(ne, 4, first_row=0),
        "deadline": deadline_snake(ne),
    }


def random_ladder(rng, ne):
    if ne >= 24 and rng.random() < 0.5:
        split = int(rng.integers(8, ne - 8))
        bands = [(0, split - 1, 0), (split + 1, ne - 1, int(rng.integers(0, 3)))]
    else:
        bands = [(int(rng.integers(0, 2)), ne - 1 - int(rng.integers(0, 2)), 0)]
    units = int(rng.integers(6 if ne >= 24 else 18, 25))
    image = candidate_ladder(ne, units, int(rng.integers(0, 3)), bands)
    return np.maximum(image, np.minimum(carpet(rng, ne, mean=0.3, forward=0.0), 4))


# SEED ROWS

SEED_FILL = (16, 41)  # mask towers that are never seeds and never enter the density


def row_capacity(ne):
    """Most seeds one row can hold: every other ring."""
    return (ne + 1) // 2


def pick(rng, slots, count, how):
    slots = list(slots)
    if count >= len(slots):
        return slots
    if how == "first":
        return slots[:count]
    if how == "last":
        return slots[-count:]
    return sorted(int(e) for e in rng.choice(slots, count, replace=False))


def separated(rows):
    """True when no two seeds are neighbours, phi wrapping."""
    taken = {(p % NUM_PHI, e) for p, etas in rows.items() for e in etas}
    for p, e in taken:
        for dp in (-1, 0, 1):
            for de in (-1, 0, 1):
                if (dp or de) and ((p + dp) % NUM_PHI, e + de) in taken:
                    return False
    return True


def seed_image(rng, ne, rows, background="empty", equal=False):
    """Seeds at the listed rings of each row, and their positions in raster order.

    Every other tower is zero, a mask tower next to a seed (skirt) or a mask tower everywhere
    (fill). Fill towers are at most SEED_THR, so they are never seeds, and at least PU_CUT, so
    every density stays zero and the seeds keep the ET they are given."""
    if not separated(rows):
        raise ValueError("two seeds of a seed-row image are neighbours")
    positions = sorted({(p % NUM_PHI, int(e)) for p, etas in rows.items() for e in etas})
    image = np.zeros((NUM_PHI, ne))
    if background == "fill":
        image[:] = rng.integers(*SEED_FILL, size=image.shape)
    elif background == "skirt":
        for p, e in positions:
            lo, hi = max(0, e - 1), min(ne, e + 2)
            image[np.ix_(np.arange(p - 1, p + 2) % NUM_PHI, np.arange(lo, hi))] = \
                rng.integers(*SEED_FILL, size=(3, hi - lo))
    value = int(rng.integers(41, 2000))
    for p, e in positions:
        image[p, e] = value if equal else int(rng.integers(41, 2000))
    return image, positions


def full_rows(rng, ne, first_row, rows, counts=None, how="random"):
    """Rows two apart, each with seeds on every other ring (count per row from counts)."""
    out = {}
    for k in range(rows):
        parity = int(rng.integers(0, 2))
        count = row_capacity(ne) if counts is None else counts[k % len(counts)]
        out[(first_row + 2 * k) % NUM_PHI] = pick(rng, range(parity, ne, 2), count, how)
    return out


def edge_rows(ne, first_row, rows):
    """Rows two apart with seeds on both eta edges, the full row first."""
    shapes = [list(range(0, ne - 3, 2)) + [ne - 1], [0, ne - 1], [0], [ne - 1],
              [0, 2, ne - 3, ne - 1], list(range(1, ne, 2))]
    return {(first_row + 2 * k) % NUM_PHI: shapes[k % len(shapes)] for k in range(rows)}


def burst(rng, ne, first_row, rows, count=None, how="random"):
    """Consecutive rows with seeds every fourth ring, offset by two from row to row."""
    out = {}
    for k in range(rows):
        slots = range(2 * ((first_row + k) % 2), ne, 4)
        n = len(slots) if count is None else count
        out[(first_row + k) % NUM_PHI] = pick(rng, slots, n, how)
    return out


def every_row(rng, ne, style):
    """A seed in every row: one on alternate eta edges, a full quarter pattern, or a random
    number of rings from the quarter pattern."""
    out = {}
    for p in range(NUM_PHI):
        slots = list(range(2 * (p % 2), ne, 4))
        if style == "edges":
            out[p] = [0] if p % 2 == 0 else [ne - 1]
        elif style == "quarter":
            out[p] = slots
        else:
            out[p] = pick(rng, slots, int(rng.integers(1, len(slots) + 1)), "random")
    return out


def scatter(rng, ne, rows, total):
    """Adds lone seeds at random places until the image holds total seeds."""
    rows = {p: list(etas) for p, etas in rows.items()}
    count = sum(len(etas) for etas in rows.values())
    while count < total:
        p = int(rng.integers(0, NUM_PHI))
        e = int(rng.integers(0, ne))
        trial = {**rows, p: sorted(set(rows.get(p, [])) | {e})}
        if len(trial[p]) > len(rows.get(p, [])) and separated(trial):
            rows = trial
            count += 1
    return rows


def first_seeds(rows, total):
    """Keeps the first total seeds in raster order."""
    out = {}
    left = total
    for p in sorted(rows):
        take = sorted(rows[p])[:left]
        if take:
            out[p] = take
        left -= len(take)
    return out


def last_seeds(rows, total):
    """Keeps the last total seeds in raster order."""
    flipped = first_seeds({NUM_PHI - 1 - p: [-e for e in etas] for p, etas in rows.items()},
                          total)
    return {NUM_PHI - 1 - p: sorted(-e for e in etas) for p, etas in flipped.items()}


def seed_rows_random(rng, ne):
    """One of the seed-row layouts at random, with a random total."""
    cap = row_capacity(ne)
    kind = int(rng.integers(0, 5))
    start = int(rng.integers(0, NUM_PHI))
    if kind == 0:
        counts = [int(c) for c in rng.integers(5, cap + 1, size=8)]
        rows = full_rows(rng, ne, start, int(rng.integers(3, 9)), counts)
    elif kind == 1:
        rows = edge_rows(ne, start, int(rng.integers(3, 13)))
    elif kind == 2:
        rows = {}
        for _ in range(int(rng.integers(1, 4))):
            first = int(rng.integers(0, NUM_PHI))
            trial = {**rows, **burst(rng, ne, first, int(rng.integers(3, 12)))}
            if separated(trial):
                rows = trial
    elif kind == 3:
        rows = every_row(rng, ne, ("edges", "quarter", "random")[int(rng.integers(0, 3))])
    else:
        rows = full_rows(rng, ne, start, int(rng.integers(2, 5)))
        rows = scatter(rng, ne, rows, sum(len(e) for e in rows.values())
                       + int(rng.integers(0, 30)))
    return rows


def seed_bursts_random(rng, ne):
    """One to three bursts of quarter rows or of full rows two apart."""
    cap = row_capacity(ne)
    span = -(-MAX_SEEDS // len(range(0, ne, 4)))
    rows = {}
    for _ in range(int(rng.integers(1, 4))):
        first = int(rng.integers(0, NUM_PHI))
        if rng.random() < 0.6:
            part = burst(rng, ne, first, int(rng.integers(2, 2 * span)))
        else:
            part = full_rows(rng, ne, first, int(rng.integers(2, 5)),
                             [int(c) for c in rng.integers(5, cap + 1, size=4)])
        trial = {**rows, **part}
        if not set(part) & set(rows) and separated(trial):
            rows = trial
    return rows


def random_calibration(rng, ne, spread=24, offsets=(-3, 2)):
    gain = rng.integers(0x100 - spread, 0x100 + spread + 1, size=(ne, 16))
    offset = rng.integers(offsets[0], offsets[1] + 1, size=(ne, 16))
    return gain, offset


GENERATORS = {
    "showers": showers_event,
    "occupancy": occupancy_event,
    "seam": seam_event,
    "plateaus": plateau_event,
    "serpentine": serpentine_event,
    "queue": queue_event,
    "overflow": overflow_event,
    "saturation": saturation_event,
    "far": far_event,
}
