from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np
from scipy import ndimage

from .build import FAR_LABELS_PER_ROW, MAX_SEEDS, NUM_PHI, SWEEP_BREAKS, WEIGHT_SCALE, wrap_phi
from .event import NO_LABEL, mask_runs, sweep

STRUCTURE = np.ones((3, 3), dtype=bool)
EXEMPT_WEIGHT = 1600  # weight units, about 0.05 count
WEIGHT_BANDS = (EXEMPT_WEIGHT, WEIGHT_SCALE)  # lower edges of the second and third band


@dataclass
class CheckReport:
    events: int = 0
    converged: int = 0
    scipy_checked: int = 0
    seed_checked: int = 0
    clusters: int = 0
    centroid_checked: int = 0
    centroid_exempt: int = 0
    max_eta_error: float = 0.0
    max_phi_error: float = 0.0
    failures: list = field(default_factory=list)
    accuracy: list = field(default_factory=list)  # float split more than 1/16 tower away
    exempt: list = field(default_factory=list)  # below EXEMPT_WEIGHT, not held to the target
    band_clusters: list = field(default_factory=lambda: [0, 0, 0])
    band_errors: list = field(default_factory=lambda: [0.0, 0.0, 0.0])  # sixteenths
    jet_events: int = 0
    jets_compared: int = 0
    met_events: int = 0
    met_worst: float = 0.0
    met_beyond: list = field(default_factory=list)
    angle_events: int = 0
    angle_undefined: int = 0
    angle_worst: float = 0.0
    angle_beyond: list = field(default_factory=list)

    def fail(self, tag, text):
        self.failures.append(f"{tag}: {text}")

    def merge(self, other):
        self.events += other.events
        self.converged += other.converged
        self.scipy_checked += other.scipy_checked
        self.seed_checked += other.seed_checked
        self.clusters += other.clusters
        self.centroid_checked += other.centroid_checked
        self.centroid_exempt += other.centroid_exempt
        self.max_eta_error = max(self.max_eta_error, other.max_eta_error)
        self.max_phi_error = max(self.max_phi_error, other.max_phi_error)
        self.failures.extend(other.failures)
        self.accuracy.extend(other.accuracy)
        self.exempt.extend(other.exempt)
        for band in range(3):
            self.band_clusters[band] += other.band_clusters[band]
            self.band_errors[band] = max(self.band_errors[band], other.band_errors[band])
        self.jet_events += other.jet_events
        self.jets_compared += other.jets_compared
        self.met_events += other.met_events
        self.met_worst = max(self.met_worst, other.met_worst)
        self.met_beyond.extend(other.met_beyond)
        self.angle_events += other.angle_events
        self.angle_undefined += other.angle_undefined
        self.angle_worst = max(self.angle_worst, other.angle_worst)
        self.angle_beyond.extend(other.angle_beyond)


# SEEDS IN RASTER ORDER

def raster_seeds(et, nbr_thr, seed_thr):
    """Seeds by a search over every tower, each compared with its neighbours by raster order.
    Neighbours beyond the eta edges are skipped, because they read as zero and a candidate is
    above SEED_THR."""
    num_eta = et.shape[1]
    seeds = []
    for phi in range(NUM_PHI):
        for eta in range(num_eta):
            centre = int(et[phi, eta])
            if centre <= nbr_thr or centre <= seed_thr:
                continue
            wins = True
            for near_phi in ((phi - 1) % NUM_PHI, phi, (phi + 1) % NUM_PHI):
                for near_eta in (eta - 1, eta, eta + 1):
                    if (near_phi, near_eta) == (phi, eta) or not 0 <= near_eta < num_eta:
                        continue
                    other = int(et[near_phi, near_eta])
                    if (near_phi, near_eta) < (phi, eta):
                        wins = wins and other < centre
                    else:
                        wins = wins and other <= centre
            if wins:
                seeds.append((phi, eta))
    return seeds


def check_seeds(tag, result, settings, report):
    report.seed_checked += 1
    seeds = raster_seeds(result.sub_et, settings.nbr_thr, settings.seed_thr)
    if list(result.seed_positions) != seeds:
        missing = sorted(set(seeds) - set(result.seed_positions))[:4]
        extra = sorted(set(result.seed_positions) - set(seeds))[:4]
        report.fail(tag, f"{len(result.seed_positions)} seeds, the raster-order search finds "
                    f"{len(seeds)} (missing {missing or 'none'}, extra {extra or 'none'})")
    if result.seed_overflow != (len(seeds) > MAX_SEEDS):
        report.fail(tag, f"seed overflow {int(result.seed_overflow)} with {len(seeds)} seeds")
    labels = np.full(result.sub_et.shape, NO_LABEL, dtype=np.int64)
    for label, position in enumerate(seeds[:MAX_SEEDS]):
        labels[position] = label
    if not np.array_equal(labels, result.initial):
        report.fail(tag, "initial labels are not the first 64 seeds in raster order")
    return report


# COMPONENTS ACROSS THE SEAM

def seam_components(mask):
    labels, count = ndimage.label(mask, structure=STRUCTURE)
    parent = list(range(count + 1))

    def find(a):
        while parent[a] != a:
            parent[a] = parent[parent[a]]
            a = parent[a]
        return a

    num_eta = mask.shape[1]
    for eta in range(num_eta):
        top = labels[0, eta]
        if not top:
            continue
        for near in (eta - 1, eta, eta + 1):
            if 0 <= near < num_eta and labels[NUM_PHI - 1, near]:
                a = find(top)
                b = find(labels[NUM_PHI - 1, near])
                if a != b:
                    parent[max(a, b)] = min(a, b)
    roots = np.array([find(a) for a in range(count + 1)])
    return roots[labels]


def expected_by_components(mask, initial):
    components = seam_components(mask)
    expected = np.full(mask.shape, NO_LABEL, dtype=np.int64)
    for comp in np.unique(components[components > 0]):
        where = components == comp
        expected[where] = initial[where].max()
    return components, expected


def expected_by_dilation(mask, initial):
    current = np.where(mask, initial + 1, 0)
    for _ in range(mask.size + 1):
        padded = np.pad(current, ((0, 0), (1, 1)))
        grown = ndimage.grey_dilation(padded, size=(3, 3), mode="wrap")[:, 1:-1]
        nxt = np.where(mask, grown, 0)
        if np.array_equal(nxt, current):
            return current - 1
        current = nxt
    raise RuntimeError("grey dilation did not settle")


def is_fixed_point(mask, final):
    padded_final = np.pad(final, ((0, 0), (1, 1)), constant_values=NO_LABEL)
    padded_mask = np.pad(mask, ((0, 0), (1, 1)))
    num_eta = mask.shape[1]
    for dphi in (-1, 0, 1):
        for deta in (-1, 0, 1):
            if dphi == 0 and deta == 0:
                continue
            other = np.roll(padded_final, -dphi, axis=0)[:, 1 + deta:1 + deta + num_eta]
            other_mask = np.roll(padded_mask, -dphi, axis=0)[:, 1 + deta:1 + deta + num_eta]
            if np.any(mask & other_mask & (final != other)):
                return False
    return True


# FLOAT CENTROIDS

def float_centroids(result):
    seeds = result.seed_positions[:MAX_SEEDS]
    final = result.final
    et = result.sub_et
    num_eta = et.shape[1]
    seed_et = [float(et[p, e]) for p, e in seeds]
    seed_final = [int(final[p, e]) for p, e in seeds]
    energy = [0.0] * len(seeds)
    eta_sum = [0.0] * len(seeds)
    phi_sum = [0.0] * len(seeds)
    far = {}

    for phi in range(NUM_PHI):
        for eta in range(num_eta):
            label = int(final[phi, eta])
            if label < 0:
                continue
            near = [s for s, (sp, se) in enumerate(seeds)
                    if seed_final[s] == label and abs(wrap_phi(phi - sp)) <= 2
                    and abs(eta - se) <= 2]
            near.sort(key=lambda s: (-seed_et[s], s))
            value = float(et[phi, eta])
            if not near:
                far[(phi, eta)] = label
                continue
            if len(near) == 1:
                parts = [(near[0], value)]
            else:
                a, b = near[:2]
                total = seed_et[a] + seed_et[b]
                parts = [(a, value * seed_et[a] / total), (b, value * seed_et[b] / total)]
            for s, part in parts:
                energy[s] += part
                eta_sum[s] += part * eta
                phi_sum[s] += part * wrap_phi(phi - seeds[s][0])

    for phi in range(NUM_PHI):
        records = []
        eta = 0
        while eta < num_eta:
            if (phi, eta) not in far:
                eta += 1
                continue
            label = far[(phi, eta)]
            towers = []
            while eta < num_eta and far.get((phi, eta)) == label:
                towers.append(eta)
                eta += 1
            records.append((label, towers))
        kept = []
        for label, _ in records:
            if label not in kept and len(kept) < FAR_LABELS_PER_ROW:
                kept.append(label)
        for label, towers in records:
            if label not in kept:
                continue
            carriers = [s for s in range(len(seeds)) if seed_final[s] == label]
            receiver = min(carriers, key=lambda s: (-seed_et[s], s)) if carriers else label
            shift = wrap_phi(seeds[label][0] - seeds[receiver][0])
            for eta in towers:
                value = float(et[phi, eta])
                energy[receiver] += value
                eta_sum[receiver] += value * eta
                phi_sum[receiver] += value * (wrap_phi(phi - seeds[label][0]) + shift)

    out = {}
    for s, (sp, se) in enumerate(seeds):
        if energy[s] > 0:
            out[s] = (16.0 * eta_sum[s] / energy[s], 16.0 * (sp + phi_sum[s] / energy[s]))
    return out


# PER EVENT

def check_event(tag, result, report):
    report.events += 1
    mask = result.mask
    stages = [result.initial] + list(result.passes) + [result.final]

    for i, stage in enumerate(stages):
        if np.any(stage[~mask] != NO_LABEL):
            report.fail(tag, f"stage {i} labels outside the mask")
        if i and np.any(stage < stages[i - 1]):
            report.fail(tag, f"stage {i} lowers a label")

    clustered = sum(c.energy for c in result.clusters)
    if clustered + result.unclustered_et != result.total_et:
        report.fail(tag, f"ET {clustered} + {result.unclustered_et} != {result.total_et}")

    if not result.unconverged:
        report.converged += 1
        report.scipy_checked += 1
        components, by_components = expected_by_components(mask, result.initial)
        by_dilation = expected_by_dilation(mask, result.initial)
        if not np.array_equal(by_components, result.final):
            report.fail(tag, "final labels differ from the seam-merged components")
        if not np.array_equal(by_dilation, result.final):
            report.fail(tag, "final labels differ from iterated grey dilation")
        for comp in np.unique(components[components > 0]):
            values = np.unique(result.final[components == comp])
            if len(values) != 1:
                report.fail(tag, f"component {comp} carries labels {values.tolist()}")
        if not is_fixed_point(mask, result.final):
            report.fail(tag, "converged event is not a fixed point")
        runs = mask_runs(mask)
        for extra, start in ((5, SWEEP_BREAKS[2]), (6, SWEEP_BREAKS[3]), (5, 0), (6, NUM_PHI - 1)):
            if not np.array_equal(sweep(result.final, runs, extra, start), result.final):
                report.fail(tag, f"an extra {'forward' if extra % 2 else 'reverse'} sweep from "
                            f"row {start} changes a converged event")
    else:
        _, by_components = expected_by_components(mask, result.initial)
        if np.array_equal(by_components, result.final):
            report.fail(tag, "flagged unconverged with the labels of the seam-merged components")

    # Rounding of the integer sums, then the float split against the 1/16 tower target. A
    # cluster whose weight sum is below EXEMPT_WEIGHT is exempt from the target, because its
    # floored weights can then move the centroid by more than the rounding leaves.
    floats = float_centroids(result)
    for cluster in result.clusters:
        report.clusters += 1
        if cluster.weight:
            eta_exact = Fraction(16 * cluster.meta, cluster.weight)
            phi_exact = 16 * cluster.phi + Fraction(16 * cluster.mphi, cluster.weight)
            phi_delta = (cluster.phi16 - phi_exact + 576) % 1152 - 576
            if not (half_up(cluster.eta16 - eta_exact) and half_up(phi_delta)):
                report.fail(tag, f"cluster {cluster.label} centroid ({cluster.eta16}, "
                            f"{cluster.phi16}) is not the rounded ({float(eta_exact):.3f}, "
                            f"{float(phi_exact):.3f})")
        band = sum(cluster.weight >= edge for edge in WEIGHT_BANDS)
        report.band_clusters[band] += 1
        described = (f"{tag}: cluster {cluster.label} E {cluster.energy} W {cluster.weight} "
                     f"centroid ({cluster.eta16}, {cluster.phi16})")
        if cluster.label not in floats:
            if cluster.weight >= EXEMPT_WEIGHT:
                report.fail(tag, f"cluster {cluster.label} has weight but no float energy")
            else:
                report.centroid_exempt += 1
                report.exempt.append(described)
            continue
        eta_f, phi_f = floats[cluster.label]
        described += f" float ({eta_f:.2f}, {phi_f % 1152:.2f})"
        eta_error = abs(cluster.eta16 - eta_f)
        phi_error = circular(cluster.phi16 - phi_f)
        report.band_errors[band] = max(report.band_errors[band], eta_error, phi_error)
        if cluster.weight < EXEMPT_WEIGHT:
            report.centroid_exempt += 1
            report.exempt.append(described)
            continue
        report.centroid_checked += 1
        report.max_eta_error = max(report.max_eta_error, eta_error)
        report.max_phi_error = max(report.max_phi_error, phi_error)
        if eta_error > 1.0 or phi_error > 1.0:
            report.accuracy.append(described)
    return report


def half_up(delta):
    return -Fraction(1, 2) < delta <= Fraction(1, 2)


def circular(delta):
    return abs(((delta + 576) % 1152) - 576)
