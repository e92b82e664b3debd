#!/usr/bin/env python3
"""Stimulus and expected jets for the jet finder unit test, from the Jets section of the
interface specification."""
import os
import random
import sys

import numpy as np

# The key layouts are shared stimulus. The model and the brute-force finder are imported only
# to cross-check the expectations below, which come from this file's own finder.
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
from dv.model.jet_check import brute_force_jets  # noqa: E402
from dv.model.jet_layouts import key_events  # noqa: E402
from dv.model.jets import find_jets as model_jets  # noqa: E402

NUM_PHI = 72
HALF = 4
SPAN = 2 * HALF + 1
ET_MAX = 8191
NUM_JETS = 12
OBJ_ET_MAX = 65535
REPLAY = list(range(NUM_PHI - 8, NUM_PHI)) + list(range(NUM_PHI)) + list(range(8))
SLOT = 90
DENSITY_LEAD = 2  # density valid two cycles before the first replay row
TAG_BITS = 125
SEQ_SHIFT = TAG_BITS - 16
JET_THR_SHIFT = 40
FIRST_ROW = 40


# MODEL

def window_sums(u, ne):
    """9x9 sums with phi modulo 72 and zeros beyond the eta edges."""
    padded = np.zeros((NUM_PHI, ne + 2 * HALF), dtype=np.int64)
    padded[:, HALF:HALF + ne] = u
    total = np.zeros((NUM_PHI, ne), dtype=np.int64)
    for dphi in range(-HALF, HALF + 1):
        rows = np.roll(padded, -dphi, axis=0)
        for deta in range(-HALF, HALF + 1):
            total += rows[:, HALF + deta:HALF + deta + ne]
    return total


def cross_sums(u, ne):
    """The centre's row and column inside the window, the centre counted once."""
    padded = np.zeros((NUM_PHI, ne + 2 * HALF), dtype=np.int64)
    padded[:, HALF:HALF + ne] = u
    total = -u.astype(np.int64)
    for offset in range(-HALF, HALF + 1):
        total += padded[:, HALF + offset:HALF + offset + ne]
        total += np.roll(u, -offset, axis=0)
    return total


def local_maxima(parts, ne):
    """Key parts compared in the given order, seed tie rule only where all are equal: strict
    towards lower phi and, in the centre row, lower eta."""
    padded = []
    for part in parts:
        grid = np.full((NUM_PHI, ne + 2 * HALF), -1, dtype=np.int64)
        grid[:, HALF:HALF + ne] = part
        padded.append(grid)
    peak = np.ones(parts[0].shape, dtype=bool)
    for dphi in range(-HALF, HALF + 1):
        for deta in range(-HALF, HALF + 1):
            if dphi == 0 and deta == 0:
                continue
            above = np.zeros(peak.shape, dtype=bool)
            equal = np.ones(peak.shape, dtype=bool)
            for part, grid in zip(parts, padded):
                other = np.roll(grid, -dphi, axis=0)[:, HALF + deta:HALF + deta + ne]
                above |= equal & (part > other)
                equal &= part == other
            if dphi < 0 or (dphi == 0 and deta < 0):
                peak &= above
            else:
                peak &= above | equal
    return peak


def find_jets(et, sat, rho, jet_thr):
    """Returns the ranked jets as (J, phi, eta, sat) tuples."""
    ne = et.shape[1]
    u = np.where(sat, ET_MAX, et).astype(np.int64)
    w = window_sums(u, ne)
    window_sat = window_sums(sat.astype(np.int64), ne) > 0
    row_bit = np.zeros((NUM_PHI, ne), dtype=np.int64)
    row_bit[:4] = 1
    peak = local_maxima((w, u, cross_sums(u, ne), row_bit), ne)
    area = np.array([9 * int(rho[max(0, e - HALF):min(ne, e + HALF + 1)].sum())
                     for e in range(ne)], dtype=np.int64)
    energy = np.maximum(0, w - area[None, :])
    phis, etas = np.nonzero(peak & (energy > jet_thr))
    ranked = sorted(zip((-energy[phis, etas]).tolist(), phis.tolist(), etas.tolist()))
    jets = []
    for neg, phi, eta in ranked[:NUM_JETS]:
        j = -neg
        jets.append((j, phi, eta, bool(window_sat[phi, eta]) or j > OBJ_ET_MAX))
    return jets, int(np.count_nonzero(peak & (energy > jet_thr)))


def jet_object(j, phi, eta, sat):
    return (1 << 63) | (int(sat) << 62) | (phi << 22) | (eta << 16) | min(OBJ_ET_MAX, j)


# EVENTS

class Event:
    def __init__(self, ne, name):
        self.ne = ne
        self.name = name
        self.et = np.zeros((NUM_PHI, ne), dtype=np.int64)
        self.sat = np.zeros((NUM_PHI, ne), dtype=bool)
        self.rho = np.zeros(ne, dtype=np.int64)
        self.jet_thr = 200
        self.gap = SLOT
        self.reset_at = None  # replay index at which a reset interrupts the event
        self.planned = None  # jet centres a directed event is built for

    def add(self, phi, eta, value):
        if 0 <= eta < self.ne:
            phi %= NUM_PHI
            if not self.sat[phi, eta]:
                self.et[phi, eta] = min(ET_MAX, self.et[phi, eta] + value)

    def saturate(self, phi, eta):
        if 0 <= eta < self.ne:
            phi %= NUM_PHI
            self.et[phi, eta] = ET_MAX
            self.sat[phi, eta] = True

    def shower(self, phi, eta, peak, ratio=0.5):
        """Energy falling by ratio per tower of Chebyshev distance, nonzero out to four."""
        for dphi in range(-HALF, HALF + 1):
            for deta in range(-HALF, HALF + 1):
                d = max(abs(dphi), abs(deta))
                self.add(phi + dphi, eta + deta, max(1, int(peak * ratio ** d)))


def columns(ne):
    """Eta columns far enough apart that showers on them do not meet in the maximum test."""
    return [4, 19, 34] if ne == 40 else [3]


def ev_seam_centres(ne, phis, rng):
    ev = Event(ne, "seam centres " + ",".join(str(p) for p in phis))
    for phi, eta in zip(phis, columns(ne)):
        ev.shower(phi, eta, rng.randrange(800, 3000))
    ev.rho[:] = rng.randrange(0, 4)
    return ev


def ev_seam_plateau(ne, rng):
    ev = Event(ne, "plateaus across the seam")
    cols = columns(ne)
    ev.add(71, cols[0], 900)
    ev.add(0, cols[0], 900)
    if len(cols) > 2:
        ev.add(2, cols[1], 700)
        ev.add(69, cols[2], 800)
        ev.add(4, cols[2], 650)
    else:
        ev.add(35, cols[0], 800)
    return ev


def ev_eta_edges(ne, rng):
    ev = Event(ne, "eta edges")
    ev.shower(10, 0, 2000)
    ev.shower(30, ne - 1, 1800)
    ev.shower(50, 1, 1500)
    ev.shower(66, ne - 2, 1500)
    ev.add(20, ne - 1, 600)
    ev.add(40, 0, 500)
    ev.rho[:] = np.array([rng.randrange(0, 6) for _ in range(ne)])
    return ev


def ev_plateaus(ne, rng):
    ev = Event(ne, "equal window-sum plateaus")
    # Single towers give flat windows, equal towers give equal jets ranked by position.
    for phi in (3, 23, 43, 63):
        for eta in columns(ne):
            ev.add(phi, eta, 400)
    # Equal showers five to eight towers apart
    ev.shower(13, columns(ne)[0], 1000)
    ev.shower(13, columns(ne)[0] + 5, 1000)
    ev.shower(33, columns(ne)[-1] + 4, 1000)
    ev.shower(40, columns(ne)[-1] + 4, 1000)
    return ev


def ev_saturated_pair(ne, rng):
    """Two saturated towers eight rows apart, each with energy on its outer side."""
    ev = Event(ne, "saturated towers eight rows apart")
    eta = 20 if ne == 40 else 8
    ev.saturate(20, eta)
    ev.saturate(28, eta)
    for deta in range(-HALF, HALF + 1):
        for phi in range(16, 20):
            ev.add(phi, eta + deta, 2000)
        for phi in range(29, 33):
            ev.add(phi, eta + deta, 2000)
        ev.add(24, eta + deta, 50)
    ev.jet_thr = 1000
    return ev


def ev_many(ne, rng, skip=0.0):
    """A lattice of showers ten towers apart, each its own jet."""
    ev = Event(ne, "more than 12 candidates")
    ev.jet_thr = 100
    start = rng.randrange(3)
    for phi in range(start, start + NUM_PHI - 10, 10):
        for eta in range(2, ne, 10):
            if rng.random() >= skip:
                ev.shower(phi, eta, rng.choice((900, 1000, 1000, 1100, 1200)), ratio=0.3)
    return ev


def ev_failed_lanes(ne, rng):
    ev = Event(ne, "zeroed lane rings")
    ev_random_fill(ev, rng)
    lanes = ne // 4
    failed = rng.sample(range(lanes), max(1, lanes // 3))
    for lane in failed:
        ev.et[:, 4 * lane:4 * lane + 4] = 0
        ev.sat[:, 4 * lane:4 * lane + 4] = False
        ev.rho[4 * lane:4 * lane + 4] = 0
    ev.name += " " + ",".join(str(lane) for lane in sorted(failed))
    return ev


def ev_random_fill(ev, rng):
    ne = ev.ne
    for _ in range(rng.randrange(3, 25)):
        ev.shower(rng.randrange(NUM_PHI), rng.randrange(ne), rng.randrange(50, 4000),
                  ratio=rng.choice((0.2, 0.4, 0.6)))
    noise = np.array([[rng.randrange(0, 12) for _ in range(ne)] for _ in range(NUM_PHI)])
    ev.et = np.minimum(ET_MAX, ev.et + noise)
    for _ in range(rng.choice((0, 0, 0, 1, 3))):
        ev.saturate(rng.randrange(NUM_PHI), rng.randrange(ne))
    ev.rho[:] = np.array([rng.randrange(0, 9) for _ in range(ne)])
    ev.jet_thr = rng.choice((0, 50, 200, 500, 2000))


def ev_random(ne, rng):
    ev = Event(ne, "random")
    ev_random_fill(ev, rng)
    return ev


def ev_threshold_edge(ne, rng):
    ev = Event(ne, "threshold edge")
    cols = columns(ne)
    ev.shower(15, cols[0], 1000)
    ev.shower(45, cols[-1] + 2, 1001)
    ev.rho[:] = 1
    jets, _ = find_jets(ev.et, ev.sat, ev.rho, 0)
    # The threshold equals the smaller jet, which is then not a candidate.
    ev.jet_thr = min(j for j, _, _, _ in jets)
    return ev


def ev_band(ne, rng):
    ev = Event(ne, "saturated band, full-scale sums")
    for phi in range(10, 31):
        for eta in range(ne):
            ev.saturate(phi, eta)
    ev.jet_thr = 0
    return ev


def ev_uniform(ne, rng):
    ev = Event(ne, "uniform in phi")
    ev.et[:, :] = 37
    ev.rho[:] = 2
    ev.jet_thr = 0
    return ev


def ev_dense_area(ne, rng):
    ev = Event(ne, "area above every window")
    ev.shower(30, ne // 2, 800)
    ev.rho[:] = 8191
    ev.jet_thr = 0
    return ev


def ev_empty(ne, rng):
    return Event(ne, "empty")


def ev_key(ne, number, words, planned):
    """One packed event of the peak key patterns, with its planned jet centres."""
    ev = Event(ne, "key patterns {}".format(number))
    ev.sat = (words & 0x2000) != 0
    ev.et = np.where(ev.sat, ET_MAX, words & ET_MAX).astype(np.int64)
    ev.jet_thr = 50
    ev.planned = planned
    return ev


def build_events(ne, rng):
    events = []
    seam = [68, 69, 70, 71, 0, 1, 2, 3, 4]
    per = len(columns(ne))
    for first in range(0, len(seam), per):
        events.append(ev_seam_centres(ne, seam[first:first + per], rng))
    events += [ev_seam_plateau(ne, rng), ev_eta_edges(ne, rng), ev_plateaus(ne, rng),
               ev_saturated_pair(ne, rng), ev_many(ne, rng), ev_many(ne, rng, 0.2),
               ev_failed_lanes(ne, rng), ev_failed_lanes(ne, rng), ev_threshold_edge(ne, rng),
               ev_band(ne, rng), ev_uniform(ne, rng), ev_dense_area(ne, rng), ev_empty(ne, rng)]
    for _ in range(16):
        events.append(ev_random(ne, rng))
    layout = np.random.default_rng(rng.randrange(1 << 30))
    for number, (words, planned) in enumerate(key_events(ne, layout)):
        events.append(ev_key(ne, number, words.astype(np.int64), planned))

    # Spacing: one slot, no idle cycle between replays, or idle slots
    for index, ev in enumerate(events):
        if index % 7 == 3:
            ev.gap = len(REPLAY)
        elif index % 5 == 4:
            ev.gap = SLOT + rng.randrange(1, 200)

    # A reset in the middle of an event, and traffic straight after it
    interrupted = ev_random(ne, rng)
    interrupted.name = "interrupted by reset"
    interrupted.reset_at = 37
    events.insert(len(events) // 2, interrupted)
    return events


# OUTPUT

def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= int(value) << (index * width)
    return word


def hexw(value, bits):
    return format(value, "0{}x".format((bits + 3) // 4))


def write_build(outdir, ne, events, rng):
    os.makedirs(outdir, exist_ok=True)
    stim = []
    expect = []
    first_row = FIRST_ROW
    number = 0
    checked = 0
    for ev in events:
        tag = rng.getrandbits(TAG_BITS) & ~(0xFFFF << SEQ_SHIFT) & ~(0xFFFF << JET_THR_SHIFT)
        tag |= (number & 0xFFFF) << SEQ_SHIFT
        tag |= (ev.jet_thr & 0xFFFF) << JET_THR_SHIFT
        number += 1

        stim.append((first_row - DENSITY_LEAD, 0, "D {} {}".format(
            first_row - DENSITY_LEAD, hexw(pack(ev.rho, 13), 13 * ne))))
        rows = len(REPLAY) if ev.reset_at is None else ev.reset_at
        for index in range(rows):
            phi = REPLAY[index]
            towers = pack([(int(ev.sat[phi, e]) << 13) | int(ev.et[phi, e]) for e in range(ne)],
                          14)
            stim.append((first_row + index, 1, "R {} {} {} {} {}".format(
                first_row + index, index, phi, hexw(tag, TAG_BITS), hexw(towers, 14 * ne))))

        if ev.reset_at is None:
            jets, candidates = find_jets(ev.et, ev.sat, ev.rho, ev.jet_thr)
            cross_check(ev, jets, candidates)
            expect.append("X {} {} {} {} {}".format(
                first_row, len(jets), candidates, hexw(tag, TAG_BITS), ev.name.replace(" ", "_")))
            for slot in range(NUM_JETS):
                if slot < len(jets):
                    j, phi, eta, sat = jets[slot]
                    expect.append("J {} {}".format(j, hexw(jet_object(j, phi, eta, sat), 64)))
                else:
                    expect.append("J 0 {}".format(hexw(0, 64)))
            checked += 1
            first_row += ev.gap
        else:
            stim.append((first_row + ev.reset_at, 2, "Z {} {}".format(first_row + ev.reset_at, 3)))
            first_row += ev.reset_at + 10

    stim.sort(key=lambda item: (item[0], item[1]))
    with open(os.path.join(outdir, "stim.txt"), "w") as f:
        f.write("N {} {}\n".format(ne, checked))
        for _, _, line in stim:
            f.write(line + "\n")
        f.write("E {}\n".format(first_row + 400))
    with open(os.path.join(outdir, "expect.txt"), "w") as f:
        for line in expect:
            f.write(line + "\n")


def cross_check(ev, jets, candidates):
    """The same jets from the model and from the brute-force finder, and the planned centres."""
    mine = [(phi, eta, j, sat) for j, phi, eta, sat in jets]
    u = np.where(ev.sat, ET_MAX, ev.et).astype(np.int64)
    found, count, _ = model_jets(u, ev.sat, ev.rho, ev.jet_thr)
    if [(jet.phi, jet.eta, jet.energy, jet.sat) for jet in found] != mine or count != candidates:
        sys.exit("{}: the model gives other jets than {}".format(ev.name, mine))
    _, _, brute, count, _ = brute_force_jets(u, ev.sat, ev.rho, ev.jet_thr, 0)
    if brute != mine or count != candidates:
        sys.exit("{}: the brute-force finder gives other jets than {}".format(ev.name, mine))
    if ev.planned is not None and (sorted((phi, eta) for phi, eta, _, _ in mine) != ev.planned
                                   or candidates != len(ev.planned)):
        sys.exit("{}: jets {}, planned {}".format(ev.name, mine, ev.planned))


def self_check(rng):
    """The two saturated jets sit on their towers, and the seam showers on their centres."""
    for ne in (40, 16):
        ev = ev_saturated_pair(ne, rng)
        jets, _ = find_jets(ev.et, ev.sat, ev.rho, ev.jet_thr)
        eta = 20 if ne == 40 else 8
        places = sorted((phi, e, sat) for _, phi, e, sat in jets)
        if places != [(20, eta, True), (28, eta, True)]:
            sys.exit("saturated pair gives {}".format(places))
        for phi in (68, 0, 4):
            ev = ev_seam_centres(ne, [phi], rng)
            jets, _ = find_jets(ev.et, ev.sat, ev.rho, ev.jet_thr)
            if [(p, e) for _, p, e, _ in jets] != [(phi, columns(ne)[0])]:
                sys.exit("seam shower at {} gives {}".format(phi, jets))


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gen.py <outdir>")
    outdir = sys.argv[1]
    self_check(random.Random(7))
    for name, ne, seed in (("large", 40, 1), ("small", 16, 2)):
        rng = random.Random(seed)
        write_build(os.path.join(outdir, name), ne, build_events(ne, rng), rng)


if __name__ == "__main__":
    main()
