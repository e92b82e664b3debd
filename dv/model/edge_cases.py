import numpy as np

from . import registers as reg
from .build import (ET_MAX, FRAME_BEATS, FRAME_WORDS, NUM_PHI, NUM_SEGMENTS, SLOT_CYCLES,
                    TOWERS_PER_LANE)
from .event import EventSettings, process_event
from .events import showers_event
from .link import (MODE_BCID, MODE_CRC, MODE_DROP, MODE_EXTRA_HEADER, MODE_LANE_NUMBER,
                   MODE_SILENT)
from .slots import SlotRuns, clean_slots, takeover_t0
from .spy import (ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, DISARM,
                  READ_IN, READ_OUT, UNSURE_OUT)
from .stimulus import Backpressure, LaneMod, Reset

SAT = 1 << 13
QUIET_AFTER_RESET = 32


def blank(ne):
    return np.zeros((NUM_PHI, ne), dtype=np.uint16)


def place(image, phi, eta, word):
    image[phi % NUM_PHI, eta] = word


# SETTINGS AT THEIR LIMITS

def block(image, phi, eta, rows, rings, word):
    for p in range(phi, phi + rows):
        for e in range(eta, eta + rings):
            if 0 <= e < image.shape[1]:
                place(image, p, e, word)


def window_sum_image(ne, total):
    """Eight full-scale towers and one remainder tower inside one 3x3 box, so that the 9x9
    windows around it sum to exactly total."""
    image = blank(ne)
    rest = total - 8 * ET_MAX
    if not 0 <= rest <= ET_MAX:
        raise ValueError(f"window sum {total} does not fit nine towers")
    block(image, 20, 6, 3, 3, ET_MAX)
    place(image, 21, 7, rest)
    return image


def full_scale_jets(ne, rng):
    """Blocks whose windows lie above 65535, raw saturated or not, and one jet below it."""
    image = blank(ne)
    block(image, 4, 2, 5, 5, ET_MAX)
    block(image, 24, 8, 3, 3, SAT | int(rng.integers(0, 8192)))
    block(image, 44, 5, 3, 3, 8000)
    place(image, 62, 10, 8000)
    return image


def sparse_towers(ne, rng, count, low, high):
    image = blank(ne)
    for _ in range(count):
        place(image, int(rng.integers(0, NUM_PHI)), int(rng.integers(0, ne)),
              int(rng.integers(low, high + 1)))
    return image


def threshold_edges(ne, rng):
    """Towers of 8191 and 8190, raw saturated towers and a few counts around them."""
    image = blank(ne)
    for i, word in enumerate((ET_MAX, ET_MAX - 1, SAT, SAT | 17, ET_MAX, ET_MAX - 1)):
        place(image, 3 + 12 * i, 2 + 2 * i % (ne - 4), word)
        place(image, 4 + 12 * i, 2 + 2 * i % (ne - 4), int(rng.integers(1, 30)))
    return image


def uniform_towers(ne, rng):
    image = rng.integers(0, ET_MAX + 1, size=(NUM_PHI, ne)).astype(np.uint16)
    sat = rng.random(size=image.shape) < 0.02
    image[sat] |= SAT
    return image


# Settings of each phase and the images of its two events. Every phase is committed one slot
# ahead, so its first event is the first one with the new set.
def settings_phases(ne, rng):
    default = {"seed_thr": 40, "nbr_thr": 8, "pu_cut": 16, "jet_thr": 200, "ht_thr": 120}
    return [
        ({"jet_thr": 0xFFFF, "ht_thr": 0xFFFF},
         [full_scale_jets(ne, rng), window_sum_image(ne, 65536)]),
        ({"jet_thr": 0xFFFF, "ht_thr": 65534},
         [window_sum_image(ne, 65535), full_scale_jets(ne, rng)]),
        ({"jet_thr": 0, "ht_thr": 0, "seed_thr": 0, "nbr_thr": 0},
         [sparse_towers(ne, rng, 30, 1, 3), sparse_towers(ne, rng, 12, 1, 1)]),
        ({"seed_thr": 8190, "nbr_thr": 8190, "jet_thr": 200, "ht_thr": 120},
         [threshold_edges(ne, rng), threshold_edges(ne, rng)]),
        ({"seed_thr": ET_MAX, "nbr_thr": 8, "pu_cut": ET_MAX},
         [uniform_towers(ne, rng), uniform_towers(ne, rng)]),
        ({**default, "pu_cut": ET_MAX},
         [uniform_towers(ne, rng), showers_event(rng, ne)]),
        (default, [showers_event(rng, ne), full_scale_jets(ne, rng)]),
    ]


def settings_limits_case(sc, count):
    ne = sc.build.num_eta
    phases = settings_phases(ne, sc.rng)
    images = [image for _, events in phases for image in events]
    if count != len(images):
        raise ValueError(f"the settings phases fill {len(images)} events, the case asks {count}")
    check_settings_phases(ne, phases)

    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 600), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0

    # The first phase is committed in the slot of the lock event, every later one in the slot
    # before its first event
    for number, (settings, events) in enumerate(phases):
        first = 2 * number
        cycle = (t0s[first - 1] if first else first_h + 1) + 35
        for name, value in settings.items():
            sc.setting(name, value, at=cycle)
            cycle += 3
        sc.commit(at=cycle)
        sc.read(reg.SETTING_ADDR["jet_thr"], at=cycle + 1)
    sc.finish(t0s[-1])


def check_settings_phases(ne, phases):
    """Every phase must give the outcome that it is built for in the model."""
    settings = EventSettings.identity(ne)
    outcomes = []
    for values, events in phases:
        for name, value in values.items():
            setattr(settings, name, value)
        outcomes.append([process_event(image.astype(np.int64), 0, settings)
                         for image in events])
    big = [jet for result in outcomes[0] for jet in result.jets]
    if not big or any(jet.energy <= 65535 for jet in big) or outcomes[0][1].ht != 65535:
        raise ValueError("jets above 65535 at a threshold of 65535 are not all found")
    if outcomes[1][0].jets or outcomes[1][0].ht:
        raise ValueError("a window of exactly 65535 makes a jet at a threshold of 65535")
    if len(outcomes[2][1].clusters) == 0 or len(outcomes[2][1].jets) == 0:
        raise ValueError("single counts at zero thresholds make no cluster or jet")
    if not all(0 < len(result.clusters) for result in outcomes[3]):
        raise ValueError("towers of 8191 make no seed at a seed threshold of 8190")
    if any(result.clusters for result in outcomes[4]) or not outcomes[4][0].rho.any():
        raise ValueError("the full pile-up cut gives clusters or no density")


# CALIBRATION TABLES AT THEIR LIMITS

# Gain and offset of every segment, by ring. An offset is written as its 16-bit pattern.
def calibration_rings(ne):
    rings = [
        [(0xFFFF, 0)] * NUM_SEGMENTS,            # 32 gives 8191, 33 saturates
        [(0x0001, 0)] * NUM_SEGMENTS,            # x >> 8
        [(0x0100, 0x8000)] * NUM_SEGMENTS,       # everything to zero
        [(0x0100, 0xFFFF)] * NUM_SEGMENTS,       # offset -1
        [(0x0100, 100 * s) for s in range(NUM_SEGMENTS)],
        [(0x0100 + 0x20 * s, 0) for s in range(NUM_SEGMENTS)],
        [(0x8000, 0x10000 - 28672)] * NUM_SEGMENTS,  # 128 x - 28672
        [(0x0100, 0x1000 if s in (7, 8) else 0) for s in range(NUM_SEGMENTS)],
        [(0xFFFF, 0x8000)] * NUM_SEGMENTS,       # largest product and smallest offset
        [(0x0000, 0x1FFF if s else 0) for s in range(NUM_SEGMENTS)],
        [(0x0000, 0x2000 if s else 0) for s in range(NUM_SEGMENTS)],
        [(0x0200, 0x10000 - 8191)] * NUM_SEGMENTS,
        [(0x00FF, 0x7FFF if s == 15 else 0) for s in range(NUM_SEGMENTS)],
        [(0x0180, -s & 0xFFFF) for s in range(NUM_SEGMENTS)],
    ]
    # The last two rings are identity in the small build, and the large build repeats the list
    return [rings[r % len(rings)] if r < ne - 2 or ne > 16 else [(0x0100, 0)] * NUM_SEGMENTS
            for r in range(ne)]


RAW_VALUES = (0, 1, 31, 32, 33, 128, 129, 224, 287, 288, 511, 512, 513, 1023, 1024, 4095, 4096,
              7679, 7680, 8000, 8190, 8191)


def calibration_image(ne, rng, parity):
    """Lone towers two rows and two rings apart, with raw values on segment and clamp edges."""
    image = blank(ne)
    rows = np.arange(0, NUM_PHI, 2)
    rings = np.arange(parity, ne, 2)
    sites = [(int(p), int(e)) for p in rows for e in rings]
    picks = rng.permutation(len(sites))[:40]
    for i in picks:
        phi, eta = sites[i]
        value = int(rng.choice(RAW_VALUES)) if rng.random() < 0.8 else int(rng.integers(0, 8192))
        if rng.random() < 0.1:
            value |= SAT
        place(image, phi, eta, value | (int(rng.integers(0, 4)) << 14))
    return image


def calibration_limits_case(sc, count):
    ne = sc.build.num_eta
    for ring, segments in enumerate(calibration_rings(ne)):
        for segment, (gain, offset) in enumerate(segments):
            if (gain, offset) != (0x100, 0):
                sc.write(reg.cal_addr(ring, segment), gain | (offset << 16))
    # A masked raw saturated tower and a masked full-scale tower
    masked_towers = {(10, 4): SAT | 100, (30, 7): ET_MAX}
    if ne > 32:
        masked_towers[(50, 35)] = SAT | 200
    for (phi, eta), _ in masked_towers.items():
        key = (phi, eta >= 32)
        sc.masks[key] = sc.masks.get(key, 0) | (1 << eta % 32)
    first_h = sc.setup(sc.options)
    images = []
    for i in range(count):
        image = calibration_image(ne, sc.rng, i % 2)
        for (phi, eta), word in masked_towers.items():
            image[phi, eta] = word
        images.append(image)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 300), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.read(reg.cal_addr(2, 5), at=t0s[0] + 10)
    sc.read(reg.cal_addr(6, 15), at=t0s[0] + 13)
    sc.finish(t0s[-1])


# CROSSING-ID PREDICTION AT THE ORBIT AND LOCK RIGHT AFTER RESET

def crossing_orbit_case(sc, count):
    """Lock on the first header that reset allows, with settings committed in the first cycle
    after reset. The crossing ID then reaches the orbit length exactly, starts at or above it,
    and sums past 12 bits before the orbit is taken off."""
    first_free = sc.write_free
    sc.setting("bcid_step", 25, at=first_free)
    sc.setting("orbit_len", 100, at=first_free + 3)
    commit = sc.commit(at=first_free + 6)
    sc.setting("seed_thr", 45, at=commit + 5)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=commit + 6)
    sc.commit(at=commit + 8)
    reset_end = 10 + 2  # Reset(0, 10) and the two synchronizer cycles
    first_h = reset_end + QUIET_AFTER_RESET
    sc.step, sc.orbit = 25, 100

    # Step and orbit of each phase. After the phase of step 4000 the crossing ID stays above an
    # orbit of 100, which is taken off once per slot.
    phases = [(25, 100), (4000, 4095), (25, 100), (0, 4095), (4095, 4095), (9, 3564)]
    per_phase = count // len(phases)
    bcid = 50
    sc.frame(first_h, bcid, showers_event(sc.rng, sc.build.num_eta))
    t0s = []
    h = first_h
    for number, (step, orbit) in enumerate(phases):
        for i in range(per_phase if number < len(phases) - 1 else count - len(t0s)):
            h += SLOT_CYCLES
            t0 = h + 1
            if i == 0 and number:
                sc.step, sc.orbit = step, orbit
            bcid = sc.next_bcid(bcid)
            sc.frame(h, bcid, showers_event(sc.rng, sc.build.num_eta))
            t0s.append(t0)
            sc.intended[t0] = 0
        if number + 1 < len(phases):
            following = phases[number + 1]
            sc.setting("bcid_step", following[0], at=t0 + 20)
            sc.setting("orbit_len", following[1], at=t0 + 23)
            sc.commit(at=t0 + 26)
    sc.finish(t0s[-1])


# SPY CORNERS

def spy_corners_case(sc, count):
    nl = sc.build.num_lanes
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    t0 = [h + 1 for h in hcycles[1:]]
    bcids = [sc.next_bcid(1700, i) for i in range(len(hcycles))]
    mods = {}
    in_words = 1 + FRAME_WORDS * nl
    out_words = 1 + 2 * FRAME_BEATS

    def status(at):
        sc.read(ADDR_SPY_STATUS, at=at)

    def command(bits, at):
        return sc.write(ADDR_SPY_CTRL, bits, at=at)

    def readout(kind, at):
        command(READ_IN if kind == "in" else READ_OUT, at)
        return at + 4 + (in_words if kind == "in" else out_words) + 1

    def slot_after(cycle):
        return next(i for i, t in enumerate(t0) if t > cycle)

    # Armed before the first lock: the lock event is no slot, so the first slot after it is the
    # spy event. The input buffer is read in the first cycle that it reads as captured.
    mods[0] = [LaneMod(k, 3 * k % 17, 0, 0) for k in range(nl)]
    command(ARM, first_h - 30)
    status(first_h - 28)
    sc.read(ADDR_SPY_EVENT, at=t0[0] + 2)
    status(t0[0] + 89)
    done = readout("in", t0[0] + 91)
    status(t0[0] + 93)
    sent = t0[0] + latency + FRAME_BEATS - 1
    done = readout("out", max(done, sent + 1))

    # DISARM once the input buffer is captured and the frame is still in the pipeline: the input
    # buffer stays readable, the output buffer is never captured
    a = slot_after(done + 30)
    mods[a] = [LaneMod(1 % nl, 0, MODE_CRC, 0x40), LaneMod(2 % nl, 9, 0, 0)]
    command(ARM, t0[a] - 20)
    command(DISARM, t0[a] + 150)
    status(t0[a] + 152)
    command(READ_OUT, t0[a] + 154)
    done = readout("in", t0[a] + 157)
    last = max(done, t0[a] + latency + FRAME_BEATS + 5)
    status(last)
    command(READ_OUT, last + 2)

    # ARM again while the output of the spy event is awaited: the capture starts over with the
    # next slot, and the old event's frame is not taken
    b = slot_after(last + 30)
    mods[b] = [LaneMod(0, 0, MODE_DROP, 50)]
    mods[b + 2] = [LaneMod(3 % nl, 16, 0, 0), LaneMod(1 % nl, 0, MODE_CRC, 0x2)]
    command(ARM, t0[b] - 20)
    command(ARM, t0[b] + 150)
    status(t0[b] + 152)
    sc.read(ADDR_SPY_EVENT, at=t0[b + 2] + 2)
    status(t0[b] + latency + FRAME_BEATS + 5)
    done = readout("in", t0[b + 2] + 91)
    sent = t0[b + 2] + latency + FRAME_BEATS - 1
    done = readout("out", max(done, sent + 1))

    # SPY_MATCH bits and strobes, the read-only spy registers and the addresses beside them
    c = slot_after(done + 10)
    at = t0[c] - 60
    sc.write(ADDR_SPY_MATCH, 0xFFFFFFFF, at=at)
    sc.read(ADDR_SPY_MATCH, at=at + 1)
    sc.write(ADDR_SPY_MATCH, 0, strb=0x4, at=at + 3)
    sc.read(ADDR_SPY_MATCH, at=at + 4)
    sc.write(ADDR_SPY_STATUS, 0xFF, at=at + 6)
    sc.write(ADDR_SPY_EVENT, 0xFFFFFFFF, at=at + 9)
    sc.read(ADDR_SPY_EVENT, at=at + 10)
    sc.write(0x0310, 1, at=at + 12)
    sc.read(ADDR_SPY_CTRL, at=at + 13)
    sc.read(0x0302, at=at + 16)
    sc.read(0x0310, at=at + 19)
    status(at + 22)

    # A crossing ID that comes three slots on, then one that never comes
    sc.write(ADDR_SPY_MATCH, (1 << 16) | bcids[c + 4], at=at + 24)
    command(ARM, at + 27)
    sc.read(ADDR_SPY_EVENT, at=t0[c + 3] + 2)
    done = readout("in", t0[c + 3] + 91)
    # The spy event's frame is held for five cycles inside, and is captured as it leaves
    stall = 5
    sc.records.append(Backpressure(t0[c + 3] + latency + 10, stall))
    sent = t0[c + 3] + latency + FRAME_BEATS - 1 + stall
    done = readout("out", max(done, sent + 2 + UNSURE_OUT))
    never = (bcids[-1] + 1) % 4096
    if never in bcids:
        raise ValueError("the unmatched crossing ID comes up in the case")
    sc.write(ADDR_SPY_MATCH, (1 << 16) | never, at=done)
    command(ARM, done + 3)
    status(done + 2 * SLOT_CYCLES)
    command(DISARM, done + 2 * SLOT_CYCLES + 2)
    status(done + 2 * SLOT_CYCLES + 4)
    command(READ_IN, done + 2 * SLOT_CYCLES + 6)
    command(READ_OUT, done + 2 * SLOT_CYCLES + 9)
    if done + 2 * SLOT_CYCLES + 20 > t0[-1]:
        raise ValueError("spy corners case needs more slots")

    for i, h in enumerate(hcycles):
        sc.frame(h, bcids[i], mods=mods.get(i - 1, []))
    for i, t in enumerate(t0):
        sc.intended[t] = sum(1 << m.lane for m in mods.get(i, []) if m.mode)
    sc.finish(t0[-1])


# RESYNC WITH COMMITS AND LANE STATE

def resync_commits_case(sc, count):
    """Commits that apply at the T0 of resync slots and at the takeover, with lane error
    counters and LANE_SKEW read across the resync."""
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    skewed = [LaneMod(k, 3 * k, 0, 0) for k in range(nl)]
    bcid = 1000
    sc.frame(first_h, bcid, mods=skewed)
    t0s = []
    h = first_h
    for i in range(7):
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
        mods = [m if m.lane != 1 or i != 2 else LaneMod(1, 3, MODE_CRC, 0x8) for m in skewed]
        sc.frame(h, bcid, mods=mods)
        t0s.append(h + 1)
        sc.intended[h + 1] = 0x2 if i == 2 else 0
    old = t0s[-1]
    for k in range(nl):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=old + 5 + 3 * k)
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=old + 20)

    # Commit A applies at the first resync slot, B at the second, C at the takeover. A shadow
    # write waits for the pending bit of each.
    sc.setting("seed_thr", 60, at=old + 25)
    sc.commit(at=old + 30)
    sc.setting("seed_thr", 99, at=old + 33)
    resync_t0 = [old + SLOT_CYCLES * i for i in (1, 2, 3)]
    sc.setting("nbr_thr", 12, at=resync_t0[0] + 31)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=resync_t0[0] + 32)
    sc.commit(at=resync_t0[0] + 34)
    sc.setting("pu_cut", 20, at=resync_t0[1] + 31)
    sc.read(reg.SETTING_ADDR["nbr_thr"], at=resync_t0[1] + 32)

    # No lane header in the resync slots: the upstream is silent for one slot and comes back
    # 45 cycles later, every lane in time
    for k in range(nl):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=resync_t0[0] + 92 + 3 * k)
    h_new = resync_t0[1] - 1 + 45
    bcid = sc.next_bcid(bcid, 2)
    sc.frame(h_new, bcid)
    verdict = h_new + FRAME_WORDS
    takeover = takeover_t0(h_new, resync_t0[-1])
    if not resync_t0[-1] < verdict < resync_t0[-1] + SLOT_CYCLES:
        raise ValueError("the resync does not end after three resync slots")
    sc.commit(at=verdict + 2)
    sc.read(reg.SETTING_ADDR["pu_cut"], at=verdict + 3)
    h = h_new
    while h + 1 < takeover:
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
        sc.frame(h, bcid)
    new_t0s = [takeover]
    for i in range(count - len(t0s) - 1):
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
        sc.frame(h, bcid)
        new_t0s.append(h + 1)
    for t0 in new_t0s:
        sc.intended[t0] = 0
    sc.resync_frames = resync_t0

    # Lane error counters after the resync slots, with no lane failure in flight
    snap = max(resync_t0[-1] + SLOT_CYCLES, t0s[2] + sc.build.latency) + 5
    if snap + 20 >= takeover - 1:
        raise ValueError("the lane counter snapshot meets the takeover")
    sc.snapshot(at=snap)
    for k in range(nl):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k, at=snap + 2 + 3 * k)
    for k in range(nl):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=new_t0s[1] + 95 + 3 * k)
    sc.finish(new_t0s[-1])


# LANE_SKEW OF FAILED AND DISABLED LANES

def lane_skew_case(sc, count):
    """Headers accepted for the slot whatever their contents, on lanes that fail the event, a
    disabled lane and a lane too late for the window."""
    nl = sc.build.num_lanes
    if nl != 4:
        raise ValueError("the lane skew case is laid out for four lanes")
    first_h = sc.setup(sc.options)
    plan = {
        0: ([LaneMod(0, 7, MODE_CRC, 0x1), LaneMod(1, 5, MODE_BCID, 0x1),
             LaneMod(2, 9, MODE_LANE_NUMBER, 3), LaneMod(3, 11, MODE_DROP, 30)], 0xF),
        1: ([LaneMod(0, 14, MODE_EXTRA_HEADER, 2), LaneMod(1, 17, 0, 0), LaneMod(2, 13, 0, 0),
             LaneMod(3, 16, 0, 0)], 0x7),
        2: ([LaneMod(k, 12, 0, 0) for k in range(nl)], 0),
        3: ([LaneMod(0, 12, MODE_EXTRA_HEADER, 87), LaneMod(1, 15, 0, 0),
             LaneMod(2, 12, MODE_CRC, 0x10), LaneMod(3, 12, 0, 0)], 0x5),
    }
    # Later slots keep a skew of 12, so that no header of the next slot races a read
    later = [LaneMod(k, 12, 0, 0) for k in range(nl)]
    bcid = sc.options.get("lock_bcid", 2200)
    sc.frame(first_h, bcid, mods=[LaneMod(k, 3 * k, 0, 0) for k in range(nl)])
    t0s = []
    for i in range(count):
        bcid = sc.next_bcid(bcid)
        sc.frame(first_h + SLOT_CYCLES * (i + 1), bcid, mods=plan[i][0] if i in plan else later)
        t0s.append(first_h + SLOT_CYCLES * (i + 1) + 1)

    # The lock event is no slot, so its headers leave LANE_SKEW at its reset value
    verdict = first_h + 3 * (nl - 1) + FRAME_WORDS
    for k in range(nl):
        sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=verdict + 1 + 3 * k)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = plan[i][1] if i in plan else 0
    sc.intended[t0s[1]] |= 1 << 2
    sc.write(reg.ADDR_LANE_ENABLE, sc.build.lane_mask & ~(1 << 2), at=t0s[0] + 40)
    sc.write(reg.ADDR_LANE_ENABLE, sc.build.lane_mask, at=t0s[1] + 40)
    for i in range(5):
        for k in range(nl):
            sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=t0s[i] + SLOT_CYCLES + 3 * k)
        # The headers of the slot have arrived, and LANE_SKEW still holds the slot before
        for k in range(nl):
            sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=t0s[i] + 60 + 3 * k)
    snap = t0s[3] + sc.build.latency + 5
    sc.snapshot(at=snap)
    sc.read_counters(lanes=True, at=snap + 2)
    sc.end(t0s[-1] + sc.build.latency + 60)


# THE WHOLE DETECTOR AT FULL SCALE

def full_scale_images(ne, rng):
    """Every tower at or near full scale, so that the event sums need their top bits and every
    clamped cluster field is reached."""
    phi, eta = np.meshgrid(np.arange(NUM_PHI), np.arange(ne), indexing="ij")
    lattice = np.where((phi % 3 == 0) & (eta % 3 == 0), ET_MAX, 8100).astype(np.uint16)
    every_sat = np.full((NUM_PHI, ne), SAT, dtype=np.uint16)
    every_max = np.full((NUM_PHI, ne), ET_MAX, dtype=np.uint16)
    rows = np.where(phi % 2 == 0, ET_MAX, 8190).astype(np.uint16)
    half = lattice.copy()
    half[:36] = rng.integers(0, 40, size=(36, ne))
    return [lattice, every_sat, every_max, rows, half]


def full_scale_case(sc, count):
    ne = sc.build.num_eta
    images = full_scale_images(ne, sc.rng)
    images = [images[i % len(images)] for i in range(count)]
    t0s = clean_slots(sc, count, 3300, images)
    sc.finish(t0s[-1])


# SNAPSHOTS ON A RELEASE AND COMMANDS REFUSED WHILE A COMMIT IS PENDING

def counter_edges_case(sc, count):
    """A snapshot in the cycle of a release leaves that frame out and one a cycle later takes it
    in. COMMIT and SNAPSHOT written together while a commit is pending answer SLVERR and take
    no snapshot, and are both carried out once the pending bit is clear."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 2900)
    late = latency // SLOT_CYCLES
    if count < late + 6:
        raise ValueError(f"the counter edges case needs at least {late + 6} slots")
    events = reg.COUNTER_ADDR["events"]
    clusters = reg.COUNTER_ADDR["clusters"]
    both = reg.CTRL_COMMIT | reg.CTRL_SNAPSHOT

    def counts(at):
        sc.read(events, at=at)
        sc.read(events + 4, at=at + 3)
        sc.read(clusters, at=at + 6)

    first = t0s[2] + latency
    sc.snapshot(at=first)
    counts(first + 2)
    sc.setting("seed_thr", 50, at=first + 5)
    sc.commit(at=first + 10)
    sc.write(reg.ADDR_CTRL, both, at=first + 20)
    counts(first + 22)
    second = t0s[3] + latency + 1
    sc.snapshot(at=second)
    counts(second + 2)
    third = t0s[5] + latency
    sc.setting("seed_thr", 35, at=third - 5)
    sc.write(reg.ADDR_CTRL, both, at=third)
    counts(third + 2)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=third + 11)
    sc.finish(t0s[-1])


# LANES DISABLED FOR LOCK AND WHILE LOCKED

def lanes_off_case(sc, count):
    """No lock while every lane is disabled, a lock on the one enabled lane while the others
    carry faults, and slots with every lane disabled, which count no lane error."""
    nl = sc.build.num_lanes
    everything = sc.build.lane_mask
    only = 2 % nl
    first_h = sc.setup(sc.options)
    sc.write(reg.ADDR_LANE_ENABLE, 0, at=first_h - 40)
    sc.read(reg.ADDR_LANE_ENABLE, at=first_h - 38)
    faults = [LaneMod(k, 0, (MODE_BCID, MODE_CRC, MODE_DROP)[k % 3], 0x3 if k % 3 < 2 else 20)
              for k in range(nl) if k != only]
    bcid = 1400
    h = first_h
    for _ in range(3):
        sc.frame(h, bcid)
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
    sc.write(reg.ADDR_LANE_ENABLE, 1 << only, at=h - 40)
    sc.frame(h, bcid, mods=faults)
    sc.locks = [h]
    t0s = []
    plan = {}
    for i in range(count):
        h += SLOT_CYCLES
        bcid = sc.next_bcid(bcid)
        mods = faults if i < 3 or 6 <= i < 8 else []
        if i == 4:
            mods = [LaneMod(1 % nl, 0, MODE_CRC, 0x80)]
        sc.frame(h, bcid, mods=mods)
        t0s.append(h + 1)
        if i < 3:
            plan[h + 1] = everything & ~(1 << only)
        elif 6 <= i < 8:
            plan[h + 1] = everything
        else:
            plan[h + 1] = (1 << (1 % nl)) if i == 4 else 0
    sc.intended.update(plan)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[2] + 40)
    sc.write(reg.ADDR_LANE_ENABLE, 0, at=t0s[5] + 40)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[7] + 40)
    snap = t0s[7] + sc.build.latency + 5
    if snap + 60 > t0s[-1] + SLOT_CYCLES - 1:
        raise ValueError("the lanes off case needs more slots")
    sc.snapshot(at=snap)
    for k in range(nl):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k, at=snap + 2 + 3 * k)
    sc.finish(t0s[-1])


def late_lock_case(sc, count):
    """Lock with the only lane at skew 0 disabled, so that T0 comes 4 cycles late from lane 1.
    Enabled again, lane 0 arrives before the window and fails every slot until a resync locks
    on it and T0 moves back to its header."""
    everything = sc.build.lane_mask
    first_h = sc.setup(sc.options)
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~1, at=first_h - 40)
    mods = [LaneMod(k, 3 + k, 0, 0) for k in range(1, sc.build.num_lanes)]
    late = 4
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    bcid = sc.options.get("lock_bcid", 1800)
    for h in hcycles:
        sc.frame(h, bcid, mods=mods)
        bcid = sc.next_bcid(bcid)

    # Old phase until the resync, then a resync frame and one slot lost before the takeover,
    # because the first T0 of the new phase comes 86 cycles after the last old one
    enable, command, resync = 3, 6, 7
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=hcycles[enable] + late + 40)
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=hcycles[command] + late + 20)
    for i in range(1, resync):
        sc.intended[hcycles[i] + 1 + late] = 1
    for h in hcycles[resync + 2:]:
        sc.intended[h + 1] = 0
    sc.locks = [first_h + late, hcycles[resync]]
    sc.resync_frames = [hcycles[resync] + 1 + late]
    sc.finish(hcycles[-1] + 1)


# LANE ERROR COUNTERS AT T0+90

def lane_counters_case(sc, count):
    """Snapshots just before and just after the lane error counters step at T0+90."""
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    plan = {
        1: [LaneMod(0, 0, MODE_CRC, 0x100)],
        2: [LaneMod(1 % nl, 0, MODE_DROP, 60)],
        3: [LaneMod(0, 0, MODE_SILENT, 0), LaneMod(2 % nl, 4, MODE_SILENT, 0)],
        5: [LaneMod(nl - 1, 16, MODE_CRC, 0x1)],
    }
    # Saturated towers only on the lanes that fail, so the event's saturation flag stays clear
    images = [showers_event(sc.rng, sc.build.num_eta) for _ in range(count)]
    for i, mods in plan.items():
        for m in mods:
            for phi in range(5, NUM_PHI, 9):
                images[i][phi, TOWERS_PER_LANE * m.lane + phi % TOWERS_PER_LANE] = SAT | 50
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3100),
                       mods=lambda i: plan.get(i, []), images=images)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = sum(1 << m.lane for m in plan.get(i, []))

    def lane_count(lane, at):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * lane, at=at)

    for slot, lane in ((1, 0), (5, nl - 1)):
        before = t0s[slot] + SLOT_CYCLES - 2
        sc.snapshot(at=before)
        lane_count(lane, before + 1)
        sc.snapshot(at=before + 3)
        lane_count(lane, before + 4)
    after = t0s[3] + SLOT_CYCLES + 1
    sc.snapshot(at=after)
    for k in range(nl):
        lane_count(k, after + 1 + 3 * k)
    sc.finish(t0s[-1])


# RESYNC ON A T0, COMMITS BESIDE A LOCK VERDICT

def resync_edges_case(sc, count):
    """A resync accepted in a T0 cycle leaves that slot normal, one accepted in the cycle before
    a T0 makes it a resync slot. A commit accepted just after the first lock verdict waits for
    the first slot, and one accepted just before the verdict after a reset acts at once."""
    ne = sc.build.num_eta
    first_h = sc.setup(sc.options)
    per_run = max(4, count // 4)
    upstream = SlotRuns(sc, 2600)
    hcycles = upstream.hcycles

    # Lock, and a commit in the cycle after its verdict with new gains on ring 5
    verdict = first_h + FRAME_WORDS
    for segment in range(4):
        sc.write(reg.cal_addr(5 % ne, segment), 0x0200, at=first_h + 40 + 3 * segment)
    sc.setting("seed_thr", 30, at=first_h + 52)
    sc.commit(at=verdict + 1)
    sc.setting("nbr_thr", 7, at=verdict + 7)
    h = upstream.run(first_h, per_run + 1)

    # RESYNC in the T0 cycle of the last slot of the run: the upstream moves 30 cycles later
    command = h - SLOT_CYCLES + 1
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=command)
    locks = [first_h]
    resync_frames = []
    h_new = command - 1 + SLOT_CYCLES + 30
    locks.append(h_new)
    resync_frames += [command + SLOT_CYCLES, command + 2 * SLOT_CYCLES]
    upstream.resume(2)
    h = upstream.run(h_new, per_run + 3)

    # RESYNC in the cycle before a T0 (or earlier by the option), with the upstream already
    # silent at that T0
    first_resync = h - 2 * SLOT_CYCLES + 1
    command = first_resync - sc.options.get("resync_lead", 1)
    hcycles.pop()
    hcycles.pop()
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=command)
    h_new = first_resync - 1 + 60
    locks.append(h_new)
    resync_frames += [first_resync, first_resync + SLOT_CYCLES]
    upstream.resume(2)
    h = upstream.run(h_new, 10)

    # Reset once every release comes from the new phase, with the output idle, then a commit
    # three cycles before the verdict of the new lock
    t0k = hcycles[-2] + 1
    sc.records.append(Reset(t0k + 42, 4))
    relock = hcycles[-1]
    locks.append(relock)
    verdict = relock + FRAME_WORDS
    sc.setting("pu_cut", 12, at=verdict - 6)
    sc.commit(at=verdict - 3)
    sc.setting("nbr_thr", 9, at=verdict + 2)
    sc.read(reg.SETTING_ADDR["nbr_thr"], at=verdict + 3)
    h = upstream.run(h, max(4, count - len(hcycles)))

    upstream.send()
    sc.locks = locks
    sc.resync_frames = resync_frames
    sc.finish(hcycles[-1] + 1)


# WRITES ONE CYCLE EITHER SIDE OF A T0 AND CAPTURE ENDS

def cycle_edges_case(sc, count):
    """LANE_ENABLE written in the cycle before a T0 and in a T0, ARM in the cycle before a T0,
    and DISARM in the last cycle of each capture and in the cycle after the input capture."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    everything = sc.build.lane_mask
    t0s = clean_slots(sc, count, 800)
    if count < 30:
        raise ValueError("the cycle edges case needs at least 30 slots")
    in_words = 1 + FRAME_WORDS * nl

    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << 1), at=t0s[2] - 1)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[3] - 1)
    sc.intended[t0s[2]] = 1 << 1
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << 2 % nl), at=t0s[4])
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[5] + 40)
    sc.intended[t0s[5]] = 1 << 2 % nl

    # The input capture ends in T0+90, so a DISARM there drops it and one a cycle later keeps it
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[7] - 1)
    sc.read(ADDR_SPY_EVENT, at=t0s[7] + 2)
    sc.write(ADDR_SPY_CTRL, DISARM, at=t0s[7] + SLOT_CYCLES)
    sc.read(ADDR_SPY_STATUS, at=t0s[7] + SLOT_CYCLES + 2)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[7] + SLOT_CYCLES + 4)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[9] - 1)
    sc.write(ADDR_SPY_CTRL, DISARM, at=t0s[9] + SLOT_CYCLES + 1)
    sc.read(ADDR_SPY_STATUS, at=t0s[9] + SLOT_CYCLES + 3)
    start = t0s[9] + SLOT_CYCLES + 5
    sc.write(ADDR_SPY_CTRL, READ_IN, at=start)

    # The output capture ends with the transfer of beat 39, where a DISARM drops it
    k = next(i for i, t in enumerate(t0s) if t - 30 > start + in_words + 10)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[k] - 30)
    last_beat = t0s[k] + latency + FRAME_BEATS - 1
    sc.write(ADDR_SPY_CTRL, DISARM, at=last_beat)
    sc.read(ADDR_SPY_STATUS, at=last_beat + 2)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=last_beat + 4)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=last_beat + 7)
    if last_beat + 7 + in_words + 10 > t0s[-1] + latency:
        raise ValueError("the cycle edges case needs more slots")
    sc.finish(t0s[-1])


# STATUS THROUGH LOCK, RESYNC AND RESET

def status_case(sc, count):
    """STATUS read before the first lock, during a lock attempt, while locked, during a resync
    with a failed attempt and after the takeover, and after a reset in traffic."""
    first_h = sc.setup(sc.options)
    status = reg.ADDR_STATUS
    for at in (20, 23, first_h - 10, first_h + 30):
        sc.read(status, at=at)
    upstream = SlotRuns(sc, 3400)
    hcycles = upstream.hcycles
    mods = {}

    h = upstream.run(first_h, 5)
    t0s = [c + 1 for c in hcycles[1:]]
    sc.read(status, at=first_h + FRAME_WORDS + 3)
    sc.read(status, at=t0s[0] + 7)

    # Resync, a failed attempt on the old phase, then a lock 100 cycles after it
    command = t0s[3] + 20
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=command)
    for at in (command + 1, command + 4, command + 60):
        sc.read(status, at=at)
    failed = h
    mods[failed] = [LaneMod(0, 0, MODE_CRC, 0x4)]
    h = upstream.run(h, 1)
    h_new = failed + 100
    upstream.resume(2)
    h = upstream.run(h_new, 9)
    verdict = h_new + FRAME_WORDS
    takeover = h_new + 1 + SLOT_CYCLES
    for at in (failed + 20, h_new + 20, verdict + 1, takeover + 3, takeover + 50):
        sc.read(status, at=at)

    # Reset with the output idle, and a lock on the next frame set
    t0k = hcycles[-2] + 1
    sc.records.append(Reset(t0k + 42, 4))
    relock = hcycles[-1]
    for at in (t0k + 48, relock + 30, relock + FRAME_WORDS + 3, relock + 1 + SLOT_CYCLES + 44):
        sc.read(status, at=at)
    h = upstream.run(h, max(4, count - len(hcycles)))

    upstream.send(mods)
    sc.locks = [first_h, h_new, relock]
    sc.resync_frames = [t0s[3] + SLOT_CYCLES, t0s[3] + 2 * SLOT_CYCLES]
    sc.finish(hcycles[-1] + 1)


# RESYNC QUIET COUNT AND SPY MATCH ON A RESYNC SLOT

def resync_quiet_case(sc, count):
    """A resync written ten cycles before the first header of the new phase: the quiet count
    runs from the last header, not from the command, so that header opens the window. A spy
    armed for the crossing ID of the resync slot passes over it."""
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 150)
    hcycles, bcids = upstream.hcycles, upstream.bcids
    upstream.run(first_h, 6)
    last_old = hcycles[-1]
    resync_bcid = sc.next_bcid(bcids[last_old])
    sc.write(ADDR_SPY_MATCH, (1 << 16) | resync_bcid, at=last_old - 100)
    sc.write(ADDR_SPY_CTRL, ARM, at=last_old - 97)
    # The new phase starts in the window of the resync slot, where no lane is checked. With the
    # options it starts earlier, inside the period of the last old slot, whose lanes then fail
    # on the second header, and the command may come in the cycle of its first header.
    h_new = last_old + sc.options.get("new_phase", SLOT_CYCLES + 5)
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=h_new - sc.options.get("command_lead", 10))
    upstream.resume(2)
    upstream.run(h_new, max(8, count - 5))
    resync_t0 = last_old + 1 + SLOT_CYCLES
    takeover = takeover_t0(h_new, resync_t0)
    sc.read(ADDR_SPY_STATUS, at=resync_t0 + 10)
    sc.read(ADDR_SPY_EVENT, at=resync_t0 + 13)

    # The spy then takes a slot of the new timer by its crossing ID
    target = takeover + 2 * SLOT_CYCLES
    sc.write(ADDR_SPY_MATCH, (1 << 16) | bcids[target - 1], at=takeover + 10)
    sc.write(ADDR_SPY_CTRL, ARM, at=takeover + 13)
    sc.read(ADDR_SPY_EVENT, at=target + 2)
    sc.read(ADDR_SPY_STATUS, at=target + SLOT_CYCLES + 1)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=target + SLOT_CYCLES + 3)

    upstream.send()
    if h_new <= last_old + SLOT_CYCLES - 1:
        sc.intended[last_old + 1] = sc.build.lane_mask
    sc.locks = [first_h, h_new]
    sc.resync_frames = [resync_t0]
    sc.finish(hcycles[-1] + 1)


# RESYNC HELD FOR THE TAKEOVER

def resync_deferred_case(sc, count):
    """A resync written two cycles before a takeover (or as many as the option resync_lead
    gives) acts at the takeover. Its search starts in the cycle before the takeover T0, where
    the header of the unchanged upstream locks again."""
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 1900)
    hcycles = upstream.hcycles
    upstream.run(first_h, 5)
    t0s = [c + 1 for c in hcycles[1:]]
    t0s += [t0s[-1] + SLOT_CYCLES, t0s[-1] + 2 * SLOT_CYCLES]  # the resync slots
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=t0s[3] + 20)
    h_new = t0s[4] - 1 + 40
    verdict = h_new + FRAME_WORDS
    takeover = takeover_t0(h_new, t0s[5])
    upstream.resume(2)
    upstream.run(h_new, max(8, count - 4))
    sc.read(reg.ADDR_STATUS, at=takeover + 30)
    sc.read(reg.ADDR_STATUS, at=takeover + 2 * SLOT_CYCLES + 10)
    upstream.send()

    # With the option the command comes in the cycle before the verdict instead, while the
    # search still runs, and has no effect
    if sc.options.get("before_verdict"):
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=verdict - 1)
        sc.locks = [first_h, h_new]
        sc.resync_frames = [t0s[4], t0s[5]]
    else:
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=takeover - sc.options.get("resync_lead", 2))
        sc.locks = [first_h, h_new, takeover - 1]
        sc.resync_frames = [t0s[4], t0s[5], takeover]
    sc.finish(hcycles[-1] + 1)


# WRITES WHILE A COMMIT IS PENDING

def pending_writes_case(sc, count):
    """While a commit is pending only the shadow set and COMMIT are refused: LANE_ENABLE,
    SPY_MATCH, SNAPSHOT, a CTRL write without byte 0 and read-only addresses answer OKAY."""
    nl = sc.build.num_lanes
    everything = sc.build.lane_mask
    t0s = clean_slots(sc, count, 500)
    base = t0s[2]
    sc.setting("nbr_thr", 11, at=base + 5)
    sc.commit(at=base + 10)
    writes = [
        (reg.ADDR_LANE_ENABLE, everything & ~(1 << (nl - 1)), 0xF),
        (ADDR_SPY_MATCH, 0x00010123, 0xF),
        (reg.ADDR_CTRL, reg.CTRL_SNAPSHOT, 0xF),
        (reg.ADDR_CTRL, reg.CTRL_COMMIT, 0xE),
        (reg.ADDR_ID, 0, 0xF),
        (reg.cal_addr(1, 1), 0x0180, 0xF),
        (reg.mask_addr(7, False), 0x1, 0xF),
        (reg.SETTING_ADDR["jet_thr"], 300, 0x0),
        (reg.ADDR_CTRL, reg.CTRL_COMMIT | reg.CTRL_SNAPSHOT, 0x1),
        (0x0014, 0x1, 0xF),
    ]
    at = base + 13
    for addr, data, strb in writes:
        sc.write(addr, data, strb=strb, at=at)
        at += 3
    sc.intended[t0s[3]] = 1 << (nl - 1)
    reads = [reg.ADDR_LANE_ENABLE, ADDR_SPY_MATCH, reg.COUNTER_ADDR["events"],
             reg.cal_addr(1, 1), reg.mask_addr(7, False), reg.SETTING_ADDR["jet_thr"],
             reg.SETTING_ADDR["nbr_thr"]]
    for i, addr in enumerate(reads):
        sc.read(addr, at=base + 14 + 3 * i + 3 * len(writes))
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[3] + 40)
    sc.finish(t0s[-1])


# DISARM RIGHT AFTER THE SPY EVENT'S T0

def spy_disarm_case(sc, count):
    """DISARM (or a second ARM) two cycles after the spy event's T0, then one cycle after it or
    at the offset of the option. The event was taken at its T0, so SPY_EVENT keeps it, while the
    capture stops or starts over."""
    t0s = clean_slots(sc, count, 1000)
    command = ARM if sc.options.get("command") == "arm" else DISARM
    for slot, offset in ((3, 2), (6, sc.options.get("disarm_offset", 1))):
        t0 = t0s[slot]
        sc.write(ADDR_SPY_CTRL, ARM, at=t0 - 5)
        sc.write(ADDR_SPY_CTRL, command, at=t0 + offset)
        sc.read(ADDR_SPY_EVENT, at=t0 + 3)
        sc.read(ADDR_SPY_STATUS, at=t0 + 6)
        sc.write(ADDR_SPY_CTRL, READ_IN, at=t0 + SLOT_CYCLES + 5)
    sc.finish(t0s[-1])


# NEW LOCK VERDICT ONE CYCLE EITHER SIDE OF AN OLD T0

def verdict_edges_case(sc, count):
    """Resyncs whose new lock is decided one cycle before an old T0, so that slot is never
    produced, and one cycle after an old T0, so that slot is the last resync frame."""
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 2300)
    hcycles = upstream.hcycles
    locks = [first_h]
    resync_frames = []

    h = upstream.run(first_h, 5)
    mods = {}
    for shift in sc.options.get("shifts", (16, 18)):
        old_h = hcycles[-1]
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=old_h + 40)
        h_new = old_h + SLOT_CYCLES + shift
        verdict = h_new + FRAME_WORDS
        old_t0s = [old_h + 1 + SLOT_CYCLES * i for i in range(1, 4)]
        produced = [t for t in old_t0s if t <= verdict]
        resync_frames += produced
        locks.append(h_new)
        takeover = takeover_t0(h_new, produced[-1])
        # A frame set between the lock and the takeover belongs to no slot, so its faults
        # count no lane error
        for c in range(h_new + SLOT_CYCLES, takeover - 1, SLOT_CYCLES):
            mods[c] = [LaneMod(1, 0, MODE_CRC, 0x2), LaneMod(2, 0, MODE_SILENT, 0)]
        upstream.resume(2)
        h = upstream.run(h_new, 7)
        for t in old_t0s:
            sc.read(reg.ADDR_STATUS, at=t + 3)
    upstream.send(mods)
    sc.locks = locks
    sc.resync_frames = resync_frames
    if not mods:
        raise ValueError("no frame set falls between a lock and its takeover")
    last = hcycles[-1] + 1 + sc.build.latency
    sc.snapshot(at=last + 2)
    sc.read_counters(lanes=True, at=last + 4)
    sc.end(max(last + 60, sc.read_free + 5))


# COMMITS THAT APPLY AT A SLOT WITHOUT A GOOD LANE

def commit_dead_slot_case(sc, count):
    """Commits that apply at a slot with every lane disabled and at one where the upstream is
    silent. The pending bit must still clear within 30 cycles of that T0."""
    nl = sc.build.num_lanes
    everything = sc.build.lane_mask
    first_h = sc.setup(sc.options)
    silent = 6
    mods = {silent: [LaneMod(k, 0, MODE_SILENT, 0) for k in range(nl)]}
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 1300),
                       mods=lambda i: mods.get(i, []))
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.intended[t0s[3]] = everything
    sc.intended[t0s[silent]] = everything
    sc.write(reg.ADDR_LANE_ENABLE, 0, at=t0s[2] + 20)
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[3] + 60)
    for slot, ring, gain in ((3, 1, 0x0180), (silent, 2, 0x0140)):
        before = t0s[slot - 1]
        for segment in range(3):
            sc.write(reg.cal_addr(ring, segment), gain, at=before + 28 + 3 * segment)
        sc.setting("seed_thr", 30 + slot, at=before + 37)
        sc.commit(at=before + 40)
        apply = t0s[slot]
        sc.read(reg.ADDR_STATUS, at=apply + 31)
        sc.setting("nbr_thr", 6 + slot, at=apply + 31)
        sc.commit(at=apply + 34)
        sc.read(reg.SETTING_ADDR["nbr_thr"], at=apply + 35)
    sc.finish(t0s[-1])


# CROSSING-ID STEP CHANGED DURING A RESYNC

def resync_step_case(sc, count):
    """BCID_STEP committed to apply at the first resync slot, and again at a takeover two periods
    after its lock event, where the new step is applied twice."""
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 500)
    hcycles = upstream.hcycles
    upstream.run(first_h, 5)
    t0s = [c + 1 for c in hcycles[1:]]
    resync_t0 = [t0s[-1] + SLOT_CYCLES, t0s[-1] + 2 * SLOT_CYCLES]
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=t0s[-1] + 20)
    sc.setting("bcid_step", 11, at=t0s[-1] + 25)
    sc.commit(at=t0s[-1] + 30)
    h_new = resync_t0[0] - 1 + 40
    verdict = h_new + FRAME_WORDS
    takeover = takeover_t0(h_new, resync_t0[-1])
    if takeover != h_new + 1 + 2 * SLOT_CYCLES or not resync_t0[-1] < verdict:
        raise ValueError("the takeover is not two periods after the lock event")
    sc.setting("bcid_step", 13, at=verdict + 5)
    sc.commit(at=verdict + 8)
    sc.step = 13
    upstream.bcid = 3500
    upstream.run(h_new, max(8, count - 4))
    upstream.send()
    sc.locks = [first_h, h_new]
    sc.resync_frames = resync_t0
    sc.finish(hcycles[-1] + 1)


EDGE_CASES = {
    "settings_limits": settings_limits_case,
    "calibration_limits": calibration_limits_case,
    "crossing_orbit": crossing_orbit_case,
    "spy_corners": spy_corners_case,
    "resync_commits": resync_commits_case,
    "lane_skew": lane_skew_case,
    "full_scale": full_scale_case,
    "counter_edges": counter_edges_case,
    "lanes_off": lanes_off_case,
    "late_lock": late_lock_case,
    "lane_counters": lane_counters_case,
    "resync_edges": resync_edges_case,
    "cycle_edges": cycle_edges_case,
    "status": status_case,
    "resync_quiet": resync_quiet_case,
    "resync_deferred": resync_deferred_case,
    "pending_writes": pending_writes_case,
    "spy_disarm": spy_disarm_case,
    "verdict_edges": verdict_edges_case,
    "commit_dead_slot": commit_dead_slot_case,
    "resync_step": resync_step_case,
}
