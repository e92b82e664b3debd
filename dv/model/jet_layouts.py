from dataclasses import dataclass, field

import numpy as np

from .build import NUM_PHI

SAT = 0x2000
SPACING = 9  # a window holds towers of one pattern only from this distance on
MAX_JETS = 12
SEAM_ROWS = [68, 69, 70, 71, 0, 1, 2, 3]
AWAY_ROWS = range(8, 64)  # no window or comparison box of these centres crosses the seam


@dataclass
class Pattern:
    """Towers at (row offset, eta) and the jet centres they must give, placed on one anchor row."""
    name: str
    cells: dict
    jets: list
    rows: list = field(default_factory=lambda: list(AWAY_ROWS))

    def reach(self):
        """How far a jet centre lies from the nearest tower of its own pattern."""
        return max([min(max(abs(dp - cp), abs(de - ce)) for cp, ce in self.cells)
                    for dp, de in self.jets] + [0])


def distances(cells, others):
    """Chebyshev distances between two lists of (phi, eta), phi around the seam."""
    a = np.array(cells)[:, None, :]
    b = np.array(others)[None, :, :]
    dphi = np.abs(a[..., 0] - b[..., 0]) % NUM_PHI
    return np.maximum(np.minimum(dphi, NUM_PHI - dphi), np.abs(a[..., 1] - b[..., 1]))


# PATTERNS

def lone(eta, value, rows=None, word=None):
    pattern = Pattern(f"lone tower at eta {eta}", {(0, eta): word or value}, [(0, eta)])
    if rows is not None:
        pattern.rows = rows
    return pattern


def equal_pair(direction, gap, eta, value):
    """Two equal towers gap apart along eta, phi or the diagonal. Up to four apart both towers'
    centres hold both and tie, so the earlier tower wins. From five apart the centres holding
    both are empty, and the first of them wins, four towers before the later one."""
    dphi, deta = {"eta": (0, 1), "phi": (1, 0), "diagonal": (1, 1)}[direction]
    cells = {(0, eta): value, (gap * dphi, eta + gap * deta): value}
    far = max(0, gap - 4)
    return Pattern(f"equal towers {gap} apart along {direction}", cells,
                   [(far * dphi, eta + far * deta)])


def row_deposits(low_eta, low_value, high_eta, high_value):
    """Two deposits in one row. Up to four apart the higher one wins on its centre ET. From five
    apart the centres holding both are empty, only their middle row has both in X, and the tie
    rule takes its first centre."""
    if high_eta - low_eta >= 5:
        centre = high_eta - 4
    else:
        centre = high_eta if high_value > low_value else low_eta
    return Pattern(f"{low_value} at eta {low_eta} and {high_value} at eta {high_eta}",
                   {(0, low_eta): low_value, (0, high_eta): high_value}, [(0, centre)])


def block(eta, value, bump=None):
    """Flat 3x3 block from (0, eta): every tower has the same W, C and X, so the tie rule takes
    the first away from the seam. A bump of one count on one tower raises its C, and its jet
    moves there."""
    cells = {(dphi, eta + deta): value for dphi in range(3) for deta in range(3)}
    centre = (0, eta)
    if bump is not None:
        cells[(bump[0], eta + bump[1])] += 1
        centre = (bump[0], eta + bump[1])
    name = "flat 3x3 block" if bump is None else f"3x3 block with {bump} one count higher"
    return Pattern(name, cells, [centre])


def neighbours(direction, eta, value, higher_last):
    """Two neighbouring towers one count apart, so W ties and C decides."""
    step = (0, 1) if direction == "eta" else (1, 0)
    first, last = (value, value + 1) if higher_last else (value + 1, value)
    cells = {(0, eta): first, (step[0], eta + step[1]): last}
    centre = (step[0], eta + step[1]) if higher_last else (0, eta)
    return Pattern(f"neighbours along {direction} one count apart", cells, [centre])


def hot_tower(eta, dphi, deta):
    """1000 counts and one count within four towers, which raises the cross sum of an empty
    centre but not its centre ET."""
    return Pattern(f"hot tower with one count at ({dphi}, {deta})",
                   {(0, eta): 1000, (dphi, eta + deta): 1}, [(0, eta)])


def around_phi(num_eta, kind):
    """Patterns that repeat around phi, where only the row bit of rows 0 to 3 gives a jet."""
    if kind == "saturated":
        cells = {(phi, eta): SAT for phi in range(NUM_PHI) for eta in range(num_eta)}
        centre = (0, 4)
    elif kind == "ring":
        cells = {(phi, 8): 500 for phi in range(NUM_PHI)}
        centre = (0, 8)
    else:
        cells = {(phi, 8): 1000 for phi in range(0, NUM_PHI, 4)}
        centre = (0, 8)
    return Pattern(f"{kind} around phi", cells, [centre], rows=[0])


def pyramid_pair(eta, gap_phi, gap_eta, peak=600, slope=70, radius=4):
    """Two peaked showers whose windows overlap, each keeping its own centre. Along one axis
    alone the window sums of two showers up to eight apart always peak between them, so the
    second shower is offset in both."""
    cells = {}
    for centre_phi, centre_eta in ((0, eta), (gap_phi, eta + gap_eta)):
        for dphi in range(-radius, radius + 1):
            for deta in range(-radius, radius + 1):
                key = (centre_phi + dphi, centre_eta + deta)
                cells[key] = cells.get(key, 0) + peak - slope * max(abs(dphi), abs(deta))
    return Pattern(f"peaked showers {gap_phi} rows and {gap_eta} rings apart", cells,
                   [(0, eta), (gap_phi, eta + gap_eta)])


# PACKING

def fits(pattern, row, placed, num_eta):
    cells = [((row + dp) % NUM_PHI, e) for dp, e in pattern.cells]
    if any(not 0 <= e < num_eta for _, e in cells):
        return None
    for other, other_cells in placed:
        apart = SPACING + max(pattern.reach(), other.reach())
        if distances(cells, other_cells).min() < apart:
            return None
    return cells


def place(pattern, event, num_eta):
    if sum(len(p.jets) for p, _, _ in event) + len(pattern.jets) > MAX_JETS:
        return False
    placed = [(p, cells) for p, _, cells in event]
    for row in pattern.rows:
        cells = fits(pattern, row, placed, num_eta)
        if cells is not None:
            event.append((pattern, row, cells))
            return True
    return False


def pack(patterns, num_eta):
    """First fit, in the given order, into events of at most 12 expected jets."""
    events = []
    for pattern in patterns:
        if any(place(pattern, event, num_eta) for event in events):
            continue
        event = []
        if not place(pattern, event, num_eta):
            raise ValueError(f"{pattern.name} fits no event")
        events.append(event)
    return events


def render(event, num_eta):
    """Tower words and the expected jet centres of one packed event."""
    words = np.zeros((NUM_PHI, num_eta), dtype=np.int64)
    jets = []
    for pattern, row, _ in event:
        for (dphi, eta), word in pattern.cells.items():
            words[(row + dphi) % NUM_PHI, eta] = word
        jets += [((row + dphi) % NUM_PHI, eta) for dphi, eta in pattern.jets]
    return words.astype(np.uint16), sorted(jets)


# THE KEY CASE

def key_patterns(num_eta, rng):
    """Every pattern of the peak key, for one build."""
    top = num_eta - 1
    mid = 10 if num_eta == 40 else 6
    patterns = []

    # Patterns that repeat around phi, then the seam rows at both edges (and in the large build a
    # middle eta), the hardest to pack, first
    for kind in ("ring", "fourth row"):
        patterns.append(around_phi(num_eta, kind))
    for k, row in enumerate(SEAM_ROWS):
        etas = (0, top, 2 + 5 * k) if num_eta == 40 else (0, top)
        for eta in etas:
            patterns.append(lone(eta, int(rng.integers(210, 4000)), rows=[row]))

    # Two jets whose windows share rows across the seam
    patterns.append(pyramid_pair(4 if num_eta == 16 else 10, 6, 4))
    patterns[-1].rows = [68]
    patterns.append(pyramid_pair(4 if num_eta == 16 else 26, 5, 5))
    patterns[-1].rows = [70]

    # Every eta away from the seam
    for eta in range(num_eta):
        patterns.append(lone(eta, int(rng.integers(210, 8000))))

    # Saturated towers at the upper edge, alone and beside a tower one count lower
    patterns.append(lone(top, 8191, word=SAT | int(rng.integers(0, 8192))))
    saturated = Pattern("saturated tower beside 8190", {(0, top - 1): 8190, (0, top): SAT},
                        [(0, top)])
    patterns.append(saturated)

    # Equal pairs
    for direction in ("eta", "phi", "diagonal"):
        for gap in range(1, 9):
            eta = int(rng.integers(0, num_eta - (gap if direction != "phi" else 0)))
            patterns.append(equal_pair(direction, gap, eta, int(rng.integers(210, 3000))))

    # Equal pairs and a flat block across the seam, where the row bit takes the first centre of
    # rows 0 to 3 that ties in the other parts
    seam_pairs = [(equal_pair("phi", 1, mid, 600), 71, (1, mid)),
                  (equal_pair("phi", 5, top, 600), 70, (2, top)),
                  (block(top - 2, 300), 70, (2, top - 2))]
    for pattern, row, centre in seam_pairs:
        pattern.rows = [row]
        pattern.jets = [centre]
        patterns.append(pattern)

    # Plateaus
    patterns.append(block(mid, 250))
    patterns.append(block(top - 2, 300, bump=(1, 1)))
    patterns.append(block(0, 280, bump=(2, 2)))
    for direction in ("eta", "phi"):
        for higher_last in (False, True):
            patterns.append(neighbours(direction, mid + 2, 400, higher_last))

    # A count beside a hot tower, and two equal diagonal neighbours, the first of each at (10, 8)
    for dphi, deta in ((4, 4), (1, 1), (-3, 2), (4, -4)):
        patterns.append(hot_tower(8 if deta == 4 else 4 + int(rng.integers(0, num_eta - 8)),
                                  dphi, deta))
    patterns.append(equal_pair("diagonal", 1, 8, 50))
    patterns[-5].rows = patterns[-1].rows = [10]

    # Two deposits five rings apart in one row, in the middle and at both edges
    patterns.append(row_deposits(10, 40, 15, 30))
    patterns.append(row_deposits(0, 40, 5, 30))
    patterns.append(row_deposits(top - 5, 30, top, 40))
    patterns.append(row_deposits(top - 5, 40, top, 30))

    # Last, because it fills its own event
    patterns.append(around_phi(num_eta, "saturated"))
    return patterns


def key_events(num_eta, rng):
    return [render(event, num_eta) for event in pack(key_patterns(num_eta, rng), num_eta)]
