from . import registers as reg
from .build import (COMMIT_LATEST, FRAME_BEATS, FRAME_WORDS, QUIET_CYCLES, RESET_SYNC_CYCLES,
                    SLOT_CYCLES, WINDOW_CYCLES)
from .events import showers_event
from .link import MODE_CRC, MODE_DROP, MODE_GAP, MODE_SILENT
from .slots import clean_slots
from .spy import (ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, DISARM,
                  READ_IN, READ_OUT)
from .stimulus import CUT, Backpressure, LaneMod, Reset, Write


def run_slots(sc, hcycles, bcids, first_h, slots, bcid):
    h = first_h
    for _ in range(slots):
        hcycles.append(h)
        bcids[h] = bcid
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
    return h, bcid


# READS BESIDE WRITES TO OTHER ADDRESSES

def read_before_write_case(sc, count):
    """A read acting with a write in the same cycle returns the state before the write: a
    counter beside SNAPSHOT, STATUS beside COMMIT and RESYNC, SPY_STATUS beside ARM, READ_IN
    and DISARM."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 2100)
    if count < 12:
        raise ValueError("the read before write case needs at least 12 slots")
    events = reg.COUNTER_ADDR["events"]
    status = reg.ADDR_STATUS

    # Snapshots after three and after five releases
    first = t0s[2] + latency + 45
    sc.snapshot(at=first)
    sc.read(events, at=first + 1)
    second = t0s[4] + latency + 45
    sc.snapshot(at=second)
    sc.read(events, at=second)
    sc.read(events, at=second + 3)

    # COMMIT with no commit pending
    commit = t0s[5] + 30
    sc.setting("seed_thr", 70, at=commit - 4)
    sc.commit(at=commit)
    sc.read(status, at=commit)
    sc.read(status, at=commit + 3)

    # ARM, then READ_IN once the input buffer is captured
    arm = t0s[7] - 5
    sc.write(ADDR_SPY_CTRL, ARM, at=arm)
    sc.read(ADDR_SPY_STATUS, at=arm)
    sc.read(ADDR_SPY_STATUS, at=arm + 3)
    read_in = t0s[7] + SLOT_CYCLES + 5
    sc.write(ADDR_SPY_CTRL, READ_IN, at=read_in)
    sc.read(ADDR_SPY_STATUS, at=read_in)
    sc.read(ADDR_SPY_STATUS, at=read_in + 3)

    # ARM and DISARM once the readout is over, before the next T0
    arm = t0s[11] + 55
    sc.write(ADDR_SPY_CTRL, ARM, at=arm)
    sc.write(ADDR_SPY_CTRL, DISARM, at=arm + 10)
    sc.read(ADDR_SPY_STATUS, at=arm + 10)
    sc.read(ADDR_SPY_STATUS, at=arm + 13)

    # RESYNC after the last driven T0, so no resync frame is released before the end
    resync = t0s[-1] + 20
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=resync)
    sc.read(status, at=resync)
    sc.read(status, at=resync + 4)
    sc.finish(t0s[-1])


# ACCESSES IN THE VERDICT CYCLE OF THE FIRST LOCK

def verdict_access_case(sc, count):
    """COMMIT and a STATUS read in the verdict cycle of the first lock, which still counts as
    before the lock, so the commit acts at once and its pending bit clears within four cycles.
    After a reset, a shadow write and a STATUS read in the verdict cycle of the new lock."""
    first_h = sc.setup(sc.options)
    status = reg.ADDR_STATUS
    hcycles = []
    bcids = {}

    verdict = first_h + FRAME_WORDS
    sc.setting("seed_thr", 90, at=verdict - 10)
    sc.commit(at=verdict)
    sc.read(status, at=verdict)
    sc.read(status, at=verdict + 6)
    sc.setting("nbr_thr", 10, at=verdict + 7)
    sc.read(reg.SETTING_ADDR["nbr_thr"], at=verdict + 9)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=verdict + 12)
    # Three frames of the first lock are released before the reset
    first_run = max(10, count - 6)
    h, bcid = run_slots(sc, hcycles, bcids, first_h, first_run + 1, 2400)

    # Reset with the output idle, and a lock on the next frame set
    t0k = hcycles[-2] + 1
    sc.records.append(Reset(t0k + 42, 4))
    relock = hcycles[-1]
    verdict = relock + FRAME_WORDS
    sc.setting("seed_thr", 120, at=verdict)
    sc.read(status, at=verdict)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=verdict + 3)
    sc.commit(at=verdict + 10)
    sc.read(status, at=verdict + 12)
    run_slots(sc, hcycles, bcids, h, max(4, count - first_run), bcid)

    for c in hcycles:
        sc.frame(c, bcids[c])
        sc.intended[c + 1] = 0
    sc.locks = [first_h, relock]
    sc.finish(hcycles[-1] + 1)


# RELEASE WITH 39 BEATS FREE WHILE ONE LEAVES

def release_held_case(sc, count):
    """TREADY comes back 39 cycles before a release, so 41 beats are held and the frame is
    dropped although a beat leaves in the release cycle. One cycle earlier leaves 40 beats
    free, and the frame is sent."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 1500)
    if count < 12:
        raise ValueError("the release case needs at least 12 slots")
    for slot, length in ((1, 2 * SLOT_CYCLES - 39), (7, 2 * SLOT_CYCLES - 40)):
        sc.records.append(Backpressure(t0s[slot] + latency, length))
    sc.finish(t0s[-1])


# LOCK ATTEMPTS DISCARDED IN THE CYCLE OF THEIR FAILURE

def lock_discard_case(sc, count):
    """Failed lock attempts, each discarded in the cycle of the word that breaks it: a frame cut
    short, a gap and, in a resync search, a bad CRC. A good frame set whose header comes in the
    failing cycle opens no window, and one whose header comes in the next cycle locks. A design
    that discards later locks one frame set later."""
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 700)
    late = [LaneMod(0, 14, 0, 0)]

    # Every lane stops after 40 words, and a good set starts in that cycle
    h1 = first_h
    sc.frame(h1, bcid, mods=[LaneMod(k, 0, MODE_DROP, 40) for k in range(nl)])
    h2 = h1 + 40
    sc.frame(h2, bcid + 1)

    # A gap on lane 0 after 60 words, the others cut one word later. The set that locks starts
    # in the next cycle, lane 0 behind its resumed words.
    h3 = h2 + FRAME_WORDS
    sc.frame(h3, bcid + 2, mods=[LaneMod(0, 0, MODE_GAP, 60)]
             + [LaneMod(k, 0, MODE_DROP, 61) for k in range(1, nl)])
    h4 = h3 + 61
    bcid += 3
    old = [h4 + SLOT_CYCLES * i for i in range(5)]
    for i, h in enumerate(old):
        sc.frame(h, sc.next_bcid(bcid, i), mods=late)
        if i:
            sc.intended[h + 1] = 0

    # Resync, a bad CRC on lane 2 in the next set, and the set that locks right after its trailer
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=old[-1] + 40)
    h5 = old[-1] + SLOT_CYCLES
    sc.frame(h5, sc.next_bcid(bcid, len(old)), mods=late + [LaneMod(2 % nl, 0, MODE_CRC, 0x10)])
    h6 = h5 + FRAME_WORDS
    bcid = 3000
    h = h6
    for _ in range(count):
        sc.frame(h, bcid, mods=late)
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
    sc.locks = [h4, h6]
    sc.attempts = [(h1, False), (h3, False), (h4, True), (h5, False), (h6, True)]
    sc.finish(h - SLOT_CYCLES + 1)


# DISARM KEEPS OUT_DROPPED

def disarm_dropped_case(sc, count):
    """The spy event's frame is dropped at the output FIFO, and DISARM after the drop keeps
    OUT_DROPPED until the next ARM. A frame dropped after DISARM leaves it clear."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 900)
    if count < 21:
        raise ValueError("the disarm case needs at least 21 slots")

    def status(at):
        sc.read(ADDR_SPY_STATUS, at=at)

    def command(bits, at):
        sc.write(ADDR_SPY_CTRL, bits, at=at)

    # TREADY low over two releases, so the third frame finds the FIFO full
    for spy_slot in (3, 12):
        sc.records.append(Backpressure(t0s[spy_slot - 2] + latency, 2 * SLOT_CYCLES + 20))

    release = t0s[3] + latency
    command(ARM, t0s[3] - 5)
    status(release + 6)
    command(DISARM, release + 10)
    status(release + 12)
    command(ARM, release + 20)
    status(release + 22)
    command(DISARM, release + 30)
    status(release + 32)

    release = t0s[12] + latency
    command(ARM, t0s[12] - 5)
    command(DISARM, t0s[12] + SLOT_CYCLES + 10)
    status(t0s[12] + SLOT_CYCLES + 12)
    status(release + 6)
    sc.finish(t0s[-1])


# CROSSING IDS PAST 12 BITS

def crossing_wrap_case(sc, count):
    """Crossing-ID predictions whose sum less the orbit is 4096 or more, and ORBIT_LEN 0, where
    the ID counts modulo 4096. Each phase is committed in the slot before its first event."""
    phases = [(4000, 100), (1000, 0), (4095, 0), (3000, 200)]
    sc.options.setdefault("settings", {}).update(
        {"bcid_step": phases[0][0], "orbit_len": phases[0][1]})
    first_h = sc.setup(sc.options)
    per_phase = count // len(phases)
    bcid = sc.options.get("lock_bcid", 3000)
    sc.frame(first_h, bcid, showers_event(sc.rng, sc.build.num_eta))
    t0s = []
    h = first_h
    for number, (step, orbit) in enumerate(phases):
        sc.step, sc.orbit = step, orbit
        for _ in range(per_phase if number < len(phases) - 1 else count - len(t0s)):
            h += SLOT_CYCLES
            bcid = sc.next_bcid(bcid)
            sc.frame(h, bcid, showers_event(sc.rng, sc.build.num_eta))
            t0s.append(h + 1)
            sc.intended[h + 1] = 0
        if number + 1 < len(phases):
            following = phases[number + 1]
            sc.setting("bcid_step", following[0], at=t0s[-1] + 20)
            sc.setting("orbit_len", following[1], at=t0s[-1] + 23)
            sc.commit(at=t0s[-1] + 26)
    sc.finish(t0s[-1])


# SHADOW WRITES AND COMMITS PAIRED WITH STATUS READS

def pending_pairs_case(sc, count):
    """Shadow writes and COMMITs, each with a STATUS read acting in the same cycle, from before
    a commit's T0 to past the latest cycle of its copy. A side takes an access every third
    cycle, so each sweep runs three times, one cycle apart, over three commits. In the cycles
    where the pending bit may be clearing, each write must be refused exactly when its read
    shows the bit set."""
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 1100))
    for t0 in t0s:
        sc.intended[t0] = 0
    if count < 15:
        raise ValueError("the pending pairs case needs at least 15 slots")
    status = reg.ADDR_STATUS
    seed = reg.SETTING_ADDR["seed_thr"]
    nbr = reg.SETTING_ADDR["nbr_thr"]

    # Before the first lock, where a commit acts at once and its pending bit clears within
    # four cycles. The writes three and four cycles after a commit are paired, and the next
    # one, surely accepted, settles the register.
    early = sc.write_free + 10
    if early + 40 > first_h:
        raise ValueError("the setup leaves no room before the lock")
    for start, offset in ((early, 3), (early + 9, 4)):
        sc.commit(at=start)
        sc.write(nbr, 0x1FFF - offset, at=start + offset)
        sc.read(status, at=start + offset)
        sc.write(nbr, 8, at=start + offset + 3)
    sc.read(nbr, at=early + 19)
    sc.commit(at=early + 22)
    for offset in (25, 28):
        sc.commit(at=early + offset)
        sc.read(status, at=early + offset)
    sc.read(status, at=early + 36)

    # Refused writes carry a seed threshold that would leave the events without clusters
    for k, phase in ((2, -2), (4, -1), (6, 0)):
        sc.setting("seed_thr", 45, at=t0s[k - 1] + 30)
        sc.commit(at=t0s[k - 1] + 40)
        span = range(phase, COMMIT_LATEST + 4, 3)
        for offset in span:
            at = t0s[k] + offset
            sc.write(seed, 45 if offset == span[-1] else 4000 + offset, at=at)
            sc.read(status, at=at)
        sc.read(seed, at=t0s[k] + span[-1] + 3)

    for k, phase in ((8, -2), (10, -1), (12, 0)):
        sc.setting("nbr_thr", 10 + k, at=t0s[k - 1] + COMMIT_LATEST + 4)
        sc.commit(at=t0s[k - 1] + 40)
        for offset in range(phase, COMMIT_LATEST + 4, 3):
            at = t0s[k] + offset
            sc.commit(at=at)
            sc.read(status, at=at)
    sc.read(status, at=t0s[13] - 5)
    sc.read(status, at=t0s[13] + COMMIT_LATEST + 1)
    sc.finish(t0s[-1])


# RESET DURING A TRANSFER

def reset_transfer_case(sc, count):
    """Reset while a frame is half sent with the next one behind it in the FIFO, while a write
    and a read response wait for their READY and while a spy readout runs. The frame ends
    without TLAST, the one behind it is lost, the responses are withdrawn and the packet is
    cut. The write is undone by the reset. A second reset comes while a frame waits in the FIFO
    with no beat sent, and the frame is lost."""
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 1200))
    release = t0s[2] + latency
    sent = sc.options.get("sent", 15)
    hold = 85
    if not 10 <= sent < 40:
        raise ValueError("the first reset must come after 10 to 39 beats")

    # Ten beats leave, TREADY is low until the next frame is in the FIFO, five more leave
    sc.records.append(Backpressure(release + 10, hold))
    reset = release + 10 + hold + sent - 10
    length = 8
    sc.records.append(Reset(reset, length))
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[5] - 5)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=reset - 100)
    sc.write(reg.SETTING_ADDR["seed_thr"], 77, at=reset - 5, stall=length)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=reset - 3, stall=length)

    # The upstream runs on, and the first header 32 cycles after the reset locks again
    ready = reset + length + RESET_SYNC_CYCLES
    hcycles = [t0 - 1 for t0 in t0s]
    relock = next(h for h in hcycles if h - ready >= QUIET_CYCLES)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=ready + 2)
    sc.read(reg.ADDR_STATUS, at=ready + 5)

    # A second reset while the next frame is held in the FIFO, by default before its first beat
    second = relock + 1 + 2 * SLOT_CYCLES + latency
    second_sent = sc.options.get("second_sent", 0)
    sc.records.append(Backpressure(second + second_sent, 40))
    sc.records.append(Reset(second + second_sent + 20, 4))
    ready = second + second_sent + 24 + RESET_SYNC_CYCLES
    again = next(h for h in hcycles if h - ready >= QUIET_CYCLES)
    if len([h for h in hcycles if h > again]) < 8:
        raise ValueError("the reset transfer case needs more slots after the resets")
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.locks = [first_h, relock, again]
    sc.finish(t0s[-1])


# SPY_EVENT READS BESIDE SPY COMMANDS

def spy_event_commands_case(sc, count):
    """SPY_EVENT read three cycles before, in the cycle of and three cycles after a SPY_CTRL
    command: DISARM two cycles after the spy event's T0, a second ARM one cycle after it, READ_IN
    and READ_OUT once the buffers are captured, ARM in a T0 that it does not take, DISARM in the
    spy event's T0 and ARM in the cycle before a T0. No command changes SPY_EVENT, which follows
    the spy events alone."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 1300)
    if count < 18:
        raise ValueError("the spy event case needs at least 18 slots")

    def beside(bits, at, later=()):
        sc.write(ADDR_SPY_CTRL, bits, at=at)
        for n in (at - 3, at, *later):
            sc.read(ADDR_SPY_EVENT, at=n)

    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[1] - 5)
    beside(DISARM, t0s[1] + 2, (t0s[1] + 5,))

    # The second ARM takes slot 4, whose input and output buffers are read out later
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[3] - 5)
    beside(ARM, t0s[3] + 1, (t0s[3] + 4,))
    sc.read(ADDR_SPY_EVENT, at=t0s[4] + 2)
    beside(READ_IN, t0s[5] + 10, (t0s[5] + 13,))
    sc.read(ADDR_SPY_STATUS, at=t0s[5] + 16)
    out_ready = t0s[4] + latency + FRAME_BEATS
    beside(READ_OUT, out_ready + 5, (out_ready + 8,))
    sc.read(ADDR_SPY_STATUS, at=out_ready + 11)

    # Slot 13 is not taken by the ARM in its T0, slot 14 is, and DISARM in its T0 keeps it
    beside(ARM, t0s[13], (t0s[13] + 3,))
    beside(DISARM, t0s[14], (t0s[14] + 3,))
    sc.read(ADDR_SPY_STATUS, at=t0s[14] + 6)
    beside(ARM, t0s[16] - 1, (t0s[16] + 2,))
    sc.finish(t0s[-1])


# RESET BETWEEN THE TWO CHANNELS OF A WRITE

def reset_cut_write_case(sc, count):
    """Resets that catch a write with AW taken and W not yet presented, or W taken alone, three
    before the first lock and one in traffic. The write has no effect, and the first access
    taken when the readies open after the internal reset completes normally: a write with W
    first, one with AW first and one with both together, each beside a register read. A design
    that kept the taken channel would pair it with the next write's other channel, complete that
    write early and write the wrong register."""
    length = 4
    seed = reg.SETTING_ADDR["seed_thr"]
    nbr = reg.SETTING_ADDR["nbr_thr"]
    jet = reg.SETTING_ADDR["jet_thr"]
    mask = reg.mask_addr(10, False)

    def cut(addr, data, lead, at):
        sc.records.append(Write(at, addr, data, 0xF, CUT, lead=lead))

    def reset(at):
        """Act cycle of an access whose first channel is taken as the readies open."""
        record = Reset(at, length)
        sc.records.append(record)
        sc.write_free = max(sc.write_free, record.first_act)
        sc.read_free = max(sc.read_free, record.first_act)
        return record.first_act

    # Before the first lock
    start = sc.write_free + 20
    cut(seed, 4000, 3, start)
    ready = reset(start)
    sc.write(nbr, 11, at=ready + 2, lead=-2)
    sc.read(seed, at=ready)
    sc.read(nbr, at=ready + 3)
    sc.read(seed, at=ready + 6)

    start = ready + 18
    cut(reg.ADDR_LANE_ENABLE, 0x1, -4, start)
    ready = reset(start)
    sc.write(jet, 150, at=ready + 3, lead=3)
    sc.read(reg.ADDR_LANE_ENABLE, at=ready)
    sc.read(jet, at=ready + 4)

    start = ready + 18
    cut(mask, 0xFFFFFFFF, 1, start)
    ready = reset(start)
    sc.write(ADDR_SPY_MATCH, 0x10123, at=ready)
    sc.read(mask, at=ready)
    sc.read(ADDR_SPY_MATCH, at=ready + 3)
    sc.read(mask, at=ready + 6)

    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 1400)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i))
        sc.intended[h + 1] = 0

    # In traffic, AW of a commit taken alone two cycles before the reset, after the release of
    # three frames. The seed threshold written after the reset is committed before the new lock.
    if count < 16:
        raise ValueError("the cut write case needs at least 16 slots")
    middle = hcycles[10] + 60
    cut(reg.ADDR_CTRL, reg.CTRL_COMMIT, 2, middle)
    ready = reset(middle)
    sc.write(seed, 45, at=ready + 1, lead=-1)
    sc.read(seed, at=ready)
    sc.read(reg.ADDR_STATUS, at=ready + 3)
    sc.read(seed, at=ready + 6)
    sc.commit(at=ready + 8)
    free = middle + length + RESET_SYNC_CYCLES
    relock = next(h for h in hcycles if h - free >= QUIET_CYCLES)
    sc.locks = [first_h, relock]
    sc.finish(hcycles[-1] + 1)


# CROSSING IDS THAT DIFFER IN A LOCK WINDOW

def lock_crossing_case(sc, count):
    """Lock attempts whose headers carry different crossing IDs: one lane apart in the opening
    cycle, the last lane apart in the last cycle of the window, a lane whose ID changes inside
    the window, and a lone opening header against the ID of every later one. Each attempt fails
    in the cycle of the wrong header. The lanes stop in the cycle before the next frame set,
    whose header comes 33 cycles after the last one, so that set opens its window only if the
    attempt before it has already been discarded."""
    nl = sc.build.num_lanes
    everyone = range(nl)
    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 500)
    attempts = []

    def lanes(h, crossing, which, stop, skew=0):
        """Frames on the given lanes from h, skewed by skew and cut before cycle stop."""
        mods = [LaneMod(k, skew, MODE_DROP, stop - h - skew) if k in which
                else LaneMod(k, 0, MODE_SILENT, 0) for k in everyone]
        sc.frame(h, crossing, mods=mods)

    # One lane apart in the opening cycle
    h = first_h
    following = h + QUIET_CYCLES + 1
    lanes(h, bcid, [k for k in everyone if k != 1], following)
    lanes(h, bcid + 1, [1], following)
    attempts.append((h, False))

    # The last lane apart in the last window cycle
    h = following
    following = h + WINDOW_CYCLES - 1 + QUIET_CYCLES + 1
    lanes(h, bcid + 2, range(nl - 1), following)
    lanes(h, bcid + 3, [nl - 1], following, skew=WINDOW_CYCLES - 1)
    attempts.append((h, False))

    # Lane 0 changes its ID three cycles into the window
    h = following
    following = h + 3 + QUIET_CYCLES + 1
    lanes(h, bcid + 4, [0], h + 3)
    lanes(h + 3, bcid + 5, everyone, following)
    attempts.append((h, False))

    # Lane 0 opens the window alone, and the others agree with each other five cycles later
    h = following
    following = h + 5 + QUIET_CYCLES + 1
    lanes(h, bcid + 6, [0], following)
    lanes(h + 5, bcid + 7, range(1, nl), following)
    attempts.append((h, False))

    # The set that locks, then the slots
    bcid += 8
    hcycles = [following + SLOT_CYCLES * i for i in range(count + 1)]
    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i))
        sc.intended[h + 1] = 0
    attempts.append((following, True))
    sc.attempts = attempts
    sc.locks = [following]
    sc.finish(hcycles[-1] + 1)


MEETING_CASES = {
    "read_before_write": read_before_write_case,
    "verdict_access": verdict_access_case,
    "release_held": release_held_case,
    "lock_discard": lock_discard_case,
    "disarm_dropped": disarm_dropped_case,
    "crossing_wrap": crossing_wrap_case,
    "pending_pairs": pending_pairs_case,
    "reset_transfer": reset_transfer_case,
    "spy_event_commands": spy_event_commands_case,
    "reset_cut_write": reset_cut_write_case,
    "lock_crossing": lock_crossing_case,
}
