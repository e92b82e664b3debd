#!/usr/bin/env python3
import os
import random
import sys
from fractions import Fraction

if not __debug__:
    sys.exit("gen.py: assertions are disabled (python3 -O or PYTHONOPTIMIZE), and the "
             "generator's checks rely on them")

NUM_PHI = 72
MAX_SEEDS = 64
ET_MAX = 8191
SEED_THR = 40
NBR_THR = 8
SLOT = 90
HALO = 4
DEADLINE = 606
FRAC = 32768  # centroid weight of one ET count
FAR_LABELS = 8  # far labels accumulated per row
BOUND_WEIGHT = 1600  # weight sum from which the centroid target holds
TAG_BITS = 125
SEQ_SHIFT = TAG_BITS - 16


def wrap(d):
    """Phi difference modulo 72 into -36 to 35."""
    d %= NUM_PHI
    return d - NUM_PHI if d >= NUM_PHI // 2 else d


class Event:
    def __init__(self, ne):
        self.ne = ne
        self.et = [[0] * ne for _ in range(NUM_PHI)]
        self.sat = [[0] * ne for _ in range(NUM_PHI)]
        self.own = None
        self.label = None
        self.name = ""
        self.nbr_thr = NBR_THR
        self.integer_differs = False  # the case needs the fraction bits
        self.needs_weightless = False  # a seed with W = 0
        self.needs_weight_only = False  # a seed with E = 0 and W above 0
        self.needs_partial_weight = False  # a seed with W from 1600 to below one count
        self.watch = None  # seed position whose cluster must be held to the float centroid

    def put(self, phi, eta, et, sat=False):
        if 0 <= eta < self.ne:
            phi %= NUM_PHI
            self.et[phi][eta] = ET_MAX if sat else min(ET_MAX, et)
            self.sat[phi][eta] = 1 if sat else 0

    def add(self, phi, eta, et):
        if 0 <= eta < self.ne:
            phi %= NUM_PHI
            if not self.sat[phi][eta]:
                self.et[phi][eta] = min(ET_MAX, self.et[phi][eta] + et)

    def get(self, phi, eta):
        if 0 <= eta < self.ne:
            return self.et[phi % NUM_PHI][eta]
        return 0

    def mask(self, phi, eta):
        return self.get(phi, eta) > self.nbr_thr


# SEEDS AND LABELS

def find_seeds(ev):
    """Own labels by the seed rule, raster order, first 64 kept."""
    own = [[None] * ev.ne for _ in range(NUM_PHI)]
    count = 0
    for phi in range(NUM_PHI):
        for eta in range(ev.ne):
            et = ev.get(phi, eta)
            if not (et > ev.nbr_thr and et > SEED_THR):
                continue
            # An earlier neighbour in raster order must be lower, a later one lower or equal
            beats = True
            for dphi in (-1, 0, 1):
                for deta in (-1, 0, 1):
                    if dphi == 0 and deta == 0:
                        continue
                    n = ev.get(phi + dphi, eta + deta)
                    if ((phi + dphi) % NUM_PHI, eta + deta) < (phi, eta):
                        beats = beats and n < et
                    else:
                        beats = beats and n <= et
            if beats:
                if count < MAX_SEEDS:
                    own[phi][eta] = count
                count += 1
    ev.own = own
    return count


def converged_labels(ev):
    """Every mask component takes the highest own label it contains."""
    ne = ev.ne
    seen = [[False] * ne for _ in range(NUM_PHI)]
    label = [[None] * ne for _ in range(NUM_PHI)]
    for phi in range(NUM_PHI):
        for eta in range(ne):
            if seen[phi][eta] or not ev.mask(phi, eta):
                continue
            stack = [(phi, eta)]
            seen[phi][eta] = True
            members = []
            while stack:
                p, e = stack.pop()
                members.append((p, e))
                for dp in (-1, 0, 1):
                    for de in (-1, 0, 1):
                        q, f = (p + dp) % NUM_PHI, e + de
                        if 0 <= f < ne and not seen[q][f] and ev.mask(q, f):
                            seen[q][f] = True
                            stack.append((q, f))
            best = None
            for p, e in members:
                if ev.own[p][e] is not None and (best is None or ev.own[p][e] > best):
                    best = ev.own[p][e]
            for p, e in members:
                label[p][e] = best
    ev.label = label


# MODEL

def model(ev, frac=FRAC):
    """Clusters of one event. frac = 1 gives the integer-share centroids for comparison."""
    ne = ev.ne
    seeds = {}
    for phi in range(NUM_PHI):
        for eta in range(ne):
            if ev.own[phi][eta] is not None:
                seeds[ev.own[phi][eta]] = (phi, eta)
    e_seed = {s: ev.et[p][e] for s, (p, e) in seeds.items()}
    f_seed = {s: ev.label[p][e] for s, (p, e) in seeds.items()}

    energy = {s: 0 for s in seeds}
    weight = {s: 0 for s in seeds}
    m_eta = {s: 0 for s in seeds}
    m_phi = {s: 0 for s in seeds}
    exact_w = {s: Fraction(0) for s in seeds}  # exact shares, for the float centroid
    exact_eta = {s: Fraction(0) for s in seeds}
    exact_phi = {s: Fraction(0) for s in seeds}
    sat = {s: False for s in seeds}
    far = [[False] * ne for _ in range(NUM_PHI)]

    # Split
    for phi in range(NUM_PHI):
        for eta in range(ne):
            f_t = ev.label[phi][eta]
            if f_t is None:
                continue
            et = ev.et[phi][eta]
            cands = []
            for s, (p, e) in seeds.items():
                if f_seed[s] == f_t and abs(wrap(phi - p)) <= 2 and abs(eta - e) <= 2:
                    cands.append(s)
            cands.sort(key=lambda s: (-e_seed[s], s))
            if not cands:
                far[phi][eta] = True
                continue
            if len(cands) == 1:
                parts = [(cands[0], et, frac * et, Fraction(et))]
            else:
                a, b = cands[0], cands[1]
                w_b = frac * et * e_seed[b] // (e_seed[a] + e_seed[b])
                part_b = w_b // frac
                exact_b = Fraction(et * e_seed[b], e_seed[a] + e_seed[b])
                parts = [(a, et - part_b, frac * et - w_b, et - exact_b), (b, part_b, w_b, exact_b)]
            for s, part, w, exact in parts:
                energy[s] += part
                weight[s] += w
                m_eta[s] += w * eta
                m_phi[s] += w * wrap(phi - seeds[s][0])
                exact_w[s] += exact
                exact_eta[s] += exact * eta
                exact_phi[s] += exact * wrap(phi - seeds[s][0])
                if ev.sat[phi][eta]:
                    sat[s] = True

    # Far records and pools
    # A row's far towers are merged by label, labels in the order of their first far tower from
    # eta 0 up. The first FAR_LABELS labels of a row reach their pools and the rest are dropped.
    pools = {}
    dropped_et = 0
    far_drop = False
    for phi in range(NUM_PHI):
        order = []
        towers = {}
        for eta in range(ne):
            if far[phi][eta]:
                f = ev.label[phi][eta]
                if f not in towers:
                    order.append(f)
                    towers[f] = []
                towers[f].append(eta)
        for index, f in enumerate(order):
            run = towers[f]
            et = sum(ev.et[phi][e] for e in run)
            if index >= FAR_LABELS:
                dropped_et += et
                far_drop = True
                continue
            pool = pools.setdefault(f, [0, 0, 0, False])
            pool[0] += et
            pool[1] += sum(ev.et[phi][e] * e for e in run)
            pool[2] += sum(ev.et[phi][e] * wrap(phi - seeds[f][0]) for e in run)
            pool[3] = pool[3] or any(ev.sat[phi][e] for e in run)

    # Pool receivers
    for f, pool in pools.items():
        carriers = [s for s in seeds if f_seed[s] == f]
        if carriers:
            receiver = min(carriers, key=lambda s: (-e_seed[s], s))
        else:
            receiver = f
        assert receiver in seeds, "pool without a receiving seed"
        energy[receiver] += pool[0]
        weight[receiver] += frac * pool[0]
        m_eta[receiver] += frac * pool[1]
        m_phi[receiver] += frac * (pool[2] + pool[0] * wrap(seeds[f][0] - seeds[receiver][0]))
        exact_w[receiver] += pool[0]
        exact_eta[receiver] += pool[1]
        exact_phi[receiver] += pool[2] + pool[0] * wrap(seeds[f][0] - seeds[receiver][0])
        sat[receiver] = sat[receiver] or pool[3]

    # Cluster properties
    def box(phi, eta, reach):
        return sum(ev.get(phi + dp, eta + de)
                   for dp in range(-reach, reach + 1) for de in range(-reach, reach + 1))

    # The float centroid in sixteenths, for clusters that the centroid target binds
    bound = {}
    for s, (p, e) in seeds.items():
        if weight[s] >= BOUND_WEIGHT * frac // FRAC and exact_w[s] > 0:
            bound[s] = (float(16 * exact_eta[s] / exact_w[s]),
                        float(16 * (p + exact_phi[s] / exact_w[s])))

    clusters = [(0, 0)] * MAX_SEEDS
    for s, (p, e) in seeds.items():
        big_e = energy[s]
        big_w = weight[s]
        if big_w == 0:
            eta16, phi16 = e * 16, p * 16
        else:
            eta16 = (32 * m_eta[s] + big_w) // (2 * big_w)
            phi16 = (16 * p + (32 * m_phi[s] + big_w) // (2 * big_w)) % 1152
        shape = 0 if big_e == 0 else min(255, 128 * box(p, e, 1) // big_e)
        iso = min(16383, box(p, e, 4) - box(p, e, 2))
        s_sat = sat[s] or big_e > 65535
        obj = (min(65535, big_e) | (eta16 << 16) | (phi16 << 26) | (shape << 37) | (iso << 45)
               | (int(s_sat) << 62) | (1 << 63))
        clusters[s] = (big_e, obj)

    total = sum(ev.et[p][e] for p in range(NUM_PHI) for e in range(ne))
    unclustered = sum(ev.et[p][e] for p in range(NUM_PHI) for e in range(ne)
                      if ev.label[p][e] is None) + dropped_et
    assert total == sum(c[0] for c in clusters) + unclustered
    return {"clusters": clusters, "count": len(seeds), "total": total,
            "unclustered": unclustered, "far_drop": far_drop,
            "empty": [s for s in seeds if energy[s] == 0],
            "weightless": [s for s in seeds if weight[s] == 0],
            "partial": [s for s in seeds if BOUND_WEIGHT * frac // FRAC <= weight[s] < frac],
            "float": bound}


# EVENT SHAPES

def cluster(ev, phi, eta, peak, rng=None, spread=2, sat=False):
    """A peak with a falling deposit around it."""
    for dp in range(-spread, spread + 1):
        for de in range(-spread, spread + 1):
            d = max(abs(dp), abs(de))
            if d == 0:
                continue
            value = peak // (3 * d)
            if rng is not None:
                value = max(0, value - rng.randrange(0, max(1, peak // 10)))
            ev.add(phi + dp, eta + de, value)
    ev.put(phi, eta, peak, sat)


def noise(ev, rng, level=NBR_THR):
    for phi in range(NUM_PHI):
        for eta in range(ev.ne):
            if rng.random() < 0.3:
                ev.add(phi, eta, rng.randrange(0, level + 1))


def ev_single(ne, rng):
    ev = Event(ne)
    ev.name = "single seeds"
    cluster(ev, 20, ne // 2, 300)
    cluster(ev, 40, 0, 150)
    cluster(ev, 55, ne - 1, 200, rng)
    ev.put(10, 3, 45)
    return ev


def ev_equal_share(ne, rng):
    ev = Event(ne)
    ev.name = "equal seeds sharing, mid and across the seam"
    for eta in range(6, 11):
        for phi in range(28, 33):
            ev.put(phi, eta, 30)
    ev.put(30, 6, 200)
    ev.put(30, 9, 200)
    for phi in (70, 71, 0, 1, 2):
        for eta in range(2, 7):
            ev.put(phi, eta, 25 + 5 * eta)
    ev.put(71, 4, 180)
    ev.put(1, 4, 180)
    ev.put(0, 4, 60)
    return ev


def ev_seam(ne, rng):
    ev = Event(ne)
    ev.name = "clusters wrapping the seam"
    cluster(ev, 0, 5, 400, rng, spread=3)
    cluster(ev, 71, ne - 4, 350, rng, spread=3)
    cluster(ev, 70, 1, 90, rng)
    cluster(ev, 2, ne // 2, 500, rng, spread=4)
    ev.put(68, ne // 2, 77)
    ev.put(3, 12 % ne, 66)
    ev.put(69, 3, 250)
    ev.put(1, 8, 20)
    return ev


def ev_seam_context(ne, rng):
    ev = Event(ne)
    ev.name = "seeds in rows 0..2 and 69..71 with deposits in rows 68..71 and 0..3"
    for phi, eta in ((0, 3), (1, 9), (2, 14), (69, 2), (70, 8), (71, 13)):
        cluster(ev, phi, eta % ne, 150 + 10 * eta, rng)
    for phi in (68, 3, 4, 67, 5):
        for eta in range(0, ne, 3):
            ev.add(phi, eta, rng.randrange(9, 30))
    noise(ev, rng)
    return ev


def ev_far(ne, rng):
    ev = Event(ne)
    ev.name = "far towers in multi-seed components"
    cluster(ev, 30, 5, 300, rng)
    cluster(ev, 30, 10, 250, rng)
    for eta in range(3, min(ne, 30)):
        ev.put(34, eta, 15 + eta)
    for phi in range(35, 45):
        ev.put(phi, 12 % ne, 20)
    cluster(ev, 60, ne - 3, 120, rng)
    for phi in range(61, 72):
        ev.put(phi, ne - 2, 12)
    for phi in range(0, 6):
        ev.put(phi, ne - 2, 14)
    return ev


def ev_many_records(ne, rng):
    """Far towers of one seed reach a row as separate teeth, and two labels share a row."""
    ev = Event(ne)
    ev.name = "more than two far records in a row"
    cluster(ev, 10, 2, 300, rng)
    for phi in range(13, 20):
        ev.put(phi, 2, 20)
    for eta in range(2, ne - 1):
        ev.put(20, eta, 20)
    for eta in range(4, ne - 1, 4):
        ev.put(21, eta, 15)
    half = ne // 2
    cluster(ev, 35, 2, 200, rng)
    cluster(ev, 35, half + 2, 250, rng)
    for eta in range(1, half - 2):
        ev.put(39, eta, 18)
        if eta % 4 == 2:
            ev.put(40, eta, 14)
    for eta in range(half + 1, ne - 1):
        ev.put(39, eta, 19)
        if eta % 4 == 0:
            ev.put(40, eta, 13)
    for phi in range(37, 39):
        ev.put(phi, 2, 22)
        ev.put(phi, half + 2, 22)
    return ev


def ev_three_records(ne, rng):
    """Rows with exactly three far records, kept, and rows with four, one dropped."""
    ev = Event(ne)
    ev.name = "three and four far records in a row"
    cluster(ev, 10, 1, 400, rng)
    cluster(ev, 10, ne - 2, 300, rng)
    for phi in range(13, 18):
        for eta in (1, ne - 2):
            ev.put(phi, eta, 25)
    for eta in range(1, ne - 1):
        ev.put(18, eta, 20)
    for eta in (1, 3, 5):
        ev.put(19, eta, 25 + eta)
    for eta in (0, 2, 4, 6):
        ev.put(20, eta, 20 + eta)
    return ev


def ev_orphan_pool(ne, rng):
    """Unconverged labels: seed a is raised to b, far towers keep label a."""
    ev = Event(ne)
    ev.name = "pool whose label no seed carries"
    cluster(ev, 20, 4, 300, rng)
    cluster(ev, 20, 9, 200, rng)
    for phi in range(23, 30):
        ev.put(phi, 4, 20)
    cluster(ev, 45, 6, 150, rng)
    find_seeds(ev)
    converged_labels(ev)
    a = ev.own[20][4]
    b = ev.own[20][9]
    assert a is not None and b is not None and a < b
    for phi in range(16, 31):
        for eta in range(ne):
            if ev.label[phi][eta] == b and phi >= 23:
                ev.label[phi][eta] = a
    ev.label[20][4] = b
    ev.name += f" (label {a})"
    return ev


def ev_saturated(ne, rng):
    ev = Event(ne)
    ev.name = "saturated towers"
    for phi in range(10, 13):
        for eta in range(4, 7):
            ev.put(phi, eta, ET_MAX, sat=True)
    for phi in range(13, 20):
        ev.put(phi, 5, ET_MAX, sat=True)
    cluster(ev, 40, ne // 2, 5000, rng)
    ev.put(41, ne // 2 + 1, ET_MAX, sat=True)
    ev.put(41, ne // 2, 3000)
    cluster(ev, 60, 2, 1000, rng)
    ev.put(65, 2, ET_MAX, sat=True)
    for phi in range(61, 65):
        ev.put(phi, 2, 200)
    return ev


def ev_dense(ne, rng, count=90):
    ev = Event(ne)
    ev.name = "dense, more than 64 seeds"
    for _ in range(count):
        cluster(ev, rng.randrange(NUM_PHI), rng.randrange(ne), rng.randrange(45, 900), rng,
                spread=rng.choice((1, 2)))
    noise(ev, rng, 20)
    return ev


def ev_grid_end(ne, rng):
    """64 seeds packed into the last rows, so the seed records arrive late."""
    ev = Event(ne)
    ev.name = "64 seeds in the last rows"
    rows = -(-64 // (ne // 2))
    first = 72 - 2 * rows
    for phi in range(first - 1, 72):
        for eta in range(ne):
            ev.put(phi, eta, 50)
    for phi in range(first, 72, 2):
        for eta in range(0, ne, 2):
            ev.put(phi, eta, 100 + rng.randrange(0, 3) * 50)
    return ev


def ev_zero_energy(ne, rng):
    """A weak seed ringed by four strong ones ranks third for every tower near it."""
    ev = Event(ne)
    ev.name = "seed with no energy of its own"
    ev.needs_weightless = True
    for phi in range(27, 34):
        for eta in range(7, 14):
            ev.put(phi, eta, 10)
    ev.put(30, 10, 50)
    ev.put(28, 10, 1000)
    ev.put(32, 10, 900)
    ev.put(30, 8, 800)
    ev.put(30, 12, 700)
    return ev


def ev_close_seeds(ne, rng):
    """Seeds of ET 99 and 100 two towers apart with thirteen towers of ET 1 around them."""
    ev = Event(ne)
    ev.name = "seeds 99 and 100 with towers of ET 1"
    ev.nbr_thr = 0
    ev.integer_differs = True
    for number, phi in enumerate((4, 16, 28, 40, 52, 70)):
        eta = 2 + rng.randrange(0, ne - 6)
        along_phi = number % 2 == 1
        second = (phi + 2, eta) if along_phi else (phi, eta + 2)
        rows = range(phi - 2, phi + (5 if along_phi else 3))
        columns = range(eta - 2, eta + (3 if along_phi else 5))
        places = [(p, e) for p in rows for e in columns
                  if (p, e) not in ((phi, eta), second) and 0 <= e < ne]
        for p, e in rng.sample(places, 13):
            ev.put(p, e, 1)
        ev.put(phi, eta, 99)
        ev.put(second[0], second[1], 100)
    return ev


def ev_low_shared(ne, rng):
    """Groups of weak seeds two or three towers apart on a carpet of weak towers."""
    ev = Event(ne)
    ev.name = "low-energy clusters with many shared towers"
    ev.integer_differs = True
    for group in range(4):
        phi0 = 6 + 17 * group
        eta0 = rng.randrange(0, max(1, ne - 8))
        for phi in range(phi0, phi0 + 7):
            for eta in range(eta0, eta0 + 8):
                ev.put(phi, eta, rng.randrange(9, 26))
        for dphi, deta in ((1, 1), (1, 3 + group % 2), (3, 2), (4, 5), (5, 1)):
            ev.put(phi0 + dphi, eta0 + deta, rng.randrange(41, 61))
    return ev


def ev_weight_only(ne, rng):
    """A weak seed beside two strong ones gets centroid weight but no integer share."""
    ev = Event(ne)
    ev.name = "seed with weight but no integer ET"
    ev.integer_differs = True
    ev.needs_weight_only = True
    for phi in range(38, 43):
        for eta in range(2, 9):
            ev.put(phi, eta, rng.randrange(9, 21))
    ev.put(40, 4, 1900)
    ev.put(40, 6, 2000)
    ev.put(40, 8, 41)
    return ev


def ev_partial_weight(ne, rng):
    """A seed of ET 41 with seeds of ET 8191 two towers above, below and to the right of it. Two
    of them outrank it on every tower near it except three towers to its left, where it shares
    with the seed above or below and weighs a fraction of a count."""
    ev = Event(ne)
    ev.name = "seed 41 with less than one count of weight"
    ev.needs_partial_weight = True
    phi, eta = 30, 8
    for dphi, deta in ((-1, 0), (1, 0), (0, 1), (0, -1)):
        ev.put(phi + dphi, eta + deta, 9)
    ev.put(phi - 1, eta - 2, 9)
    ev.put(phi + 1, eta - 2, 12)
    ev.put(phi - 2, eta - 1, 10)
    for dphi, deta in ((-2, 0), (2, 0), (0, 2)):
        ev.put(phi + dphi, eta + deta, ET_MAX)
    ev.put(phi, eta, 41)
    return ev


def ev_small_shares(ne, rng):
    """A seed of ET 96 at the top eta edge beside seeds of ET 8191, 2474, 121 and 71, whose
    cluster is made of many small second-rank shares up to two rows away."""
    ev = Event(ne)
    ev.name = "seed 96 of small shares beside seeds 8191 and 2474"
    ev.integer_differs = True
    towers = ((0, 35, 34), (0, 36, 26), (0, 37, 74), (0, 38, 57), (0, 39, 121), (1, 36, 75),
              (1, 37, 100), (1, 38, 70), (1, 39, 13), (2, 35, 80), (2, 36, 2474), (2, 37, 60),
              (2, 38, 27), (2, 39, 35), (3, 35, 11), (3, 36, 33), (3, 37, 71), (3, 39, 96),
              (4, 35, 84), (4, 36, 48), (4, 38, 14), (4, 39, 47), (5, 35, 79), (5, 36, 109),
              (5, 37, 70), (5, 38, 16), (5, 39, 71), (6, 38, 29), (6, 39, 67), (7, 35, 54),
              (7, 36, 63), (7, 38, 9), (7, 39, 83), (71, 36, 29), (71, 37, 44), (71, 38, 51),
              (71, 39, 85))
    shift = ne - 40  # the small build keeps the pattern at its top edge
    for phi, eta, et in towers:
        ev.put(phi, eta + shift, et)
    ev.put(4, 37 + shift, ET_MAX, sat=True)
    ev.watch = (3, 39 + shift)
    return ev


def ev_random(ne, rng):
    ev = Event(ne)
    ev.name = "random"
    for _ in range(rng.randrange(5, 30)):
        cluster(ev, rng.randrange(NUM_PHI), rng.randrange(ne), rng.randrange(45, 3000), rng,
                spread=rng.choice((1, 2, 3)), sat=rng.random() < 0.05)
    for _ in range(rng.randrange(0, 6)):
        phi, eta = rng.randrange(NUM_PHI), rng.randrange(ne)
        for _ in range(rng.randrange(3, 25)):
            phi += rng.choice((-1, 0, 1))
            eta = max(0, min(ne - 1, eta + rng.choice((-1, 0, 1))))
            ev.add(phi, eta, rng.randrange(9, 35))
    noise(ev, rng)
    return ev


def ev_label_columns(ne, rng):
    """Columns of far towers, one component each, with seeds that number them against eta order.

    A U-shaped component holds the first and the last column, so its label comes first in every
    row and again at the top of the row after all the others. The large build has more than eight
    far labels in these rows and drops the later ones; the small build has seven."""
    ev = Event(ne)
    ev.name = "far labels in columns"
    last = ne - 2 if ne % 2 == 0 else ne - 1
    for phi in range(8, 63):
        for eta in (0, last):
            ev.put(phi, eta, 12 + (phi * 7 + eta * 3) % 29)
    for eta in range(0, last + 1):
        ev.put(63, eta, 15 + eta % 7)
    ev.put(63, ne // 2 - 1, 140)
    inner = list(range(2, last, 2))
    for number, eta in enumerate(inner):
        for phi in range(8, 59):
            ev.put(phi, eta, 12 + (phi * 5 + eta * 11) % 29)
        seed_phi = 10 + ((len(inner) - number) * 7) % 47
        ev.put(seed_phi, eta, 100 + eta)
    return ev


def ev_label_block(ne, rng):
    """Unconverged labels set by hand on a block of far towers: rows with many labels, exactly
    eight, exactly nine, and two labels alternating from tower to tower."""
    ev = Event(ne)
    ev.name = "far labels set by hand, eight and nine in a row"
    per_row = max(1, ne // 3)
    count = min(MAX_SEEDS, ne + 4)
    for index in range(count):
        ev.put(48 + 3 * (index // per_row), 1 + 3 * (index % per_row), 60 + index)
    for phi in range(4, 41):
        for eta in range(ne):
            ev.put(phi, eta, 9 + (phi * 5 + eta * 7) % 30)
    find_seeds(ev)
    converged_labels(ev)
    labels = sorted({ev.own[p][e] for p in range(NUM_PHI) for e in range(ne)
                     if ev.own[p][e] is not None})
    assert len(labels) >= 16, ev.name
    order = labels[:]
    rng.shuffle(order)
    for phi in range(4, 41):
        kind = phi % 5
        for eta in range(ne):
            if kind == 0:
                f = order[eta % len(order)]
            elif kind == 1:
                f = order[(eta // 2) % 8]
            elif kind == 2:
                f = order[eta % 9]
            elif kind == 3:
                f = order[0] if eta % 2 == 0 else order[1]
            else:
                f = order[(eta // 3) % 7] if eta % 5 else order[8 + eta % 3]
            ev.label[phi][eta] = f
    return ev


def ev_label_order(ne, rng):
    """Hand labels that a saturating slot count or slots without a valid bit would get wrong: nine
    labels whose numbers OR together, label 0 beside empty slots, and label 0 as the ninth."""
    ev = Event(ne)
    ev.name = "far label order, label 0 and nine labels"
    per_row = max(1, ne // 3)
    for index in range(40):
        ev.put(42 + 3 * (index // per_row), 1 + 3 * (index % per_row), 50 + index)
    find_seeds(ev)
    converged_labels(ev)
    assert all(ev.own[42 + 3 * (i // per_row)][1 + 3 * (i % per_row)] == i for i in range(40))
    patterns = [
        {eta: f for eta, f in enumerate((1, 2, 4, 8, 16, 32, 3, 5, 6))},
        {3: 0, 5: 7, 10: 0, 11: 0},
        {eta: f for eta, f in enumerate((1, 2, 3, 4, 5, 6, 7, 8, 0, 0, 9, 1))},
        {0: 0, 2: 9, 4: 0, 6: 9},
    ]
    for phi in range(4, 36):
        pattern = patterns[phi % len(patterns)]
        for eta, f in pattern.items():
            if eta < ne:
                ev.put(phi, eta, 9 + (phi * 3 + eta * 5) % 30)
                ev.label[phi][eta] = f
    return ev


def ev_empty(ne, rng):
    ev = Event(ne)
    ev.name = "empty"
    return ev


# OUTPUT

def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


def hexw(value, bits):
    return format(value, "0{}x".format((bits + 3) // 4))


def write_build(outdir, ne, events, rng):
    os.makedirs(outdir, exist_ok=True)
    stim = []
    expect = []
    t0 = 40
    for number, (ev, delay_offset, readout_offset, gap) in enumerate(events):
        t0 += gap
        if ev.own is None:
            find_seeds(ev)
        if ev.label is None:
            converged_labels(ev)
        result = model(ev)
        if ev.integer_differs:
            assert model(ev, frac=1)["clusters"] != result["clusters"], ev.name
        if ev.needs_weightless:
            assert result["weightless"], ev.name
        if ev.needs_weight_only:
            assert set(result["empty"]) - set(result["weightless"]), ev.name
        if ev.needs_partial_weight:
            assert result["partial"], ev.name
            assert set(result["partial"]) <= set(result["float"]), ev.name
        if ev.watch is not None:
            watched = ev.own[ev.watch[0]][ev.watch[1]]
            assert watched in result["float"], ev.name
        tag = rng.getrandbits(TAG_BITS) & ~(0xFFFF << SEQ_SHIFT)
        tag |= (number & 0xFFFF) << SEQ_SHIFT

        for phi in range(NUM_PHI):
            towers = pack([(ev.sat[phi][e] << 13) | ev.et[phi][e] for e in range(ne)], 14)
            owns = pack([0 if ev.own[phi][e] is None else 64 | ev.own[phi][e]
                         for e in range(ne)], 7)
            stim.append((t0 + delay_offset + phi, "D {} {} {} {}".format(
                t0 + delay_offset + phi, phi, hexw(towers, 14 * ne), hexw(owns, 7 * ne))))
        rows = list(range(NUM_PHI - HALO, NUM_PHI)) + list(range(NUM_PHI)) + list(range(HALO))
        for index, phi in enumerate(rows):
            labels = []
            for e in range(ne):
                f = ev.label[phi][e]
                word = (int(ev.mask(phi, e)) << 7) | (0 if f is None else 64 | f)
                labels.append(word)
            cycle = t0 + readout_offset + index
            stim.append((cycle, "F {} {} {} {} {}".format(
                cycle, index, phi, hexw(pack(labels, 8), 8 * ne), hexw(tag, TAG_BITS))))

        expect.append("X {} {} {} {} {} {} {} {} {}".format(
            number, t0 + readout_offset, t0 + DEADLINE, result["count"], result["total"],
            result["unclustered"], int(result["far_drop"]), hexw(tag, TAG_BITS),
            ev.name.replace(" ", "_")))
        for s in range(MAX_SEEDS):
            full_et, obj = result["clusters"][s]
            bound = s in result["float"]
            eta_f, phi_f = result["float"].get(s, (0.0, 0.0))
            expect.append("C {} {} {} {} {:.6f} {:.6f}".format(
                s, full_et, hexw(obj, 64), int(bound), eta_f, phi_f))
        t0 += SLOT

    stim.sort(key=lambda item: item[0])
    with open(os.path.join(outdir, "stim.txt"), "w") as f:
        f.write("N {} {}\n".format(ne, len(events)))
        for _, line in stim:
            f.write(line + "\n")
        f.write("E {}\n".format(t0 + DEADLINE + 50))
    with open(os.path.join(outdir, "expect.txt"), "w") as f:
        for line in expect:
            f.write(line + "\n")


def build_events(ne, rng):
    early = (110, 412)
    late = (112, 428)
    shapes = [ev_single, ev_equal_share, ev_seam, ev_seam_context, ev_far, ev_many_records,
              ev_three_records, ev_orphan_pool, ev_saturated, ev_zero_energy, ev_close_seeds,
              ev_low_shared, ev_weight_only, ev_partial_weight, ev_small_shares, ev_label_columns, ev_label_block,
              ev_label_order, ev_empty]
    events = []
    for shape in shapes:
        events.append((shape(ne, rng), early[0], early[1], 0))
    for _ in range(4):
        events.append((ev_dense(ne, rng), early[0], early[1], 0))
    for _ in range(4):
        events.append((ev_random(ne, rng), early[0], early[1], 0))
    # The later readout offset needs one idle slot to avoid overlapping readouts.
    late_events = [ev_grid_end(ne, rng), ev_dense(ne, rng), ev_grid_end(ne, rng),
                   ev_dense(ne, rng, 120), ev_seam(ne, rng), ev_random(ne, rng),
                   ev_orphan_pool(ne, rng), ev_dense(ne, rng)]
    for index, ev in enumerate(late_events):
        events.append((ev, late[0], late[1], SLOT if index == 0 else 0))
    return events


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py <outdir>")
    outdir = sys.argv[1]
    for name, ne, seed in (("large", 40, 1), ("small", 16, 2)):
        rng = random.Random(seed)
        write_build(os.path.join(outdir, name), ne, build_events(ne, rng), rng)


if __name__ == "__main__":
    main()
