import numpy as np

from .build import MAX_SEEDS, NUM_PHI
from .event import EventSettings, far_runs, process_event, row_labels
from .events import deadline_snake, overflow_ladders, tower_words

LEVEL = 20  # mask tower, never a seed


def rows_from(first, count):
    return [(first + k) % NUM_PHI for k in range(count)]


def scaled(ne, eta):
    """An eta ring of the large build moved into the small build's width."""
    return eta if ne == 40 else eta * (ne - 1) // 39


# WORST CASE

def far_columns(ne, etas, seed_rows, energies):
    """A full-ring column on each given ring with a seed of its own, so every row away from the
    seeds holds one far record of each column's label."""
    image = np.zeros((NUM_PHI, ne))
    for k, eta in enumerate(etas):
        image[:, eta] = LEVEL
        image[seed_rows[k] % NUM_PHI, eta] = energies[k]
    return image


def far_combs(ne, bridge_row, seed_a, seed_b):
    """Two interleaved combs, so the records of a row alternate between two labels.

    Comb A has its teeth on rings 0, 4, 8 and so on, joined by a bridge row. Comb B has its
    teeth on rings 2, 6, 10 and its bridge two rows before A's, and each comb stops a row short
    of the other's bridge."""
    image = np.zeros((NUM_PHI, ne))
    teeth_a = list(range(0, ne, 4))
    teeth_b = list(range(2, ne, 4))
    bridge_b = (bridge_row - 2) % NUM_PHI
    image[bridge_row, teeth_a[0]:teeth_a[-1] + 1] = LEVEL
    image[bridge_b, teeth_b[0]:teeth_b[-1] + 1] = LEVEL
    for eta in teeth_a:
        image[rows_from(bridge_row + 1, 68), eta] = LEVEL
    for eta in teeth_b:
        image[rows_from(bridge_row + 2, 68), eta] = LEVEL
    image[bridge_row, teeth_a[0]] = seed_a
    image[bridge_b, teeth_b[-1]] = seed_b
    return image


def worst_images(rng, ne, count):
    """Images with the far labels and runs per row that most of their rows are built for.

    Columns on every other ring give a row as many runs as the eta width allows, each of its
    own label. Their seeds lie in a band of three rows, so label numbers do not follow the
    rings. Combs give as many runs with two labels. In the large build, eight and nine columns
    four rings apart sit at the limit of eight labels and one past it."""
    layouts = ["every", "combs"] + (["eight", "nine"] if ne > 16 else [])
    images = []
    for i in range(count):
        layout = layouts[i % len(layouts)]
        row = int(rng.integers(0, NUM_PHI))
        energies = [int(e) for e in rng.integers(60, 400, size=ne)]
        if layout == "combs":
            image = far_combs(ne, row, energies[0], energies[1])
            images.append((image, (2, (ne + 1) // 2)))
            continue
        if layout == "every":
            etas = list(range(i // len(layouts) % 2, ne, 2))
        else:
            etas = list(range(0, 32 if layout == "eight" else 36, 4))
        rows = [row + int(rng.integers(0, 3)) for _ in etas]
        images.append((far_columns(ne, etas, rows, energies), (len(etas), len(etas))))
    return images


# PHI SEAM

def seam_ring(ne, eta, lead_row, other_row, lead=300, other=100):
    """One column round the whole ring with two seeds, the leading one on one side of the seam
    and the one that gives the label on the other."""
    image = np.zeros((NUM_PHI, ne))
    image[:, eta] = LEVEL
    image[lead_row, eta] = lead
    image[other_row, eta] = other
    return image


def seam_band(ne, first_row, rows, etas, lead_row, other_row, lead=400, other=90):
    """A band of rings across the seam, led by a seed near one end and labelled by one near the
    other."""
    image = np.zeros((NUM_PHI, ne))
    image[np.ix_(rows_from(first_row, rows), etas)] = LEVEL
    middle = etas[len(etas) // 2]
    image[lead_row, middle] = lead
    image[other_row, middle] = other
    return image


def seam_images(rng, ne, count):
    band = [scaled(ne, e) for e in (10, 11, 12)]
    named = [
        seam_ring(ne, scaled(ne, 5), 1, 69),
        seam_ring(ne, scaled(ne, 30), 70, 3),
        seam_band(ne, 50, 31, band, 6, 52),
        seam_band(ne, 60, 40, band, 66, 27, lead=250, other=120),
        seam_band(ne, 36, 72, [scaled(ne, 20)], 71, 35),
    ]
    images = []
    for i in range(count):
        image = named[i % len(named)].copy()
        if i >= len(named):
            # Ring columns of lone seeds fill the other rows with records
            for eta in (scaled(ne, 33), scaled(ne, 37)):
                if not image[:, eta - 1:eta + 2].any():
                    image[:, eta] = LEVEL
                    image[int(rng.integers(0, NUM_PHI)), eta] = int(rng.integers(60, 400))
        images.append(image)
    return images


# LEADING SEED ACROSS THE BANKS

def bank_pair(ne, etas, first_rows, second_rows, high, low):
    """Two events with the same ring columns, each with two seeds, whose energies swap between
    the events so that every column's leading seed changes."""
    pair = []
    for swap in (False, True):
        image = np.zeros((NUM_PHI, ne))
        for k, eta in enumerate(etas):
            image[:, eta] = LEVEL
            a, b = (low, high) if (k % 2 == 0) == swap else (high, low)
            image[first_rows[k], eta] = a
            image[second_rows[k], eta] = b
        pair.append(image)
    return pair


def bank_images(rng, ne, count):
    images = []
    wide = [e for e in range(1, ne, 6)]
    narrow = [scaled(ne, e) for e in (8, 20, 33)]
    while len(images) < count:
        etas = wide if len(images) // 2 % 2 == 0 else narrow
        first = [int(r) for r in rng.integers(0, NUM_PHI, size=len(etas))]
        second = [(r + int(rng.integers(12, 61))) % NUM_PHI for r in first]
        images += bank_pair(ne, etas, first, second, int(rng.integers(150, 400)),
                            int(rng.integers(50, 140)))
    return images[:count]


# UNCONVERGED

def split_tail(ne):
    """The deadline chain one row too long, with two towers in its last raised row, so that row
    holds two touching far records of different labels and the last row a pool no seed
    carries."""
    image = deadline_snake(ne, extra_rows=1)
    image[57, 0:2] = LEVEL
    return image


def unconverged_images(rng, ne, count):
    ladders = overflow_ladders(ne)
    named = [split_tail(ne), ladders["ladder"], ladders["two_bands"], ladders["ladder_down"]]
    images = []
    for i in range(count):
        image = named[i % len(named)].copy()
        if i % 2 == 1:
            # Ring columns away from the chain add records to every row
            for eta in range(ne - 1, ne - 8, -3):
                image[:, eta] = LEVEL
                image[int(rng.integers(0, NUM_PHI)), eta] = int(rng.integers(60, 400))
        images.append(image)
    return images


# PAST THE SEED LIMIT

def seed_columns(ne, etas, spacing, first_row, energies):
    """Ring columns seeded every few rows, so more than 64 seeds come from a few rows and the
    seeds past the limit sit among far towers."""
    image = np.zeros((NUM_PHI, ne))
    for k, eta in enumerate(etas):
        image[:, eta] = LEVEL
        for j, row in enumerate(range(first_row, first_row + NUM_PHI - 2, spacing)):
            image[row % NUM_PHI, eta] = energies[(k + j) % len(energies)]
    return image


def lone_seeds_and_columns(rng, ne, lone):
    """Lone seeds in the first rows, then columns whose first seed has a label and whose later
    seeds have none. The later seeds are stronger, so only the labelled seed may lead."""
    image = np.zeros((NUM_PHI, ne))
    placed = 0
    row = 0
    while placed < lone:
        for eta in range(row % 2, ne, 4):
            if placed < lone:
                image[row, eta] = int(rng.integers(60, 400))
                placed += 1
        row += 2
    for eta in (scaled(ne, 9), scaled(ne, 23), scaled(ne, 37)):
        image[row + 1:NUM_PHI - 2, eta] = LEVEL
        image[row + 1, eta] = int(rng.integers(60, 150))
        for later in range(row + 12, NUM_PHI - 3, 9):
            image[later, eta] = int(rng.integers(400, 2000))
    return image


def seed_limit_images(rng, ne, count):
    images = []
    for i in range(count):
        energies = [int(e) for e in rng.integers(60, 400, size=7)]
        if i % 3 == 0:
            etas = list(range(i % 2, ne, 2))
            images.append(seed_columns(ne, etas, 8, int(rng.integers(0, 8)), energies))
        elif i % 3 == 1:
            etas = list(range(1, ne, 5))
            images.append(seed_columns(ne, etas, 3, int(rng.integers(0, 3)), energies))
        else:
            images.append((lone_seeds_and_columns(rng, ne, MAX_SEEDS - 3), "stronger"))
    return images


# LABEL SLOTS

SLOT_ORDERS = {
    "large": [[1, 2, 4, 8, 16, 32, 3, 5, 6], [1, 2, 4, 8, 16, 32, 3, 5, 6, 7],
              [1, 2, 4, 8, 16, 32, 3, 5, 0], [0, 1, 2, 4, 8, 16, 3, 5]],
    "small": [[1, 2, 4, 0, 3, 5, 7, 6], [7, 6, 5, 4, 3, 2, 1, 0]],
}


def label_columns(rng, ne, order):
    """Columns on every other ring from ring 0 whose labels come in the given order. Seed i sits
    in row i, in its column or, for a label without a column, alone beyond the columns."""
    image = np.zeros((NUM_PHI, ne))
    spare = [eta for eta in range(2 * len(order) + 2, ne - 1, 4)]
    for label in range(max(order) + 1):
        if label in order:
            eta = 2 * order.index(label)
            image[label:66, eta] = LEVEL
        else:
            eta = spare[label % len(spare)]
        image[label, eta] = int(rng.integers(60, 400))
    return image


def label_zero_legs(rng, ne):
    """Label 0 with far towers on two rings of every row, and one other label, so most label
    slots of those rows stay empty."""
    legs = (3, 10) if ne > 16 else (1, 6)
    image = np.zeros((NUM_PHI, ne))
    image[0:61, legs[0]] = LEVEL
    image[0:61, legs[1]] = LEVEL
    image[0, legs[0]:legs[1] + 1] = LEVEL
    image[0, (legs[0] + legs[1]) // 2] = int(rng.integers(60, 400))
    other = scaled(ne, 20) if ne > 16 else 12
    image[1:61, other] = LEVEL
    image[1, other] = int(rng.integers(60, 400))
    return image, [0, 1]


def slot_images(rng, ne, count):
    orders = SLOT_ORDERS["large" if ne > 16 else "small"]
    images = []
    for i in range(count):
        k = i % (len(orders) + 1)
        if k == len(orders):
            images.append(label_zero_legs(rng, ne))
        else:
            images.append((label_columns(rng, ne, orders[k]), orders[k]))
    return images


# CHECKS OF THE IMAGES
# Each case is built for one property of the far records. An image that loses it would let the
# case pass without testing what it is named for, so the expansion fails instead.

def far_profile(words, ne):
    result = process_event(words.astype(np.int64) & 0x3FFF, 0, EventSettings.identity(ne))
    rows = far_runs(result.far, result.final)
    return result, rows


def check_worst(result, rows, ne, plan):
    labels, runs = plan
    full = sum(len(row) == runs and len({label for label, _, _ in row}) == labels
               for row in rows)
    if full < NUM_PHI - 7:
        return f"{full} rows hold {labels} far labels in {runs} runs"
    return None


def check_seam(result, rows, ne, plan):
    # A far tower whose phi difference from the seed of its label wraps round the seam
    seeds = result.seed_positions
    for phi, row in enumerate(rows):
        if any(abs(phi - seeds[label][0]) > NUM_PHI // 2 for label, _, _ in row):
            return None
    return "no far record across the seam from the seed of its label"


def check_slots(result, rows, ne, plan):
    # Most rows hold exactly the planned far labels in the planned order
    ordered = sum([label for label, _ in row_labels(row)] == plan for row in rows)
    if ordered < 25:
        return f"{ordered} rows hold far labels {plan} in that order"
    return None


def check_unconverged(result, rows, ne, plan):
    if not result.unconverged or not any(rows):
        return "not an unconverged event with far records"
    return None


def check_seed_limit(result, rows, ne, plan):
    if len(result.seed_positions) <= MAX_SEEDS or not any(rows):
        return f"{len(result.seed_positions)} seeds and {sum(map(len, rows))} records"
    unlabelled = result.seed_positions[MAX_SEEDS:]
    if not any(result.far[p, e] or any(
            result.far[(p + d) % NUM_PHI, e] for d in (-2, -1, 1, 2)) for p, e in unlabelled):
        return "no far tower next to a seed past the limit"
    if plan == "stronger":
        far_labels = {label for row in rows for label, _, _ in row}
        leads = leading_seeds(result)
        stronger = [result.final[p, e] for p, e in unlabelled
                    if result.final[p, e] in far_labels and result.sub_et[p, e]
                    > result.sub_et[result.seed_positions[leads[result.final[p, e]]]]]
        if not stronger:
            return "no seed past the limit stronger than the leading seed of a far pool"
    return None


def leading_seeds(result):
    seeds = result.seed_positions[:MAX_SEEDS]
    energy = [int(result.sub_et[p, e]) for p, e in seeds]
    final = [int(result.final[p, e]) for p, e in seeds]
    out = {}
    for s in range(len(seeds)):
        best = out.get(final[s])
        if best is None or (energy[s], -s) > (energy[best], -best):
            out[final[s]] = s
    return out


def far_case(sc, count, images, check):
    ne = sc.build.num_eta
    planned = [item if isinstance(item, tuple) else (item, None)
               for item in images(sc.rng, ne, count)]
    words = [tower_words(sc.rng, image) for image, _ in planned]
    previous = None
    for i, (w, (_, plan)) in enumerate(zip(words, planned)):
        result, rows = far_profile(w, ne)
        problem = check(result, rows, ne, plan) if check else None
        if check is None and i % 2 == 1 and leading_seeds(result) == leading_seeds(previous):
            problem = "the same leading seeds in both events of a pair"
        if problem:
            raise ValueError(f"{sc.build.name} far image {i}: {problem}")
        previous = result
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3500), images=words)
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.finish(t0s[-1])


FAR_CASES = {
    "far_worst": lambda sc, count: far_case(sc, count, worst_images, check_worst),
    "far_seam": lambda sc, count: far_case(sc, count, seam_images, check_seam),
    "far_banks": lambda sc, count: far_case(sc, count, bank_images, None),
    "far_unconverged":
        lambda sc, count: far_case(sc, count, unconverged_images, check_unconverged),
    "far_seed_limit":
        lambda sc, count: far_case(sc, count, seed_limit_images, check_seed_limit),
    "far_slots": lambda sc, count: far_case(sc, count, slot_images, check_slots),
}
