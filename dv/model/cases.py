import numpy as np

from . import registers as reg
from .build import BUILDS, NUM_PHI, NUM_SEGMENTS, SLOT_CYCLES
from .events import (GENERATORS, convergence_images, deadline_images, occupancy_event,
                     random_calibration, tower_words)
from .stimulus import Backpressure, End, LaneMod, Read, Reset, Slot, Write

FIRST_ACCESS = 12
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
        self.generator = options.get("generator_event", "showers")
        self.event_options = options.get("event_options", {})
        self.masks = {}

    # ACCESSES

    def write(self, addr, data, strb=0xF, at=None):
        cycle = self.write_free if at is None else at
        self.records.append(Write(cycle, addr, data & 0xFFFFFFFF, strb))
        self.write_free = max(self.write_free, cycle + 2)
        return cycle

    def read(self, addr, at=None):
        cycle = self.read_free if at is None else at
        self.records.append(Read(cycle, addr))
        self.read_free = max(self.read_free, cycle + 2)
        return cycle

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
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3500))
    for t0 in t0s:
        sc.intended[t0] = 0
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
        while t0_lock + SLOT_CYCLES * slot + d - 2 * len(writes) < prev_apply + 32:
            slot += 1
        t0 = t0_lock + SLOT_CYCLES * slot
        c = t0 + d
        apply = t0 + SLOT_CYCLES
        for i, (addr, value) in enumerate(writes):
            sc.write(addr, value, at=c - 2 * (len(writes) - i))
        sc.commit(at=c)
        sc.read(reg.ADDR_STATUS, at=c + 1)
        if c + 2 <= apply:
            sc.setting("seed_thr", 99, at=c + 2)
        if c + 4 <= apply:
            sc.commit(at=c + 4)
        sc.read(reg.ADDR_STATUS, at=apply + COMMIT_CLEAR)
        sc.read(reg.SETTING_ADDR["seed_thr"], at=apply + COMMIT_CLEAR + 2)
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
    sc.records.append(Reset(t0k + 42, 4))
    ready = t0k + 42 + 4 + 2
    sc.write(reg.SETTING_ADDR["seed_thr"], 50, at=ready)
    sc.read(reg.ADDR_ID, at=ready)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=ready + 2)
    sc.commit(at=ready + 2)
    sc.read(reg.ADDR_STATUS, at=ready + 4)
    sc.snapshot(at=ready + 10)
    sc.read_counters(at=ready + 12)

    # Second reset ends 12 cycles before a header, so lock waits one more slot
    m = 2 * per_run
    t0m = hcycles[m] + 1
    sc.records.append(Reset(t0m + 50, 25))
    ready = t0m + 50 + 25 + 2
    sc.write(reg.SETTING_ADDR["nbr_thr"], 10, at=ready)
    sc.read(reg.ADDR_BUILD, at=ready)
    sc.commit(at=ready + 2)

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
        takeover = t0_new + SLOT_CYCLES
        while takeover <= verdict or takeover < last_old + SLOT_CYCLES:
            takeover += SLOT_CYCLES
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
    unmapped = [0x0014, 0x0018, 0x003C, 0x0040, 0x0080 + 4 * nl, 0x0138, 0x0200 + 8 * nl,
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


CASES = {
    "links": links_case,
    "commits": commits_case,
    "reset": reset_case,
    "resync": resync_case,
    "backpressure": backpressure_case,
    "registers": registers_case,
    "lock": lock_case,
    "convergence": convergence_case,
    "deadline": deadline_case,
}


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
    return build, scenario
