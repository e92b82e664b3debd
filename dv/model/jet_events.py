import numpy as np

from .build import ET_MAX, NUM_PHI
from .events import add_shower, carpet

SEAM_CENTRES = [68, 69, 70, 71, 0, 1, 2, 3, 4]
SAT = 0x2000


def pyramid(image, phi, eta, peak, slope, radius=6):
    """Towers falling linearly with Chebyshev distance, so the window sum peaks at the centre."""
    ne = image.shape[1]
    for dphi in range(-radius, radius + 1):
        for deta in range(-radius, radius + 1):
            e = eta + deta
            if 0 <= e < ne:
                value = peak - slope * max(abs(dphi), abs(deta))
                if value > 0:
                    image[(phi + dphi) % NUM_PHI, e] += value


def quiet(rng, ne, mean=0.4):
    return np.minimum(carpet(rng, ne, mean=mean, forward=0.0), 3)


def words(image, sat=None):
    out = np.clip(image, 0, ET_MAX).astype(np.int64)
    if sat is not None:
        out |= sat.astype(np.int64) * SAT
    return out.astype(np.uint16)


# SEAM

def seam_jet_event(rng, ne):
    """Peaked jets centred on the seam rows, isolated towers whose plateau crosses the seam."""
    style = int(rng.integers(0, 4))
    image = np.zeros((NUM_PHI, ne))
    if style == 0:
        image += quiet(rng, ne)
        for phi in rng.choice(SEAM_CENTRES, size=2, replace=False):
            pyramid(image, int(phi), int(rng.integers(2, ne - 2)), int(rng.integers(60, 160)),
                    int(rng.integers(8, 20)))
    elif style == 1:
        # Lone tower at phi q: the 9x9 plateau of equal sums spans q-4 to q+4 across the seam
        for eta in range(4, ne, 10):
            image[int(rng.integers(0, 9)), eta] = int(rng.integers(210, 2000))
    elif style == 2:
        # Flat block straddling the seam
        rows = np.arange(int(rng.integers(-5, 0)), int(rng.integers(1, 5))) % NUM_PHI
        lo = int(rng.integers(0, ne - 3))
        image[np.ix_(rows, np.arange(lo, min(ne, lo + int(rng.integers(1, 6)))))] = \
            int(rng.integers(20, 120))
    else:
        # Equal towers on both sides, the window sums meeting across the seam
        eta = int(rng.integers(0, ne))
        value = int(rng.integers(120, 900))
        gap = int(rng.integers(1, 9))
        first = int(rng.integers(NUM_PHI - 8, NUM_PHI))
        image[first, eta] = value
        image[(first + gap) % NUM_PHI, eta] = value
    return words(image)


def seam_sweep_event(rng, ne):
    """Peaked jets centred on seam rows, one per 13 rings, each on a different row."""
    image = quiet(rng, ne)
    etas = range(int(rng.integers(0, 4)), ne, 13)
    for phi, eta in zip(rng.permutation(SEAM_CENTRES), etas):
        pyramid(image, int(phi), eta, int(rng.integers(80, 200)), int(rng.integers(10, 25)))
    return words(image)


# ETA EDGES

def edge_jet_event(rng, ne):
    """Lone towers and peaked jets near both eta edges, half of the events on an empty
    background."""
    empty = rng.random() < 0.5
    image = np.zeros((NUM_PHI, ne)) if empty else quiet(rng, ne)
    for side in (0, 1):
        depth = int(rng.integers(0, 6))
        eta = depth if side == 0 else ne - 1 - depth
        phi = int(rng.integers(0, NUM_PHI))
        if rng.random() < 0.5:
            pyramid(image, phi, eta, int(rng.integers(60, 200)), int(rng.integers(8, 25)))
        else:
            image[phi, eta] += int(rng.integers(220, 3000))
    if not empty and rng.random() < 0.5:
        add_shower(image, rng.uniform(0, NUM_PHI), rng.choice([0.0, ne - 1.0]),
                   rng.uniform(500, 3000), 1.5, 1.5, reach=6)
    return words(image)


# PLATEAUS AND TIES

def jet_plateau_event(rng, ne):
    image = np.zeros((NUM_PHI, ne))
    style = int(rng.integers(0, 3))
    if style == 0:
        # Equal lone towers: equal J, ranked by phi then eta
        value = int(rng.integers(210, 1500))
        for _ in range(int(rng.integers(2, 6))):
            image[int(rng.integers(0, NUM_PHI)), int(rng.integers(0, ne))] = value
    elif style == 1:
        # Rectangles of equal towers, several centres with the same window sum
        for _ in range(int(rng.integers(1, 4))):
            phi = int(rng.integers(0, NUM_PHI))
            eta = int(rng.integers(0, ne - 1))
            height = int(rng.integers(1, 12))
            width = int(rng.integers(1, min(12, ne - eta) + 1))
            rows = np.arange(phi, phi + height) % NUM_PHI
            image[np.ix_(rows, np.arange(eta, eta + width))] = int(rng.integers(5, 60))
    else:
        # Two equal peaks nine towers apart and a ring filled around the phi axis
        eta = int(rng.integers(0, ne))
        phi = int(rng.integers(0, NUM_PHI))
        value = int(rng.integers(210, 800))
        image[phi, eta] = value
        image[(phi + 9) % NUM_PHI, eta] = value
        image[:, int(rng.integers(0, ne))] += int(rng.integers(1, 6))
    return words(image)


# SATURATION

def jet_saturation_event(rng, ne):
    image = quiet(rng, ne) if rng.random() < 0.5 else np.zeros((NUM_PHI, ne))
    sat = np.zeros((NUM_PHI, ne), dtype=bool)
    style = int(rng.integers(0, 4))
    eta = min(20, ne - 1)
    if style == 0:
        # Two saturated towers eight rows apart
        for phi in (20, 28):
            sat[phi, eta] = True
    elif style == 1:
        phi = int(rng.integers(0, NUM_PHI))
        gap = int(rng.integers(5, 12))
        e = int(rng.integers(0, ne))
        sat[phi, e] = True
        sat[(phi + gap) % NUM_PHI, e] = True
        pyramid(image, (phi + gap // 2) % NUM_PHI, e, 100, 12)
    elif style == 2:
        # Full-scale block, J above 65535
        phi = int(rng.integers(0, NUM_PHI))
        e = int(rng.integers(0, ne - 2))
        rows = np.arange(phi, phi + 3) % NUM_PHI
        image[np.ix_(rows, np.arange(e, e + 3))] = ET_MAX
        sat[np.ix_(rows, np.arange(e, e + 3))] = rng.random() < 0.5
    else:
        # One-sided saturated rows, missing ET clamped at 65535
        first = int(rng.integers(0, NUM_PHI))
        rows = np.arange(first, first + int(rng.integers(2, 8))) % NUM_PHI
        sat[rows, :] = True
    return words(image, sat)


# MANY CANDIDATES

def lone_sites(ne):
    """Towers 13 apart: neither plateau reaches the other's box of centres."""
    return [(phi, eta) for phi in range(0, 65, 13) for eta in range(0, ne, 13)]


def many_jets_event(rng, ne):
    """Lone towers 13 apart, so that none suppresses another: up to 20 candidates, ties in J."""
    image = quiet(rng, ne, mean=0.2)
    sites = lone_sites(ne)
    count = int(rng.integers(min(13, len(sites)), len(sites) + 1))
    levels = rng.integers(210, 600, size=count)
    levels[rng.random(count) < 0.4] = int(levels[0])
    for level, i in zip(levels, rng.permutation(len(sites))[:count]):
        image[sites[i]] += int(level)
    return words(image)


# HT AND JET THRESHOLD EDGES

def threshold_event(rng, ne, jet_thr=100, ht_thr=120):
    """Lone towers on an empty image, so J is the tower ET, on both sides of each edge."""
    image = np.zeros((NUM_PHI, ne))
    sat = np.zeros((NUM_PHI, ne), dtype=bool)
    sites = lone_sites(ne)
    if rng.random() < 0.75:
        values = [jet_thr, jet_thr + 1, ht_thr - 1, ht_thr, ht_thr + 1]
        values += [int(v) for v in rng.integers(jet_thr - 2, ht_thr + 3, size=3)]
        for value, i in zip(values, rng.permutation(len(sites))):
            image[sites[i]] = value
    else:
        # Saturated lone towers: HT clamps at 65535, and in the large build two stay out
        for i in rng.permutation(len(sites))[:14]:
            sat[sites[i]] = True
    return words(image, sat)


# LANE FAILURES

def lane_jet_event(rng, ne):
    """Peaked jets and lone towers on lane boundaries, for a case that fails one lane."""
    image = quiet(rng, ne)
    for boundary in rng.permutation(np.arange(4, ne, 4))[:3]:
        phi = int(rng.integers(0, NUM_PHI))
        eta = int(boundary) - int(rng.integers(0, 2))
        if rng.random() < 0.7:
            pyramid(image, phi, eta, int(rng.integers(60, 180)), int(rng.integers(8, 20)))
        else:
            image[phi, eta] += int(rng.integers(220, 2000))
    return words(image)


# BACKGROUND FOR MISSING ET

def balance_event(rng, ne):
    """Events whose missing ET is small against large row sums, where table rounding shows."""
    image = quiet(rng, ne, mean=1.0)
    sat = np.zeros((NUM_PHI, ne), dtype=bool)
    style = int(rng.integers(0, 6))
    if style == 0:
        # Rows mirrored at phi + 36: X = Y = 0 exactly
        image[36:] = image[:36]
    elif style == 1:
        image[:] = 0
    elif style == 2:
        image[int(rng.integers(0, NUM_PHI)), int(rng.integers(0, ne))] += int(rng.integers(1, 400))
    elif style == 3:
        # Three saturated rows 120 degrees apart: the float vector is zero
        first = int(rng.integers(0, 24))
        sat[[first, first + 24, first + 48], :] = True
    elif style == 4:
        # Saturated rows all round the circle with a few gaps
        sat[rng.random(NUM_PHI) < 0.8, :] = True
    else:
        # Three equal towers 120 degrees apart on an empty image: X and Y are the table rounding
        # residue, a few units of 2^-22 count, so the CORDIC entry shift meets values near zero
        image[:] = 0
        first = int(rng.integers(0, 24))
        value = int(rng.integers(1, 4))
        for k in range(3):
            image[first + 24 * k, int(rng.integers(0, ne))] = value
    return words(image, sat)


def jet_mix_event(rng, ne):
    """One of the jet event kinds above, drawn per event."""
    kinds = [seam_jet_event, seam_sweep_event, edge_jet_event, jet_plateau_event,
             jet_saturation_event, many_jets_event, lane_jet_event, balance_event]
    return kinds[int(rng.integers(0, len(kinds)))](rng, ne)


JET_GENERATORS = {
    "seam_jets": seam_jet_event,
    "seam_sweep": seam_sweep_event,
    "edge_jets": edge_jet_event,
    "jet_plateaus": jet_plateau_event,
    "jet_saturation": jet_saturation_event,
    "many_jets": many_jets_event,
    "thresholds": threshold_event,
    "balance": balance_event,
    "lane_jets": lane_jet_event,
    "jet_mix": jet_mix_event,
}
