import numpy as np

from .build import ET_MAX, NUM_PHI, WEIGHT_SCALE
from .event import EventSettings, process_event
from .events import carpet, tower_words
from .slots import clean_slots

SAT = 1 << 13


# A SMALL SEED AMONG SHARED TOWERS

# Towers as (phi, eta, ET) of the large build, every other tower zero. The seed at (3, 39) gets
# E = 6 from shared towers only, and with four fraction bits its phi centroid came out 34
# against a float 35.31. The small build takes the same towers 24 rings lower.
SMALL_SEED_TOWERS = [
    (0, 35, 34), (0, 36, 26), (0, 37, 74), (0, 38, 57), (0, 39, 121),
    (1, 36, 75), (1, 37, 100), (1, 38, 70), (1, 39, 13),
    (2, 35, 80), (2, 36, 2474), (2, 37, 60), (2, 38, 27), (2, 39, 35),
    (3, 35, 11), (3, 36, 33), (3, 37, 71), (3, 39, 96),
    (4, 35, 84), (4, 36, 48), (4, 37, SAT | ET_MAX), (4, 38, 14), (4, 39, 47),
    (5, 35, 79), (5, 36, 109), (5, 37, 70), (5, 38, 16), (5, 39, 71),
    (6, 38, 29), (6, 39, 67),
    (7, 35, 54), (7, 36, 63), (7, 38, 9), (7, 39, 83),
    (71, 36, 29), (71, 37, 44), (71, 38, 51), (71, 39, 85),
]
SMALL_SEED = (3, 39)
SMALL_SEED_ENERGY = 6


def small_seed_image(ne):
    shift = ne - 40
    image = np.zeros((NUM_PHI, ne), dtype=np.int64)
    for phi, eta, word in SMALL_SEED_TOWERS:
        image[phi, eta + shift] = word
    return image


def small_seed_case(sc, count):
    """The event of SMALL_SEED_TOWERS alone. The model must give the seed its planned E and a
    weight of at least one count, so that the cluster is held to the centroid target."""
    if count != 1:
        raise ValueError(f"the case holds one event, the case file asks {count}")
    ne = sc.build.num_eta
    image = small_seed_image(ne)
    result = process_event(image, 0, EventSettings.identity(ne))
    seed = (SMALL_SEED[0], SMALL_SEED[1] + ne - 40)
    cluster = next((c for c in result.clusters if (c.phi, c.eta) == seed), None)
    if cluster is None or cluster.energy != SMALL_SEED_ENERGY or cluster.weight < WEIGHT_SCALE:
        raise ValueError(f"the seed at {seed} does not give a cluster of E {SMALL_SEED_ENERGY} "
                         "with a weight of at least one count")
    t0s = clean_slots(sc, 1, 1200, images=[image.astype(np.uint16)])
    sc.seed_plan[t0s[0]] = list(result.seed_positions)
    sc.finish(t0s[-1])


# RANDOM SHARED NEIGHBOURHOODS

# Every group places its seeds and then fills towers between NBR_THR and SEED_THR around them, so
# no filled tower becomes a seed.
FILL = (9, 41)
SMALL_SEED_ET = (41, 70)


def box(ne, phi, eta, reach):
    return [((phi + dphi) % NUM_PHI, eta + deta)
            for dphi in range(-reach, reach + 1) for deta in range(-reach, reach + 1)
            if 0 <= eta + deta < ne]


def fill(rng, image, spots, taken, density):
    for spot in spots:
        if spot not in taken and rng.random() < density:
            image[spot] = max(image[spot], rng.integers(*FILL))


def offset(rng, distance):
    """A step of Chebyshev length distance in a random direction."""
    while True:
        dphi, deta = (int(v) for v in rng.integers(-distance, distance + 1, size=2))
        if max(abs(dphi), abs(deta)) == distance:
            return dphi, deta


def centroid_event(rng, ne):
    """Small seeds beside large ones or between two of them, seeds of equal ET and dense blocks
    of shared towers, in groups spread over the rows. A small seed that ranks third on most of
    its towers can weigh less than one count."""
    image = np.minimum(carpet(rng, ne, mean=1.0, forward=0.0), 6)
    sat = np.zeros(image.shape, dtype=bool)
    groups = int(rng.integers(6, 12))
    rows = np.sort(rng.choice(NUM_PHI // 6, size=groups, replace=False)) * 6
    for row in rows:
        phi = int(row + rng.integers(0, 2))
        eta = int(rng.integers(0, ne))
        kind = int(rng.choice(4, p=(0.4, 0.2, 0.2, 0.2)))
        seeds = [(phi, eta)]
        if kind == 0:
            # Large seed with small ones at distance 2 or 3
            big = int(rng.integers(1000, ET_MAX + 1))
            if rng.random() < 0.2:
                big = ET_MAX
                sat[phi, eta] = True
            values = [big]
            for _ in range(int(rng.integers(1, 4))):
                dphi, deta = offset(rng, 2 if rng.random() < 0.75 else 3)
                seeds.append(((phi + dphi) % NUM_PHI, eta + deta))
                values.append(int(rng.integers(*SMALL_SEED_ET)))
        elif kind == 1:
            # Equal seeds at distance 2 to 4
            value = int(rng.integers(41, 3000))
            values = [value]
            for _ in range(int(rng.integers(1, 3))):
                dphi, deta = offset(rng, int(rng.integers(2, 5)))
                seeds.append(((phi + dphi) % NUM_PHI, eta + deta))
                values.append(value)
        elif kind == 3:
            # Small seed two towers from two large ones, third on most of its towers
            side = 1 if rng.random() < 0.5 else -1
            if rng.random() < 0.5:
                seeds += [((phi + 2) % NUM_PHI, eta), ((phi + 1) % NUM_PHI, eta + 2 * side)]
            else:
                seeds += [(phi, eta + 2), ((phi + 2 * side) % NUM_PHI, eta + 1)]
            values = [int(v) for v in rng.integers(1000, ET_MAX + 1, size=2)]
            values.append(int(rng.integers(*SMALL_SEED_ET)))
        else:
            # Dense block with a few seeds of any size
            values = [int(rng.integers(41, 2000))]
            for _ in range(int(rng.integers(2, 5))):
                dphi, deta = offset(rng, int(rng.integers(2, 4)))
                seeds.append(((phi + dphi) % NUM_PHI, eta + deta))
                values.append(int(rng.integers(41, 2000)))

        kept = {}
        for spot, value in zip(seeds, values):
            if 0 <= spot[1] < ne and all(max(abs((spot[0] - p + 36) % NUM_PHI - 36),
                                             abs(spot[1] - e)) >= 2 for p, e in kept):
                kept[spot] = value
        for spot, value in kept.items():
            image[spot] = value

        # Towers within reach of the first one or two seeds only, or of every seed
        if kind == 0 and rng.random() < 0.7:
            spots = box(ne, phi, eta, 2)
        elif kind == 3:
            spots = [s for spot in list(kept)[:2] for s in box(ne, *spot, 2)]
        else:
            spots = [s for spot in kept for s in box(ne, *spot, 2)]
        fill(rng, image, spots, kept, 0.9 if kind == 2 else float(rng.uniform(0.3, 0.9)))
    return tower_words(rng, image, sat)


CENTROID_CASES = {
    "small_seed_centroid": small_seed_case,
}
CENTROID_GENERATORS = {
    "centroid_mix": centroid_event,
}
