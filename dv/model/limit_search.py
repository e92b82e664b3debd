import argparse

import numpy as np
from scipy.optimize import Bounds, LinearConstraint, milp

from .path_cases import blank, evaluate, settings_with

JET_HALF = 4
SPACING = 5  # two local maxima of one row are at least this far apart
TOWER_LIMIT = 300
WINDOW_FLOOR = 300  # above JET_THR 200
BIG = 4000  # above any window sum of the row
SEED_SUM = 256  # divides 32768 times any ET


# FULL ROWS OF JET CANDIDATES

def candidate_row(num_eta, first):
    """Towers of one row whose keys peak at first, first + 5 and so on, as the least total ET.
    With the towers in one row the key is the window sum, then the centre tower (the cross sum
    equals the window sum). A centre beats an earlier neighbour on a higher window sum or on an
    equal one and a higher tower, and a later neighbour on a window sum at least as high and,
    where equal, a tower at least as high. One binary per pair picks the way."""
    centres = list(range(first, num_eta, SPACING))
    pairs = [(c, d) for c in centres
             for d in range(max(0, c - JET_HALF), min(num_eta, c + JET_HALF + 1)) if d != c]
    size = num_eta + len(pairs)

    def window(c):
        row = np.zeros(size)
        row[max(0, c - JET_HALF):min(num_eta, c + JET_HALF + 1)] = 1
        return row

    rows, lower = [], []
    for k, (c, d) in enumerate(pairs):
        pick = num_eta + k
        sums = window(c) - window(d)
        towers = np.zeros(size)
        towers[c] += 1
        towers[d] -= 1
        rows.append(sums.copy())
        lower.append(0)
        sums[pick] = BIG
        rows.append(sums)
        lower.append(1)
        towers[pick] = -BIG
        rows.append(towers)
        lower.append(1 - BIG if d < c else -BIG)
    for c in centres:
        rows.append(window(c))
        lower.append(WINDOW_FLOOR)

    upper = np.concatenate([np.full(num_eta, TOWER_LIMIT), np.ones(len(pairs))])
    cost = np.concatenate([np.ones(num_eta), np.zeros(len(pairs))])
    result = milp(cost, constraints=LinearConstraint(np.array(rows), lower, np.inf),
                  integrality=np.ones(size), bounds=Bounds(0, upper))
    if not result.success:
        return centres, None
    return centres, [int(v) for v in np.round(result.x[:num_eta])]


# CENTROIDS ON EXACT HALVES THROUGH SHARED TOWERS

def shared_halves(tries=4000, seed=5):
    """Two seeds two rings apart with a shared tower between them and one beside it, drawn until
    a cluster's eta or phi centroid falls exactly half way between two sixteenths. The seeds
    sum to SEED_SUM, so every shared weight is exact."""
    rng = np.random.default_rng(seed)
    settings = settings_with(16, {})
    found = []
    for _ in range(tries):
        first = int(rng.integers(56, 201))
        second = SEED_SUM - first
        between, beside = (int(v) for v in rng.integers(9, 41, size=2))
        image = blank(16)
        image[10, 5:8] = (first, between, second)
        image[11, 6] = beside
        result = evaluate(image, settings)
        if len(result.clusters) != 2 or result.unclustered_et:
            continue
        halves = []
        for rank, cluster in enumerate(result.clusters):
            w = cluster.weight
            if (32 * cluster.meta + w) % (2 * w) == 0:
                halves.append(f"eta of cluster {rank}")
            if cluster.mphi and (32 * cluster.mphi + w) % (2 * w) == 0:
                halves.append(f"phi of cluster {rank}")
        if halves:
            found.append(((first, between, second, beside), halves))
    return found


def main():
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.limit_search")
    parser.add_argument("search", choices=("rows", "halves"))
    args = parser.parse_args()
    if args.search == "rows":
        for num_eta in (40, 16):
            for first in range(SPACING):
                centres, towers = candidate_row(num_eta, first)
                print(num_eta, centres, towers if towers else "infeasible")
    else:
        for towers, halves in shared_halves():
            print(towers, ", ".join(halves))


if __name__ == "__main__":
    main()
