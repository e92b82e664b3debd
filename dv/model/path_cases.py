import numpy as np

from . import registers as reg
from .build import ET_MAX, MAX_SEEDS, NUM_PHI, NUM_SEGMENTS, WEIGHT_SCALE
from .event import EventSettings, frame_beats, process_event
from .events import showers_event
from .link import MODE_CRC
from .slots import clean_slots
from .stimulus import LaneMod
from .sums import missing_components, polar

SAT = 1 << 13
FLOOR = 50  # lowest tower of a pyramid, above every default threshold


def blank(ne):
    return np.zeros((NUM_PHI, ne), dtype=np.int64)


def directed(sc, images):
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, len(images), sc.options.get("lock_bcid", 700),
                       images=[image.astype(np.uint16) for image in images])
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.finish(t0s[-1])


def evaluate(image, settings):
    return process_event(image.astype(np.int64), 0, settings)


def settings_with(ne, values, tower_mask=None, calibration=None):
    settings = EventSettings.identity(ne)
    for name, value in values.items():
        setattr(settings, name, value)
    if tower_mask is not None:
        settings.tower_mask = tower_mask
    for ring, (gain, offset) in (calibration or {}).items():
        settings.gain[ring, :] = gain
        settings.offset[ring, :] = offset
    return settings


# PYRAMIDS OF A SET TOTAL

def pyramid(image, phi, eta, rows, rings, total):
    """Towers falling by one count per Chebyshev step from a single peak at (phi, eta), over the
    given row and ring offsets, with the outermost ring lowered until the towers sum to total.
    Every tower but the peak has a higher neighbour, so the block holds one seed."""
    cells = [((phi + dp) % NUM_PHI, eta + de, max(abs(dp), abs(de)))
             for dp in rows for de in rings if 0 <= eta + de < image.shape[1]]
    outer = max(d for _, _, d in cells)
    values = {(p, e): ET_MAX - d for p, e, d in cells}
    excess = sum(values.values()) - total
    ring = [(p, e) for p, e, d in cells if d == outer]
    if excess < 0 or excess > sum(values[c] - FLOOR for c in ring):
        raise ValueError(f"total {total} out of reach of the block at ({phi}, {eta})")
    for cell in ring:
        cut = min(excess, values[cell] - FLOOR)
        values[cell] -= cut
        excess -= cut
    for (p, e), value in values.items():
        image[p, e] = value


def square(image, phi, eta, total):
    """The smallest square pyramid that reaches total."""
    for radius in range(1, 5):
        span = range(-radius, radius + 1)
        try:
            pyramid(image, phi, eta, span, span, total)
            return
        except ValueError:
            continue
    raise ValueError(f"no square pyramid holds {total}")


def band(image, first_row, rings, total):
    """The shortest pyramid of whole rows from first_row that reaches total."""
    for half in range(1, NUM_PHI // 2):
        try:
            pyramid(image, first_row + half, image.shape[1] // 2, range(-half, half + 1), rings,
                    total)
            return
        except ValueError:
            continue
    raise ValueError(f"no band from row {first_row} holds {total}")


# SORT KEYS ABOVE 16 BITS

# Pairs of totals, the lower one first in raster order, so that a key cut to the object's 16-bit
# et or to fewer bits than the full width ranks the pair the wrong way round. The equal pairs
# keep raster order.
SORT_ROWS = (3, 15, 27, 39, 51, 63)


def sort_images(ne):
    centre = ne // 2
    images = []
    for totals in ((65535, 65536, 30000, 30001, 70000, 70000),
                   (131071, 131073, 262143, 262145, 65537, 65537),
                   (100000, 73711, 204735, 140000, 9000, 9000)):
        image = blank(ne)
        for row, total in zip(SORT_ROWS, totals):
            square(image, row, centre, total)
        images.append(image)

    # Two clusters of the whole eta width either side of 2^22
    image = blank(ne)
    rings = range(-(ne // 2), ne - ne // 2)
    band(image, 0, rings, (1 << 22) - 3)
    band(image, 36, rings, (1 << 22) + 3)
    images.append(image)

    # A cluster of 9000 first in raster order, then one past the highest power of two that
    # the build's width allows below the whole detector
    image = blank(ne)
    square(image, 1, ne // 2, 9000)
    top = 1 << (23 if ne <= 16 else 24)
    band(image, 4, rings, top + 5)
    images.append(image)
    images += lattice_images(ne)
    return images


def lattice_images(ne):
    """Exactly 64 lone seeds three towers apart, all equal, then in four classes of ET that
    repeat in raster order, so that the sort meets many equal keys."""
    spots = [(phi, eta) for phi in range(0, NUM_PHI, 3) for eta in range(1, ne, 3)][:64]
    images = []
    for classes in (1, 4):
        image = blank(ne)
        for k, (phi, eta) in enumerate(spots):
            image[phi, eta] = 100 + k % classes
        images.append(image)
    return images


def check_sort(ne, images):
    settings = EventSettings.identity(ne)
    for number, image in enumerate(images):
        result = evaluate(image, settings)
        energies = [c.energy for c in result.clusters]
        labels = [c.label for c in result.clusters]
        if len(result.clusters) != len(result.seed_positions) or result.unconverged \
                or result.unclustered_et:
            raise ValueError(f"sort image {number}: one whole cluster per block expected")
        if number >= len(images) - 2:
            if len(result.clusters) != 64 or result.seed_overflow:
                raise ValueError(f"sort image {number}: 64 clusters expected")
            continue
        if labels == sorted(labels) or max(energies) <= 65535:
            raise ValueError(f"sort image {number}: raster order already gives the sort order")
        if max(j.energy for j in result.jets) <= 65535:
            raise ValueError(f"sort image {number}: no jet above 65535")


def sort_keys_case(sc, count):
    """Clusters and jets whose full-width E and J sit either side of 2^16, 2^17, 2^18 and 2^22
    in reverse raster order, a cluster past 2^23 (2^24 in the large build) after a small one,
    equal pairs above and below 65535, and 64 clusters of one ET or of four."""
    ne = sc.build.num_eta
    images = sort_images(ne)
    if count != len(images):
        raise ValueError(f"the sort images fill {len(images)} events, the case asks {count}")
    check_sort(ne, images)
    directed(sc, images)


# PILE-UP DENSITY AT ITS EDGES

def soft_rings(ne, cut, rng):
    """One ring per density edge at PU_CUT = cut: a single soft tower, two, three with a sum
    that the reciprocal truncates, every tower soft, none soft, saturated towers with small raw
    ET, masked towers, and soft counts whose sum is a multiple that the reciprocal cuts by one.
    Returns the raw image and the tower mask."""
    image = blank(ne)
    mask = np.zeros((NUM_PHI, ne), dtype=bool)
    soft = cut - 1
    hard = min(ET_MAX, cut)

    def ring(e, values):
        image[:, e] = values

    ring(0, [hard] * 71 + [soft])
    ring(1, [hard] * 70 + [soft, max(0, soft - 48)])
    ring(2, [min(ET_MAX, cut + 100)] * 69 + [soft // 2] * 3)
    ring(3, [soft] * NUM_PHI)
    ring(4, [hard] * NUM_PHI)
    ring(5, [SAT | 5] * 36 + [soft // 2] * 36)
    ring(6, [5000] * 35 + [soft // 2] * 35 + [hard, hard])
    mask[:35, 6] = True
    ring(7, [soft] * 71 + [ET_MAX])
    counts = (5, 7, 9, 11, 13, 36, 63, 72, 1, 2, 3, 6, 10, 12, 14, 17, 19, 23, 29, 31, 37, 41,
              43, 47, 53, 59, 61, 67, 68, 69, 70, 71)
    for e, n in zip(range(8, ne), counts):
        k = max(1, soft // 2)
        values = [hard] * (NUM_PHI - n) + [k] * n
        ring(e, list(rng.permutation(values)))
    return image, mask


# Rings whose calibration moves towers across PU_CUT: ring 3 up by one count (every soft
# tower of 199 becomes hard at a cut of 200), ring 4 halved (every hard tower becomes soft),
# ring 7 down by 50, and ring 12 times 42, which saturates in calibration.
PILEUP_CALIBRATION = {3: (0x100, 1), 4: (0x80, 0), 7: (0x100, -50), 12: (0x2A00, 0)}


def pileup_phases(ne, rng):
    full, full_mask = soft_rings(ne, ET_MAX, rng)
    full[:, 2] = ET_MAX - 1
    return [
        ({"pu_cut": 200}, [soft_rings(ne, 200, rng), soft_rings(ne, 200, rng)]),
        ({"pu_cut": ET_MAX}, [(full, full_mask), soft_rings(ne, 4000, rng)]),
        ({"pu_cut": 1}, [soft_rings(ne, 200, rng)]),
        ({"pu_cut": 0}, [soft_rings(ne, 200, rng)]),
    ]


def add_peaks(image, ne):
    """A few peaks above the subtracted rings, so that clusters and jets see the density."""
    for phi, eta, bump in ((10, 4, 900), (40, 2, 400), (25, 8, 3000), (60, ne - 1, 2500)):
        if not image[phi, eta] & SAT:
            image[phi, eta] = min(ET_MAX, int(image[phi, eta] & ET_MAX) + bump)


def check_pileup(ne, phases):
    densities = set()
    for values, events in phases:
        for image, mask in events:
            result = evaluate(image, settings_with(ne, values, mask, PILEUP_CALIBRATION))
            densities.update(int(r) for r in result.rho)
            if values["pu_cut"] >= 2 and not result.clusters:
                raise ValueError(f"pile-up phase {values}: no cluster over the density")
    if not {0, 8189, 8190}.issubset(densities):
        raise ValueError("pile-up phases miss a density edge")


def pileup_edges_case(sc, count):
    """Ring densities from one soft tower, two, three, all 72 and none, saturated and masked
    towers, the reciprocal's truncation and calibrations that move towers across the cut, at
    PU_CUT 200, 8191, 1 and 0. Lane 1 fails the second event and lane 0 the fourth, so their
    rings have no density."""
    ne = sc.build.num_eta
    phases = pileup_phases(ne, sc.rng)
    for _, events in phases:
        for image, _ in events:
            add_peaks(image, ne)
    check_pileup(ne, phases)
    mask_phase = [(values, [image for image, _ in events]) for values, events in phases]
    masks = [events[0][1] for _, events in phases]
    if any(not np.array_equal(m, masks[0]) for m in masks):
        raise ValueError("the pile-up phases need one tower mask")
    for phi, eta in zip(*np.nonzero(masks[0])):
        key = (int(phi), int(eta) >= 32)
        sc.masks[key] = sc.masks.get(key, 0) | (1 << (int(eta) % 32))
    for ring, (gain, offset) in PILEUP_CALIBRATION.items():
        for segment in range(NUM_SEGMENTS):
            sc.write(reg.cal_addr(ring, segment), gain | ((offset & 0xFFFF) << 16))
    phased_case(sc, count, mask_phase, {1: 1, 3: 0})


def phased_case(sc, count, phases, failures=None):
    """Each phase's settings are committed in the slot before its first event, the first
    phase's in the slot of the lock event. failures maps an event to a lane that fails it by a
    bad CRC."""
    failures = failures or {}
    images = [image.astype(np.uint16) for _, events in phases for image in events]
    if count != len(images):
        raise ValueError(f"the phases fill {len(images)} events, the case asks {count}")

    def mods(i):
        return [LaneMod(failures[i], 0, MODE_CRC, 0x10)] if i in failures else []

    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 700), mods, images=images)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = 1 << failures[i] if i in failures else 0
    first = 0
    for values, events in phases:
        cycle = (t0s[first - 1] if first else first_h + 1) + 35
        for name, value in values.items():
            sc.setting(name, value, at=cycle)
            cycle += 3
        sc.commit(at=cycle)
        first += len(events)
    sc.finish(t0s[-1])


# SPLIT, SHAPE AND ISOLATION

def split_image(ne):
    image = blank(ne)

    # Four equal seeds round a tower on the seam: rows 1 and 71 around row 0. The centre and
    # the two edge towers of row 0 go to the two lowest labels, those of row 1.
    for phi in (71, 1):
        image[phi, 3] = 100
        image[phi, 5] = 100
        image[phi, 4] = 20
    image[0, 3] = 20
    image[0, 5] = 20
    image[0, 4] = 30

    # Four seeds round a tower, the two higher ones equal and not first in raster order
    image[20, 10:13] = (100, 20, 120)
    image[21, 10:13] = (20, 30, 20)
    image[22, 10:13] = (120, 20, 100)

    # A seed whose towers all go to two higher seeds two towers away: E = 0, W = 0
    image[39, 7] = 100
    image[40, 5:8] = (50, 20, 20)
    image[41, 7] = 100

    # The same with seeds of 8191: the lower seed is second on one tower whose share floors to
    # 0 while its weight is 3264, so E = 0 and W is a tenth of a count
    image[44, 10] = 20
    image[43, 10] = 20
    image[44, 12] = ET_MAX
    image[45, 10:13] = (41, 20, 20)
    image[46, 12] = ET_MAX

    # Shape from non-mask neighbours: 128 E3 / E of 256 (clamped to 255), 254 and 327
    for phi, eta, seed, ring in ((30, 2, 64, [8] * 8), (30, 8, 64, [8] * 7 + [7]),
                                 (30, 13, 41, [8] * 8)):
        for k, (dp, de) in enumerate([(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1),
                                      (1, 0), (1, 1)]):
            image[phi + dp, eta + de] = ring[k]
        image[phi, eta] = seed

    # Equal seeds of one component far apart: the pool goes to the lower label, not to the
    # label that the component ends with. Once within a row, once across the seam.
    image[50, 1:10] = 20
    image[50, 1] = 100
    image[50, 9] = 100
    for phi in list(range(69, 72)) + [0, 1]:
        image[phi, 12] = 20
    image[68, 12] = 100
    image[2, 12] = 100

    # A line of full-scale towers from its seed, raw saturated only from the third tower on,
    # which is far: the cluster's sat bit comes from its pool alone
    image[55:58, 4] = ET_MAX
    image[58:60, 4] = SAT | 100

    # Thresholds and ties: ET 41 and 40 at SEED_THR 40, 9 and 8 at NBR_THR 8, equal towers
    # across the seam at eta 8 and at both eta edges
    image[8, 2] = 41
    image[8, 6] = 40
    image[8, 10] = 9
    image[8, 14] = 8
    image[71, 8] = 77
    image[0, 8] = 77
    image[12, 0] = 66
    image[12, 1] = 66
    image[12, ne - 2] = 66
    image[12, ne - 1] = 66
    return image


def isolation_image(ne):
    """Lone seeds whose ring between the 5x5 and the 9x9 box holds 16383, 16384, 32768 and
    65536 counts, and one just below the clamp."""
    image = blank(ne)
    centre = ne // 2
    for row, towers in ((4, [8191, 8191, 1]), (18, [8191, 8191, 2]),
                        (32, [8191, 8191, 8191, 8191, 4]), (46, [8191] * 8 + [8]),
                        (60, [8191, 8190, 1])):
        image[row, centre] = 200
        spots = [(-4, -4), (-4, 0), (-4, 4), (0, -4), (0, 4), (4, -4), (4, 0), (4, 4), (-3, 3)]
        for (dp, de), value in zip(spots, towers):
            image[row + dp, centre + de] = value
    return image


def window_image(ne):
    """Lone seeds in the corners of the detector, at row 0 on eta 0 and at row 36 on the top
    ring, with towers on both sides of the edges of the 3x3, 5x5 and 9x9 boxes, across the
    seam for the first."""
    image = blank(ne)
    for phi, eta, inward in ((0, 0, 1), (36, ne - 1, -1)):
        image[phi, eta] = 200
        for dp, de, value in ((-4, 0, 1000), (-5, 0, 3000), (4, 2, 500), (5, 2, 700),
                              (1, 4, 300), (1, 5, 900), (-2, 1, 20), (-3, 1, 30), (1, 1, 8),
                              (2, 1, 7)):
            image[(phi + dp) % NUM_PHI, eta + inward * de] = value
    return image


def order_image(ne):
    """Towers either side of SEED_THR 40 and NBR_THR 100, where a tower above the seed
    threshold but outside the mask is no seed."""
    image = blank(ne)
    for k, value in enumerate((41, 50, 100, 101, 150)):
        image[4 + 6 * k, 3] = value
    image[40, 8:10] = (150, 60)
    image[50, 8:10] = (120, 101)
    image[60, 8:10] = (99, 100)
    return image


def check_split(ne, images):
    settings = settings_with(ne, {"pu_cut": 0})
    first = evaluate(images[0], settings)
    if not any(c.energy == 0 and c.weight == 0 for c in first.clusters) \
            or not any(c.energy == 0 and 0 < c.weight < WEIGHT_SCALE for c in first.clusters):
        raise ValueError("split image: no cluster with E = 0 and W = 0, or none with E = 0 and "
                         "W below one count")
    shapes = {(c.phi, c.eta): c.shape for c in first.clusters}
    if [shapes.get(spot) for spot in ((30, 2), (30, 8), (30, 13))] != [255, 254, 255]:
        raise ValueError("split image: shape edges missed")
    line = [c for c in first.clusters if (c.phi, c.eta) == (55, 4)]
    if not line or not line[0].sat or line[0].energy > 65535:
        raise ValueError("split image: the far saturated line misses its sat bit")
    second = evaluate(images[1], settings)
    if not {16383, 16382}.issubset({c.iso for c in second.clusters}):
        raise ValueError("isolation image: iso edges missed")
    corners = {(c.phi, c.eta): (c.iso, c.shape) for c in evaluate(images[2], settings).clusters}
    if corners.get((0, 0)) != (1830, 133) or corners.get((36, ne - 1)) != (1830, 133):
        raise ValueError("window image: box edges missed")
    order = evaluate(images[3], settings_with(ne, {"pu_cut": 0, "nbr_thr": 100}))
    if sorted(c.energy for c in order.clusters) != [101, 150, 150, 221]:
        raise ValueError("threshold order image: seeds differ from the plan")


def split_ties_case(sc, count):
    """Towers with four candidate seeds on the seam and elsewhere, clusters with E = 0, shape
    and isolation at their clamps and box edges, pools of equal seeds, a sat bit from a pool
    alone, threshold and tie towers, then NBR_THR above SEED_THR."""
    ne = sc.build.num_eta
    images = [split_image(ne), isolation_image(ne), window_image(ne), order_image(ne)]
    check_split(ne, images)
    phases = [({"pu_cut": 0}, images[:3]),
              ({"nbr_thr": 100}, [images[3], showers_event(sc.rng, ne)])]
    phased_case(sc, count, phases)


# CENTROIDS OF CLUSTERS ROUND THE WHOLE RING

def ring_image(ne, seed_row, blob_rows, blob_value, seed_eta=0):
    """One column round the whole ring falling by one count a row from a single seed, with a
    block on the far side whose towers fall by one count a ring away from the column. The phi
    offsets reach -36 and 35, so the phi moment sums large terms of both signs."""
    image = blank(ne)
    for dp in range(-35, 37):
        image[(seed_row + dp) % NUM_PHI, seed_eta] = ET_MAX - abs(dp)
    side = 1 if seed_eta == 0 else -1
    for row in blob_rows:
        for k in range(1, ne):
            image[row % NUM_PHI, seed_eta + side * k] = blob_value - k
    return image


def ring_images(ne):
    return [ring_image(ne, 0, range(30, 43), 8000),
            ring_image(ne, 71, range(33, 40), 8000, ne - 1),
            ring_image(ne, 36, range(66, 72), 60),
            ring_image(ne, 5, range(38, 48), 8100, ne - 1)]


def check_rings(ne, images):
    settings = EventSettings.identity(ne)
    for number, image in enumerate(images):
        result = evaluate(image, settings)
        if len(result.clusters) != 1 or result.unconverged or result.unclustered_et:
            raise ValueError(f"ring image {number}: one cluster of every tower expected")


def ring_centroids_case(sc, count):
    """Single clusters round the whole ring with most of their weight opposite the seed."""
    ne = sc.build.num_eta
    images = ring_images(ne)
    check_rings(ne, images)
    images = [images[i % len(images)] for i in range(count)]
    directed(sc, images)


# PLATEAUS THAT CLOSE ROUND PHI

def even_ring(ne, eta, value=300):
    image = blank(ne)
    image[:, eta] = value
    return image


def closed_plateaus(ne):
    """Plateaus that close round phi or cross the seam, each with the seeds of the tie rule by
    raster order and the tower mask of its event."""
    middle = ne // 2
    events = [(np.full((NUM_PHI, ne), SAT, dtype=np.int64), [(0, 0)], None)]
    for eta in (0, middle, ne - 1):
        events.append((even_ring(ne, eta), [(0, eta)], None))

    # One tower a count above or below the rest of its ring, in the middle and at the seam
    for row, step, eta, seeds in ((36, 1, 3, [0, 36]), (71, 1, 3, [71]), (0, 1, 3, [0]),
                                  (1, 1, 3, [1]), (36, -1, ne - 4, [0, 37]),
                                  (71, -1, ne - 4, [0]), (0, -1, ne - 4, [1]),
                                  (1, -1, ne - 4, [0, 2])):
        image = even_ring(ne, eta)
        image[row, eta] += step
        events.append((image, [(phi, eta) for phi in seeds], None))

    # Plateaus over rows 70 to 1, one tower wide and over the three top rings. Seeds in rows
    # 70 and 71 would give the same frame as those in rows 70 and 0, so the second plateau has
    # a lower tower in row 2, which only the seed of row 0 reaches.
    seam_rows = [70, 71, 0, 1]
    image = blank(ne)
    image[seam_rows, middle] = 300
    events.append((image, [(0, middle), (70, middle)], None))
    image = blank(ne)
    image[np.ix_(seam_rows, range(ne - 3, ne))] = 300
    image[2, ne - 3] = 100
    events.append((image, [(0, ne - 3), (70, ne - 3)], None))

    # Two rings apart from each other
    image = even_ring(ne, 2, 400)
    image[:, ne - 3] = 250
    events.append((image, [(0, 2), (0, ne - 3)], None))

    # A saturated band two rings wide over every row, alone and with a ring of 8190 above it,
    # which shows the seed's eta in the cluster shape. Then both with the band's seam rows
    # masked.
    band = blank(ne)
    band[:, middle - 1:middle + 1] = SAT
    beside = band.copy()
    beside[:, middle + 1] = ET_MAX - 1
    mask = np.zeros((NUM_PHI, ne), dtype=bool)
    mask[[NUM_PHI - 1, 0], middle - 1:middle + 1] = True
    for row, tower_mask in ((0, None), (1, mask)):
        events += [(band, [(row, middle - 1)], tower_mask),
                   (beside, [(row, middle - 1)], tower_mask)]
    return events


def tie_moves(et, seeds):
    """Seed sets one tie away from the given one: a seed left out, moved to an equal neighbour,
    or joined by one."""
    ne = et.shape[1]
    moves = []
    for k, (phi, eta) in enumerate(seeds):
        others = seeds[:k] + seeds[k + 1:]
        moves.append(others)
        for dphi in (-1, 0, 1):
            for deta in (-1, 0, 1):
                near = ((phi + dphi) % NUM_PHI, eta + deta)
                if 0 <= near[1] < ne and near not in seeds and et[near] == et[phi, eta]:
                    moves.append(others + [near])
                    moves.append(seeds + [near])
    return moves


def check_closed(ne, events):
    """Every event must give its planned seeds, one cluster per seed and no unclustered ET."""
    for number, (image, seeds, mask) in enumerate(events):
        result = evaluate(image, settings_with(ne, {}, mask))
        if result.seed_positions != seeds or len(result.clusters) != len(seeds) \
                or result.unclustered_et or result.unconverged:
            raise ValueError(f"closed plateau {number}: seeds {result.seed_positions}, planned "
                             f"{seeds}, unclustered ET {result.unclustered_et}")


def unseen_moves(ne, events):
    """Seed sets one tie away from the plan that give the same frame."""
    unseen = []
    for number, (image, seeds, mask) in enumerate(events):
        settings = settings_with(ne, {}, mask)
        result = evaluate(image, settings)
        frame = frame_beats(result, 0, 0, 0, False, False)
        for other in tie_moves(result.sub_et, seeds):
            moved = process_event(image.astype(np.int64), 0, settings, seeds=other)
            if frame_beats(moved, 0, 0, 0, False, False) == frame:
                unseen.append((number, sorted(other)))
    return unseen


def closed_plateaus_case(sc, count):
    """Every tower saturated, even rings at both eta edges and inside, rings with one tower a
    count off, plateaus over rows 70 to 1, two rings, and a saturated band over every row,
    last with the band's seam rows masked."""
    ne = sc.build.num_eta
    events = closed_plateaus(ne)
    if count != len(events):
        raise ValueError(f"the closed plateaus fill {len(events)} events, the case asks {count}")
    check_closed(ne, events)
    images = [image.astype(np.uint16) for image, _, _ in events]
    t0s = clean_slots(sc, count, 900, images)
    for t0, (_, seeds, _) in zip(t0s, events):
        sc.seed_plan[t0] = seeds

    # Tower mask of the last events, committed in the slot before the first of them
    masks = [m is not None for _, _, m in events]
    first = masks.index(True)
    mask = events[first][2]
    if not all(masks[first:]) or any(not np.array_equal(m, mask) for _, _, m in events[first:]):
        raise ValueError("the closed plateaus mask their last events alone, all alike")
    cycle = t0s[first - 1] + 35
    for phi in np.flatnonzero(mask.any(axis=1)):
        for high in (False, True):
            bits = sum(1 << (eta % 32) for eta in np.flatnonzero(mask[phi])
                       if (eta >= 32) == high)
            if bits:
                sc.write(reg.mask_addr(int(phi), high), bits, at=cycle)
                cycle += 3
    sc.commit(at=cycle)
    sc.finish(t0s[-1])


# TIES ACROSS THE SEAM

SEAM_ETA = 10  # ring 10 and the four above it exist in both builds
MARKER = 30  # in the mask, below SEED_THR and not below PU_CUT


def lone_seeds(image, count):
    """Single towers two rows and two rings apart in rows 20 to 34, each a seed of its own."""
    cells = [(phi, eta) for phi in range(20, 36, 2) for eta in range(0, 16, 2)][:count]
    for cell in cells:
        image[cell] = 100
    return cells


def seam_ties(ne):
    """Patterns whose seeds change when they cross the phi seam, each next to the same pattern
    rotated away from it, with the seeds of the tie rule by raster order and the unclustered ET
    of the event."""
    e = SEAM_ETA
    events = []

    # Saturated column one tower wide
    for rows, seeds in (([70, 71, 0], [0, 70]), ([10, 11, 12], [10])):
        image = blank(ne)
        image[rows, e] = SAT
        events.append((image, [(phi, e) for phi in seeds], 0))

    # Band of three rings over eighteen rows. A seed in row 1 in place of row 0 would give the
    # same frame, so a marker tower two rings beyond the band in its last row enters the 9x9 box
    # of the seed in row 1 alone.
    for rows, seeds in ((list(range(60, 72)) + list(range(6)), [0, 60]),
                        (list(range(20, 38)), [20])):
        image = blank(ne)
        image[np.ix_(rows, range(e, e + 3))] = 300
        image[rows[-1], e + 4] = MARKER
        events.append((image, [(phi, e) for phi in seeds], MARKER))

    # Even ring with one dark tower
    for dark, seeds in ((36, [0, 37]), (0, [1])):
        image = even_ring(ne, e)
        image[dark, e] = 0
        events.append((image, [(phi, e) for phi in seeds], 0))

    # Equal pair. A seed on either tower gives the same cluster, so a marker tower four rows
    # after the pair enters the 9x9 box of the seed on the second tower alone.
    for rows, seed in (([71, 0], 0), ([10, 11], 10)):
        image = blank(ne)
        image[rows, e] = 300
        image[rows[1] + 4, e] = MARKER
        events.append((image, [(seed, e)], MARKER))

    # Equal diagonal pair beside a higher tower
    for first, seeds in ((71, [(1, e + 2)]), (10, [(10, e), (12, e + 2)])):
        image = blank(ne)
        image[first, e] = 300
        image[(first + 1) % NUM_PHI, e + 1] = 300
        image[(first + 2) % NUM_PHI, e + 2] = 400
        events.append((image, seeds, 0))

    # The saturated column among lone seeds, at 65 seeds across the seam and at 64 away from
    # it, then at 66 across the seam. The seeds in row 71 come last in raster order.
    for rows, column, tail in (([70, 71, 0], [0, 70], [14]), ([10, 11, 12], [10], [14]),
                               ([70, 71, 0], [0, 70], [12, 14])):
        image = blank(ne)
        image[rows, e] = SAT
        seeds = lone_seeds(image, 62)
        for eta in tail:
            image[71, eta] = 100
        seeds = sorted(seeds + [(phi, e) for phi in column] + [(71, eta) for eta in tail])
        unlabelled = seeds[MAX_SEEDS:]
        events.append((image, seeds, int(sum(image[cell] for cell in unlabelled))))
    return events


def check_seam(ne, events):
    """Every event must give its planned seeds, one cluster per labelled seed, the planned
    unclustered ET and the seed-overflow flag only past 64 seeds. No cluster reaches 65535, so
    the et fields of the frame and its unclustered ET add up to its total ET."""
    for number, (image, seeds, unclustered) in enumerate(events):
        result = evaluate(image, settings_with(ne, {}))
        clustered = sum(c.energy for c in result.clusters)
        if result.seed_positions != seeds or len(result.clusters) != min(len(seeds), MAX_SEEDS) \
                or result.seed_overflow != (len(seeds) > MAX_SEEDS) \
                or result.unclustered_et != unclustered or result.unconverged:
            raise ValueError(f"seam tie {number}: seeds {result.seed_positions}, planned {seeds}, "
                             f"unclustered ET {result.unclustered_et}, planned {unclustered}")
        if any(c.et != c.energy for c in result.clusters) \
                or clustered + result.unclustered_et != result.total_et:
            raise ValueError(f"seam tie {number}: ET {clustered} + {result.unclustered_et} "
                             f"against {result.total_et}")


def seam_ties_case(sc, count):
    """Saturated columns, bands, rings with a dark tower, equal pairs and diagonal pairs across
    the phi seam and away from it, and the saturated column at the seed limit."""
    ne = sc.build.num_eta
    events = seam_ties(ne)
    if count != len(events):
        raise ValueError(f"the seam ties fill {len(events)} events, the case asks {count}")
    check_seam(ne, events)
    images = [image.astype(np.uint16) for image, _, _ in events]
    t0s = clean_slots(sc, count, 950, images)
    for t0, (_, seeds, _) in zip(t0s, events):
        sc.seed_plan[t0] = seeds
    sc.finish(t0s[-1])


# MISSING-ET DIRECTIONS

def angle_branches(x, y):
    """The CORDIC branches that a vector takes: signs, swap, tie and the wrap of 1024."""
    u = x >> 6
    v = y >> 6
    if u == 0 and v == 0:
        return {"zero"} if x or y else set()
    tags = {f"u{(u > 0) - (u < 0)}", f"v{(v > 0) - (v < 0)}"}
    if abs(u) == abs(v):
        tags.add("diagonal")
    if abs(abs(u) - abs(v)) == 1:
        tags.add("near diagonal")
    magnitude, angle = polar(x, y)
    if magnitude == 0:
        tags.add("no magnitude")
    exact = np.arctan2(y, x) * 1024 / (2 * np.pi) % 1024
    if angle == 0 and exact > 512:
        tags.add("wrap")
    return tags


def direction_images(ne):
    """Towers at the axis and diagonal rows, and rows found by search that land on the wrap of
    the angle to 0 and on vectors below one CORDIC unit."""
    images = []
    for row in range(0, NUM_PHI, 9):
        image = blank(ne)
        image[row, 3] = 500 + row
        images.append(image)

    # Three towers 120 degrees apart leave X and Y of a few table units
    found = {}
    for value in range(1, 8):
        for first in range(24):
            for extra in ((0, 0, 0), (0, 0, 1), (1, 0, 0), (0, 1, 0)):
                rows = [0] * NUM_PHI
                for k in range(3):
                    rows[first + 24 * k] = value + extra[k]
                x, y = missing_components(rows)
                for tag in angle_branches(x, y) & {"zero", "no magnitude"}:
                    found.setdefault(tag, rows)

    # A small tower beside a large one, which turns the angle just below a full turn
    for value in range(100, 3000):
        rows = [0] * NUM_PHI
        rows[36] = value
        rows[35] = 1
        if "wrap" in angle_branches(*missing_components(rows)):
            found["wrap"] = rows
            break

    missing = {"zero", "no magnitude", "wrap"} - set(found)
    if missing:
        raise ValueError(f"no direction image found for {sorted(missing)}")
    for tag in sorted(found):
        image = blank(ne)
        for row, value in enumerate(found[tag]):
            image[row, 5] = value
        images.append(image)
    return images


def check_directions(ne, images):
    tags = set()
    settings = EventSettings.identity(ne)
    for image in images:
        result = evaluate(image, settings)
        tags |= angle_branches(result.met_x, result.met_y)
    needed = {"u1", "u-1", "u0", "v1", "v-1", "v0", "diagonal", "near diagonal", "wrap",
              "no magnitude", "zero"}
    if not needed.issubset(tags):
        raise ValueError(f"direction images miss {sorted(needed - tags)}")


def met_directions_case(sc, count):
    """Missing ET along both axes, on the four diagonals, one CORDIC unit beside a diagonal,
    on the wrap of the angle to 0, and vectors below one unit."""
    ne = sc.build.num_eta
    images = direction_images(ne)
    if count != len(images):
        raise ValueError(f"the direction images fill {len(images)} events, the case asks {count}")
    check_directions(ne, images)
    directed(sc, images)


# JET RANKING TIES

def tie_images(ne):
    """Sixteen equal lone towers nine apart: four more candidates than jets, ranked by phi and
    then eta. Once on rows from 0, once from row 4, so the seam rows are ranked first and last."""
    images = []
    for first, value in ((0, 300), (4, 300)):
        image = blank(ne)
        for k in range(8):
            for eta in (1, ne - 4):
                image[(first + 9 * k) % NUM_PHI, eta] = value
        images.append(image)

    # Sixteen candidates, eleven of 400 and five of 300: the 12th is the one on the seam row 0,
    # and the 13th is equal to it
    image = blank(ne)
    for k in range(8):
        image[9 * k, 1] = 400
        image[9 * k, ne - 4] = 400 if k < 4 else 300
    image[0, ne - 4] = 300
    images.append(image)
    return images


def row_images(ne):
    """Rows nine apart with towers five rings apart that rise along eta, which gives a jet
    candidate at the start of every plateau between two towers: seven in a row in the large
    build, three in the small one. The rows are equal, then offset by a count or two, then
    falling with phi. The last image starts the towers at eta 4, which moves every candidate
    into the next block of five rings."""
    images = []
    for first, offsets in ((0, [0] * 8), (0, [r % 3 for r in range(8)]),
                           (0, [7 - r for r in range(8)]), (4, [r % 2 for r in range(8)])):
        image = blank(ne)
        for r, row in enumerate(range(0, NUM_PHI, 9)):
            for k, eta in enumerate(range(first, ne, 5)):
                image[row, eta] = 101 + 10 * k + offsets[r]
        images.append(image)
    return images


def check_ties(ne, images):
    settings = EventSettings.identity(ne)
    for number, image in enumerate(images):
        result = evaluate(image, settings)
        if result.jet_candidates <= 12 or len(result.jets) != 12:
            raise ValueError(f"tie image {number}: fewer than 13 candidates")
    for number, image in enumerate(row_images(ne)):
        result = evaluate(image, settings)
        towers = np.count_nonzero(image[0]) or np.count_nonzero(image[9])
        if result.jet_candidates != 8 * (towers - 1):
            raise ValueError(f"row image {number}: {result.jet_candidates} candidates")


def jet_ties_case(sc, count):
    """Equal candidates beyond the 12th with the seam rows first and last, and rows of up to
    seven candidates each."""
    ne = sc.build.num_eta
    images = tie_images(ne) + row_images(ne)
    check_ties(ne, images[:3])
    images = [images[i % len(images)] for i in range(count)]
    directed(sc, images)


# RANDOM TIES

def tie_soup_event(rng, ne):
    """Towers drawn from a few values, so that seeds, shares, cluster energies and jet keys tie
    often. The occupancy and the share of seed values change from event to event."""
    occupancy = rng.uniform(0.05, 0.6)
    values = np.array([20, 41, 60, 100, ET_MAX, SAT | 7])
    weights = np.array([rng.uniform(1, 4), 1, 1, rng.uniform(0.5, 3), 0.1, 0.05])
    picks = rng.choice(values, size=(NUM_PHI, ne), p=weights / weights.sum())
    lit = rng.random((NUM_PHI, ne)) < occupancy
    return np.where(lit, picks, 0).astype(np.uint16)


def density_soup_event(rng, ne):
    """Rings of random soft and hard towers around PU_CUT 16, so that the densities vary from
    ring to ring and subtracted towers land on the mask and seed thresholds and on zero."""
    image = np.zeros((NUM_PHI, ne), dtype=np.int64)
    hard = np.array([16, 17, 20, 24, 41, 48, 60, 100, ET_MAX, SAT | 3])
    weights = np.array([3, 3, 3, 2, 2, 2, 1, 1, 0.05, 0.05])
    for eta in range(ne):
        soft = rng.uniform(0, 1)
        picks = rng.choice(hard, size=NUM_PHI, p=weights / weights.sum())
        low = rng.integers(0, int(rng.integers(1, 17)), size=NUM_PHI)
        image[:, eta] = np.where(rng.random(NUM_PHI) < soft, low, picks)
    return image.astype(np.uint16)


PATH_GENERATORS = {
    "tie_soup": tie_soup_event,
    "density_soup": density_soup_event,
}

PATH_CASES = {
    "sort_keys": sort_keys_case,
    "pileup_edges": pileup_edges_case,
    "split_ties": split_ties_case,
    "met_directions": met_directions_case,
    "jet_ties": jet_ties_case,
    "ring_centroids": ring_centroids_case,
    "closed_plateaus": closed_plateaus_case,
    "seam_ties": seam_ties_case,
}
