from . import registers as reg
from .build import FRAME_WORDS, SLOT_CYCLES, WINDOW_CYCLES
from .link import MODE_BCID, MODE_CRC, MODE_GAP, MODE_SILENT
from .stimulus import LaneMod, Reset

FAILED_H = 67  # first header after reset and the quiet cycles
GAP_WORD = 40
LATE_SKEW = 4
WRONG_SKEW = 2  # the lane with another crossing ID in a failed attempt
AGAIN_FAILED_H = 440  # the same after an earlier lock


def read_lanes(sc, at):
    """Snapshot, then LANE_SKEW and CNT_LANE_ERR of every lane."""
    sc.snapshot(at=at)
    sc.read_free = max(sc.read_free, at + 1)
    for k in range(sc.build.num_lanes):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k)
    for k in range(sc.build.num_lanes):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k)
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k + 4)


def failed_attempt(sc, h, bcid, senders, gap_lane, failure="gap"):
    """Frames at h on the sending lanes, with a fault on gap_lane: a gap, a bad CRC or another
    crossing ID two cycles late. The attempt fails at that fault, or at the end of the window
    when a lane stays silent."""
    nl = sc.build.num_lanes
    faults = {
        "gap": (LaneMod(gap_lane, 0, MODE_GAP, GAP_WORD), h + GAP_WORD),
        "crc": (LaneMod(gap_lane, 0, MODE_CRC, 0x4000), h + FRAME_WORDS - 1),
        "crossing": (LaneMod(gap_lane, WRONG_SKEW, MODE_BCID, 0x1), h + WRONG_SKEW),
    }
    if failure not in faults:
        raise ValueError(f"unknown failure {failure}")
    fault, fails = faults[failure]
    mods = []
    for k in range(nl):
        if k not in senders:
            mods.append(LaneMod(k, 0, MODE_SILENT, 0))
        elif k == gap_lane:
            mods.append(fault)
    sc.frame(h, bcid, mods=mods)
    if len(senders) < nl:
        return min(fails, h + WINDOW_CYCLES - 1)
    return fails


def locked_run(sc, lock_h, first_h, count, bcid, skews, steps, first_crc=()):
    """The lock set at lock_h and count frames from first_h, lanes at their skews and a bad
    CRC on the first_crc lanes of the first frame. Returns the T0s of the data frames."""
    mods = [LaneMod(k, skew, 0, 0) for k, skew in skews.items() if skew]
    sc.frame(lock_h, bcid, mods=mods)
    bcid = sc.next_bcid(bcid, steps)
    t0s = []
    h = first_h
    for number in range(count):
        if number == 0 and first_crc:
            crc = [LaneMod(k, skews.get(k, 0), MODE_CRC, 0x80) for k in first_crc]
            sc.frame(h, bcid, mods=crc + [m for m in mods if m.lane not in first_crc])
        else:
            sc.frame(h, bcid, mods=mods)
        t0s.append(h + 1)
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
    return t0s


def lock_retry_case(sc, count):
    """A lock attempt fails on a gap and the next one locks with its window one cycle earlier in
    the slot phase, the last lane four cycles late. Every enabled lane of the first slot is good,
    and the failed attempt counts no lane error.

    Options: senders (lanes that send in the failed attempt, default all), gap_lane (1),
    late_lane (the last lane), disabled (lanes cleared in LANE_ENABLE before the attempts, sent
    two cycles late), first_crc (lanes with a bad CRC in the first slot), earlier (the failed
    window one cycle earlier in the phase instead), shift (cycles from the failed window's phase
    to the lock's, -1 by default and 1 with earlier), failed_h (its header cycle), before
    ("resync" or "reset" of an earlier lock ahead of the attempts) and failure ("gap", "crc" or
    "crossing" on gap_lane)."""
    nl = sc.build.num_lanes
    options = sc.options
    if count < 4:
        raise ValueError("the lock retry case needs at least 4 slots")
    senders = options.get("senders", list(range(nl)))
    gap_lane = options.get("gap_lane", 1)
    late_lane = options.get("late_lane", nl - 1)
    disabled = options.get("disabled", [])
    first_crc = options.get("first_crc", [])
    bcid = options.get("lock_bcid", 1200)
    enable = sc.build.lane_mask
    for k in disabled:
        enable &= ~(1 << k)
    failing = sc.build.lane_mask & ~enable

    sc.read(reg.ADDR_ID)
    sc.read(reg.ADDR_BUILD)
    sc.commit()
    if disabled:
        sc.write(reg.ADDR_LANE_ENABLE, enable)
    failed_h = FAILED_H
    sc.attempts = []
    sc.locks = []
    skews = {k: 0 for k in range(nl)}
    skews[late_lane] = LATE_SKEW
    for k in disabled:
        skews[k] = 2
    last_resync = None
    before = options.get("before")
    shift = options.get("shift", 1 if options.get("earlier", False) else -1)

    def place_lock():
        return options.get("failed_h", failed_h), \
            options.get("failed_h", failed_h) + SLOT_CYCLES + shift

    if before in ("resync", "reset"):
        # An earlier lock with lane 1 three cycles late, so that its skew must change at the new
        # lock, then the upstream on a new phase
        old_t0s = locked_run(sc, FAILED_H, FAILED_H + SLOT_CYCLES, 3, 3000, {1: 3}, 1)
        sc.attempts.append((FAILED_H, True))
        sc.locks.append(FAILED_H)
        failed_h = AGAIN_FAILED_H
        failed_h, lock_h = place_lock()
        if before == "resync":
            for t0 in old_t0s:
                sc.intended[t0] = failing
            sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=old_t0s[-1] + 7)
            verdict = lock_h + LATE_SKEW + FRAME_WORDS
            sc.resync_frames = []
            t0 = old_t0s[-1] + SLOT_CYCLES
            while t0 <= verdict:
                sc.resync_frames.append(t0)
                t0 += SLOT_CYCLES
            last_resync = sc.resync_frames[-1]
        else:
            sc.records.append(Reset(old_t0s[-1] + 7, 4))
            if disabled:
                sc.write(reg.ADDR_LANE_ENABLE, enable, at=old_t0s[-1] + 20)
        read_lanes(sc, old_t0s[-1] + SLOT_CYCLES + 1)
    elif before is not None:
        raise ValueError(f"unknown option before {before}")
    else:
        failed_h, lock_h = place_lock()

    failed = failed_attempt(sc, failed_h, bcid, senders, gap_lane,
                            options.get("failure", "gap"))
    sc.attempts.append((failed_h, False))
    read_lanes(sc, failed + 5)

    # The first slot of the new timer follows the verdict and the last resync slot
    verdict = lock_h + LATE_SKEW + FRAME_WORDS
    first_t0 = lock_h + 1 + SLOT_CYCLES
    while first_t0 <= verdict or (last_resync is not None
                                  and first_t0 < last_resync + SLOT_CYCLES):
        first_t0 += SLOT_CYCLES
    bcid = sc.next_bcid(bcid)
    t0s = locked_run(sc, lock_h, first_t0 - 1, count, bcid, skews,
                     (first_t0 - 1 - lock_h) // SLOT_CYCLES, first_crc)
    sc.attempts.append((lock_h, True))
    sc.locks.append(lock_h)
    for t0 in t0s:
        sc.intended[t0] = failing
    for k in first_crc:
        sc.intended[t0s[0]] |= 1 << k

    # Skews and counts of the first slot from its T0+91, and again after the third
    read_lanes(sc, t0s[0] + SLOT_CYCLES + 1)
    read_lanes(sc, t0s[2] + SLOT_CYCLES + 1)
    sc.finish(t0s[-1])


LOCK_RETRY_CASES = {
    "lock_retry": lock_retry_case,
}
