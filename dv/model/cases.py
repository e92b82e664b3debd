import numpy as np

from . import registers as reg
from .build import (BUILDS, FRAME_BEATS, FRAME_WORDS, MAX_SEEDS, NUM_PHI, NUM_SEGMENTS,
                    RESET_SYNC_CYCLES, SLOT_CYCLES)
from .events import (GENERATORS, burst, convergence_images, deadline_images, edge_rows,
                     every_row, first_seeds, full_rows, last_seeds, occupancy_event,
                     overflow_ladders, random_calibration, random_ladder, row_capacity, scatter,
                     seed_bursts_random, seed_image, seed_rows_random, tower_words)
from .centroid_cases import CENTROID_CASES, CENTROID_GENERATORS
from .control_cases import CONTROL_CASES
from .edge_cases import EDGE_CASES
from .extreme_cases import EXTREME_CASES
from .far_cases import FAR_CASES
from .limit_cases import LIMIT_CASES
from .lock_retry_cases import LOCK_RETRY_CASES
from .meeting_cases import MEETING_CASES
from .path_cases import PATH_CASES, PATH_GENERATORS
from .port_cases import PORT_CASES
from .stall_cases import STALL_CASES
from .axi_port_cases import AXI_PORT_CASES
from .port_meet_cases import PORT_MEET_CASES
from .search_cases import SEARCH_CASES
from .capture_cases import CAPTURE_CASES
from .reset_soak_cases import RESET_SOAK_CASES
from .jet_cases import JET_CASES
from .queue_cases import copy_reuse_pushes, queue_repeat_images
from .jet_events import JET_GENERATORS
from .slots import clean_slots, takeover_t0
from .spy import (ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, DISARM,
                  FIRST_WORD_LATEST, OUT_WORDS, READ_IN, READ_OUT)
from .stimulus import (CUT, Backpressure, Deposit, End, LaneMod, Read, Reset, Slot,
                       SpyBackpressure, Write, opened_cycle)

FIRST_ACCESS = 14  # act cycle of an access taken as soon as the readies open after the reset
COMMIT_CLEAR = 31  # first cycle after an applying T0 with the pending bit surely clear
LOCK_MARGIN = 60
END_MARGIN = 60  # last frame done, next undriven slot not yet released


class Scenario:
    def __init__(self, build, seed, options):
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.options = options
        self.records = [Reset(0, 10)]
        self.write_free = FIRST_ACCESS
        self.read_free = FIRST_ACCESS
        self.step = 9
        self.orbit = 3564
        self.intended = {}  # T0 -> lane-failure mask the case is built to produce
        self.queue_plan = {}  # T0 -> (queue buffers that must overflow, unconverged flag)
        self.seed_plan = {}  # T0 -> seed positions in raster order that the image is built for
        self.generator = options.get("generator_event", "showers")
        self.event_options = options.get("event_options", {})
        self.masks = {}
        self.locks = None  # header cycles of the lock attempts that must succeed
        self.attempts = None  # (header cycle, success) of every lock attempt
        self.resync_frames = None  # T0 of every released resync frame
        self.mix = None
        self.moved = []  # (kind, address, asked, placed, reason) of each move by the spacing
        self.after_reset = 0  # accesses moved to the first open cycle after a reset
        self.free = {}  # id of an access free to move -> reason, None when no cycle was asked

    # ACCESSES

    def write(self, addr, data, strb=0xF, at=None, lead=0, stall=0, early=0, free=None):
        cycle = self.write_free + abs(lead) if at is None else at
        record = Write(cycle, addr, data & 0xFFFFFFFF, strb, lead=lead, stall=stall, early=early)
        self.place(record, at, free)
        self.write_free = max(self.write_free, record.cycle + 3 + stall)
        return record.cycle

    def read(self, addr, at=None, stall=0, early=0, free=None):
        cycle = self.read_free if at is None else at
        record = Read(cycle, addr, stall=stall, early=early)
        self.place(record, at, free)
        self.read_free = max(self.read_free, record.cycle + 3 + stall)
        return record.cycle

    def place(self, record, at, free):
        """Adds an access at its act cycle, or at the first free cycle when the response of the
        one before still blocks it. A builder that asks for a cycle and lets the access move
        names the reason in free."""
        if free is not None and not (isinstance(free, str) and free.strip()):
            raise ValueError("an access free to move needs the reason as text")
        if at is None or free is not None:
            self.free[id(record)] = free
        kind = type(record)
        lead = abs(record.lead) if kind is Write else 0
        before = [r for r in self.records if type(r) is kind and r.cycle <= record.cycle]
        if before:
            last = max(before, key=lambda r: r.cycle)
            self.push(record, last.cycle + 3 + last.stall + lead)
        self.records.append(record)

    def push(self, record, earliest):
        if record.cycle < earliest:
            self.moved.append((type(record).__name__, record.addr, record.cycle, earliest,
                               self.free.get(id(record), "")))
            record.cycle = earliest

    def pinned_moves(self):
        """Moves of accesses that were asked for at a cycle and not marked free to move."""
        return [m for m in self.moved if m[4] == ""]

    def settle_accesses(self):
        """Moves accesses that a later-placed access before them now blocks, in cycle order. An
        access whose first channel would be accepted while the readies are low in or just after
        a reset is taken in the first cycle they are high instead, as the specification allows.
        The expansion fails if the spacing moves an access asked for at a given cycle."""
        end = max((r.cycle for r in self.records if isinstance(r, End)), default=None)
        windows = [(r.cycle, r.cycle + r.length + RESET_SYNC_CYCLES) for r in self.records
                   if isinstance(r, Reset)]
        for r in self.records:
            if type(r) in (Write, Read) and r.resp != CUT:
                lead = abs(r.lead) if type(r) is Write else 0
                opened = r.cycle - 1 - lead
                for start, last in windows:
                    if start <= opened <= last:
                        self.after_reset += 1
                        r.cycle += last + 1 - opened
        for kind in (Write, Read):
            last = None
            for r in sorted((r for r in self.records if type(r) is kind), key=opened_cycle):
                lead = abs(r.lead) if kind is Write else 0
                if last is not None and last.resp != CUT:
                    self.push(r, last.cycle + 3 + last.stall + lead)
                    if end is not None and r.cycle + 2 + r.stall > end:
                        raise ValueError(f"{kind.__name__} moved to {r.cycle} runs past the"
                                         " end of the case")
                last = r
        pinned = self.pinned_moves()
        if pinned:
            listed = ", ".join(f"{kind} {addr:04x} asked at {asked}, taken at {placed}"
                               for kind, addr, asked, placed, _ in pinned[:6])
            raise ValueError(f"the port spacing moves {len(pinned)} accesses placed at a given"
                             f" cycle: {listed}")

    def write_then_read(self, addr, data, strb=0xF):
        cycle = max(self.write_free, self.read_free)
        self.write(addr, data, strb, at=cycle)
        self.read(addr, at=cycle + 2)

    def commit(self, at=None):
        return self.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, at=at)

    def snapshot(self, at=None):
        return self.write(reg.ADDR_CTRL, reg.CTRL_SNAPSHOT, at=at)

    def read_counters(self, lanes=False, at=None):
        if at is not None:
            self.read_free = at
        for name in reg.COUNTERS:
            self.read(reg.COUNTER_ADDR[name])
            self.read(reg.COUNTER_ADDR[name] + 4)
        if lanes:
            for k in range(self.build.num_lanes):
                self.read(reg.ADDR_CNT_LANE_ERR + 8 * k)
                self.read(reg.ADDR_CNT_LANE_ERR + 8 * k + 4)

    def setting(self, name, value, at=None):
        return self.write(reg.SETTING_ADDR[name], value, at=at)

    # LANES

    def event(self, generator=None):
        name = generator or self.generator
        return GENERATORS[name](self.rng, self.build.num_eta, **self.event_options)

    def frame(self, hcycle, bcid, rows=None, mods=()):
        rows = self.event() if rows is None else rows
        self.records.append(Slot(hcycle, bcid, rows, list(mods)))

    def next_bcid(self, bcid, times=1):
        for _ in range(times):
            bcid += self.step
            if bcid >= self.orbit:
                bcid -= self.orbit
            bcid &= 0xFFF
        return bcid

    def end(self, cycle):
        self.records.append(End(cycle))

    def stream(self, first_h, count, bcid, mods=None, generator=None, images=None):
        """Lock frame at first_h and count data frames after it, one per slot."""
        self.frame(first_h, bcid, self.event(generator))
        t0s = []
        for i in range(count):
            bcid = self.next_bcid(bcid)
            hcycle = first_h + SLOT_CYCLES * (i + 1)
            rows = self.event(generator) if images is None else images[i]
            self.frame(hcycle, bcid, rows, mods(i) if mods else ())
            t0s.append(hcycle + 1)
        return t0s, bcid

    def finish(self, last_t0, counters=True):
        release = last_t0 + self.build.latency
        if counters:
            self.snapshot(at=release + 2)
            self.read_counters(at=release + 4)
        if max(self.read_free, self.write_free) > release + END_MARGIN:
            raise ValueError("accesses run past the end of the case")
        self.end(release + END_MARGIN)

    # REGISTER SETUP

    def setup(self, options):
        self.read(reg.ADDR_ID)
        self.read(reg.ADDR_BUILD)
        for name, value in options.get("settings", {}).items():
            self.setting(name, value)
            if name == "bcid_step":
                self.step = value
            if name == "orbit_len":
                self.orbit = value
        calibration = options.get("calibration", "identity")
        ne = self.build.num_eta
        if calibration == "mild":
            gain, offset = random_calibration(self.rng, ne)
        elif calibration == "saturating":
            gain, offset = random_calibration(self.rng, ne, spread=8, offsets=(0, 0))
            hot = self.rng.permutation(ne)[:ne // 2]
            gain[hot, 12:] = self.rng.integers(0x140, 0x1C0, size=(len(hot), 4))
        else:
            gain = offset = None
        if gain is not None:
            for ring in range(ne):
                for segment in range(NUM_SEGMENTS):
                    word = int(gain[ring, segment]) | ((int(offset[ring, segment]) & 0xFFFF) << 16)
                    if word != 0x100:
                        self.write(reg.cal_addr(ring, segment), word)
        for _ in range(options.get("masked_towers", 0)):
            phi = int(self.rng.integers(0, NUM_PHI))
            eta = int(self.rng.integers(0, ne))
            key = (phi, eta >= 32)
            self.masks[key] = self.masks.get(key, 0) | (1 << (eta % 32))
        for (phi, high), bits in self.masks.items():
            self.write(reg.mask_addr(phi, high), bits)
        self.commit()
        return max(200, self.write_free + LOCK_MARGIN)


# PHYSICS STREAMS

def physics_case(sc, count):
    t0s = clean_slots(sc, count, 3500)
    sc.finish(t0s[-1])


# DIRECTED CONVERGENCE

def directed_case(sc, words):
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, len(words), sc.options.get("lock_bcid", 3500), images=words)
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.finish(t0s[-1])


def convergence_case(sc, count):
    """Components across every seam, the one-column line and the deadline chain, in turn."""
    images = convergence_images(sc.build.num_eta)
    directed_case(sc, [tower_words(sc.rng, images[i % len(images)]) for i in range(count)])


def deadline_case(sc, count):
    """Deadline chains back to back, then a dense event on each queue engine."""
    ne = sc.build.num_eta
    words = [tower_words(sc.rng, image) for image in deadline_images(ne, count - 2)]
    words += [occupancy_event(sc.rng, ne) for _ in range(2)]
    directed_case(sc, words)


def queue_repeats_case(sc, count):
    """Towers raised by two pops in a row, candidates raised before they issue and serpentines
    that use the whole pop budget, then the same images in reverse order on the other engine."""
    images = queue_repeat_images(sc.build.num_eta)
    images = images + images[::-1]
    words = [images[i % len(images)] for i in range(count)]
    if not copy_reuse_pushes(words):
        raise ValueError("no event pushes at the towers left at the deadline three events before")
    directed_case(sc, words)


# QUEUE OVERFLOW

# Ladder, the queue buffers it must overflow and its unconverged flag. The ladders come in pairs
# so that each queue engine takes one, and the next pair puts an event that needs most of the
# pop budget (or the last issue cycle) on the same engines.
OVERFLOW_PLANS = {
    "large": [
        ("ladder", ("fifo", "staging"), True), ("two_bands", ("fifo", "staging"), True),
        ("deadline", (), False), ("one_unit", (), False),
        ("ladder_up", ("fifo", "side", "staging"), True), ("ladder_8", ("fifo",), True),
        ("one_unit", (), False), ("deadline", (), False),
        ("ladder_12", ("fifo",), True), ("ladder_down", ("fifo", "staging"), True),
        ("two_units", (), False), ("deadline", (), False),
    ],
    "small": [
        ("ladder", ("fifo",), True), ("ladder_up", ("fifo",), True),
        ("deadline", (), False), ("four_units", (), False),
        ("ladder_down", ("fifo",), True), ("ladder_20", (), True),
        ("deadline", (), False), ("two_units", (), False),
        ("ladder", ("fifo",), True), ("ladder_down", ("fifo",), True),
        ("four_units", (), False), ("deadline", (), False),
    ],
}
OVERFLOW_PROBES = ("one_unit", "two_units", "deadline")


def queue_overflow_case(sc, count):
    """The planned ladders, then random ladders and probes, two of each in turn."""
    ne = sc.build.num_eta
    named = overflow_ladders(ne)
    plan = OVERFLOW_PLANS[sc.build.name]
    images = []
    for i in range(count):
        if i < len(plan):
            images.append(named[plan[i][0]])
        elif i // 2 % 2 == 0:
            images.append(random_ladder(sc.rng, ne))
        else:
            images.append(named[OVERFLOW_PROBES[int(sc.rng.integers(len(OVERFLOW_PROBES)))]])
    words = [tower_words(sc.rng, image) for image in images]
    if not copy_reuse_pushes(words):
        raise ValueError("no event pushes at the towers left at the deadline three events before")
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3500), images=words)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = 0
        if i < len(plan):
            sc.queue_plan[t0] = plan[i][1:]
    sc.finish(t0s[-1])


# SEED ROWS

# Rows with up to the most seeds a row can hold, every row seeded, seeds on both eta edges,
# events at and one past the 64-seed limit back to back, and seeded rows in bursts. Each layout
# is a dict of row to seed rings, and the expansion checks that the model finds exactly the
# planned seeds, so a layout that loses a seed fails the case.

BACKGROUNDS = ("empty", "skirt", "fill")


def limit_rows(ne):
    """Full rows two apart from row 0 that hold exactly 64 seeds."""
    cap = row_capacity(ne)
    rows = -(-MAX_SEEDS // cap)
    return [cap] * (rows - 1) + [MAX_SEEDS - cap * (rows - 1)]


def seed_rows_layouts(rng, ne, count):
    cap = row_capacity(ne)
    counts = limit_rows(ne)
    tail = counts[::-1]
    short = -(-(MAX_SEEDS + 1) // (cap - 1))
    directed = [
        # 64 seeds in full rows from row 0, and in full rows that end at row 71
        first_seeds(full_rows(rng, ne, 0, len(counts), how="first"), MAX_SEEDS),
        full_rows(rng, ne, NUM_PHI + 1 - 2 * len(tail), len(tail), tail, how="last"),
        # Both eta edges, and a full row that holds both
        edge_rows(ne, 0, 12),
        edge_rows(ne, 59, 7),
        # Every row seeded: 72 seeds on alternate edges, then the quarter pattern
        every_row(rng, ne, "edges"),
        every_row(rng, ne, "quarter"),
        # The 65th seed in the row of the 64th
        first_seeds(full_rows(rng, ne, 4, short, [cap - 1], how="first"), MAX_SEEDS + 1),
    ]
    # Rows of every count from 1 to the most a row holds, paired so that an event stays in the
    # limit
    group = []
    for k in range(1, cap // 2 + 1):
        if sum(group) + cap + 1 > MAX_SEEDS:
            directed.append(full_rows(rng, ne, 1, len(group), group))
            group = []
        group += [k, cap + 1 - k]
    directed.append(full_rows(rng, ne, 1, len(group), group))
    return (directed + [seed_rows_random(rng, ne) for _ in range(count)])[:count]


def seed_limit_layouts(rng, ne, count):
    """Exactly 64 seeds in every event, every third one 65."""
    cap = row_capacity(ne)
    counts = limit_rows(ne)
    quarter = len(range(0, ne, 4))
    span = -(-MAX_SEEDS // quarter)
    short = -(-(MAX_SEEDS + 1) // (cap - 1))
    # Seeds that finish late, then early, in turn
    layouts = [
        full_rows(rng, ne, NUM_PHI + 1 - 2 * len(counts), len(counts), counts[::-1]),
        first_seeds(full_rows(rng, ne, 0, len(counts)), MAX_SEEDS),
        last_seeds(full_rows(rng, ne, NUM_PHI + 1 - 2 * short, short, [cap - 1]),
                   MAX_SEEDS + 1),
        last_seeds(burst(rng, ne, NUM_PHI - span, span), MAX_SEEDS),
        first_seeds(burst(rng, ne, 0, span), MAX_SEEDS),
        first_seeds(burst(rng, ne, 0, span + 1), MAX_SEEDS + 1),
        burst(rng, ne, NUM_PHI - MAX_SEEDS, MAX_SEEDS, count=1),
        burst(rng, ne, 0, MAX_SEEDS, count=1),
    ][:count]
    for i in range(len(layouts), count):
        rows = seed_rows_random(rng, ne) if i % 2 else seed_bursts_random(rng, ne)
        layouts.append(at_limit(rng, ne, rows, MAX_SEEDS + int(i % 3 == 2), i % 4 < 2))
    return layouts


def seed_bursts_layouts(rng, ne, count):
    quarter = len(range(0, ne, 4))
    span = -(-MAX_SEEDS // quarter)
    directed = [
        # 64 seeds in consecutive rows at the end, across the seam and from row 0
        last_seeds(burst(rng, ne, NUM_PHI - span, span), MAX_SEEDS),
        last_seeds(burst(rng, ne, NUM_PHI - span // 2, span), MAX_SEEDS),
        first_seeds(burst(rng, ne, 0, span), MAX_SEEDS),
        # Full rows two apart at the end
        full_rows(rng, ne, NUM_PHI + 1 - 2 * len(limit_rows(ne)), len(limit_rows(ne)),
                  limit_rows(ne)[::-1]),
        # Three bursts of four rows, and one burst of rows with one seed each
        {**burst(rng, ne, 2, 4, count=min(quarter, MAX_SEEDS // 12)),
         **burst(rng, ne, 34, 4, count=min(quarter, MAX_SEEDS // 12)),
         **burst(rng, ne, 66, 4, count=min(quarter, MAX_SEEDS // 12))},
        burst(rng, ne, NUM_PHI - MAX_SEEDS, MAX_SEEDS, count=1),
        # Rows of more than four seeds in a burst of full rows, one burst two rows after another
        {**full_rows(rng, ne, 40, 3), **full_rows(rng, ne, 47, 3)},
    ]
    return (directed + [seed_bursts_random(rng, ne) for _ in range(count)])[:count]


def at_limit(rng, ne, rows, total, from_start):
    """Trims or scatters a layout to exactly total seeds."""
    if sum(len(etas) for etas in rows.values()) > total:
        return first_seeds(rows, total) if from_start else last_seeds(rows, total)
    return scatter(rng, ne, rows, total)


def seed_mix_layouts(rng, ne, count):
    """Random layouts of every kind, half of them at the limit or one past it."""
    layouts = []
    for _ in range(count):
        rows = seed_rows_random(rng, ne) if rng.random() < 0.5 else seed_bursts_random(rng, ne)
        if rng.random() < 0.5:
            rows = at_limit(rng, ne, rows, MAX_SEEDS + int(rng.integers(0, 2)), rng.random() < 0.5)
        layouts.append(rows)
    return layouts


SEED_LAYOUTS = {
    "seed_rows": seed_rows_layouts,
    "seed_limit": seed_limit_layouts,
    "seed_bursts": seed_bursts_layouts,
    "seed_mix": seed_mix_layouts,
}


def seed_case(sc, count, kind):
    ne = sc.build.num_eta
    words = []
    plans = []
    for i, rows in enumerate(SEED_LAYOUTS[kind](sc.rng, ne, count)):
        background = BACKGROUNDS[i % len(BACKGROUNDS)]
        image, positions = seed_image(sc.rng, ne, rows, background, equal=i % 4 == 3)
        words.append(tower_words(sc.rng, image))
        plans.append(positions)
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3500), images=words)
    for t0, positions in zip(t0s, plans):
        sc.intended[t0] = 0
        sc.seed_plan[t0] = positions
    sc.finish(t0s[-1])


# LINK FAULTS

def links_case(sc, count):
    nl = sc.build.num_lanes
    all_lanes = (1 << nl) - 1
    sc.options.setdefault("masked_towers", 12)
    first_h = sc.setup(sc.options)
    if sc.build.num_lanes == 10:
        plan = {
            2: ([LaneMod(3, 0, 1, 0xDEADBEEF)], 1 << 3),
            4: ([LaneMod(0, 0, 2, 0)], 1 << 0),
            5: ([LaneMod(1, 0, 2, 1)], 1 << 1),
            6: ([LaneMod(2, 0, 2, 40)], 1 << 2),
            7: ([LaneMod(9, 0, 2, 73)], 1 << 9),
            8: ([LaneMod(4, 16, 0, 0)], 0),
            9: ([LaneMod(4, 17, 0, 0)], 1 << 4),
            10: ([LaneMod(4, 17, 0, 0), LaneMod(5, 16, 0, 0), LaneMod(6, 8, 0, 0),
                  LaneMod(7, 3, 0, 0)], 1 << 4),
            11: ([LaneMod(4, 1, 0, 0), LaneMod(5, 0, 3, 0x001)], 1 << 5),
            12: ([LaneMod(6, 0, 3, 0x800)], 1 << 6),
            13: ([LaneMod(7, 0, 4, 8)], 1 << 7),
            14: ([LaneMod(8, 0, 5, 0)], 1 << 8),
            15: ([LaneMod(0, 5, 6, 0)], 1 << 0),
            16: ([LaneMod(1, 0, 6, 80)], 1 << 1),
            17: ([], 1 << 2),
            18: ([LaneMod(2, 0, 6, -10)], 0),
            19: ([LaneMod(3, 0, 7, 0)], 0),
            20: ([LaneMod(3, 0, 7, 1)], 1 << 3),
            21: ([LaneMod(3, 0, 7, 36)], 1 << 3),
            22: ([LaneMod(3, 0, 7, 73)], 1 << 3),
            23: ([LaneMod(3, 16, 7, 0)], 1 << 3),
            24: ([LaneMod(k, 0, 5, 0) for k in range(nl)], all_lanes),
            25: ([LaneMod(k, k, 0, 0) for k in range(nl)], 0),
            26: ([LaneMod(k, 16, 0, 0) for k in range(nl)], 0),
            27: ([LaneMod(0, 0, 1, 0x80000000), LaneMod(5, 0, 5, 0), LaneMod(9, 0, 4, 0)],
                 (1 << 0) | (1 << 5) | (1 << 9)),
            28: ([LaneMod(4, 40, 0, 0)], 1 << 4),
            29: ([LaneMod(4, 0, 5, 0)], 1 << 4),
            31: ([LaneMod(6, 0, 1, 1)], 1 << 6),
            33: ([LaneMod(2, 0, 6, 89)], 1 << 2),
        }
        disable = (35, 44, (1 << 2) | (1 << 7))
    else:
        plan = {
            2: ([LaneMod(1, 0, 1, 0x1234)], 1 << 1),
            4: ([LaneMod(2, 16, 0, 0)], 0),
            5: ([LaneMod(2, 17, 0, 0)], 1 << 2),
            6: ([LaneMod(2, 1, 0, 0), LaneMod(3, 0, 5, 0)], 1 << 3),
            7: ([LaneMod(0, 0, 3, 0x100)], 1 << 0),
            8: ([LaneMod(1, 0, 7, 50)], 1 << 1),
            9: ([LaneMod(k, 0, 5, 0) for k in range(nl)], all_lanes),
            10: ([LaneMod(k, 4 * k, 0, 0) for k in range(nl)], 0),
            12: ([LaneMod(3, 0, 2, 30)], 1 << 3),
            13: ([LaneMod(0, 0, 4, 2)], 1 << 0),
        }
        disable = (15, 20, 1 << 1)
    tail_skew = {k: k % 4 for k in range(nl)}
    first_tail = disable[1] + 2

    def mods(i):
        if i in plan:
            return plan[i][0]
        if i >= first_tail:
            return [LaneMod(k, s, 0, 0) for k, s in tail_skew.items() if s]
        return []

    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 100), mods)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = plan.get(i, ([], 0))[1]
        if disable[0] < i <= disable[1]:
            sc.intended[t0] |= disable[2]

    # Masked towers carrying a saturated and a full-scale word
    target = next(r for r in sc.records if isinstance(r, Slot) and r.hcycle == t0s[3] - 1)
    for i, ((phi, high), bits) in enumerate(list(sc.masks.items())[:2]):
        eta = (bits & -bits).bit_length() - 1 + 32 * high
        target.rows[phi, eta] = (0x2000 | 8000) if i == 0 else 8191

    sc.write(reg.ADDR_LANE_ENABLE, all_lanes & ~disable[2], at=t0s[disable[0]] + 40)
    sc.write(reg.ADDR_LANE_ENABLE, all_lanes, at=t0s[disable[1]] + 40)
    sc.read(reg.ADDR_LANE_ENABLE, at=t0s[disable[0]] + 44)

    last_counted = max(i for i, (_, fail) in plan.items() if fail)
    snap = max(t0s[last_counted], t0s[disable[1]]) + sc.build.latency + 5
    if snap + 150 > t0s[-1]:
        raise ValueError("links case needs more slots for its clean tail")
    sc.snapshot(at=snap)
    sc.read_counters(lanes=True, at=snap + 2)
    for k in range(nl):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k)
    sc.read(reg.ADDR_STATUS)
    sc.end(t0s[-1] + sc.build.latency + END_MARGIN)


# COMMITS UNDER TRAFFIC

def commits_case(sc, count):
    ne = sc.build.num_eta
    first_h = sc.setup(sc.options)
    lock_bcid = 2000
    sc.frame(first_h, lock_bcid)
    t0_lock = first_h + 1
    bcid = lock_bcid
    shadow = {"seed_thr": 40, "nbr_thr": 8, "pu_cut": 16, "bcid_step": 9, "orbit_len": 3564}
    cal_gain = {}
    mask_row = {}
    schedule = {}  # T0 of the applying slot -> (step, orbit)
    slot = 1
    prev_apply = t0_lock
    for n, d in enumerate(range(SLOT_CYCLES)):
        shadow["seed_thr"] = 55 if shadow["seed_thr"] == 40 else 40
        writes = [(reg.SETTING_ADDR["seed_thr"], shadow["seed_thr"])]
        ring = n % ne
        segment = n % 2
        gain = 0x140 if cal_gain.get((ring, segment), 0x100) == 0x100 else 0x100
        cal_gain[(ring, segment)] = gain
        writes.append((reg.cal_addr(ring, segment), gain))
        row = (7 * n) % NUM_PHI
        mask_row[row] = mask_row.get(row, 0) ^ (0x3 << (n % 30))
        writes.append((reg.mask_addr(row, False), mask_row[row]))
        if n % 10 == 5:
            shadow["bcid_step"] = 11 if shadow["bcid_step"] == 9 else 9
            writes.append((reg.SETTING_ADDR["bcid_step"], shadow["bcid_step"]))
        if n % 30 == 20:
            shadow["orbit_len"] = 3000 if shadow["orbit_len"] == 3564 else 3564
            writes.append((reg.SETTING_ADDR["orbit_len"], shadow["orbit_len"]))
        if n % 15 == 7:
            shadow["nbr_thr"] = 10 if shadow["nbr_thr"] == 8 else 8
            writes.append((reg.SETTING_ADDR["nbr_thr"], shadow["nbr_thr"]))

        # First slot whose writes clear the previous commit's pending window
        while t0_lock + SLOT_CYCLES * slot + d - 3 * len(writes) < prev_apply + 32:
            slot += 1
        t0 = t0_lock + SLOT_CYCLES * slot
        c = t0 + d
        apply = t0 + SLOT_CYCLES
        for i, (addr, value) in enumerate(writes):
            sc.write(addr, value, at=c - 3 * (len(writes) - i))
        sc.commit(at=c)
        sc.read(reg.ADDR_STATUS, at=c + 1)
        if c + 3 <= apply:
            sc.setting("seed_thr", 99, at=c + 3)
        if c + 6 <= apply:
            sc.commit(at=c + 6)
        sc.read(reg.ADDR_STATUS, at=apply + COMMIT_CLEAR)
        sc.read(reg.SETTING_ADDR["seed_thr"], at=apply + COMMIT_CLEAR + 3)
        schedule[apply] = (shadow["bcid_step"], shadow["orbit_len"])
        prev_apply = apply
        slot += 1

    last_slot = slot + 2
    t0s = []
    for i in range(1, last_slot + 1):
        t0 = t0_lock + SLOT_CYCLES * i
        if t0 in schedule:
            sc.step, sc.orbit = schedule[t0]
        bcid = sc.next_bcid(bcid)
        sc.frame(t0 - 1, bcid)
        sc.intended[t0] = 0
        t0s.append(t0)
    sc.finish(t0s[-1])


# RESET IN TRAFFIC

def reset_case(sc, count):
    first_h = sc.setup(sc.options)
    per_run = count // 3
    bcid = 10
    # Upstream runs without a break through both resets
    hcycles = [first_h + SLOT_CYCLES * i for i in range(3 * per_run + 8)]
    for i, h in enumerate(hcycles):
        sc.frame(h, bcid)
        bcid = sc.next_bcid(bcid)

    # First reset: output idle and 41 quiet cycles before the next header
    k = per_run
    t0k = hcycles[k] + 1
    reset = Reset(t0k + 42, 4)
    sc.records.append(reset)
    ready = reset.first_act
    sc.write(reg.SETTING_ADDR["seed_thr"], 50, at=ready)
    sc.read(reg.ADDR_ID, at=ready)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=ready + 3)
    sc.commit(at=ready + 3)
    sc.read(reg.ADDR_STATUS, at=ready + 6)
    sc.snapshot(at=ready + 10)
    sc.read_counters(at=ready + 12)

    # Second reset ends 12 cycles before a header, so lock waits one more slot
    m = 2 * per_run
    t0m = hcycles[m] + 1
    reset = Reset(t0m + 50, 25)
    sc.records.append(reset)
    ready = reset.first_act
    sc.write(reg.SETTING_ADDR["nbr_thr"], 10, at=ready)
    sc.read(reg.ADDR_BUILD, at=ready)
    sc.commit(at=ready + 3)

    for h in hcycles:
        sc.intended[h + 1] = 0
    sc.finish(hcycles[-1] + 1)


# RESYNC WITH PHASE SHIFTS

def resync_case(sc, count):
    first_h = sc.setup(sc.options)
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=first_h - 20)
    shifts = sc.options.get("shifts", [1, 45, 89])
    per_run = max(8, count // (len(shifts) + 1))
    bcid = 700
    h = first_h
    sc.frame(h, bcid)
    t0_timer = h + 1
    for shift in shifts + [None]:
        for _ in range(per_run):
            h += SLOT_CYCLES
            bcid = sc.next_bcid(bcid)
            sc.frame(h, bcid)
            sc.intended[h + 1] = 0
        if shift is None:
            break
        # Command 50 cycles before the next old slot, then a second one that must do nothing
        next_old = h + 1 + SLOT_CYCLES
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=next_old - 50)
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=next_old - 30)
        sc.read(reg.ADDR_STATUS, at=next_old - 40)
        h = next_old - 1 + shift
        bcid = sc.next_bcid(bcid)
        sc.frame(h, bcid)
        t0_new = h + 1
        # Frames of the new phase before the takeover are driven but belong to no slot
        verdict = t0_new + 73
        last_old = max(t for t in range(t0_timer, verdict, SLOT_CYCLES))
        takeover = takeover_t0(h, last_old)
        while h + 1 + SLOT_CYCLES < takeover:
            h += SLOT_CYCLES
            bcid = sc.next_bcid(bcid)
            sc.frame(h, bcid)
        t0_timer = t0_new
    sc.finish(h + 1)


# OUTPUT BACKPRESSURE

def backpressure_case(sc, count):
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, 3000)
    for t0 in t0s:
        sc.intended[t0] = 0
    release = [t0 + latency for t0 in t0s]

    # Two frames fit, the third is dropped
    sc.records.append(Backpressure(release[2], 200))
    # Short stalls inside a frame
    sc.records.append(Backpressure(release[9] + 5, 3))
    sc.records.append(Backpressure(release[9] + 20, 1))
    sc.records.append(Backpressure(release[10] - 10, 12))
    # Three frames dropped in a row
    sc.records.append(Backpressure(release[14], 400))
    # Low through the release cycle of a frame with an empty FIFO
    sc.records.append(Backpressure(release[22] - 3, 6))
    sc.finish(t0s[-1])


# REGISTER MAP

def registers_case(sc, count):
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    sc.read(reg.ADDR_ID)
    sc.read(reg.ADDR_BUILD)
    sc.read(reg.ADDR_CTRL)
    sc.read(reg.ADDR_LANE_ENABLE)
    for addr in reg.SETTINGS:
        sc.read(addr)
    for ring, segment in ((0, 0), (ne - 1, 15), (ne // 2, 7)):
        sc.read(reg.cal_addr(ring, segment))
    for phi in (0, 71):
        sc.read(reg.mask_addr(phi, False))
        sc.read(reg.mask_addr(phi, True))
    for k in range(nl):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k)
    sc.read_counters(lanes=True)

    # Unmapped addresses
    unmapped = [0x0014, 0x0018, 0x003C, 0x0040, 0x0080 + 4 * nl, 0x0140, 0x0200 + 8 * nl,
                reg.cal_addr(ne, 0), 0x2000 + 8 * NUM_PHI, 0x3000, 0xFFFC, 0x0022, 0x1001]
    for addr in unmapped:
        sc.write_then_read(addr, 0xFFFFFFFF)
    sc.read(reg.SETTING_ADDR["seed_thr"])

    # Reserved bits and byte strobes
    sc.write_then_read(reg.SETTING_ADDR["seed_thr"], 0xFFFFFFFF)
    sc.write_then_read(reg.SETTING_ADDR["seed_thr"], 0x0000_0000, strb=0x2)
    sc.write_then_read(reg.SETTING_ADDR["jet_thr"], 0x1234_5678, strb=0x1)
    sc.write_then_read(reg.SETTING_ADDR["bcid_step"], 0xABCD_EF09, strb=0x3)
    sc.write_then_read(reg.SETTING_ADDR["bcid_step"], 9)
    sc.write_then_read(reg.cal_addr(3, 5), 0x8001_0180, strb=0xC)
    sc.write_then_read(reg.cal_addr(3, 5), 0x0000_0180, strb=0x3)
    sc.write_then_read(reg.mask_addr(10, False), 0xFFFF_FFFF, strb=0x5)
    sc.write_then_read(reg.mask_addr(10, True), 0xFFFF_FFFF)
    sc.write_then_read(reg.ADDR_LANE_ENABLE, 0xFFFF_FFFF)
    sc.write_then_read(reg.ADDR_LANE_ENABLE, 0x0000_0000, strb=0x2)
    sc.write_then_read(reg.ADDR_LANE_ENABLE, (1 << nl) - 1)

    # Writes to read-only registers and the command bits without their byte
    for addr in (reg.ADDR_ID, reg.ADDR_BUILD, reg.ADDR_STATUS, reg.ADDR_LANE_SKEW,
                 reg.COUNTER_ADDR["events"]):
        sc.write_then_read(addr, 0x5A5A_5A5A)
    sc.write_then_read(reg.ADDR_CTRL, 0x0000_0007, strb=0xE)
    sc.read(reg.ADDR_STATUS)

    # Read and write of one address in the same cycle
    both = max(sc.write_free, sc.read_free)
    sc.write(reg.SETTING_ADDR["pu_cut"], 21, at=both)
    sc.read(reg.SETTING_ADDR["pu_cut"], at=both)
    sc.read(reg.SETTING_ADDR["pu_cut"])
    sc.write(reg.SETTING_ADDR["pu_cut"], 16)
    sc.write(reg.mask_addr(10, False), 0)
    sc.write(reg.mask_addr(10, True), 0)
    sc.write(reg.cal_addr(3, 5), 0x100)
    sc.write(reg.SETTING_ADDR["seed_thr"], 40)
    sc.write(reg.SETTING_ADDR["jet_thr"], 200)
    sc.commit()

    first_h = max(sc.write_free, sc.read_free) + LOCK_MARGIN
    t0s, _ = sc.stream(first_h, count, 4000)
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.read(reg.ADDR_STATUS, at=t0s[2] + 17)
    sc.read(reg.ADDR_STATUS, at=t0s[3] + 88)
    sc.read(reg.ADDR_STATUS, at=t0s[5] - 1)
    sc.snapshot(at=t0s[2] + 5)
    sc.read(reg.ADDR_CTRL, at=t0s[2] + 7)
    sc.finish(t0s[-1])


# LOCK ATTEMPTS

def lock_case(sc, count):
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    last = nl - 1
    sc.write(reg.ADDR_LANE_ENABLE, (1 << nl) - 1 - (1 << last), at=first_h - 40)
    failing = [
        [LaneMod(3, 0, 5, 0)],
        [LaneMod(1, 0, 3, 0x004)],
        [LaneMod(2, 0, 1, 0x100)],
        [LaneMod(0, 17, 0, 0)],
        [LaneMod(4 % nl, 0, 4, 1)],
        [LaneMod(1, 3, 6, 0)],
    ]
    h = first_h
    bcid = 1200
    for mods in failing:
        sc.frame(h, bcid, mods=mods + [LaneMod(last, 0, 5, 0)])
        # A silent slot after every failed attempt
        h += 2 * SLOT_CYCLES
        bcid = sc.next_bcid(bcid, 2)
    skews = [LaneMod(k, min(16, 2 * k), 0, 0) for k in range(1, nl - 1)]
    sc.frame(h, bcid, mods=skews + [LaneMod(last, 0, 5, 0)])
    t0s = []
    for i in range(count):
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
        sc.frame(h, bcid)
        t0s.append(h + 1)
        sc.intended[h + 1] = 0
    sc.write(reg.ADDR_LANE_ENABLE, (1 << nl) - 1, at=t0s[3] + 40)
    for t0 in t0s[:4]:
        sc.intended[t0] = 1 << last
    sc.read(reg.ADDR_STATUS, at=t0s[5] + 10)
    sc.finish(t0s[-1])


# AXI4-LITE CHANNEL TIMING

def axi_case(sc, count):
    addr = reg.SETTING_ADDR

    # AW ahead of W, and W ahead of AW, with reads around the act cycle
    c = sc.write(addr["seed_thr"], 41, lead=3)
    sc.read(addr["seed_thr"], at=c - 3)
    sc.read(addr["seed_thr"], at=c)
    sc.read(addr["seed_thr"], at=c + 3)
    c = sc.write(addr["nbr_thr"], 9, lead=-4)
    sc.read(addr["nbr_thr"], at=c - 1)
    sc.read(addr["nbr_thr"], at=c + 2)

    # Responses held by BREADY and RREADY, the other side going on meanwhile
    c = sc.write(addr["pu_cut"], 17, stall=40)
    sc.read(addr["pu_cut"], at=c + 2, stall=25)
    sc.read(addr["pu_cut"])
    sc.read(addr["jet_thr"], stall=3)
    sc.write(addr["pu_cut"], 15)
    sc.write(addr["ht_thr"], 0x1234, strb=0x1, lead=1, stall=1)

    # Accesses presented while the previous response waits are taken in the cycle after it is
    # taken, and with READY high a write or a read is taken every third cycle
    c = sc.write(addr["seed_thr"], 42, stall=6)
    c = sc.write(addr["seed_thr"], 43, at=c + 9, early=4)
    sc.read(addr["seed_thr"], at=c - 1)
    c = sc.read(addr["seed_thr"], at=c + 2, stall=5)
    sc.read(addr["seed_thr"], at=c + 8, early=3)
    c = sc.write(addr["nbr_thr"], 10, at=max(sc.write_free, sc.read_free))
    for i in range(4):
        c = sc.write(addr["nbr_thr"], 11 + i, at=c + 3)
        sc.read(addr["nbr_thr"], at=c)
    sc.write_free = c + 3

    # Back-to-back accesses with every channel order
    leads = [0, 1, -1, 2, -2, 5, -5, 0]
    for i, lead in enumerate(leads):
        c = sc.write(reg.cal_addr(i, 3), 0x100 + 8 * i, lead=lead, stall=i % 3)
        sc.read(reg.cal_addr(i, 3), at=max(sc.read_free, c + i % 2))
    both = max(sc.write_free + 2, sc.read_free)
    sc.write(addr["jet_thr"], 300, at=both, lead=2)
    sc.read(addr["jet_thr"], at=both)
    sc.read(addr["jet_thr"], stall=7)
    sc.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, lead=-2)
    sc.read(reg.ADDR_STATUS, stall=2)
    first_h = max(200, sc.write_free + LOCK_MARGIN, sc.read_free + LOCK_MARGIN)

    t0s, _ = sc.stream(first_h, count, 1500)
    for t0 in t0s:
        sc.intended[t0] = 0

    # Commits whose later channel lands just before or on a T0
    def commit_at(k, nbr, cycle, lead):
        sc.write(addr["nbr_thr"], nbr, at=t0s[k - 1] + 40, lead=3, stall=4)
        sc.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, at=cycle, lead=lead)
        sc.read(reg.ADDR_STATUS, at=cycle + 1, stall=5)
        sc.read(addr["nbr_thr"], at=t0s[k] + 35, stall=1)

    commit_at(3, 20, t0s[3] - 1, 4)
    commit_at(6, 8, t0s[6], 3)
    commit_at(9, 24, t0s[9], -3)
    commit_at(12, 8, t0s[12] - 1, -6)

    # LANE_ENABLE completed in a sampling cycle is seen from the next slot
    sc.write(reg.ADDR_LANE_ENABLE, sc.build.lane_mask & ~(1 << 3), at=t0s[14], lead=2)
    sc.write(reg.ADDR_LANE_ENABLE, sc.build.lane_mask, at=t0s[15] + 30, lead=-1, stall=9)
    sc.intended[t0s[15]] = 1 << 3
    sc.read(reg.ADDR_LANE_ENABLE, at=t0s[15] + 20, stall=12)

    last = t0s[-1] + sc.build.latency
    sc.snapshot(at=last + 2)
    sc.read_free = last + 4
    for name in reg.COUNTERS:
        sc.read(reg.COUNTER_ADDR[name], stall=1)
        sc.read(reg.COUNTER_ADDR[name] + 4)
    sc.end(max(last + END_MARGIN, sc.read_free + 10))


# LOCK CORNERS

def lock_corners_case(sc, count):
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    everything = sc.build.lane_mask
    locks = []

    # A failed attempt followed 33 cycles later by a good frame set. The quiet count is not
    # restarted by the discard, so the second set opens a window and locks.
    bcid = 900
    sc.frame(first_h, bcid, mods=[LaneMod(0, 0, 2, 1)] + [LaneMod(k, 0, 5, 0)
                                                         for k in range(1, nl)])
    h = first_h + 33
    locks.append(h)
    hcycles = [h]
    sc.frame(h, bcid)
    per_run = max(6, count // 3)

    def run(h, bcid, slots):
        for _ in range(slots):
            h += SLOT_CYCLES
            bcid = sc.next_bcid(bcid)
            sc.frame(h, bcid)
            hcycles.append(h)
        return h, bcid

    h, bcid = run(h, bcid, per_run)

    # Resync to a phase 17 cycles later, so the verdict of the new lock falls on an old T0
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=h + 40)
    h_new = h + SLOT_CYCLES + 17
    bcid = sc.next_bcid(bcid)
    sc.frame(h_new, bcid)
    locks.append(h_new)
    verdict = h_new + 74
    if (verdict - (h + 1)) % SLOT_CYCLES:
        raise ValueError("verdict does not meet an old T0")
    resync_frames = [t for t in range(h + 1 + SLOT_CYCLES, verdict + 1, SLOT_CYCLES)]

    # The spy armed after the command skips the resync slots and takes the takeover slot
    takeover = h_new + 1 + 2 * SLOT_CYCLES
    sc.write(ADDR_SPY_CTRL, ARM, at=h + 45)
    sc.read(ADDR_SPY_EVENT, at=takeover + 2)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=takeover + 92)
    words = 1 + FRAME_WORDS * nl
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=takeover + 92 + FIRST_WORD_LATEST + words + 1)
    h, bcid = run(h_new, bcid, per_run)

    # Lane 5 disabled and silent, then enabled in the cycle the next window opens. A lane
    # disabled inside the window (lane 7) still belongs to the attempt.
    quiet_lane = 5 % nl
    late_lane = 7 % nl
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << quiet_lane), at=h - 200)
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=h + 20)
    resync_old = h + 1
    h_new = h + SLOT_CYCLES + 40
    bcid = sc.next_bcid(bcid)
    sc.frame(h_new, bcid, mods=[LaneMod(quiet_lane, 0, 5, 0)])
    locks.append(h_new)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=h_new, lead=2)
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << late_lane), at=h_new + 6)
    verdict = h_new + 74
    resync_frames += [t for t in range(resync_old + SLOT_CYCLES, verdict + 1, SLOT_CYCLES)]
    h, bcid = run(h_new, bcid, per_run)
    takeover = h_new + 1 + 2 * SLOT_CYCLES
    sc.intended[takeover] = 1 << late_lane
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=takeover + 50)
    sc.read(reg.ADDR_STATUS, at=takeover + 3 * SLOT_CYCLES + 10)

    sc.locks = locks
    sc.resync_frames = resync_frames
    sc.finish(h + 1)


# RESYNC AND RESET CORNERS

def resync_corners_case(sc, count):
    first_h = sc.setup(sc.options)
    per_run = max(6, count // 3)
    k = per_run
    m = k + 11  # the resync frames of the first part are out before the reset
    hcycles = [first_h + SLOT_CYCLES * i for i in range(m + 4 + per_run)]
    bcid = 40
    bcids = []
    for h in hcycles:
        bcids.append(bcid)
        bcid = sc.next_bcid(bcid)
    locks = [hcycles[0]]
    resync_frames = []
    extra = {}

    # Resync written in the verdict cycle of a lock. It acts at the takeover, whose slot is
    # already a resync frame. Its search starts in the cycle before that T0, so the header in
    # that cycle opens the next window.
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=hcycles[k] + 30)
    locks.append(hcycles[k + 1])
    verdict = hcycles[k + 1] + 74
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=verdict)
    resync_frames += [hcycles[k + 1] + 1, hcycles[k + 2] + 1]
    locks.append(hcycles[k + 2])

    # Reset during a resync attempt, ending 33 cycles before a header. A header strobe on lane 0
    # in the first cycle after the internal reset restarts the quiet count, so the frame set
    # 32 cycles later opens no window and lock waits one more slot. Lane 0 of the frame before
    # stops short to make room for the strobe.
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=hcycles[m] + 20)
    h = hcycles[m + 2]
    first_free = h - 32
    length = 4
    reset = Reset(first_free - RESET_SYNC_CYCLES - length, length)
    sc.records.append(reset)
    extra[m + 1] = [LaneMod(0, 0, 2, first_free - hcycles[m + 1])]
    extra[m + 2] = [LaneMod(0, 0, 6, first_free - h)]
    locks.append(hcycles[m + 3])
    ready = reset.first_act
    sc.write(reg.SETTING_ADDR["seed_thr"], 45, at=ready)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=ready)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=ready + 3)
    sc.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, at=ready + 4, lead=1)
    sc.read(reg.ADDR_STATUS, at=first_free + 10)

    for i, h in enumerate(hcycles):
        sc.frame(h, bcids[i], mods=extra.get(i, []))
        sc.intended[h + 1] = 0
    sc.locks = locks
    sc.resync_frames = resync_frames
    sc.finish(hcycles[-1] + 1)


# SPY

class SpyPlan:
    """Random spy TREADY and the timing of readouts under it."""

    def __init__(self, sc, start, stop):
        self.sc = sc
        self.low = set()
        n = start
        while n < stop:
            n += int(sc.rng.integers(2, 40))
            length = int(sc.rng.integers(1, 16))
            sc.records.append(SpyBackpressure(n, length))
            self.low.update(range(n, n + length))
            n += length

    def command(self, bits, at, strb=0xF):
        return self.sc.write(ADDR_SPY_CTRL, bits, strb=strb, at=at)

    def read_out(self, kind, at):
        """Start a readout at `at` and return the first cycle after its latest end."""
        at = self.command(READ_IN if kind == "in" else READ_OUT, at)
        words = 1 + FRAME_WORDS * self.sc.build.num_lanes if kind == "in" else OUT_WORDS
        n = at + FIRST_WORD_LATEST
        while True:
            if n not in self.low:
                words -= 1
                if words == 0:
                    return n + 1
            n += 1

    def status(self, at):
        self.sc.read(ADDR_SPY_STATUS, at=at)

    def trim(self, end):
        self.sc.records = [r for r in self.sc.records
                           if not (isinstance(r, SpyBackpressure) and r.cycle > end)]


def spy_case(sc, count):
    nl = sc.build.num_lanes
    latency = sc.build.latency
    everything = sc.build.lane_mask
    first_h = sc.setup(sc.options)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    t0 = [h + 1 for h in hcycles[1:]]
    spy = SpyPlan(sc, first_h, hcycles[-1] + latency)
    mods = {}
    bcids = [sc.next_bcid(2500, i) for i in range(len(hcycles))]

    def slot_after(cycle):
        return next(i for i, t in enumerate(t0) if t > cycle)

    # Round 1: next event, with every kind of lane content, input then output then input again
    if nl == 10:
        mods[2] = [LaneMod(1, 16, 0, 0), LaneMod(2, 0, 1, 0x5555), LaneMod(3, 0, 2, 40),
                   LaneMod(4, 0, 7, 30), LaneMod(5, 5, 6, 0), LaneMod(6, 0, 5, 0),
                   LaneMod(7, 17, 0, 0)]
        mods[3] = [LaneMod(7, 1, 0, 0)]
        off_lane = 8
    else:
        mods[2] = [LaneMod(1, 16, 0, 0), LaneMod(2, 0, 2, 40), LaneMod(3, 5, 6, 0)]
        off_lane = 0
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << off_lane), at=t0[0] + 40)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0[2] + 40)
    spy.command(ARM, t0[1] + 10)
    spy.command(READ_IN, t0[1] + 20)
    spy.status(t0[1] + 12)
    spy.status(t0[2] + 2)
    sc.read(ADDR_SPY_EVENT, at=t0[2] + 5)
    spy.status(t0[2] + 91)
    # READ_IN in the cycle before IN_CAPTURED is set is refused, and the next write acts at
    # T0+93 at the earliest
    spy.command(READ_IN, t0[2] + 90)
    start = t0[2] + 93
    done = spy.read_out("in", start)
    spy.status(start + 1)
    spy.command(ARM, start + 10)
    spy.command(READ_OUT, start + 13)
    sent = t0[2] + latency + FRAME_BEATS - 1
    done = spy.read_out("out", max(done, sent + 1))
    done = spy.read_out("in", done)
    spy.status(done)

    # Round 2: crossing-ID match, a second read, ARM and DISARM during an output readout
    j = slot_after(done + 3 * SLOT_CYCLES)
    sc.write(ADDR_SPY_MATCH, (1 << 16) | bcids[j + 1], at=done)
    spy.command(ARM, done + 3)
    sc.read(ADDR_SPY_MATCH, at=done + 3)
    sc.write(ADDR_SPY_MATCH, (1 << 16) | bcids[j + 2], at=t0[j - 1] + 5)
    mods[j] = [LaneMod(0, 0, 3, 0x010), LaneMod(nl - 1, 0, 4, 1)]
    sent = t0[j] + latency + FRAME_BEATS - 1
    spy.command(READ_OUT, sent)
    spy.status(sent + 1)
    start = sent + 3
    done = spy.read_out("out", start)
    spy.command(READ_OUT, start + 3)
    spy.command(ARM, start + 6)
    spy.command(DISARM, start + 9)
    spy.status(start + 10)
    done = spy.read_out("in", done)

    # Round 3: the spy event's frame is dropped at the output FIFO
    k = slot_after(done + 40)
    sc.write(ADDR_SPY_MATCH, 0, at=t0[k] - 24)
    spy.command(ARM, t0[k] - 20)
    sc.records.append(Backpressure(t0[k - 2] + latency, 200))
    spy.status(t0[k] + latency + 5)
    spy.command(READ_OUT, t0[k] + latency + 7)
    done = spy.read_out("in", t0[k] + latency + 10)

    # Refused and empty commands, an ARM on a T0, and a DISARM that stops a capture
    m = slot_after(done + 10)
    spy.command(ARM | READ_IN, t0[m] - 10)
    spy.command(ARM, t0[m] - 6, strb=0xE)
    spy.status(t0[m] - 4)
    spy.command(ARM, t0[m])
    sc.read(ADDR_SPY_EVENT, at=t0[m + 1] + 2)
    spy.command(DISARM, t0[m + 1] + 30)
    spy.status(t0[m + 1] + 95)
    spy.command(READ_IN, t0[m + 1] + 97)

    # A second ARM during a capture starts over with the next slot
    spy.command(ARM, t0[m + 3] - 20)
    spy.command(ARM, t0[m + 3] + 30)
    sc.read(ADDR_SPY_EVENT, at=t0[m + 4] + 2)
    spy.status(t0[m + 4] + 91)

    # Round 4: reset in the middle of an input readout, with accesses in the first cycle after
    q = m + 6
    spy.command(ARM, t0[q] - 20)
    start = t0[q] + 92
    spy.read_out("in", start)
    reset_at = start + 48
    reset = Reset(reset_at, 4)
    sc.records.append(reset)
    first_free = reset_at + 4 + RESET_SYNC_CYCLES
    spy.command(READ_IN, reset.first_act)
    spy.status(reset.first_act)
    sc.read(ADDR_SPY_EVENT, at=reset.first_act + 3)
    sc.read(ADDR_SPY_MATCH, at=reset.first_act + 6)

    # Lock again after the reset, then capture and read one more event
    after = next(h for h in hcycles if h >= first_free)
    lock_h = after if after - first_free >= 32 else after + SLOT_CYCLES
    r = slot_after(lock_h + 2 * SLOT_CYCLES)
    spy.command(ARM, t0[r] - 30)
    sent = t0[r] + latency + FRAME_BEATS - 1
    done = spy.read_out("out", sent + 1)
    done = spy.read_out("in", done)
    if done > t0[-1] + latency:
        raise ValueError("spy case needs more slots")

    for i, h in enumerate(hcycles):
        sc.frame(h, bcids[i], mods=mods.get(i - 1, []))
    end = t0[-1] + latency + END_MARGIN
    spy.trim(end)
    sc.end(end)


# MIXED TRAFFIC FOR THE LATENCY FIGURE

def mixed_case(sc, count):
    nl = sc.build.num_lanes
    ne = sc.build.num_eta
    first_h = sc.setup(sc.options)
    rng = sc.rng
    kinds = {"empty": 0, "showers": 0, "occupancy": 0}
    errors = {"crc": 0, "drop": 0, "skew16": 0}
    commits = 0
    nbr = 8
    bcid = sc.options.get("lock_bcid", 1000)
    sc.frame(first_h, bcid)
    t0s = []
    for i in range(count):
        bcid = sc.next_bcid(bcid)
        h = first_h + SLOT_CYCLES * (i + 1)
        draw = rng.random()
        if draw < 0.2:
            kind = "empty"
            rows = np.zeros((NUM_PHI, ne), dtype=np.uint16)
        elif draw < 0.4:
            kind = "occupancy"
            rows = sc.event("occupancy")
        else:
            kind = "showers"
            rows = sc.event("showers")
        kinds[kind] += 1
        mods = []
        intended = 0
        if rng.random() < 0.06:
            lane = int(rng.integers(0, nl))
            error = ("crc", "drop", "skew16")[int(rng.integers(0, 3))]
            errors[error] += 1
            if error == "crc":
                mods.append(LaneMod(lane, 0, 1, int(rng.integers(1, 1 << 32))))
                intended = 1 << lane
            elif error == "drop":
                mods.append(LaneMod(lane, 0, 2, int(rng.integers(2, 73))))
                intended = 1 << lane
            else:
                mods.append(LaneMod(lane, 16, 0, 0))
        sc.frame(h, bcid, rows, mods)
        t0 = h + 1
        t0s.append(t0)
        sc.intended[t0] = intended

        # A shadow write and a commit every 40 slots, snapshots and reads now and then
        if i % 40 == 20 and i + 2 < count:
            nbr = 12 if nbr == 8 else 8
            sc.setting("nbr_thr", nbr, at=t0 + 34)
            ring = int(rng.integers(0, ne))
            segment = int(rng.integers(0, 3))
            gain = int(rng.integers(0xE0, 0x120))
            sc.write(reg.cal_addr(ring, segment), gain, at=t0 + 37)
            sc.commit(at=t0 + 40 + int(rng.integers(0, 50)))
            commits += 1
        if i % 40 == 5 and i > 40:
            sc.read(reg.ADDR_STATUS, at=t0 + 10)
            sc.read(reg.SETTING_ADDR["nbr_thr"], at=t0 + 13)
        if i % 500 == 250:
            sc.snapshot(at=t0 + 20)
            sc.read(reg.COUNTER_ADDR["events"], at=t0 + 22)
            sc.read(reg.COUNTER_ADDR["clusters"], at=t0 + 25)
    sc.mix = {"kinds": kinds, "errors": errors, "commits": commits}
    sc.finish(t0s[-1])


# COUNTER WRAPS

def wraps_case(sc, count):
    first_h = sc.setup(sc.options)
    top = 2 ** 64
    start = sc.write_free + 4
    deposits = [("event", 0xFFFD), ("events", top - 3), ("clusters", top - 20),
                ("resync", top - 1), ("dropped", 2 ** 32 - 1), ("unconverged", top - 2),
                ("lane3", top - 1), ("lane0", 2 ** 32 - 1)]
    for i, (name, value) in enumerate(deposits):
        sc.records.append(Deposit(start + i, name, value))
    faults = {1: [LaneMod(3, 0, 1, 0x1)], 2: [LaneMod(3, 0, 1, 0x1), LaneMod(0, 0, 2, 9)]}
    t0s, _ = sc.stream(first_h, count, 3000, mods=lambda i: faults.get(i, []))
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = {1: 0x8, 2: 0x9}.get(i, 0)
    # Frames 4 and 5 wait in the FIFO, so frame 6 is dropped and CNT_DROPPED carries
    sc.records.append(Backpressure(t0s[4] + sc.build.latency, 200))
    snap = t0s[2] + sc.build.latency + 5
    if snap + 40 > t0s[-1] + SLOT_CYCLES - 1:
        raise ValueError("wraps case needs more slots")
    sc.snapshot(at=snap)
    sc.read_counters(lanes=True, at=snap + 2)
    sc.finish(t0s[-1])


CASES = {
    "links": links_case,
    "commits": commits_case,
    "reset": reset_case,
    "resync": resync_case,
    "backpressure": backpressure_case,
    "registers": registers_case,
    "lock": lock_case,
    **JET_CASES,
    **FAR_CASES,
    **LIMIT_CASES,
    **EDGE_CASES,
    **EXTREME_CASES,
    **MEETING_CASES,
    **PATH_CASES,
    **CONTROL_CASES,
    **CENTROID_CASES,
    **PORT_CASES,
    **LOCK_RETRY_CASES,
    **STALL_CASES,
    **AXI_PORT_CASES,
    **PORT_MEET_CASES,
    **SEARCH_CASES,
    **CAPTURE_CASES,
    **RESET_SOAK_CASES,
    "axi": axi_case,
    "lock_corners": lock_corners_case,
    "resync_corners": resync_corners_case,
    "spy": spy_case,
    "mixed": mixed_case,
    "wraps": wraps_case,
    "convergence": convergence_case,
    "deadline": deadline_case,
    "queue_overflow": queue_overflow_case,
    "queue_repeats": queue_repeats_case,
    **{kind: (lambda sc, count, kind=kind: seed_case(sc, count, kind)) for kind in SEED_LAYOUTS},
}
GENERATORS = {**GENERATORS, **JET_GENERATORS, **PATH_GENERATORS, **CENTROID_GENERATORS}


def build_case(spec):
    build = BUILDS[spec.get("build", "large")]
    options = dict(spec.get("options", {}))
    generator = spec["generator"]
    if generator in GENERATORS:
        options["generator_event"] = generator
        scenario = Scenario(build, spec["seed"], options)
        physics_case(scenario, spec["events"])
    elif generator in CASES:
        scenario = Scenario(build, spec["seed"], options)
        CASES[generator](scenario, spec["events"])
    else:
        raise ValueError(f"unknown generator {generator}")
    scenario.settle_accesses()
    return build, scenario
