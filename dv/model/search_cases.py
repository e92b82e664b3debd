from . import registers as reg
from .build import FRAME_WORDS, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES, WINDOW_CYCLES
from .link import MODE_BCID, MODE_DROP, MODE_EXTRA_HEADER, MODE_INNER_HEADER, MODE_SILENT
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


SEARCH_CASES = {
    "lock_quiet": lock_quiet_case,
    "first_commit": first_commit_case,
}
