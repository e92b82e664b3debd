import numpy as np

from .build import ET_MAX, NUM_PHI
from .event import EventSettings, calibrate, failed_rings, process_event, subtract
from .path_cases import blank, phased_case

SAT = 1 << 13
CARPET = 12  # soft pile-up, below PU_CUT 16
CARPET_RINGS = 16  # rings that exist in both builds


# THRESHOLDS ON SUBTRACTED ET

# Towers given as their subtracted ET, on a soft carpet that leaves a density of 11 in each of
# the first 16 rings. The raw word adds the ring's density back.
DENSITY_TOWERS = {
    (5, 2): 40,                               # at SEED_THR, a mask tower and no seed
    (10, 2): 41,                              # one above, a seed
    (15, 2): 39,
    (25, 6): 100, (24, 6): 9, (26, 6): 8,     # growth across NBR_THR in phi
    (25, 5): 9, (25, 7): 8,                   # and in eta
    (40, 10): 100, (40, 11): 8, (40, 12): 9,  # a mask tower cut off by one at NBR_THR
    (60, 0): 41,                              # seed on the first ring
    (50, 8): ET_MAX,                          # raw 8191 without saturation, subtracted
    (60, 15): 40,                             # not a seed on ring 15
}
DENSITY_SEEDS = [(10, 2), (25, 6), (40, 10), (50, 8), (60, 0)]
DENSITY_LABELLED = [(24, 6), (25, 5)]
DENSITY_UNLABELLED = [(5, 2), (15, 2), (26, 6), (25, 7), (40, 11), (40, 12), (60, 15)]


def density_thresholds(ne):
    image = blank(ne)
    image[:, :CARPET_RINGS] = CARPET
    for spot in DENSITY_TOWERS:
        image[spot] = 16
    settings = EventSettings.identity(ne)
    et, sat = calibrate(image, settings)
    _, _, rho = subtract(et, sat, failed_rings(0, ne), settings.pu_cut)
    for (phi, eta), value in DENSITY_TOWERS.items():
        image[phi, eta] = min(ET_MAX, value + rho[eta])
    return image


# CENTROIDS ON EXACT HALVES

# Each pattern is a seed and its towers as (dphi, deta, ET), with the axis whose weighted mean
# lands exactly half way between two sixteenths of a tower. All towers sit at or above PU_CUT,
# so the density stays zero. The shared patterns were found by a search over the split.
HALF_PATTERNS = [
    ("eta", [(0, 0, 46), (0, 1, 18)]),                                  # +4.5
    ("eta", [(0, 0, 46), (0, -1, 18)]),                                 # -4.5
    ("phi", [(0, 0, 46), (1, 0, 18)]),
    ("phi", [(0, 0, 46), (-1, 0, 18)]),
    ("both", [(0, 0, 108), (-1, -1, 20)]),                              # -2.5 in both
    ("both", [(0, 0, 5888), (1, 1, 2304)]),                             # +4.5 at full width
    ("phi", [(0, 0, 100), (1, 0, 42), (2, 0, 30), (3, 0, 20)]),         # +13.5, far tower
    ("phi", [(0, 0, 100), (-1, 0, 42), (-2, 0, 30), (-3, 0, 20)]),      # -13.5
    ("eta", [(0, 0, 149), (0, 1, 20), (0, 2, 42), (1, 1, 17)]),         # shared towers
    ("phi", [(0, 0, 125), (0, 1, 17), (0, 2, 58), (1, 1, 37)]),
    ("phi", [(0, 0, 125), (0, 1, 17), (0, 2, 58), (-1, 1, 37)]),
    ("eta_second", [(0, 0, 96), (0, 1, 21), (0, 2, 44), (1, 1, 24)]),   # lower seed of two
]

# Patterns at the seam, placed at these rows: -4.5 from row 0 to 1148, -13.5 over rows 71 to
# 69 to 1139 and +4.5 from row 71 into row 0
SEAM_PATTERNS = [
    (0, "phi", [(0, 0, 46), (-1, 0, 18)]),
    (0, "phi", [(0, 0, 100), (-1, 0, 42), (-2, 0, 30), (-3, 0, 20)]),
    (71, "phi", [(0, 0, 46), (1, 0, 18)]),
]
HALF_RINGS = (2, 8, 13)
HALF_ROWS = range(6, 66, 7)

# A column of 20-count towers over rows 30 to 66 at eta 5, with the leading seed at row 30 and
# the seed of the final label at row 66. Its far towers form a pool that the leading seed takes
# 36 rows from the label's seed, where the phi difference wraps to -36.
COLUMN_ETA = 5
COLUMN_ROWS = (30, 66)
COLUMN_SEEDS = (200, 100)


def half_sites():
    """Seed positions with their pattern and axis."""
    sites = [((row, ring), axis, towers)
             for (axis, towers), (row, ring) in zip(
                 HALF_PATTERNS, [(r, e) for r in HALF_ROWS for e in HALF_RINGS])]
    for (row, axis, towers), ring in zip(SEAM_PATTERNS, HALF_RINGS):
        sites.append(((row, ring), axis, towers))
    return sites


def half_image(ne):
    image = blank(ne)
    for (phi, eta), _, towers in half_sites():
        for dphi, deta, value in towers:
            image[(phi + dphi) % NUM_PHI, eta + deta] = value
    first, last = COLUMN_ROWS
    image[first:last + 1, COLUMN_ETA] = 20
    image[[first, last], COLUMN_ETA] = COLUMN_SEEDS
    return image


def on_half(moment, weight):
    return weight > 0 and (32 * moment + weight) % (2 * weight) == 0


# EVENTS AT FULL SCALE AND EMPTY ONES

def full_images(ne):
    phi, eta = np.meshgrid(np.arange(NUM_PHI), np.arange(ne), indexing="ij")
    lattice = np.where((phi % 3 == 0) & (eta % 3 == 0), ET_MAX, 8100)
    return {
        "saturated": np.full((NUM_PHI, ne), SAT, dtype=np.int64),
        "maximum": np.full((NUM_PHI, ne), ET_MAX, dtype=np.int64),
        "lattice": lattice.astype(np.int64),
        "empty": blank(ne),
    }


def single_counts(ne):
    """Towers of one and two counts for thresholds of zero: a lone 1, an equal pair, 1 beside
    2, and a 1 at both eta edges. A seed of 1 two rings from a saturated seed in the same
    component is second on the saturated tower with a share of 0, so its cluster has E = 0 and
    the sat bit."""
    image = blank(ne)
    image[10, 5] = 1
    image[20, 5:7] = 1
    image[30, 5:7] = (1, 2)
    image[40, 0] = 1
    image[50, ne - 1] = 1
    image[60, 5] = SAT
    image[61, 6] = 1
    image[60, 7] = 1
    return image


# SATURATION ON A FAILED LANE

FAILED_LANE = 1  # rings 4 to 7
FAILED_EVENT = 10


def failed_saturation(ne):
    """Saturated towers on lane 1 only, inside the windows of jets and beside seeds on lanes 0
    and 2. The lane fails, so no flag, sat bit, label or density may come from them."""
    image = blank(ne)
    image[30, 5] = SAT | 100
    image[31, 6] = SAT | 3000
    image[50, 4:8] = SAT
    image[30, 9] = 500
    image[50, 3] = 300
    image[51, 8] = 300
    return image


def limit_phases(ne):
    full = full_images(ne)
    empty = full["empty"]
    return [
        ({}, [full["saturated"], full["lattice"], empty, empty, density_thresholds(ne),
              half_image(ne), full["maximum"], empty, empty, empty, failed_saturation(ne)]),
        ({"seed_thr": ET_MAX}, [full["maximum"], full["saturated"]]),
        ({"seed_thr": 40, "nbr_thr": ET_MAX}, [full["lattice"]]),
        ({"seed_thr": 0, "nbr_thr": 0, "jet_thr": 0, "ht_thr": 0}, [single_counts(ne)]),
    ]


# PLAN CHECKS

def check_limits(ne, phases):
    """Each event must show the edge that it is built for in the model."""
    settings = EventSettings.identity(ne)
    results = []
    for values, images in phases:
        for name, value in values.items():
            setattr(settings, name, value)
        for image in images:
            lane_fail = 1 << FAILED_LANE if len(results) == FAILED_EVENT else 0
            results.append(process_event(image.astype(np.int64), lane_fail, settings))
    top_bit = (NUM_PHI * ne * ET_MAX).bit_length()

    def fail(number, text):
        raise ValueError(f"limit event {number}: {text}")

    for number in (0, 1, 6):
        if not results[number].clusters or not results[number].jets:
            fail(number, "a full-scale event without clusters or jets")
    for number in (2, 3, 7, 8, 9):
        result = results[number]
        if result.clusters or result.jets or result.total_et:
            fail(number, "an empty event is not empty")

    result = results[4]
    if not all(result.rho[:CARPET_RINGS] > 0):
        fail(4, "a ring of the carpet has no density")
    if list(result.seed_positions) != DENSITY_SEEDS:
        fail(4, f"seeds {result.seed_positions}, built for {DENSITY_SEEDS}")
    if not all(result.final[spot] >= 0 for spot in DENSITY_LABELLED) \
            or any(result.final[spot] >= 0 for spot in DENSITY_UNLABELLED):
        fail(4, "a tower on NBR_THR or SEED_THR is labelled against the plan")
    if not all(result.mask[spot] for spot in ((5, 2), (40, 12))):
        fail(4, "a tower above NBR_THR is outside the mask")
    full = [c for c in result.clusters if (c.phi, c.eta) == (50, 8)]
    if result.sat_flag or full[0].sat or full[0].energy != ET_MAX - result.rho[8]:
        fail(4, "the raw 8191 tower is not subtracted as an unsaturated tower")

    result = results[5]
    if result.rho.any():
        fail(5, "the centroid event has a density")
    clusters = {(c.phi, c.eta): c for c in result.clusters}
    signs = set()
    for (phi, eta), axis, towers in half_sites():
        if axis == "eta_second":
            phi, eta, axis = phi, eta + 2, "eta"
        cluster = clusters.get((phi, eta))
        if cluster is None:
            fail(5, f"no cluster at ({phi}, {eta})")
        moments = {"eta": [cluster.meta], "phi": [cluster.mphi],
                   "both": [cluster.meta, cluster.mphi]}[axis]
        if not all(on_half(m, cluster.weight) for m in moments):
            fail(5, f"the cluster at ({phi}, {eta}) is off the half in {axis}")
        if axis != "eta":
            signs.add(np.sign(cluster.mphi))
        if len(towers) == 4 and towers[-1][0] == 3 and not result.far[(phi + 3) % NUM_PHI,
                                                                       eta]:
            fail(5, f"the far tower of ({phi}, {eta}) is not far")
    if signs != {-1, 1}:
        fail(5, "the phi halves miss a sign")
    if not {1139, 1148}.issubset({c.phi16 for c in result.clusters}):
        fail(5, "no centroid wraps below phi 0")

    # The pool must reach the leading seed, and a difference of +36 would move its centroid
    first, last = COLUMN_ROWS
    lead = clusters.get((first, COLUMN_ETA))
    pool = 20 * (last - first - 5)
    if lead is None or result.final[first, COLUMN_ETA] != result.final[last, COLUMN_ETA] \
            or lead.energy != COLUMN_SEEDS[0] + 40 + pool:
        fail(5, "the column's pool does not reach its leading seed")
    moved = lead.mphi + 16 * pool * NUM_PHI
    if (16 * first + (32 * moved + lead.weight) // (2 * lead.weight)) % (16 * NUM_PHI) \
            == lead.phi16:
        fail(5, "the column's centroid does not show the sign of the pool's phi difference")

    result = results[FAILED_EVENT]
    if result.sat_flag or any(c.sat for c in result.clusters) \
            or any(j.sat for j in result.jets) or len(result.clusters) != 3 \
            or not any(abs(j.eta - 5) <= 4 for j in result.jets):
        fail(FAILED_EVENT, "saturation on the failed lane reaches the frame, or the clusters and "
                           "jets beside it are missing")

    for number in (11, 12, 13):
        result = results[number]
        if result.clusters or result.unclustered_et != result.total_et \
                or result.unclustered_et.bit_length() != top_bit:
            fail(number, f"unclustered ET {result.unclustered_et} is not the whole event at "
                         f"{top_bit} bits")
    if results[13].mask.any():
        fail(13, "a tower is in the mask at NBR_THR 8191")

    result = results[14]
    if not any(c.energy == 1 for c in result.clusters) \
            or not any(j.energy == 1 for j in result.jets) or result.ht == 0:
        fail(14, "single counts at zero thresholds give no cluster, jet or HT")
    if not any(c.energy == 0 and c.sat and (c.phi, c.eta) == (60, 7) for c in result.clusters):
        fail(14, "the seed beside the saturated tower has no cluster with E = 0 and sat")


def data_limits_case(sc, count):
    """Full-scale and empty events at the distances at which the banks and the stored jets and
    sums are reused, thresholds on towers with a pile-up density, centroids on exact halves
    (negative, far and shared, across the seam), saturation on a failed lane only, unclustered
    ET of the whole detector at SEED_THR and NBR_THR 8191, and thresholds of zero."""
    ne = sc.build.num_eta
    phases = limit_phases(ne)
    check_limits(ne, phases)
    phased_case(sc, count, phases, {FAILED_EVENT: FAILED_LANE})


LIMIT_CASES = {
    "data_limits": data_limits_case,
}
