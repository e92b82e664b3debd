import numpy as np

from .build import ET_MAX, NUM_PHI, WEIGHT_SCALE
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
# so the density stays zero. The shared patterns come from python3 -m dv.model.limit_search
# halves.
HALF_PATTERNS = [
    ("eta", [(0, 0, 46), (0, 1, 18)]),                                  # +4.5
    ("eta", [(0, 0, 46), (0, -1, 18)]),                                 # -4.5
    ("phi", [(0, 0, 46), (1, 0, 18)]),
    ("phi", [(0, 0, 46), (-1, 0, 18)]),
    ("both", [(0, 0, 108), (-1, -1, 20)]),                              # -2.5 in both
    ("both", [(0, 0, 5888), (1, 1, 2304)]),                             # +4.5 at full width
    ("phi", [(0, 0, 100), (1, 0, 42), (2, 0, 30), (3, 0, 20)]),         # +13.5, far tower
    ("phi", [(0, 0, 100), (-1, 0, 42), (-2, 0, 30), (-3, 0, 20)]),      # -13.5
    ("eta", [(0, 0, 93), (0, 1, 37), (0, 2, 163), (1, 1, 27)]),         # shared towers
    ("phi", [(0, 0, 91), (0, 1, 34), (0, 2, 165), (1, 1, 30)]),
    ("phi", [(0, 0, 91), (0, 1, 34), (0, 2, 165), (-1, 1, 30)]),
    ("eta_second", [(0, 0, 183), (0, 1, 40), (0, 2, 73), (1, 1, 24)]),  # lower seed of two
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


# JETS FIVE TOWERS FROM A SATURATED TOWER

# A saturated tower five rings below a jet centre in one row, and five rows before one across the
# seam. A tower of 8191 at the far side of each window and a small one between the saturated
# tower and the centre keep the jet on its centre, so the saturated tower lies just outside the
# window and the jet's sat bit stays clear with J far below 65535.
BESIDE_JETS = [(20, 5), (3, 12)]


def beside_saturation(ne):
    image = blank(ne)
    image[20, 0] = SAT
    image[20, [3, 5, 9]] = (50, 100, ET_MAX)
    image[21, 9] = 10
    image[70, 12] = SAT
    image[[73 % NUM_PHI, 75 % NUM_PHI, 79 % NUM_PHI], 12] = (50, 100, ET_MAX)
    image[79 % NUM_PHI, 13] = 10
    return image


# FULL ROWS OF JET CANDIDATES

# Rows whose keys peak every five rings, from python3 -m dv.model.limit_search rows and checked
# in the model: eight candidates from eta 0 and eight up to eta 39 in the large build. Four in a
# small-build row cannot all win at both eta edges (the search finds no such row), so the small
# build gets the most it allows, three, from eta 1 and from eta 4.
CANDIDATE_ROWS = {
    40: {20: [60, 60, 60, 60, 60, 0, 0, 0, 0, 61, 2, 2, 2, 1, 232, 0, 0, 0, 2, 62,
              1, 1, 1, 232, 1, 0, 0, 1, 62, 3, 0, 0, 1, 0, 234, 0, 0, 62, 3, 2],
         50: [18, 0, 0, 59, 0, 1, 1, 221, 1, 2, 14, 0, 60, 0, 0, 1, 220, 3, 3, 4,
              8, 61, 0, 0, 0, 220, 2, 5, 5, 6, 62, 0, 0, 0, 0, 60, 60, 60, 59, 61]},
    16: {20: [2, 2, 2, 2, 2, 290, 0, 0, 0, 1, 4, 0, 0, 0, 0, 295],
         50: [1, 0, 0, 0, 1, 297, 1, 0, 0, 0, 1, 0, 0, 2, 3, 294]},
}
CANDIDATE_ETAS = {40: {20: range(0, 40, 5), 50: range(4, 40, 5)},
                  16: {20: range(1, 16, 5), 50: range(4, 16, 5)}}


def candidate_rows(ne):
    image = blank(ne)
    for row, towers in CANDIDATE_ROWS[ne].items():
        image[row] = towers
    return image


def limit_phases(ne):
    """Settings and named events of each phase."""
    full = full_images(ne)
    empty = full["empty"]
    return [
        ({}, [("saturated", full["saturated"]), ("lattice", full["lattice"]),
              ("empty", empty), ("empty", empty), ("density", density_thresholds(ne)),
              ("halves", half_image(ne)), ("maximum", full["maximum"]), ("empty", empty),
              ("empty", empty), ("empty", empty), ("failed", failed_saturation(ne)),
              ("beside", beside_saturation(ne)), ("candidates", candidate_rows(ne))]),
        ({"seed_thr": ET_MAX}, [("unclustered", full["maximum"]),
                                ("unclustered", full["saturated"])]),
        ({"seed_thr": 40, "nbr_thr": ET_MAX}, [("unmasked", full["lattice"])]),
        ({"seed_thr": 0, "nbr_thr": 0, "jet_thr": 0, "ht_thr": 0},
         [("single", single_counts(ne))]),
    ]


def failed_event(phases):
    names = [name for _, events in phases for name, _ in events]
    return names.index("failed")


# PLAN CHECKS

def check_limits(ne, phases):
    """Each event must show the edge that it is built for in the model."""
    settings = EventSettings.identity(ne)
    failed = failed_event(phases)
    events = []
    for values, named in phases:
        for setting, value in values.items():
            setattr(settings, setting, value)
        for name, image in named:
            lane_fail = 1 << FAILED_LANE if len(events) == failed else 0
            events.append((name, process_event(image.astype(np.int64), lane_fail, settings)))
    top_bit = (NUM_PHI * ne * ET_MAX).bit_length()

    def fail(number, text):
        raise ValueError(f"limit event {number} ({events[number][0]}): {text}")

    def each(name):
        return [(number, result) for number, (kind, result) in enumerate(events) if kind == name]

    # Empty events two later reuse the full event's cluster bank, and eight later its stored
    # jets and sums
    for name, distances in (("saturated", (2, 8)), ("lattice", (2, 8)), ("maximum", (2,))):
        [(number, result)] = each(name)
        if not result.clusters or not result.jets:
            fail(number, "a full-scale event without clusters or jets")
        if any(events[number + later][0] != "empty" for later in distances):
            fail(number, "an event planned empty after it is not")
    for number, result in each("empty"):
        if result.clusters or result.jets or result.total_et:
            fail(number, "an empty event is not empty")

    [(number, result)] = each("density")
    if not all(result.rho[:CARPET_RINGS] > 0):
        fail(number, "a ring of the carpet has no density")
    if list(result.seed_positions) != DENSITY_SEEDS:
        fail(number, f"seeds {result.seed_positions}, built for {DENSITY_SEEDS}")
    if not all(result.final[spot] >= 0 for spot in DENSITY_LABELLED) \
            or any(result.final[spot] >= 0 for spot in DENSITY_UNLABELLED):
        fail(number, "a tower on NBR_THR or SEED_THR is labelled against the plan")
    if not all(result.mask[spot] for spot in ((5, 2), (40, 12))):
        fail(number, "a tower above NBR_THR is outside the mask")
    full = [c for c in result.clusters if (c.phi, c.eta) == (50, 8)]
    if result.sat_flag or full[0].sat or full[0].energy != ET_MAX - result.rho[8]:
        fail(number, "the raw 8191 tower is not subtracted as an unsaturated tower")

    [(number, result)] = each("halves")
    if result.rho.any():
        fail(number, "the centroid event has a density")
    clusters = {(c.phi, c.eta): c for c in result.clusters}
    signs = set()
    for (phi, eta), axis, towers in half_sites():
        if axis == "eta_second":
            phi, eta, axis = phi, eta + 2, "eta"
        cluster = clusters.get((phi, eta))
        if cluster is None:
            fail(number, f"no cluster at ({phi}, {eta})")
        moments = {"eta": [cluster.meta], "phi": [cluster.mphi],
                   "both": [cluster.meta, cluster.mphi]}[axis]
        if not all(on_half(m, cluster.weight) for m in moments):
            fail(number, f"the cluster at ({phi}, {eta}) is off the half in {axis}")
        if axis != "eta":
            signs.add(np.sign(cluster.mphi))
        if len(towers) == 4 and towers[-1][0] == 3 \
                and not result.far[(phi + 3) % NUM_PHI, eta]:
            fail(number, f"the far tower of ({phi}, {eta}) is not far")
    if signs != {-1, 1}:
        fail(number, "the phi halves miss a sign")
    if not {1139, 1148}.issubset({c.phi16 for c in result.clusters}):
        fail(number, "no centroid wraps below phi 0")

    # The pool must reach the leading seed, and a difference of +36 would move its centroid
    first, last = COLUMN_ROWS
    lead = clusters.get((first, COLUMN_ETA))
    pool = 20 * (last - first - 5)
    if lead is None or result.final[first, COLUMN_ETA] != result.final[last, COLUMN_ETA] \
            or lead.energy != COLUMN_SEEDS[0] + 40 + pool:
        fail(number, "the column's pool does not reach its leading seed")
    moved = lead.mphi + WEIGHT_SCALE * pool * NUM_PHI
    if (16 * first + (32 * moved + lead.weight) // (2 * lead.weight)) % (16 * NUM_PHI) \
            == lead.phi16:
        fail(number, "the column's centroid does not show the sign of the pool's phi difference")

    [(number, result)] = each("failed")
    if result.sat_flag or any(c.sat for c in result.clusters) \
            or any(j.sat for j in result.jets) or len(result.clusters) != 3 \
            or not any(abs(j.eta - 5) <= 4 for j in result.jets):
        fail(number, "saturation on the failed lane reaches the frame, or the clusters and jets "
                     "beside it are missing")

    [(number, result)] = each("beside")
    jets = {(j.phi, j.eta): j for j in result.jets}
    if not all(spot in jets and not jets[spot].sat and jets[spot].energy <= 65535
               for spot in BESIDE_JETS) or not result.sat_flag:
        fail(number, "a jet five towers from a saturated tower is missing or has its sat bit")

    # Each row alone gives exactly its planned centres, and together more than 12 candidates
    # in the large build
    [(number, result)] = each("candidates")
    for row, towers in CANDIDATE_ROWS[ne].items():
        image = blank(ne)
        image[row] = towers
        alone = process_event(image, 0, EventSettings.identity(ne))
        if sorted((j.phi, j.eta) for j in alone.jets) != \
                [(row, eta) for eta in CANDIDATE_ETAS[ne][row]]:
            fail(number, f"row {row} gives other jet centres than planned")
    planned = sum(len(etas) for etas in CANDIDATE_ETAS[ne].values())
    if result.jet_candidates != planned or len(result.jets) != min(12, planned):
        fail(number, f"{result.jet_candidates} jet candidates, built for {planned}")

    for number, result in each("unclustered") + each("unmasked"):
        if result.clusters or result.unclustered_et != result.total_et \
                or result.unclustered_et.bit_length() != top_bit:
            fail(number, f"unclustered ET {result.unclustered_et} is not the whole event at "
                         f"{top_bit} bits")
    for number, result in each("unmasked"):
        if result.mask.any():
            fail(number, "a tower is in the mask at NBR_THR 8191")

    [(number, result)] = each("single")
    if not any(c.energy == 1 for c in result.clusters) \
            or not any(j.energy == 1 for j in result.jets) or result.ht == 0:
        fail(number, "single counts at zero thresholds give no cluster, jet or HT")
    if not any(c.energy == 0 and c.sat and (c.phi, c.eta) == (60, 7) for c in result.clusters):
        fail(number, "the seed beside the saturated tower has no cluster with E = 0 and sat")


def data_limits_case(sc, count):
    """Full-scale and empty events at the distances at which the banks and the stored jets and
    sums are reused, thresholds on towers with a pile-up density, centroids on exact halves
    (negative, far and shared, across the seam), saturation on a failed lane only, jets five
    towers from a saturated one, full rows of jet candidates, unclustered ET of the whole
    detector at SEED_THR and NBR_THR 8191, and thresholds of zero."""
    ne = sc.build.num_eta
    phases = limit_phases(ne)
    check_limits(ne, phases)
    images = [(values, [image for _, image in events]) for values, events in phases]
    phased_case(sc, count, images, {failed_event(phases): FAILED_LANE})


LIMIT_CASES = {
    "data_limits": data_limits_case,
}
