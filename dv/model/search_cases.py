from . import registers as reg
from .build import FRAME_WORDS, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES, WINDOW_CYCLES
from .link import (MODE_BCID, MODE_CRC, MODE_DROP, MODE_EXTRA_HEADER, MODE_GAP,
                   MODE_INNER_HEADER, MODE_LANE_NUMBER, MODE_SILENT)
from .slots import takeover_t0
from .spy import ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_STATUS, ARM, FIRST_WORD_LATEST, READ_IN, \
    READ_OUT
from .stimulus import LaneMod, Reset


# QUIET COUNT AND THE LOCK WINDOW AT THEIR EDGES

def lock_quiet_case(sc, count):
    """Frame sets 31 quiet cycles after the reset and after a header, which open no window, and
    one 32 quiet cycles after a header, which locks. A disabled lane shows a header in the cycle
    before that window and a wrong crossing ID in its first cycle, and is enabled in the cycle
    after it. In the window that locks one lane is 16 cycles late and two lanes show a header
    after their frames, the last in the cycle before the first slot's window. A start strobe on
    the trailer fails an attempt before it. The spy, armed in the search, captures the first
    slot. The same quiet edge follows in a resync search."""
    nl = sc.build.num_lanes
    everyone = range(nl)
    everything = sc.build.lane_mask
    late = 1  # 16 cycles late in the window that locks
    tail = 2  # header in the last cycle of the lock event's period
    off = nl - 1  # disabled up to the cycle after that window opens
    reset = next(r for r in sc.records if isinstance(r, Reset))
    free = reset.cycle + reset.length + RESET_SYNC_CYCLES
    sc.read(reg.ADDR_ID)
    sc.commit()
    bcid = sc.options.get("lock_bcid", 1000)

    def lone(h, lane, crossing):
        sc.frame(h, crossing, mods=[LaneMod(k, 0, MODE_DROP, 1) if k == lane
                                    else LaneMod(k, 0, MODE_SILENT, 0) for k in everyone])

    # Reset edge
    h1 = free + QUIET_CYCLES - 1
    sc.frame(h1, bcid)

    # A lone header opens a window that fails, and a set 31 cycles after it opens none
    h2 = h1 + FRAME_WORDS
    lone(h2, 0, bcid + 1)
    h3 = h2 + QUIET_CYCLES
    sc.frame(h3, bcid + 2)

    # Start strobe on the trailer of lane 0
    h4 = h3 + FRAME_WORDS
    sc.frame(h4, bcid + 3, mods=[LaneMod(0, 0, MODE_INNER_HEADER, FRAME_WORDS - 1),
                                 LaneMod(late, 5, 0, 0)])
    strobe = h4 + FRAME_WORDS - 1

    # The set that locks, 32 quiet cycles after that strobe
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << off), at=strobe + 4)
    h5 = strobe + QUIET_CYCLES + 1
    lone(h5 - 1, off, bcid + 4)
    mods = [LaneMod(0, 0, MODE_EXTRA_HEADER, FRAME_WORDS),
            LaneMod(late, WINDOW_CYCLES - 1, 0, 0),
            LaneMod(tail, 0, MODE_EXTRA_HEADER, WINDOW_CYCLES + FRAME_WORDS - 2),
            LaneMod(off, 0, MODE_BCID, 0x5)]
    mods += [LaneMod(k, min(WINDOW_CYCLES - 2, 2 * k), 0, 0) for k in range(tail + 1, off)]
    lock_bcid = bcid + 5
    sc.frame(h5, lock_bcid, mods=mods)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=h5 + 1)

    # The spy armed in the search takes the first slot, whose headers come in the verdict cycle
    sc.write(ADDR_SPY_CTRL, ARM, at=h5 - 20)
    first_t0 = h5 + 1 + SLOT_CYCLES
    sc.read(ADDR_SPY_EVENT, at=first_t0 + 2)
    sc.read(ADDR_SPY_STATUS, at=first_t0 + SLOT_CYCLES + 1)
    read_in = first_t0 + SLOT_CYCLES + 2
    sc.write(ADDR_SPY_CTRL, READ_IN, at=read_in)
    words = 1 + FRAME_WORDS * nl
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=max(first_t0 + sc.build.latency + 45,
                                             read_in + FIRST_WORD_LATEST + words + 1))
    if h5 + WINDOW_CYCLES - 1 + FRAME_WORDS != h5 + SLOT_CYCLES:
        raise ValueError("the verdict must fall in the cycle before the first slot's window")

    first = max(4, count // 2)
    h = h5
    crossing = lock_bcid
    t0s = []
    for _ in range(first):
        h += SLOT_CYCLES
        crossing = sc.next_bcid(crossing)
        sc.frame(h, crossing)
        t0s.append(h + 1)
        sc.intended[h + 1] = 0

    # Resync. The old slot after the command carries a lone header, which opens a window that
    # fails, a set 31 cycles later opens none, and the same phase one slot later locks.
    old = h + SLOT_CYCLES
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=old - 30)
    crossing = sc.next_bcid(crossing)
    lone(old, 0, crossing)
    quiet_set = old + QUIET_CYCLES
    sc.frame(quiet_set, 200)
    h_new = quiet_set + SLOT_CYCLES
    verdict = h_new + FRAME_WORDS
    resync_frames = list(range(old + 1, verdict + 1, SLOT_CYCLES))
    takeover = takeover_t0(h_new, resync_frames[-1])
    crossing = 300
    h = h_new
    while True:
        sc.frame(h, crossing)
        if h + 1 >= takeover:
            sc.intended[h + 1] = 0
            t0s.append(h + 1)
        if len(t0s) >= first + max(4, count - first):
            break
        h += SLOT_CYCLES
        crossing = sc.next_bcid(crossing)

    sc.attempts = [(h2, False), (h4, False), (h5, True), (old, False), (h_new, True)]
    sc.locks = [h5, h_new]
    sc.resync_frames = resync_frames
    sc.finish(t0s[-1])


# COMMITS ROUND THE VERDICT OF THE FIRST LOCK

def first_commit_case(sc, count):
    """A commit acting in the verdict cycle of the first lock acts at once, and one acting in
    either of the next two cycles is an ordinary commit with its pending bit. Each lock follows
    a reset. In the first two the verdict falls in the cycle before the first slot's T0, so the
    commit in the verdict cycle must already set that slot's crossing ID step, and the one in
    the next cycle, at that T0, only the step of the slot after. In the last two the commit acts
    one and two cycles after a verdict 16 cycles before the first slot."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    status = reg.ADDR_STATUS
    step_addr = reg.SETTING_ADDR["bcid_step"]
    seed_addr = reg.SETTING_ADDR["seed_thr"]
    orbit = 3564
    slots = max(9, count // 4)
    # Verdict at the first slot's T0 - 1 or 16 cycles before it, the commit's offset from the
    # verdict, the new step and seed threshold
    plan = [(True, 0, 25, 300), (True, 1, 100, 500), (False, 1, 7, 250), (False, 2, 4000, 400)]

    def predict(crossing, step):
        crossing += step
        if crossing >= orbit:
            crossing -= orbit
        return crossing & 0xFFF

    sc.read(reg.ADDR_ID)
    free = next(r for r in sc.records if isinstance(r, Reset))
    h = free.cycle + free.length + RESET_SYNC_CYCLES + 100
    locks = []
    for number, (late, offset, step, seed) in enumerate(plan):
        crossing = 100 * (number + 1)
        verdict = h + FRAME_WORDS + (WINDOW_CYCLES - 1 if late else 0)
        commit = verdict + offset
        sc.write(step_addr, step, at=verdict - 40)
        sc.write(seed_addr, seed, at=verdict - 37)
        sc.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, at=commit)
        sc.read(status, at=verdict + 3)
        sc.write(seed_addr, seed + 1, at=commit + 6)
        sc.read(status, at=commit + 9)
        sc.read(seed_addr, at=commit + 12)
        sc.frame(h, crossing, mods=[LaneMod(nl - 1, WINDOW_CYCLES - 1, 0, 0)] if late else [])
        locks.append(h)
        first_t0 = h + 1 + SLOT_CYCLES
        for k in range(slots):
            h += SLOT_CYCLES
            # The first slot takes the old step only where the commit acts at its T0
            crossing = predict(crossing, 9 if k == 0 and commit == first_t0 else step)
            sc.frame(h, crossing)
            sc.intended[h + 1] = 0
        last_t0 = h + 1
        if number + 1 < len(plan):
            reset = Reset(last_t0 + latency + 60, 3)
            sc.records.append(reset)
            h = reset.cycle + reset.length + RESET_SYNC_CYCLES + 100
    sc.locks = locks
    sc.finish(last_t0)


# RESYNC ROUND THE FIRST LOCK

def first_resync_case(sc, count):
    """CTRL.RESYNC round the first lock after a reset, one command per lock. In the search (the
    window's first cycle, the cycle before the verdict) it has no effect. From the verdict to the
    cycle before the first slot's T0 it acts at that T0, so the first slot is already a resync
    frame and the header in the cycle before it locks again. In the first slot's T0 it acts at
    once, so the slot after is the resync frame. Two locks have a lane 16 cycles late, so that
    the verdict falls in the cycle before the first T0."""
    latency = sc.build.latency
    nl = sc.build.num_lanes
    status = reg.ADDR_STATUS
    slots = max(6, count // 8)
    # Whether a lane is late, the command's cycle from the verdict or from the first slot's T0,
    # and the slot whose header locks again (None where the command has no effect)
    plan = [(False, ("open", 0), None), (False, ("verdict", -1), None),
            (False, ("verdict", 0), 1), (False, ("verdict", 1), 1), (False, ("first", -1), 1),
            (False, ("first", 0), 2), (True, ("verdict", 0), 1), (True, ("first", 0), 2)]
    sc.read(reg.ADDR_ID)
    reset = next(r for r in sc.records if isinstance(r, Reset))
    h = reset.cycle + reset.length + RESET_SYNC_CYCLES + 60
    locks = []
    resync_frames = []
    crossing = 400
    for number, (late, (base, offset), again) in enumerate(plan):
        verdict = h + FRAME_WORDS + (WINDOW_CYCLES - 1 if late else 0)
        first_t0 = h + 1 + SLOT_CYCLES
        command = {"open": h, "verdict": verdict, "first": first_t0}[base] + offset
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=command)
        sc.read(status, at=verdict + 3)
        sc.read(status, at=first_t0 + 40)
        locks.append(h)
        if again is not None:
            locks.append(h + again * SLOT_CYCLES)
            resync_frames.append(h + 1 + again * SLOT_CYCLES)
        sc.frame(h, crossing, mods=[LaneMod(nl - 1, WINDOW_CYCLES - 1, 0, 0)] if late else [])
        for k in range(slots):
            h += SLOT_CYCLES
            crossing = sc.next_bcid(crossing)
            sc.frame(h, crossing)
            if again is None or k + 1 > again:
                sc.intended[h + 1] = 0
        last_t0 = h + 1
        sc.read(status, at=last_t0 + 30)
        if number + 1 < len(plan):
            cut = Reset(last_t0 + latency + 60, 2)
            sc.records.append(cut)
            h = cut.cycle + cut.length + RESET_SYNC_CYCLES + 60
            crossing = sc.next_bcid(crossing, 7)
    sc.locks = locks
    sc.resync_frames = resync_frames
    sc.finish(last_t0)


# CROSSING ID OF A TAKEOVER SLOT

def takeover_steps_case(sc, count):
    """Resyncs whose takeover comes one or two periods after the new lock event, under a step
    and orbit that wrap on every prediction (BCID_STEP 4000, ORBIT_LEN 100), so the takeover
    slot's crossing ID is right only if the orbit and the 12 bits are taken off at each step.
    A commit of another step applies at the first resync slot of the second resync and sets
    both steps of its takeover."""
    nl = sc.build.num_lanes
    sc.options.setdefault("settings", {}).update({"bcid_step": 4000, "orbit_len": 100})
    first_h = sc.setup(sc.options)
    run = max(4, count // 4)
    # Phase of the new lock after the last old header (plus a slot), a lane 16 cycles late,
    # and the step that a commit in the last old slot sets
    plan = [(40, False, None), (89, True, 4001), (1, False, None)]
    locks = [first_h]
    resync_frames = []
    crossing = 50
    sc.frame(first_h, crossing)
    h = first_h
    t0s = []
    lock_h = first_h
    takeover = first_h + 1 + SLOT_CYCLES
    for shift, late, step in plan + [(None, False, None)]:
        while True:
            h += SLOT_CYCLES
            # The takeover slot applies the step once for each period since the lock event
            crossing = sc.next_bcid(crossing, (h - lock_h) // SLOT_CYCLES if h + 1 == takeover
                                    else 1)
            sc.frame(h, crossing)
            t0s.append(h + 1)
            sc.intended[h + 1] = 0
            if len(t0s) % run == 0 or len(t0s) >= count:
                break
        if shift is None or len(t0s) >= count:
            break
        command = h + 1 + 20
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=command)
        if step is not None:
            sc.setting("bcid_step", step, at=command + 5)
            sc.commit(at=command + 8)
        h_new = h + SLOT_CYCLES + shift
        verdict = h_new + FRAME_WORDS + (WINDOW_CYCLES - 1 if late else 0)
        old = list(range(h + 1 + SLOT_CYCLES, verdict + 1, SLOT_CYCLES))
        resync_frames += old
        if step is not None:
            sc.step = step
        takeover = h_new + 1 + SLOT_CYCLES
        while takeover <= verdict or takeover < old[-1] + SLOT_CYCLES:
            takeover += SLOT_CYCLES
        crossing = int(sc.rng.integers(4096))
        sc.frame(h_new, crossing, mods=[LaneMod(nl - 1, WINDOW_CYCLES - 1, 0, 0)] if late else [])
        locks.append(h_new)
        lock_h = h = h_new
        while h + SLOT_CYCLES + 1 < takeover:
            h += SLOT_CYCLES
            sc.frame(h, int(sc.rng.integers(4096)))
    sc.locks = locks
    sc.resync_frames = resync_frames
    sc.finish(t0s[-1])


# LOCK SEARCH AT RANDOM PHASES

SOAK_FAULTS = ("cut", "lone", "crc", "crossing", "number", "missing", "late", "extra", "inner",
               "gap", "quiet")


class Search:
    """Frame sets of a lock search, each failing in a known cycle if it opens a window, timed
    against the end of the lanes' words, the failing cycle and the quiet count."""

    def __init__(self, sc, free, last_header):
        self.sc = sc
        self.rng = sc.rng
        self.nl = sc.build.num_lanes
        self.busy = [free] * self.nl  # first cycle each lane is free
        self.last_header = last_header
        self.fail = None

    def start(self):
        """Header cycle of the next set: at the failing cycle of the set before or one or two
        cycles after it, or 30 to 33 cycles after the last header, or once the lanes are free."""
        rng = self.rng
        free = max(self.busy)
        choice = rng.integers(4)
        if choice == 0 and self.fail is not None:
            h = self.fail + int(rng.integers(0, 3))
        elif choice in (1, 2):
            h = self.last_header + QUIET_CYCLES - 1 + int(rng.integers(0, 4))
        else:
            h = free + int(rng.integers(0, 4))
        return max(h, min(self.busy))

    def skews(self, h):
        """Each lane as early as its words allow, and up to three cycles later."""
        return [max(0, b - h) + int(self.rng.integers(0, 4)) if b > h else
                int(self.rng.integers(0, 3)) for b in self.busy]

    def attempt(self, h, crossing):
        rng = self.rng
        nl = self.nl
        skews = self.skews(h)
        if max(skews) > WINDOW_CYCLES - 1:
            h = max(self.busy)
            skews = [int(rng.integers(0, 3)) for _ in range(nl)]
        ready = [k for k in range(nl) if self.busy[k] <= h]
        skews[ready[int(rng.integers(len(ready)))]] = 0
        quiet = h - self.last_header - 1
        kinds = [k for k in SOAK_FAULTS if k != "quiet" or quiet < QUIET_CYCLES]
        kind = kinds[int(rng.integers(len(kinds)))]
        lane = int(rng.integers(nl))
        mods = {k: LaneMod(k, skews[k], 0, 0) for k in range(nl)}
        ends = [h + skews[k] + FRAME_WORDS for k in range(nl)]
        headers = [h + skews[k] for k in range(nl)]
        s = skews[lane]
        fail = None
        if kind == "cut":
            word = int(rng.integers(1, FRAME_WORDS))
            for k in range(nl):
                cut = max(1, word - skews[k] + (0 if k == lane else int(rng.integers(1, 4))))
                mods[k] = LaneMod(k, skews[k], MODE_DROP, min(cut, FRAME_WORDS - 1))
                ends[k] = h + skews[k] + mods[k].arg
            fail = min(ends)
        elif kind == "lone":
            for k in range(nl):
                mods[k] = (LaneMod(k, s, MODE_DROP, 1) if k == lane
                           else LaneMod(k, 0, MODE_SILENT, 0))
                ends[k] = h + s + 1 if k == lane else self.busy[k]
                headers[k] = h + s if k == lane else None
            fail = h + s + WINDOW_CYCLES - 1
        elif kind == "crc":
            mods[lane] = LaneMod(lane, s, MODE_CRC, 1 << int(rng.integers(32)))
            fail = h + s + FRAME_WORDS - 1
        elif kind == "crossing":
            mods[lane] = LaneMod(lane, s, MODE_BCID, 1 << int(rng.integers(12)))
            fail = h + s
        elif kind == "number":
            mods[lane] = LaneMod(lane, s, MODE_LANE_NUMBER, (lane + 1 + int(rng.integers(15))) % 16)
            fail = h + s
        elif kind == "missing":
            mods[lane] = LaneMod(lane, 0, MODE_SILENT, 0)
            ends[lane] = self.busy[lane]
            headers[lane] = None
            fail = h + WINDOW_CYCLES - 1
        elif kind == "late":
            late = min(skews[k] for k in range(nl) if k != lane) + WINDOW_CYCLES \
                + int(rng.integers(0, 3))
            mods[lane] = LaneMod(lane, late, 0, 0)
            ends[lane] = h + late + FRAME_WORDS
            headers[lane] = h + late
            fail = h + WINDOW_CYCLES - 1
        elif kind == "extra":
            s = max(s, 2)
            mods[lane] = LaneMod(lane, s, MODE_EXTRA_HEADER, int(rng.integers(1, s)))
            if h + mods[lane].arg < self.busy[lane]:
                mods[lane] = LaneMod(lane, s, MODE_SILENT, 0)
                ends[lane] = self.busy[lane]
                headers[lane] = None
                fail = h + WINDOW_CYCLES - 1
            else:
                ends[lane] = h + s + FRAME_WORDS
                headers[lane] = h + s
                fail = h + s
        elif kind == "inner":
            word = int(rng.integers(1, FRAME_WORDS))
            mods[lane] = LaneMod(lane, s, MODE_INNER_HEADER, word)
            headers.append(h + s + word)
            fail = h + s + word
        elif kind == "gap":
            word = int(rng.integers(1, FRAME_WORDS))
            mods[lane] = LaneMod(lane, s, MODE_GAP, word)
            ends[lane] = h + s + FRAME_WORDS + 1
            fail = h + s + word
        self.sc.frame(h, crossing, mods=list(mods.values()))
        self.busy = ends
        self.last_header = max(c for c in headers if c is not None)
        opened = quiet >= QUIET_CYCLES and (self.fail is None or h > self.fail)
        self.fail = fail if opened else None
        return h

    def lock(self, crossing):
        """A good set that surely opens a window, with lanes up to 16 cycles late. Where the
        quiet count allows, it comes in the cycle after the failure of the attempt before."""
        rng = self.rng
        after = None if self.fail is None else self.fail + 1
        if (after is not None and rng.random() < 0.6 and min(self.busy) <= after
                and after - self.last_header - 1 >= QUIET_CYCLES
                and max(self.busy) - after < WINDOW_CYCLES - 4):
            h = after
        else:
            h = max(max(self.busy), self.last_header + QUIET_CYCLES + 1) + int(rng.integers(0, 3))
        skews = [max(0, b - h) for b in self.busy]
        skews = [s + int(rng.integers(0, WINDOW_CYCLES - s)) if rng.random() < 0.3 else s
                 for s in skews]
        ready = [k for k in range(self.nl) if self.busy[k] <= h]
        skews[ready[int(rng.integers(len(ready)))]] = 0
        self.sc.frame(h, crossing, mods=[LaneMod(k, skews[k], 0, 0) for k in range(self.nl)])
        return h, max(skews)


RESET_STEP = (9, 3564)  # BCID_STEP and ORBIT_LEN after reset
STEPS = (0, 1, 9, 4000, 4095)
ORBITS = (0, 1, 100, 3564, 4095)


def commit_step(sc, t0):
    """BCID_STEP and ORBIT_LEN committed in the slot of t0, for the slot after it."""
    rng = sc.rng
    step = int(rng.choice(STEPS)) if rng.random() < 0.7 else int(rng.integers(4096))
    orbit = int(rng.choice(ORBITS)) if rng.random() < 0.7 else int(rng.integers(4096))
    at = t0 + int(rng.integers(1, 60))
    sc.setting("bcid_step", step, at=at)
    sc.setting("orbit_len", orbit, at=at + 3)
    sc.commit(at=at + 6)
    return step, orbit


def lock_soak_case(sc, count):
    """Lock searches of two to five failing frame sets each, timed at the failing cycle of the
    set before and round the 32 quiet cycles, then a good set that locks. Each lock is followed
    by a few slots and then a resync or a reset. In about half the runs a commit sets another
    BCID_STEP and ORBIT_LEN, many of which wrap, and a takeover two periods after its lock event
    applies the step twice."""
    rng = sc.rng
    latency = sc.build.latency
    sc.read(reg.ADDR_ID)
    sc.commit()
    reset = next(r for r in sc.records if isinstance(r, Reset))
    free = reset.cycle + reset.length + RESET_SYNC_CYCLES
    search = Search(sc, free, free - 1)
    locks = []
    t0s = []
    old_t0 = None  # T0 of the last slot of the timer before a resync
    while len(t0s) < count:
        h = search.start()
        for _ in range(int(rng.integers(2, 6))):
            h = search.attempt(h, int(rng.integers(4096)))
            h = search.start()
        crossing = int(rng.integers(4096))
        lock_h, late = search.lock(crossing)
        locks.append(lock_h)
        verdict = lock_h + late + FRAME_WORDS
        first = lock_h + 1 + SLOT_CYCLES
        if old_t0 is not None:
            last_old = old_t0 + (verdict - old_t0) // SLOT_CYCLES * SLOT_CYCLES
            while first < last_old + SLOT_CYCLES:
                first += SLOT_CYCLES
        slots = int(rng.integers(3, 6))
        change = int(rng.integers(0, 2 * (slots - 1)))  # slot of a commit, none from slots - 1
        h = lock_h
        pending = None
        while True:
            h += SLOT_CYCLES
            if pending is not None:
                sc.step, sc.orbit = pending
                pending = None
            crossing = sc.next_bcid(crossing)
            sc.frame(h, crossing)
            if h + 1 >= first:
                t0s.append(h + 1)
                sc.intended[h + 1] = 0
                slots -= 1
                change -= 1
                if change == -1 and slots:
                    pending = commit_step(sc, h + 1)
            if slots == 0 or len(t0s) >= count:
                break
        if len(t0s) >= count:
            break
        if len(locks) % 2:
            # Resync in the last slot, after its headers. The search sends nothing in that
            # slot's period, whose lanes are still checked.
            command = h + int(rng.integers(20, 80))
            sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=command)
            old_t0 = h + 1
            search = Search(sc, max(command + 1, h + SLOT_CYCLES), h)
        else:
            cut = Reset(h + 1 + latency + 60, int(rng.integers(1, 6)))
            sc.records.append(cut)
            free = cut.cycle + cut.length + RESET_SYNC_CYCLES
            search = Search(sc, free, free - 1)
            old_t0 = None
            sc.step, sc.orbit = RESET_STEP
    sc.locks = locks
    sc.finish(t0s[-1])


SEARCH_CASES = {
    "lock_soak": lock_soak_case,
    "lock_quiet": lock_quiet_case,
    "first_commit": first_commit_case,
    "first_resync": first_resync_case,
    "takeover_steps": takeover_steps_case,
}
