#!/usr/bin/env python3
import os
import random
import sys
from collections import deque

if not __debug__:
    sys.exit("gen.py: assertions are disabled (python3 -O or PYTHONOPTIMIZE), and the "
             "generator's checks rely on them")

NUM_PHI = 72
BREAKS = (0, 30, 66, 30)  # break rows of passes 1 to 4
DEADLINE = 180
BUDGET = 80
FIFO_DEPTH = 256
SIDE_DEPTH = 16
STAGE_ROWS = 8
PUSHES = 8
SEED_THR = 40
NBR_THR = 8
NONE = -1

NEIGHBOUR_ORDER = [(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1)]


def presented_row(cycle, brk=BREAKS[3]):
    return (brk - cycle) % NUM_PHI


# QUEUE
# One event as the Queue section of the specification states it, one window cycle per turn of
# the loop. The keyword arguments exist only to search for inputs that tell a rule from a near
# miss of it.
def run_queue(rows, ne, deadline=DEADLINE, budget=BUDGET, brk=BREAKS[3], side_shift=0,
              side_last=NUM_PHI - 1, side_first=NUM_PHI, issue_last=None, seam_compare=True,
              entry_first=False, delay=3, order=NEIGHBOUR_ORDER, stage_rows=STAGE_ROWS):
    if issue_last is None:
        issue_last = deadline - 6
    side_row = (brk + side_shift) % NUM_PHI
    labels = {}  # (phi, eta) -> label or NONE, rows as written so far
    masked = set()
    written = set()
    fifo = deque()
    side = deque()
    staging = deque()  # [phi, list of eta]
    landing = {}  # cycle -> towers pushed by a pop at the end of that cycle
    entering = {}  # cycle -> candidate row entering staging at the end of that cycle
    st = dict(pops=0, last_issue=-1, last_raise_issue=-1, fifo_drops=0, side_drops=0,
              stage_drops=0, side_pushes=0, side_pops=0, break_pops=0, candidates=0, raises=0,
              fifo_drop_raises=0, side_drop_raises=0)
    dropped = {}  # tower -> buffer that dropped its push

    def below(tower_label, other):
        return other == NONE or other < tower_label

    def has_lower_neighbour(row, eta, label):
        for e in (eta - 1, eta, eta + 1):
            if 0 <= e < ne and row[e][0] and below(label, row[e][1]):
                return True
        return False

    def push(tower, cycle):
        if tower[0] == side_row and cycle <= side_last:
            st["side_pushes"] += 1
            if len(side) < SIDE_DEPTH:
                side.append(tower)
            else:
                st["side_drops"] += 1
                dropped[tower] = "side"
        elif len(fifo) < FIFO_DEPTH:
            fifo.append(tower)
        else:
            st["fifo_drops"] += 1
            dropped[tower] = "fifo"

    def enter(cycle):
        if cycle in entering:
            if len(staging) < stage_rows:
                phi, etas = entering.pop(cycle)
                staging.append([phi, list(etas)])
            else:
                entering.pop(cycle)
                st["stage_drops"] += 1

    for c in range(deadline):
        # Row presented in this cycle and its candidates
        if c < NUM_PHI:
            r = presented_row(c, brk)
            if c >= 1:
                compared = [rows[(r + 1) % NUM_PHI]]
                if c == NUM_PHI - 1 and seam_compare:
                    compared.append(rows[brk])
                found = [e for e in range(ne) if rows[r][e][1] != NONE and
                         any(has_lower_neighbour(other, e, rows[r][e][1]) for other in compared)]
                if found:
                    entering[c + 1] = (r, found)
                    st["candidates"] += len(found)

        # Issue and pop
        if c <= issue_last and st["pops"] < budget:
            tower = None
            if c >= side_first and side:
                tower = side.popleft()
                st["side_pops"] += 1
            elif fifo and all((fifo[0][0] + d) % NUM_PHI in written for d in (-1, 0, 1)):
                tower = fifo.popleft()
            if tower is not None:
                st["pops"] += 1
                st["last_issue"] = c
                if tower[0] in ((brk - 1) % NUM_PHI, brk, (brk + 1) % NUM_PHI):
                    st["break_pops"] += 1
                phi, eta = tower
                top = labels[tower]
                assert top != NONE, "popped tower without a label"
                raised = []
                for dp, de in order:
                    other = ((phi + dp) % NUM_PHI, eta + de)
                    if not 0 <= other[1] < ne:
                        continue
                    assert other[0] in written
                    if other in masked and below(top, labels[other]):
                        if other in dropped:
                            st[dropped[other] + "_drop_raises"] += 1
                        labels[other] = top
                        raised.append(other)
                if raised:
                    st["last_raise_issue"] = c
                    st["raises"] += len(raised)
                landing[c + delay] = raised

        # The presented row is written from the next cycle on
        if c < NUM_PHI:
            r = presented_row(c, brk)
            written.add(r)
            for e in range(ne):
                if rows[r][e][0]:
                    masked.add((r, e))
                labels[(r, e)] = rows[r][e][1]

        if entry_first:
            enter(c)

        # Pushes at the end of the cycle
        made = 0
        for tower in landing.pop(c, []):
            push(tower, c)
            made += 1
        while made < PUSHES and staging:
            phi, etas = staging[0]
            push((phi, etas.pop(0)), c)
            made += 1
            if not etas:
                staging.popleft()

        if not entry_first:
            enter(c)

    frame = [[(rows[p][e][0], labels[(p, e)]) for e in range(ne)] for p in range(NUM_PHI)]
    st["fifo_left"] = len(fifo)
    st["side_left"] = len(side)
    st["stage_left"] = len(staging)
    return frame, not settled(frame, ne), st


def settled(frame, ne):
    # Converged exactly when no mask tower has a mask neighbour with a higher label, or with a
    # label where it has none.
    for phi in range(NUM_PHI):
        for eta in range(ne):
            mask, label = frame[phi][eta]
            if not mask:
                continue
            for dp in (-1, 0, 1):
                for de in (-1, 0, 1):
                    p, e = (phi + dp) % NUM_PHI, eta + de
                    if 0 <= e < ne and frame[p][e][0] and frame[p][e][1] > label:
                        return False
    return True


# SEEDS AND SWEEPS
def seeds_from_et(et, ne):
    def at(p, e):
        return et[p % NUM_PHI][e] if 0 <= e < ne else 0

    mask = [[et[p][e] > NBR_THR for e in range(ne)] for p in range(NUM_PHI)]
    labels = [[NONE] * ne for _ in range(NUM_PHI)]
    count = 0
    for p in range(NUM_PHI):
        for e in range(ne):
            v = et[p][e]
            if not mask[p][e] or v <= SEED_THR:
                continue
            # An earlier neighbour in raster order must be lower, a later one lower or equal
            earlier = [(dp, de) for dp in (-1, 0, 1) for de in (-1, 0, 1)
                       if ((p + dp) % NUM_PHI, e + de) < (p, e)]
            later = [(dp, de) for dp in (-1, 0, 1) for de in (-1, 0, 1)
                     if (dp, de) != (0, 0) and (dp, de) not in earlier]
            if all(at(p + dp, e + de) < v for dp, de in earlier) and \
                    all(at(p + dp, e + de) <= v for dp, de in later):
                if count < 64:
                    labels[p][e] = count
                count += 1
    return mask, labels


def dil(row, ne):
    return [max(row[max(0, e - 1):min(ne, e + 2)]) for e in range(ne)]


def run_max(values, mask_row, ne):
    out = [NONE] * ne
    e = 0
    while e < ne:
        if not mask_row[e]:
            e += 1
            continue
        start = e
        while e < ne and mask_row[e]:
            e += 1
        top = max(values[start:e])
        for k in range(start, e):
            out[k] = top
    return out


def sweep(inp, mask, ne, forward, brk, first_pass):
    step = 1 if forward else -1
    order = [(brk + step * k) % NUM_PHI for k in range(NUM_PHI)]
    out = [None] * NUM_PHI
    for k, r in enumerate(order):
        if k == 0:
            d = [NONE] * ne if first_pass else dil(inp[order[-1]], ne)
        else:
            d = dil(out[order[k - 1]], ne)
            if k == NUM_PHI - 1:
                d = [max(a, b) for a, b in zip(d, dil(out[order[0]], ne))]
        v = [max(inp[r][e], d[e]) if mask[r][e] else NONE for e in range(ne)]
        out[r] = run_max(v, mask[r], ne)
    return out


def pass4_rows(mask, labels, ne):
    x = [[labels[p][e] if mask[p][e] else NONE for e in range(ne)] for p in range(NUM_PHI)]
    for k in range(4):
        x = sweep(x, mask, ne, forward=(k % 2 == 0), brk=BREAKS[k], first_pass=(k == 0))
    return [[(mask[p][e], x[p][e]) for e in range(ne)] for p in range(NUM_PHI)]


# INPUT SHAPES
# Shapes given directly as pass-4 rows are drawn in presentation order (index k is the row
# presented in cycle k) and turned into phi rows by rotate().
def rotate(by_cycle):
    rows = [None] * NUM_PHI
    for k in range(NUM_PHI):
        rows[presented_row(k)] = by_cycle[k]
    return rows


def empty_rows(ne):
    return [[(False, NONE)] * ne for _ in range(NUM_PHI)]


def raw_random(rng, ne, density, label_prob):
    return [[(m, rng.randrange(64) if m and rng.random() < label_prob else NONE)
             for m in (rng.random() < density for _ in range(ne))] for _ in range(NUM_PHI)]


def swept_random(rng, ne, density, seed_prob):
    mask = [[rng.random() < density for _ in range(ne)] for _ in range(NUM_PHI)]
    labels = [[NONE] * ne for _ in range(NUM_PHI)]
    count = 0
    for p in range(NUM_PHI):
        for e in range(ne):
            if mask[p][e] and rng.random() < seed_prob and count < 64:
                labels[p][e] = count
                count += 1
    return pass4_rows(mask, labels, ne)


def showers(rng, ne, count, centres=None):
    et = [[rng.randrange(0, 6) for _ in range(ne)] for _ in range(NUM_PHI)]
    for k in range(count):
        pc = centres[k] if centres and k < len(centres) else rng.randrange(NUM_PHI)
        ec = rng.randrange(ne)
        peak = rng.randrange(60, 400)
        spread_p = rng.choice([1, 2, 3])
        spread_e = rng.choice([1, 2, 3])
        for dp in range(-4, 5):
            for de in range(-4, 5):
                e = ec + de
                if not 0 <= e < ne:
                    continue
                fall = (abs(dp) / spread_p + abs(de) / spread_e) * 0.9
                value = int(peak / (1.0 + fall * fall * 2.0)) + rng.randrange(0, 4)
                p = (pc + dp) % NUM_PHI
                et[p][e] = min(8191, et[p][e] + value)
    mask, labels = seeds_from_et(et, ne)
    return pass4_rows(mask, labels, ne)


def plateau(rng, ne, count, centre=None):
    et = [[0] * ne for _ in range(NUM_PHI)]
    for k in range(count):
        height = rng.randrange(3, 12)
        width = rng.randrange(2, 10)
        if centre is not None and k == 0:
            p0 = centre - height // 2 - rng.randrange(0, 2)
        else:
            p0 = rng.randrange(NUM_PHI)
        e0 = rng.randrange(0, max(1, ne - width))
        value = rng.choice([50, 50, 120, 300])
        for dp in range(height):
            for de in range(width):
                if e0 + de < ne:
                    p = (p0 + dp) % NUM_PHI
                    et[p][e0 + de] = max(et[p][e0 + de], value)
        # A lower rim keeps the plateau inside a wider mask
        for dp in range(-1, height + 1):
            for de in (-1, width):
                e = e0 + de
                if 0 <= e < ne:
                    p = (p0 + dp) % NUM_PHI
                    et[p][e] = max(et[p][e], 12)
    mask, labels = seeds_from_et(et, ne)
    return pass4_rows(mask, labels, ne)


def snakes(ne, snake_list):
    # Each snake: columns at eta0, eta0 + 2, ... over the rows top .. top + height - 1 (phi wraps),
    # joined at the bottom and the top in turn, with its seed at the top of the first column.
    mask = [[False] * ne for _ in range(NUM_PHI)]
    labels = [[NONE] * ne for _ in range(NUM_PHI)]
    for number, (top, height, columns, tail, eta0) in enumerate(snake_list):
        for col in range(columns):
            e = eta0 + 2 * col
            if e >= ne:
                break
            length = tail if col == columns - 1 else height
            for k in range(length):
                row = top + k if col % 2 == 0 else top + height - 1 - k
                mask[row % NUM_PHI][e] = True
            if col < columns - 1 and e + 2 < ne:
                row = top + height - 1 if col % 2 == 0 else top
                for d in (1, 2):
                    mask[row % NUM_PHI][e + d] = True
        labels[top % NUM_PHI][eta0] = 63 - number
    return pass4_rows(mask, labels, ne)


def walks(ne, count, amplitude, columns, tail):
    # Each walk starts at a label in the row presented in cycle 2, above an unlabelled tower of the
    # row presented in cycle 1, and winds through unlabelled towers of rows already presented,
    # one pop per tower.
    by_cycle = [[(False, NONE)] * ne for _ in range(NUM_PHI)]
    pitch = 2 * columns + 2
    for k in range(count):
        s = pitch * k
        first = s + 2
        if first + 2 * (columns - 1) >= ne or amplitude > 60:
            return None
        by_cycle[2][s] = (True, 40 + k)
        by_cycle[1][s + 1] = (True, NONE)
        for col in range(columns):
            e = first + 2 * col
            length = tail if (k == count - 1 and col == columns - 1) else amplitude
            for j in range(length):
                cycle = 1 + j if col % 2 == 0 else amplitude - j
                by_cycle[cycle][e] = (True, NONE)
            if col < columns - 1:
                cycle = amplitude if col % 2 == 0 else 1
                by_cycle[cycle][e + 1] = (True, NONE)
    return rotate([list(row) for row in by_cycle])


def staircase(ne, width, step, offset_step, last=NUM_PHI - 2):
    # Labels rise with the presentation cycle, each row a single run, so every row presented
    # after the first has candidates against the row before it.
    by_cycle = [[(False, NONE)] * ne for _ in range(NUM_PHI)]
    for k in range(NUM_PHI - 1 - last, NUM_PHI):
        start = (k * offset_step) % max(1, ne - width)
        label = max(0, 63 - (NUM_PHI - 1 - k) // step)
        for e in range(start, min(ne, start + width)):
            by_cycle[k][e] = (True, label)
    return rotate(by_cycle)


def side_overflow(ne, label):
    # The row presented second pushes every tower of the unlabelled break row aside.
    by_cycle = [[(False, NONE)] * ne for _ in range(NUM_PHI)]
    by_cycle[0] = [(True, NONE)] * ne
    by_cycle[1] = [(True, label)] * ne
    return rotate(by_cycle)


def last_over_first(ne, label):
    # The last row presented finds its candidates against the first row only.
    by_cycle = [[(False, NONE)] * ne for _ in range(NUM_PHI)]
    by_cycle[NUM_PHI - 1] = [(True, label)] * ne
    by_cycle[0] = [(True, NONE)] * ne
    by_cycle[1] = [(e % 4 == 1, NONE) for e in range(ne)]
    return rotate(by_cycle)


def idle_entries(ne, label):
    # A labelled row between two unlabelled ones: its candidates raise both neighbour rows at
    # once, and the pushes of those raises are still queued, with nothing left to raise, when the
    # budget runs out.
    by_cycle = [[(False, NONE)] * ne for _ in range(NUM_PHI)]
    by_cycle[10] = [(True, NONE)] * ne
    by_cycle[11] = [(True, label)] * ne
    by_cycle[12] = [(True, NONE)] * ne
    return rotate(by_cycle)


def stuck_in_row(ne):
    # Two labels side by side in one mask run and no mask above or below: no candidate, no pop.
    rows = empty_rows(ne)
    rows[20] = [(False, NONE)] * ne
    rows[20][3] = (True, 12)
    rows[20][4] = (True, 30)
    return rows


def stuck_pair(ne, first, second):
    # Two single mask towers that touch, the one presented later carrying the lower label, so
    # neither is a candidate and only the flag can tell.
    rows = empty_rows(ne)
    for (phi, eta), label in ((first, 40), (second, 9)):
        rows[phi] = list(rows[phi])
        rows[phi][eta] = (True, label)
    return rows


STUCK_PAIRS = {
    "stuck_diagonal_right": ((21, 5), (20, 6)),
    "stuck_diagonal_left": ((21, 6), (20, 5)),
    "stuck_vertical": ((51, 7), (50, 7)),
    "stuck_phi_seam": ((0, 3), (71, 4)),
    "stuck_break_rows": ((BREAKS[3], 2), ((BREAKS[3] + 1) % NUM_PHI, 3)),
    "stuck_edge": ((11, 0), (10, 1)),
}


# CASE LIST
class Case:
    def __init__(self, name, rows, gap=90):
        self.name = name
        self.rows = rows
        self.gap = gap


def encode(row):
    text = ""
    for mask, label in reversed(row):
        value = (0x80 if mask else 0) | ((0x40 | label) if label != NONE else 0)
        text += "%02x" % value
    return text


def no_drops(st):
    return st["fifo_drops"] == 0 and st["side_drops"] == 0 and st["stage_drops"] == 0


def left(st):
    return st["fifo_left"] + st["side_left"] + st["stage_left"]


def find_deadline_cases(ne, rng):
    # The last raising pop issues in each of the last four issue cycles, once where the raises
    # complete the labels and once where they are cut off. Budget cases use exactly 80 pops.
    wanted = {}
    issue_last = DEADLINE - 6
    for phase in range(issue_last - 3, issue_last + 1):
        wanted["deadline_done_%d" % phase] = (
            lambda s, u, phase=phase: not u and s["pops"] < BUDGET and s["last_raise_issue"] == phase)
        wanted["deadline_cut_%d" % phase] = (
            lambda s, u, phase=phase: u and s["pops"] < BUDGET and s["last_raise_issue"] == phase
            and no_drops(s))
    wanted["budget_done"] = lambda s, u: not u and s["pops"] == BUDGET
    wanted["budget_cut"] = (
        lambda s, u: u and s["pops"] == BUDGET and s["last_raise_issue"] < s["last_issue"]
        and no_drops(s))
    # The 80th pop raises towers whose own pops never come
    wanted["budget_done_last_raises"] = (
        lambda s, u: not u and s["pops"] == BUDGET and s["last_raise_issue"] == s["last_issue"])
    wanted["budget_cut_last_raises"] = (
        lambda s, u: u and s["pops"] == BUDGET and s["last_raise_issue"] == s["last_issue"]
        and no_drops(s))
    found = {}

    def take(rows):
        _, unconverged, st = run_queue(rows, ne)
        for name, test in wanted.items():
            if name not in found and test(st, unconverged):
                found[name] = rows
        return len(found) == len(wanted)

    shapes = []
    for columns in (3, 2, 1):
        for count in (1, 2, 3, 4, 5):
            for amplitude in range(3, 50):
                for tail in range(1, amplitude + 1, 1 if amplitude < 20 else 3):
                    shapes.append(("walk", count, amplitude, columns, tail))
    for shape in shapes:
        rows = walks(ne, *shape[1:])
        if rows is not None and take(rows):
            break
    if len(found) < len(wanted):
        singles = [(top, height, columns, tail) for top in range(0, NUM_PHI, 3)
                   for height in (8, 10, 12, 14) for columns in (6, 8) for tail in range(1, height + 1)]
        rng.shuffle(singles)
        for top, height, columns, tail in singles[:3000]:
            if take(snakes(ne, [(top, height, columns, tail, 0)])):
                break
    return found, sorted(set(wanted) - set(found))


def find_staircases(ne):
    wanted = {
        "fifo_full_no_stage_drop": lambda s: s["fifo_drops"] > 0 and s["stage_drops"] == 0,
        "fifo_full_and_stage_drop": lambda s: s["fifo_drops"] > 0 and s["stage_drops"] > 0,
        "stage_full_no_fifo_drop": lambda s: s["stage_drops"] > 0 and s["fifo_drops"] == 0,
    }
    found = {}
    for last in (NUM_PHI - 2, 14, 10):
        for width in range(2, ne + 1):
            for step in (1, 2, 3):
                for offset_step in (0, 1, 3):
                    rows = staircase(ne, width, step, offset_step, last)
                    _, _, st = run_queue(rows, ne)
                    for name, test in wanted.items():
                        if name not in found and test(st):
                            found[name] = rows
                    if len(found) == len(wanted):
                        return found, []
    return found, sorted(set(wanted) - set(found))


def find_break_snakes(ne, full):
    # Snakes across the break rows, with pushes into the break row sent aside and pops next to it
    found = []
    for top in (BREAKS[3] + d for d in (-9, -7, -5, -3, -11, -13, -2, -15)):
        for height in (8, 10, 12, 14, 16):
            config = [(top, height, 6, height, 0)]
            if ne >= 22:
                config.append((top + 3, height, 6, height - 2, 11))
            rows = snakes(ne, config)
            _, _, st = run_queue(rows, ne)
            if st["break_pops"] > 0 and st["side_pushes"] > 0 and st["side_pops"] > 0:
                found.append(("break_snake_%d_%d" % (top, height), rows))
    return found[:(6 if full else 2)]


# Near misses of the rules that change labels, the flag, the pop count or the occupancies at the
# window close, which the testbench compares. The FIFO and side buffer depths are left out
# because an entry that finds either full has more work ahead of it than the remaining pops can
# reach.
OBSERVED = ("pops", "fifo_left", "side_left", "stage_left")

NEAR_MISSES = {
    "side_last70": dict(side_last=NUM_PHI - 2),
    "side_last72": dict(side_last=NUM_PHI),
    "side_first73": dict(side_first=NUM_PHI + 1),
    "side_row_below": dict(side_shift=-1),
    "side_row_above": dict(side_shift=1),
    "no_seam_compare": dict(seam_compare=False),
    "stage_entry_first": dict(entry_first=True),
    "budget79": dict(budget=BUDGET - 1),
    "budget81": dict(budget=BUDGET + 1),
    "issue_last_early": dict(issue_last=DEADLINE - 7),
    "issue_last_late": dict(issue_last=DEADLINE - 5),
    "push_delay2": dict(delay=2),
    "push_delay4": dict(delay=4),
    "order_sides_swapped": dict(order=[(-1, -1), (-1, 0), (-1, 1), (0, 1), (0, -1), (1, -1), (1, 0), (1, 1)]),
    "order_rows_swapped": dict(order=[(1, -1), (1, 0), (1, 1), (0, -1), (0, 1), (-1, -1), (-1, 0), (-1, 1)]),
    "order_eta_first": dict(order=[(-1, -1), (0, -1), (1, -1), (-1, 0), (1, 0), (-1, 1), (0, 1), (1, 1)]),
}

# Searched as well, but not required: no input is known where these change the result.
OPTIONAL_NEAR_MISSES = {
    "stage_rows7": dict(stage_rows=STAGE_ROWS - 1),
    "stage_rows9": dict(stage_rows=STAGE_ROWS + 1),
}


def boundary_candidates(ne, rng, extra):
    for rows in extra:
        yield rows
    for k in range(600):
        kind = k % 6
        if kind == 0:
            yield raw_random(rng, ne, rng.choice([0.15, 0.3, 0.5, 0.7]), rng.choice([0.2, 0.5, 0.9]))
        elif kind == 1:
            yield staircase(ne, rng.randrange(2, ne + 1), rng.choice([1, 2, 3]), rng.choice([0, 1, 3]),
                            rng.choice([NUM_PHI - 2, 40, 20, 14, 10, 8]))
        elif kind == 2:
            rows = side_overflow(ne, rng.randrange(1, 64))
            for e in range(ne):
                if rng.random() < 0.4:
                    rows[presented_row(1)][e] = (False, NONE)
            yield rows
        elif kind == 3:
            rows = walks(ne, rng.randrange(1, 5), rng.randrange(3, 45), rng.choice([1, 2, 3]),
                         rng.randrange(1, 4))
            if rows is not None:
                # A shelf in the row presented last makes the walks push into the break row late
                for e in range(ne):
                    if rng.random() < 0.5:
                        rows[presented_row(NUM_PHI - 1)][e] = (True, NONE)
                yield rows
        elif kind == 4:
            rows = last_over_first(ne, rng.randrange(1, 64))
            for e in range(ne):
                if rng.random() < 0.3:
                    rows[presented_row(NUM_PHI - 1)][e] = (False, NONE)
            yield rows
        else:
            yield raw_random(rng, ne, 0.9, 0.05)


def find_boundaries(ne, rng, extra):
    every = dict(NEAR_MISSES, **OPTIONAL_NEAR_MISSES)
    found = {}
    chosen = []
    for rows in boundary_candidates(ne, rng, extra):
        reference = run_queue(rows, ne)
        hits = []
        for name, change in every.items():
            if name in found:
                continue
            other = run_queue(rows, ne, **change)
            if other[0] != reference[0] or other[1] != reference[1] or any(
                    other[2][key] != reference[2][key] for key in OBSERVED):
                found[name] = rows
                hits.append(name)
        if hits:
            chosen.append(("boundary_" + "_".join(hits), rows))
        if len(found) == len(every):
            break
    unseen = sorted(set(OPTIONAL_NEAR_MISSES) - set(found))
    missing = sorted("boundary_" + name for name in set(NEAR_MISSES) - set(found))
    return chosen, missing, unseen


def build_cases(ne, rng, full):
    cases = []
    missing = []

    for k in range(6 if full else 3):
        cases.append(Case("raw_random_%d" % k,
                          raw_random(rng, ne, rng.choice([0.2, 0.4, 0.6, 0.8]), rng.choice([0.3, 0.7, 1.0]))))
    for k in range(8 if full else 3):
        cases.append(Case("swept_random_%d" % k,
                          swept_random(rng, ne, rng.choice([0.3, 0.45, 0.55, 0.65]),
                                       rng.choice([0.01, 0.03, 0.08]))))
    centres = [[(BREAKS[3] + d) % NUM_PHI for d in (-1, 0, 1, 2)], [70, 71, 0, 1], None]
    for k in range(6 if full else 3):
        cases.append(Case("showers_%d" % k, showers(rng, ne, rng.randrange(4, 14), centres[k % 3])))
    plateau_centres = [BREAKS[3], 0, None, BREAKS[3] + 1]
    for k in range(4 if full else 2):
        cases.append(Case("plateau_%d" % k, plateau(rng, ne, rng.randrange(2, 6), plateau_centres[k])))

    snakes_found = find_break_snakes(ne, full)
    if not snakes_found:
        missing.append("break_snake")
    for name, rows in snakes_found:
        cases.append(Case(name, rows))

    # Back to back, so both engines run to the deadline in turn
    found, lost = find_deadline_cases(ne, rng)
    missing += lost
    for name in sorted(found):
        cases.append(Case(name, found[name]))
    deadline_rows = [found[name] for name in sorted(found) if name.startswith("deadline_cut")]

    found, lost = find_staircases(ne)
    missing += lost
    for name in sorted(found):
        cases.append(Case(name, found[name]))

    chosen, lost, unseen = find_boundaries(ne, rng, deadline_rows)
    missing += lost
    if unseen:
        print("# %d towers: no input found for the near misses %s" % (ne, ", ".join(unseen)))
    for name, rows in chosen:
        cases.append(Case(name, rows))

    cases.append(Case("side_full", side_overflow(ne, 37)))
    cases.append(Case("last_over_first", last_over_first(ne, 50)))
    cases.append(Case("idle_entries", idle_entries(ne, 44)))
    cases.append(Case("stuck_in_row", stuck_in_row(ne)))
    for name, (first, second) in STUCK_PAIRS.items():
        cases.append(Case(name, stuck_pair(ne, first, second)))
    cases.append(Case("empty", empty_rows(ne)))

    # Flag classes the list must hold
    classes = {
        "converged with entries left": lambda u, s: not u and left(s) > 0,
        "unconverged with entries left": lambda u, s: u and left(s) > 0,
        "unconverged with nothing left": lambda u, s: u and left(s) == 0,
        "a raise of a tower whose push a full FIFO dropped": lambda u, s: s["fifo_drop_raises"] > 0,
    }
    # The small build's random masks fill the side buffer too rarely
    if full:
        classes["a raise of a tower whose push a full side buffer dropped"] = (
            lambda u, s: s["side_drop_raises"] > 0)
    results = [run_queue(case.rows, ne)[1:] for case in cases]
    for name, test in classes.items():
        if not any(test(u, s) for u, s in results):
            missing.append(name)
    for case, (unconverged, st) in zip(cases, results):
        if case.name.startswith("stuck") and not (unconverged and st["pops"] == 0):
            missing.append(case.name + " (not stuck)")

    # Spacing: most events back to back, some later, one engine idle for a whole window
    later = [91, 93, 97, 130, 181, 270, 451]
    for k, case in enumerate(cases):
        if k % 7 == 4 and not case.name.startswith(("deadline", "budget")):
            case.gap = later[(k // 7) % len(later)]
    return cases, missing


def write_cases(path, ne, cases, rng):
    lines = ["# pass-4 rows and final labels, one block per event, written by gen.py",
             "N %d %d" % (ne, len(cases))]
    summary = []
    for case in cases:
        frame, unconverged, st = run_queue(case.rows, ne)
        bcid = rng.randrange(4096)
        lines.append("E %s %d %d %d %d %d %d %d" % (
            case.name, case.gap, int(unconverged), st["pops"], bcid, st["fifo_left"],
            st["side_left"], st["stage_left"]))
        for c in range(NUM_PHI):
            phi = presented_row(c)
            lines.append("I %d %s" % (phi, encode(case.rows[phi])))
        for phi in range(NUM_PHI):
            lines.append("O %d %s" % (phi, encode(frame[phi])))
        summary.append((case.name, case.gap, unconverged, st))
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")
    return summary


def main():
    if len(sys.argv) not in (2, 3):
        raise SystemExit("usage: gen.py <outdir> [seed]")
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(int(sys.argv[2]) if len(sys.argv) == 3 else 20240611)
    report = []
    missing_all = []
    for build, ne, full in (("large", 40, True), ("small", 16, False)):
        cases, missing = build_cases(ne, rng, full)
        missing_all += ["%s:%s" % (build, m) for m in missing]
        summary = write_cases(os.path.join(outdir, "queue_%s.txt" % build), ne, cases, rng)
        for name, gap, unconverged, s in summary:
            report.append("%-6s %-44s gap=%3d unconv=%d pops=%2d last=%3d raise=%3d cand=%4d "
                          "side_push=%2d drops(f/s/st)=%d/%d/%d left(f/s/st)=%d/%d/%d" % (
                              build, name, gap, unconverged, s["pops"], s["last_issue"],
                              s["last_raise_issue"], s["candidates"], s["side_pushes"],
                              s["fifo_drops"], s["side_drops"], s["stage_drops"], s["fifo_left"],
                              s["side_left"], s["stage_left"]))
    with open(os.path.join(outdir, "queue_cases.txt"), "w") as f:
        f.write("\n".join(report) + "\n")
    print("\n".join(report))
    if missing_all:
        raise SystemExit("cases not found: " + ", ".join(missing_all))


if __name__ == "__main__":
    main()
