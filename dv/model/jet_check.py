import math

import numpy as np

from .build import NUM_PHI

HALF = 4
LIMIT = 12
OBJECT_LIMIT = 65535
MET_TOLERANCE = 2
ANGLE_UNITS = 1024
ANGLE_TOLERANCE = ANGLE_UNITS / NUM_PHI
DEFINED_MAGNITUDE = 1.0  # below one count the float angle is not compared


def shifted(values, dphi, deta, fill):
    """values[(p + dphi) % 72, e + deta], with fill where e + deta leaves the detector."""
    num_eta = values.shape[1]
    out = np.full(values.shape, fill, dtype=np.int64)
    rolled = np.roll(values, -dphi, axis=0)
    lo = max(0, -deta)
    hi = min(num_eta, num_eta - deta)
    out[:, lo:hi] = rolled[:, lo + deta:hi + deta]
    return out


# BRUTE-FORCE JET FINDER

def brute_force_jets(raw_et, raw_sat, rho, jet_thr, ht_thr):
    num_eta = raw_et.shape[1]
    offsets = [(dphi, deta) for dphi in range(-HALF, HALF + 1) for deta in range(-HALF, HALF + 1)]

    window = np.zeros(raw_et.shape, dtype=np.int64)
    cross = np.zeros(raw_et.shape, dtype=np.int64)
    saturated = np.zeros(raw_et.shape, dtype=bool)
    for dphi, deta in offsets:
        tower = shifted(raw_et, dphi, deta, 0)
        window += tower
        if dphi == 0 or deta == 0:
            cross += tower
        saturated |= shifted(raw_sat.astype(np.int64), dphi, deta, 0) > 0
    centre = raw_et.astype(np.int64)
    row_bit = np.zeros(raw_et.shape, dtype=np.int64)
    row_bit[0:4, :] = 1

    # Key parts compared one after the other, never packed into one number
    parts = [window, centre, cross, row_bit]
    peak = np.ones(raw_et.shape, dtype=bool)
    for dphi, deta in offsets:
        if (dphi, deta) == (0, 0):
            continue
        above = np.zeros(raw_et.shape, dtype=bool)
        tied = np.ones(raw_et.shape, dtype=bool)
        for part in parts:
            other = shifted(part, dphi, deta, -1)
            above |= tied & (part > other)
            tied &= part == other
        earlier = dphi < 0 or (dphi == 0 and deta < 0)
        peak &= above if earlier else (above | tied)

    found = []
    for phi in range(NUM_PHI):
        for eta in range(num_eta):
            if not peak[phi, eta]:
                continue
            area = 0
            for ring in range(eta - HALF, eta + HALF + 1):
                if 0 <= ring < num_eta:
                    area += 9 * int(rho[ring])
            energy = max(0, int(window[phi, eta]) - area)
            if energy > jet_thr:
                found.append((-energy, phi, eta, bool(saturated[phi, eta])))
    found.sort()
    jets = [(phi, eta, -key, sat or -key > OBJECT_LIMIT) for key, phi, eta, sat in found[:LIMIT]]
    ht = min(OBJECT_LIMIT, sum(energy for _, _, energy, _ in jets if energy > ht_thr))
    return window, peak, jets, len(found), ht


# FLOAT MISSING ET

def float_missing(sub_et):
    rows = sub_et.sum(axis=1).astype(float)
    angles = 2 * np.pi * np.arange(NUM_PHI) / NUM_PHI
    x = -float(np.sum(rows * np.cos(angles)))
    y = -float(np.sum(rows * np.sin(angles)))
    magnitude = math.hypot(x, y)
    angle = (math.atan2(y, x) / (2 * math.pi) * ANGLE_UNITS) % ANGLE_UNITS
    return magnitude, angle


def around(delta):
    return abs((delta + ANGLE_UNITS / 2) % ANGLE_UNITS - ANGLE_UNITS / 2)


# PER EVENT

def check_jets_and_sums(tag, result, settings, report):
    window, peak, jets, candidates, ht = brute_force_jets(
        result.raw_et, result.raw_sat, result.rho, settings.jet_thr, settings.ht_thr)
    report.jet_events += 1
    if not np.array_equal(window, result.window):
        report.fail(tag, "jet window sums differ from the brute-force sums")
    model = [(j.phi, j.eta, j.energy, j.sat) for j in result.jets]
    if model != jets:
        report.fail(tag, f"jets {model} differ from the brute-force jets {jets}")
    if candidates != result.jet_candidates:
        report.fail(tag, f"{result.jet_candidates} jet candidates, brute force {candidates}")
    if ht != result.ht:
        report.fail(tag, f"HT {result.ht}, brute force {ht}")
    report.jets_compared += len(jets)

    magnitude, angle = float_missing(result.sub_et)
    expected = min(OBJECT_LIMIT, magnitude)
    met_error = abs(result.met - expected)
    report.met_events += 1
    report.met_worst = max(report.met_worst, met_error)
    if met_error > MET_TOLERANCE:
        report.met_beyond.append(f"{tag}: met {result.met}, float {expected:.3f}")
    if magnitude < DEFINED_MAGNITUDE:
        report.angle_undefined += 1
        return report
    angle_error = around(result.met_angle - angle)
    report.angle_events += 1
    report.angle_worst = max(report.angle_worst, angle_error)
    if angle_error > ANGLE_TOLERANCE:
        report.angle_beyond.append(f"{tag}: met_angle {result.met_angle}, float {angle:.3f} "
                                   f"(met {result.met})")
    return report


SEAM_ROWS = [68, 69, 70, 71, 0, 1, 2, 3, 4]


def jet_statistics(result):
    num_eta = result.raw_et.shape[1]
    edge = list(range(HALF)) + list(range(num_eta - HALF, num_eta))
    seam = {SEAM_ROWS.index(j.phi) for j in result.jets if j.phi in SEAM_ROWS}
    rings = {edge.index(j.eta) for j in result.jets if j.eta in edge}
    return {
        "seam_rows": sum(1 << i for i in seam),
        "edge_rings": sum(1 << i for i in rings),
        "jets": len(result.jets),
        "jet_candidates": result.jet_candidates,
        "jets_over_limit": max(0, result.jet_candidates - LIMIT),
        "sat_jets": sum(j.sat for j in result.jets),
        "big_jets": sum(j.energy > OBJECT_LIMIT for j in result.jets),
        "ht_nonzero": int(result.ht > 0),
        "met_clamped": int(result.met == OBJECT_LIMIT),
    }
