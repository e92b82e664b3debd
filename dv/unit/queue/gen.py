#!/usr/bin/env python3
import os
import random
import sys
from collections import deque

NUM_PHI = 72
WINDOW = 90
ISSUE_LAST = 84
BUDGET = 80
FIFO_DEPTH = 256
SIDE_DEPTH = 16
STAGE_ROWS = 8
PUSHES = 8
SEED_THR = 40
NBR_THR = 8
NONE = -1

NEIGHBOUR_ORDER = [(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1)]


# QUEUE WINDOW
def lower_in(row, eta, label, ne):
    for d in (-1, 0, 1):
        e = eta + d
        if 0 <= e < ne:
            mask, other = row[e]
            if mask and other < label:
                return True
    return False


def queue_window(rows, ne, side_last=NUM_PHI - 1, side_first=NUM_PHI, stage_rows=STAGE_ROWS,
                 fifo_depth=FIFO_DEPTH, side_depth=SIDE_DEPTH, entry_first=False, budget=BUDGET,
                 delay=3, order=NEIGHBOUR_ORDER):
    # The keyword arguments exist only to search for cases that tell the rules from near misses.

    frame = [None] * NUM_PHI
    written = [False] * NUM_PHI
    fifo = deque()
    side = deque()
    staging = deque()
    mark = False
    pops = 0
    pop_pushes = {}
    entries = {}
    stats = dict(pops=0, last_issue=-1, last_raise_issue=-1, fifo_drops=0, side_drops=0,
                 stage_drops=0, side_pushes=0, fifo_max=0, side_max=0, seam_pops=0,
                 candidates=0, raises=0)

    def push(addr, c):
        nonlocal mark
        if addr[0] == NUM_PHI - 1 and c <= side_last:
            stats["side_pushes"] += 1
            if len(side) >= side_depth:
                mark = True
                stats["side_drops"] += 1
            else:
                side.append(addr)
        else:
            if len(fifo) >= fifo_depth:
                mark = True
                stats["fifo_drops"] += 1
            else:
                fifo.append(addr)

    for c in range(WINDOW):
        # Presentation and candidates
        if c < NUM_PHI:
            r = NUM_PHI - 1 - c
            if r != NUM_PHI - 1:
                compared = [rows[r + 1]] + ([rows[NUM_PHI - 1]] if r == 0 else [])
                cands = [e for e in range(ne) if rows[r][e][1] != NONE and
                         any(lower_in(other, e, rows[r][e][1], ne) for other in compared)]
                if cands:
                    entries[c + 1] = (r, cands)
                    stats["candidates"] += len(cands)

        # Issue
        if c <= ISSUE_LAST and pops < budget:
            popped = None
            if c >= side_first and side:
                popped = side.popleft()
            elif fifo:
                phi = fifo[0][0]
                if all(written[(phi + d) % NUM_PHI] for d in (-1, 0, 1)):
                    popped = fifo.popleft()
            if popped is not None:
                pops += 1
                stats["last_issue"] = c
                if popped[0] in (NUM_PHI - 2, NUM_PHI - 1, 0):
                    stats["seam_pops"] += 1
                phi, eta = popped
                label = frame[phi][eta][1]
                assert label != NONE, "popped tower without a label"
                raised = []
                for dp, de in order:
                    p = (phi + dp) % NUM_PHI
                    e = eta + de
                    if not 0 <= e < ne:
                        continue
                    assert written[p]
                    mask, other = frame[p][e]
                    if mask and other < label:
                        frame[p][e] = (mask, label)
                        raised.append((p, e))
                if raised:
                    stats["last_raise_issue"] = c
                    stats["raises"] += len(raised)
                pop_pushes[c + delay] = raised

        # The presented row is written from the next cycle on
        if c < NUM_PHI:
            r = NUM_PHI - 1 - c
            frame[r] = list(rows[r])
            written[r] = True

        if entry_first and c in entries:
            if len(staging) >= stage_rows:
                mark = True
                stats["stage_drops"] += 1
            else:
                phi, etas = entries[c]
                staging.append((phi, deque(etas)))

        # Pushes
        made = 0
        for addr in pop_pushes.get(c, []):
            push(addr, c)
            made += 1
        while made < PUSHES and staging:
            phi, etas = staging[0]
            push((phi, etas.popleft()), c)
            made += 1
            if not etas:
                staging.popleft()

        # Staging entry, after this cycle's pushes
        if not entry_first and c in entries:
            if len(staging) >= stage_rows:
                mark = True
                stats["stage_drops"] += 1
            else:
                phi, etas = entries[c]
                staging.append((phi, deque(etas)))

        stats["fifo_max"] = max(stats["fifo_max"], len(fifo))
        stats["side_max"] = max(stats["side_max"], len(side))

    stats["pops"] = pops
    stats["fifo_left"] = len(fifo)
    stats["side_left"] = len(side)
    stats["stage_left"] = len(staging)
    unconverged = bool(fifo or side or staging or mark)
    return frame, unconverged, stats


def fixed_point(frame, ne):
    for phi in range(NUM_PHI):
        for eta in range(ne):
            mask, label = frame[phi][eta]
            if not mask:
                continue
            others = [(phi, eta + 1)] + [((phi + 1) % NUM_PHI, eta + d) for d in (-1, 0, 1)]
            for p, e in others:
                if 0 <= e < ne and frame[p][e][0] and frame[p][e][1] != label:
                    return False
    return True


def sweep_settled(rows, ne):
    # Invariants of a reverse sweep output: uniform mask runs, and every mask tower at least its
    # neighbours in the row presented before it (row 0 also against row 71).
    for r in range(NUM_PHI):
        row = rows[r]
        for e in range(ne - 1):
            if row[e][0] and row[e + 1][0] and row[e][1] != row[e + 1][1]:
                return False
        earlier = [rows[r + 1]] if r < NUM_PHI - 1 else []
        if r == 0:
            earlier.append(rows[NUM_PHI - 1])
        for other in earlier:
            for e in range(ne):
                if row[e][0] and any(0 <= e + d < ne and other[e + d][1] > row[e][1] for d in (-1, 0, 1)):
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
            strict = [at(p - 1, e - 1), at(p - 1, e), at(p - 1, e + 1), at(p, e - 1)]
            loose = [at(p, e + 1), at(p + 1, e - 1), at(p + 1, e), at(p + 1, e + 1)]
            if all(x < v for x in strict) and all(x <= v for x in loose):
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


def sweep(inp, mask, ne, forward, first_pass):
    order = list(range(NUM_PHI)) if forward else list(range(NUM_PHI - 1, -1, -1))
    seam = NUM_PHI - 1 if forward else 0
    out = [None] * NUM_PHI
    for idx, r in enumerate(order):
        if idx == 0:
            d = [NONE] * ne if first_pass else dil(inp[seam], ne)
        else:
            d = dil(out[order[idx - 1]], ne)
            if idx == NUM_PHI - 1:
                d = [max(a, b) for a, b in zip(d, dil(out[order[0]], ne))]
        v = [max(inp[r][e], d[e]) if mask[r][e] else NONE for e in range(ne)]
        out[r] = run_max(v, mask[r], ne)
    return out


def pass4_rows(mask, labels, ne):
    x = [[labels[p][e] if mask[p][e] else NONE for e in range(ne)] for p in range(NUM_PHI)]
    for k in range(4):
        x = sweep(x, mask, ne, forward=(k % 2 == 0), first_pass=(k == 0))
    return [[(mask[p][e], x[p][e]) for e in range(ne)] for p in range(NUM_PHI)]


# INPUT SHAPES
def empty_rows(ne):
    return [[(False, NONE)] * ne for _ in range(NUM_PHI)]


def raw_random(rng, ne, density, label_prob):
    rows = []
    for _ in range(NUM_PHI):
        row = []
        for _ in range(ne):
            mask = rng.random() < density
            label = rng.randrange(64) if mask and rng.random() < label_prob else NONE
            row.append((mask, label))
        rows.append(row)
    return rows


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


def plateau(rng, ne, count, seam):
    et = [[0] * ne for _ in range(NUM_PHI)]
    for k in range(count):
        height = rng.randrange(3, 12)
        width = rng.randrange(2, 10)
        p0 = (NUM_PHI - height // 2 - rng.randrange(0, 2)) if (seam and k == 0) else rng.randrange(NUM_PHI)
        e0 = rng.randrange(0, max(1, ne - width))
        value = rng.choice([50, 50, 120, 300])
        for dp in range(height):
            for de in range(width):
                e = e0 + de
                if e < ne:
                    p = (p0 + dp) % NUM_PHI
                    et[p][e] = max(et[p][e], value)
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
    # Each walk starts at a row-69 label above an unlabelled row-70 tower and winds up through
    # unlabelled towers in the rows already written, one queue pop per tower.
    rows = empty_rows(ne)
    pitch = 2 * columns + 2
    for k in range(count):
        s = pitch * k
        first = s + 2
        if first + 2 * (columns - 1) >= ne or amplitude > 60:
            return None
        rows[NUM_PHI - 3][s] = (True, 40 + k)
        rows[NUM_PHI - 2][s + 1] = (True, NONE)
        for col in range(columns):
            e = first + 2 * col
            length = tail if (k == count - 1 and col == columns - 1) else amplitude
            for j in range(length):
                r = NUM_PHI - 2 - j if col % 2 == 0 else NUM_PHI - 1 - amplitude + j
                rows[r][e] = (True, NONE)
            if col < columns - 1:
                r = NUM_PHI - 1 - amplitude if col % 2 == 0 else NUM_PHI - 2
                rows[r][e + 1] = (True, NONE)
    return rows


def staircase(ne, width, step, offset_step, last_row=NUM_PHI - 2):
    # Labels fall with phi, each row a single run, so every row has candidates against the next.
    rows = empty_rows(ne)
    for r in range(last_row + 1):
        start = (r * offset_step) % max(1, ne - width)
        label = max(0, 63 - r // step)
        for e in range(start, min(ne, start + width)):
            rows[r][e] = (True, label)
    return rows


def side_overflow(ne, label):
    rows = empty_rows(ne)
    for e in range(ne):
        rows[NUM_PHI - 2][e] = (True, label)
        rows[NUM_PHI - 1][e] = (True, NONE)
    return rows


def seam_row0(ne, label):
    rows = empty_rows(ne)
    for e in range(ne):
        rows[0][e] = (True, label)
        rows[NUM_PHI - 1][e] = (True, NONE)
        rows[NUM_PHI - 2][e] = (e % 4 == 1, NONE)
    return rows


# CASE LIST
class Case:
    def __init__(self, name, rows, gap=WINDOW):
        self.name = name
        self.rows = rows
        self.gap = gap


def encode(row):
    text = ""
    for mask, label in reversed(row):
        value = (0x80 if mask else 0) | ((0x40 | label) if label != NONE else 0)
        text += "%02x" % value
    return text


def find_serpentines(ne, rng):
    phases = {}
    for last in (81, 82, 83, 84):
        phases["serpentine_converged_last%d" % last] = (
            lambda s, u, last=last: not u and s["pops"] < BUDGET and s["last_issue"] == last)
        phases["serpentine_window_raise%d" % last] = (
            lambda s, u, last=last: u and s["pops"] < BUDGET and s["last_raise_issue"] == last and no_drops(s))
    budget = {
        "walk_budget_converged": lambda s, u: not u and s["pops"] == BUDGET,
        "walk_budget_unconverged": lambda s, u: u and s["pops"] == BUDGET and no_drops(s),
    }
    found = {}
    names = {}

    singles = [(top, height, tail) for top in range(0, 60) for height in (8, 10, 12, 14)
               for tail in range(1, height + 1)]
    rng.shuffle(singles)
    for top, height, tail in singles:
        rows = snakes(ne, [(top, height, 6, tail, 0)])
        _, unconverged, stats = queue_window(rows, ne)
        for name, test in phases.items():
            if name not in found and test(stats, unconverged):
                found[name] = rows
        if all(name in found for name in phases):
            break

    # Serpentine walks first, hairpins and straight columns where the build is too narrow
    for columns in (3, 2, 1):
        for count in range(2, 6):
            for amplitude in range(3, 30):
                for tail in range(1, amplitude + 1):
                    rows = walks(ne, count, amplitude, columns, tail)
                    if rows is None:
                        continue
                    _, unconverged, stats = queue_window(rows, ne)
                    for name, test in budget.items():
                        if name not in found and test(stats, unconverged):
                            found[name] = rows
                            names[name] = "%s_%dx%d" % (name, count, columns)
            if all(name in found for name in budget):
                break
        if all(name in found for name in budget):
            break

    missing = sorted((set(phases) | set(budget)) - set(found))
    return {names.get(name, name): rows for name, rows in found.items()}, missing


def no_drops(stats):
    return stats["fifo_drops"] == 0 and stats["side_drops"] == 0 and stats["stage_drops"] == 0


def find_staircases(ne):
    wanted = {
        "fifo_full_no_stage_drop": lambda s: s["fifo_drops"] > 0 and s["stage_drops"] == 0,
        "fifo_full_and_stage_drop": lambda s: s["fifo_drops"] > 0 and s["stage_drops"] > 0,
        "stage_full_no_fifo_drop": lambda s: s["stage_drops"] > 0 and s["fifo_drops"] == 0,
    }
    found = {}
    for last_row in (NUM_PHI - 2, 14, 10):
        for width in range(2, ne + 1):
            for step in (1, 2, 3):
                for offset_step in (0, 1, 3):
                    rows = staircase(ne, width, step, offset_step, last_row)
                    _, _, stats = queue_window(rows, ne)
                    for name, test in wanted.items():
                        if name not in found and test(stats):
                            found[name] = rows
                    if len(found) == len(wanted):
                        return found, []
    return found, sorted(set(wanted) - set(found))


# Near misses of the rules that change labels, the flag or the pop count. The FIFO and side
# buffer depths are left out because an entry that finds either full has more work ahead of it
# than the remaining pops can reach. The testbench compares the occupancies at the window close.
MUTANTS = {
    "side_last70": dict(side_last=NUM_PHI - 2),
    "side_last72": dict(side_last=NUM_PHI),
    "side_first73": dict(side_first=NUM_PHI + 1),
    "stage_entry_first": dict(entry_first=True),
    "budget79": dict(budget=BUDGET - 1),
    "budget81": dict(budget=BUDGET + 1),
    "push_delay2": dict(delay=2),
    "push_delay4": dict(delay=4),
    "order_sides_swapped": dict(order=[(-1, -1), (-1, 0), (-1, 1), (0, 1), (0, -1), (1, -1), (1, 0), (1, 1)]),
    "order_rows_swapped": dict(order=[(1, -1), (1, 0), (1, 1), (0, -1), (0, 1), (-1, -1), (-1, 0), (-1, 1)]),
    "order_eta_first": dict(order=[(-1, -1), (0, -1), (1, -1), (-1, 0), (1, 0), (-1, 1), (0, 1), (1, 1)]),
}


# Searched as well, but not required: no input is known where these change the result.
OPTIONAL_MUTANTS = {
    "stage_rows7": dict(stage_rows=STAGE_ROWS - 1),
    "stage_rows9": dict(stage_rows=STAGE_ROWS + 1),
}


def boundary_candidates(ne, rng):
    for k in range(400):
        kind = k % 5
        if kind == 0:
            yield raw_random(rng, ne, rng.choice([0.15, 0.3, 0.5, 0.7]), rng.choice([0.2, 0.5, 0.9]))
        elif kind == 1:
            yield staircase(ne, rng.randrange(2, ne + 1), rng.choice([1, 2, 3]), rng.choice([0, 1, 3]),
                            rng.choice([NUM_PHI - 2, 40, 20, 14, 10, 8]))
        elif kind == 2:
            rows = side_overflow(ne, rng.randrange(1, 64))
            for e in range(ne):
                if rng.random() < 0.4:
                    rows[NUM_PHI - 2][e] = (False, NONE)
            yield rows
        elif kind == 3:
            rows = walks(ne, rng.randrange(1, 5), rng.randrange(3, 30), rng.choice([1, 2, 3]),
                         rng.randrange(1, 4))
            if rows is not None:
                # A row-70 shelf under row 71 makes the walks push into row 71 late
                for e in range(ne):
                    if rng.random() < 0.5:
                        rows[NUM_PHI - 1][e] = (True, NONE)
                yield rows
        else:
            yield raw_random(rng, ne, 0.9, 0.05)


def find_boundaries(ne, rng):
    every = dict(MUTANTS, **OPTIONAL_MUTANTS)
    found = {}
    chosen = []
    for rows in boundary_candidates(ne, rng):
        reference = queue_window(rows, ne)
        hits = []
        for name, change in every.items():
            if name in found:
                continue
            other = queue_window(rows, ne, **change)
            if other[0] != reference[0] or other[1] != reference[1] or other[2]["pops"] != reference[2]["pops"]:
                found[name] = rows
                hits.append(name)
        if hits:
            chosen.append(("boundary_" + "_".join(hits), rows))
        if len(found) == len(every):
            break
    unseen = sorted(set(OPTIONAL_MUTANTS) - set(found))
    missing = sorted("boundary_" + name for name in set(MUTANTS) - set(found))
    return dict(chosen), missing, unseen


def build_cases(ne, rng, full):
    cases = []
    missing = []

    for k in range(6 if full else 3):
        cases.append(Case("raw_random_%d" % k,
                          raw_random(rng, ne, rng.choice([0.2, 0.4, 0.6, 0.8]), rng.choice([0.3, 0.7, 1.0]))))
    for k in range(8 if full else 3):
        cases.append(Case("swept_random_%d" % k,
                          swept_random(rng, ne, rng.choice([0.3, 0.45, 0.55, 0.65]), rng.choice([0.01, 0.03, 0.08]))))
    for k in range(6 if full else 2):
        seam = k % 2 == 0
        cases.append(Case("showers_%d" % k,
                          showers(rng, ne, rng.randrange(4, 14), [70, 71, 0, 1] if seam else None)))
    for k in range(4 if full else 2):
        cases.append(Case("plateau_%d" % k, plateau(rng, ne, rng.randrange(2, 6), seam=(k % 2 == 0))))

    # Seam snakes cross rows 70, 71 and 0 while the queue runs
    seam_count = 0
    for top in (58, 60, 62, 64, 66, 68, 56, 54):
        for height in (10, 12, 14, 16):
            config = [(top, height, 6, height, 0)]
            if ne >= 22:
                config.append((top + 3, height, 6, height - 2, 11))
            rows = snakes(ne, config)
            _, _, stats = queue_window(rows, ne)
            if stats["seam_pops"] > 0 and stats["side_pushes"] > 0 and seam_count < (6 if full else 2):
                cases.append(Case("seam_snake_%d_%d" % (top, height), rows))
                seam_count += 1
    if seam_count == 0:
        missing.append("seam_snake")

    found, lost = find_serpentines(ne, rng)
    missing += lost
    for name in sorted(found):
        cases.append(Case(name, found[name]))

    found, lost = find_staircases(ne)
    missing += lost
    for name in sorted(found):
        cases.append(Case(name, found[name]))

    found, lost, unseen = find_boundaries(ne, rng)
    missing += lost
    if unseen:
        print("# %d towers: no input found for the near misses %s" % (ne, ", ".join(unseen)))
    for name in sorted(found):
        cases.append(Case(name, found[name]))

    cases.append(Case("side_full", side_overflow(ne, 37)))
    cases.append(Case("seam_row0_over_row71", seam_row0(ne, 50)))
    cases.append(Case("empty", empty_rows(ne)))

    # Spacing: most events back to back, a few later
    for k, case in enumerate(cases):
        if k % 9 == 4:
            case.gap = rng.choice([91, 93, 97, 130])
    return cases, missing


def write_cases(path, ne, cases, rng):
    lines = ["# pass-4 rows and final labels, one block per event, written by gen.py",
             "N %d %d" % (ne, len(cases))]
    summary = []
    for k, case in enumerate(cases):
        frame, unconverged, stats = queue_window(case.rows, ne)
        settled = sweep_settled(case.rows, ne)
        if settled and not unconverged and not fixed_point(frame, ne):
            raise SystemExit("model error: converged settled event %s is not a fixed point" % case.name)
        bcid = rng.randrange(4096)
        lines.append("E %s %d %d %d %d %d %d %d %d" % (
            case.name, case.gap, int(unconverged), stats["pops"], bcid, int(settled),
            stats["fifo_left"], stats["side_left"], stats["stage_left"]))
        for c in range(NUM_PHI):
            phi = NUM_PHI - 1 - c
            lines.append("I %d %s" % (phi, encode(case.rows[phi])))
        for phi in range(NUM_PHI):
            lines.append("O %d %s" % (phi, encode(frame[phi])))
        summary.append((case.name, unconverged, settled, stats))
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
        for name, unconverged, settled, s in summary:
            report.append("%-6s %-32s unconv=%d settled=%d pops=%2d last=%2d raise=%2d cand=%4d "
                          "fifo_max=%3d side_push=%2d drops(f/s/st)=%d/%d/%d left(f/s/st)=%d/%d/%d" % (
                              build, name, unconverged, settled, s["pops"], s["last_issue"],
                              s["last_raise_issue"], s["candidates"], s["fifo_max"], s["side_pushes"],
                              s["fifo_drops"], s["side_drops"], s["stage_drops"], s["fifo_left"],
                              s["side_left"], s["stage_left"]))
    with open(os.path.join(outdir, "queue_cases.txt"), "w") as f:
        f.write("\n".join(report) + "\n")
    print("\n".join(report))
    if missing_all:
        raise SystemExit("cases not found: " + ", ".join(missing_all))


if __name__ == "__main__":
    main()
