import numpy as np

from . import registers as reg
from .build import FRAME_BEATS, FRAME_WORDS, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES
from .control_cases import many_seeds, mark, read_back_to_back
from .event import EventSettings, process_event
from .events import deadline_snake, showers_event
from .far_cases import far_columns
from .link import (MODE_BCID, MODE_CRC, MODE_DROP, MODE_EXTRA_HEADER, MODE_LANE_NUMBER,
                   MODE_NO_START, MODE_SILENT, MODE_STRAY_WORD)
from .slots import clean_slots
from .spy import ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, \
    DISARM, FIRST_WORD_LATEST, OUT_WORDS, READ_IN, READ_OUT
from .stimulus import Backpressure, Deposit, LaneMod, Read, Reset, Slot, Write

TOP = 2 ** 64


def upstream(sc, first_h, steps, bcid):
    """Header cycles and crossing IDs of a gapless upstream, the lock frame first. steps[i] is
    the BCID_STEP in force at the T0 of data slot i."""
    hcycles = [first_h]
    bcids = [bcid]
    for i, step in enumerate(steps):
        bcid = (bcid + step) % sc.orbit & 0xFFF
        hcycles.append(first_h + SLOT_CYCLES * (i + 1))
        bcids.append(bcid)
    return hcycles, bcids


def flagged_image(ne, image, flag):
    """The image, after a check that it sets its flag under identity settings."""
    result = process_event(image.astype(np.int64), 0, EventSettings.identity(ne))
    if not getattr(result, flag):
        raise ValueError(f"an image built for the {flag} flag does not set it")
    return image


# ADDRESS DECODE

ALIAS_BASES = {
    reg.ADDR_CTRL: reg.CTRL_COMMIT | reg.CTRL_RESYNC | reg.CTRL_SNAPSHOT,
    reg.ADDR_LANE_ENABLE: 0,
    reg.SETTING_ADDR["seed_thr"]: 0xFFFF_FFFF,
    reg.SETTING_ADDR["bcid_step"]: 0xFFFF_FFFF,
    ADDR_SPY_CTRL: ARM,
    ADDR_SPY_MATCH: 0x0001_0ABC,
    reg.cal_addr(0, 0): 0,
    reg.mask_addr(0, False): 0xFFFF_FFFF,
}


def alias_addresses(build):
    """Addresses one address bit away from a register that acts on a write, and not mapped
    themselves, each with the data that would act there. Byte offsets inside a word come
    last."""
    regs = reg.RegisterFile(build)
    found = {}
    for base, data in ALIAS_BASES.items():
        for bit in range(2, 16):
            addr = base ^ (1 << bit)
            if regs.classify(addr) is None:
                found.setdefault(addr, data)
    for base in (reg.ADDR_CTRL, ADDR_SPY_CTRL, reg.ADDR_LANE_ENABLE):
        for offset in (1, 2, 3):
            found.setdefault(base + offset, ALIAS_BASES[base])
    return found


def address_decode_case(sc, count):
    """Writes that would act if the decoder ignored an address bit or the byte offset: every
    unmapped address one bit away from CTRL, LANE_ENABLE, a setting, SPY_CTRL, SPY_MATCH or
    a table entry, and the byte offsets 1 to 3 of CTRL, SPY_CTRL and LANE_ENABLE, in traffic,
    while the shadow set holds an uncommitted change. Each answers SLVERR with no effect and
    reads back zero with SLVERR. Writes with every byte strobe low follow on each register
    kind, then the real registers are read and the change is committed."""
    ne = sc.build.num_eta
    first_h = sc.setup(sc.options)
    # A lone tower that seeds only under the old SEED_THR, beside one that is in the mask
    # only under the old NBR_THR
    probes = {(20, 3): 60, (21, 3): 12}
    images = [mark(showers_event(sc.rng, ne), probes) for _ in range(count)]
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 2700), images=images)
    for t0 in t0s:
        sc.intended[t0] = 0
    aliases = alias_addresses(sc.build)

    # An uncommitted shadow change, which an aliased COMMIT would bring in early
    start = t0s[1] + 10
    sc.setting("seed_thr", 70, at=start)
    sc.setting("nbr_thr", 15, at=start + 3)

    # Each alias is written and read in the same cycle
    cycle = start + 6
    for addr, data in aliases.items():
        sc.write(addr, data, at=cycle)
        sc.read(addr, at=cycle)
        cycle += 3

    # No byte strobed: nothing changes, and CTRL and SPY_CTRL carry no command
    blank = [(reg.ADDR_CTRL, 0x7), (ADDR_SPY_CTRL, ARM), (reg.SETTING_ADDR["pu_cut"], 0x1FFF),
             (reg.ADDR_LANE_ENABLE, 0), (ADDR_SPY_MATCH, 0x0001_0FFF),
             (reg.cal_addr(1, 2), 0xFFFF_FFFF), (reg.mask_addr(5, False), 0xFFFF_FFFF)]
    for addr, data in blank:
        sc.write(addr, data, strb=0, at=cycle)
        cycle += 3

    # Nothing acted: no snapshot, no pending commit, no resync, no arm
    check = [reg.ADDR_STATUS, ADDR_SPY_STATUS, ADDR_SPY_MATCH, reg.ADDR_LANE_ENABLE,
             reg.COUNTER_ADDR["events"], reg.COUNTER_ADDR["clusters"]]
    check += [reg.cal_addr(1, 2), reg.mask_addr(5, False)] + list(reg.SETTINGS)
    check += [reg.mask_addr(0, False), reg.cal_addr(0, 0)]
    sc.read_free = cycle
    end = read_back_to_back(sc, check, cycle)
    last = max(i for i, t in enumerate(t0s) if t < end)
    if last + 3 >= count:
        raise ValueError("the address decode case needs more slots")

    # The real commit of the change, whose events show the new thresholds
    sc.commit(at=t0s[last + 1] + 20)
    sc.read(reg.ADDR_STATUS, at=t0s[last + 1] + 21)
    sc.read(reg.ADDR_STATUS, at=t0s[last + 2] + 31)
    sc.finish(t0s[-1])


# COUNTER WRAP AT 2^64

def counter_wraps_case(sc, count):
    """Every frame counter and every lane error counter starts at 2^64 - 1 and steps past it:
    a slot with every lane silent, frames with the seed-overflow, unconverged and (in the
    large build) far-drop flags, a frame dropped at the output FIFO, a resync frame, and
    frames with clusters and jets. Snapshots before the lock, after the lane counters wrap
    and after the resync frame read both words of each."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    latency = sc.build.latency
    rng = sc.rng
    first_h = sc.setup(sc.options)
    names = [name for name in reg.COUNTERS if ne > 32 or name != "far_drop"]
    lanes = [f"lane{k}" for k in range(nl)]
    for i, name in enumerate(names + lanes):
        sc.records.append(Deposit(first_h - 60 + i, name, TOP - 1))
    sc.snapshot(at=first_h - 30)
    every = [reg.COUNTER_ADDR[name] + 4 * high for name in reg.COUNTERS for high in (0, 1)]
    every += [reg.ADDR_CNT_LANE_ERR + 8 * k + 4 * high for k in range(nl) for high in (0, 1)]
    read_back_to_back(sc, every[:16], first_h - 28)

    images = [showers_event(rng, ne) for _ in range(count)]
    images[2] = flagged_image(ne, many_seeds(ne, rng, 100), "seed_overflow")
    images[3] = flagged_image(ne, deadline_snake(ne, extra_rows=1), "unconverged")
    if ne > 32:
        far = far_columns(ne, list(range(0, 36, 4)),
                          [int(rng.integers(0, 3)) + 20 for _ in range(9)],
                          [int(e) for e in rng.integers(60, 400, size=9)])
        images[4] = flagged_image(ne, far, "far_drop")
    silent = 1
    mods = {silent: [LaneMod(k, 0, MODE_SILENT, 0) for k in range(nl)]}
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 3100), images=images,
                       mods=lambda i: mods.get(i, []))
    release = [t + latency for t in t0s]

    # Frames 5 and 6 wait, frame 7 is dropped
    sc.records.append(Backpressure(release[5], 200))

    # A resync on the unchanged upstream: the next slot is a resync frame and the header of
    # that slot locks again, so the slot after it is the takeover
    resync = 8
    if resync + 3 >= count:
        raise ValueError("the counter wraps case needs more slots")
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=t0s[resync] + 20)
    sc.locks = [first_h, t0s[resync + 1] - 1]
    sc.resync_frames = [t0s[resync + 1]]
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = sc.build.lane_mask if i == silent else 0

    # The lane counters are read once they have wrapped, before the slots after the upstream
    # stops count again. The frame counters are read after the resync frame.
    lane_snap = t0s[silent] + SLOT_CYCLES + 5
    sc.snapshot(at=lane_snap)
    read_back_to_back(sc, every, lane_snap + 2)
    snap = release[resync + 1] + 10
    sc.snapshot(at=snap)
    read_back_to_back(sc, every[:16], snap + 2)
    sc.finish(t0s[-1], counters=False)


# COMMITS ON THE CROSSING OF A LANE ERROR

def commit_errors_case(sc, count):
    """Commits that apply at a slot whose lanes fail. A new BCID_STEP applies at a slot where
    one lane still carries the crossing ID of the old step, and fails. New gains for the rings
    of two lanes and a new PU_CUT apply at a slot where one of those lanes has a bad CRC, so
    its towers read zero and its rings leave the density. The old step and a mask row come
    back at a slot where one lane is silent and another carries a wrong lane number. The lane
    error counters and LANE_SKEW are read after each."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    if count < 12:
        raise ValueError("the commit errors case needs at least 12 slots")

    # Data slot 2 and on run at step 13 until slot 8, which is back at 9
    steps = [9, 9] + [13] * 6 + [9] * (count - 8)
    hcycles, bcids = upstream(sc, first_h, steps, sc.options.get("lock_bcid", 1900))
    t0s = [h + 1 for h in hcycles[1:]]
    old_step_lane = 1 % nl
    crc_lane = 2 % nl
    gain_lane = 3 % nl
    silent_lane = 0
    numbered_lane = 3 % nl
    mods = {
        2: [LaneMod(old_step_lane, 0, MODE_BCID, (bcids[2] + 9) % sc.orbit ^ bcids[3])],
        5: [LaneMod(crc_lane, 0, MODE_CRC, 0x0001_0000), LaneMod(gain_lane, 16, 0, 0)],
        8: [LaneMod(silent_lane, 0, MODE_SILENT, 0),
            LaneMod(numbered_lane, 0, MODE_LANE_NUMBER, (numbered_lane + 1) % 16)],
    }
    intended = {2: 1 << old_step_lane, 5: 1 << crc_lane,
                8: (1 << silent_lane) | (1 << numbered_lane)}

    # Towers of the rings whose gains change, so every event shows the gain in force
    probe_rings = [4 * crc_lane + 1, 4 * gain_lane + 2]
    probes = {(11 + 17 * j, ring): 900 + 300 * j for j, ring in enumerate(probe_rings)}
    probes.update({(40, 4 * crc_lane + 3): 1500, (58, 4 * gain_lane): 700})
    probes[(25, 2)] = 800
    for i, h in enumerate(hcycles):
        image = mark(showers_event(sc.rng, ne), probes)
        sc.records.append(Slot(h, bcids[i], image, mods.get(i - 1, [])))
        if i:
            sc.intended[h + 1] = intended.get(i - 1, 0)

    def commit(slot, writes):
        base = t0s[slot - 1]
        for j, (addr, value) in enumerate(writes):
            sc.write(addr, value, at=base + 20 + 3 * j)
        sc.commit(at=base + 60)
        sc.read(reg.ADDR_STATUS, at=base + 61)
        sc.read(reg.ADDR_STATUS, at=t0s[slot] + 31)

    def lane_reads(slot):
        at = t0s[slot] + SLOT_CYCLES + 10
        sc.snapshot(at=at)
        errors = [reg.ADDR_CNT_LANE_ERR + 8 * k for k in range(nl)]
        skews = [reg.ADDR_LANE_SKEW + 4 * k for k in range(nl)]
        read_back_to_back(sc, errors + skews, at + 2)

    commit(2, [(reg.SETTING_ADDR["bcid_step"], 13)])
    lane_reads(2)
    gains = [(reg.cal_addr(ring, segment), 0x0000_0200 if ring == probe_rings[0] else 0x0000_0180)
             for ring in probe_rings for segment in range(4)]
    commit(5, gains + [(reg.SETTING_ADDR["pu_cut"], 24)])
    lane_reads(5)
    commit(8, [(reg.SETTING_ADDR["bcid_step"], 9), (reg.mask_addr(25, False), 1 << 2)])
    lane_reads(8)
    sc.finish(t0s[-1])


# SPY ACROSS A COMMIT

def spy_commit_case(sc, count):
    """The spy armed before a commit of new thresholds, gains and BCID_STEP that applies at the
    slot it takes, matched on the crossing ID that the new step predicts, so its output buffer
    holds the first frame under the new set. Then the spy armed while a commit is pending, and
    a further commit accepted after the spy event's T0, which leaves the spy event's frame on
    the set before it."""
    ne = sc.build.num_eta
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    if count < 14:
        raise ValueError("the spy commit case needs at least 14 slots")

    # Slot 2 and on run at step 21
    steps = [9, 9] + [21] * (count - 2)
    hcycles, bcids = upstream(sc, first_h, steps, sc.options.get("lock_bcid", 3550))
    t0s = [h + 1 for h in hcycles[1:]]
    probes = {(30, 1): 1200, (31, 1): 1100, (50, ne - 2): 400}
    for i, h in enumerate(hcycles):
        sc.records.append(Slot(h, bcids[i], mark(showers_event(sc.rng, ne), probes)))
        if i:
            sc.intended[h + 1] = 0

    def read_out(spy):
        at = t0s[spy] + latency + FRAME_BEATS + 1
        sc.read(ADDR_SPY_STATUS, at=at - 2)
        sc.write(ADDR_SPY_CTRL, READ_OUT, at=at)
        sc.read(ADDR_SPY_STATUS, at=at + 1)
        return at + FIRST_WORD_LATEST + OUT_WORDS + 1

    # Round 1: match on slot 2's crossing ID under the new step, then the commit
    base = t0s[1]
    sc.write(ADDR_SPY_MATCH, (1 << 16) | bcids[3], at=base + 10)
    sc.write(ADDR_SPY_CTRL, ARM, at=base + 13)
    sc.read(ADDR_SPY_STATUS, at=base + 14)
    writes = [(reg.SETTING_ADDR["seed_thr"], 300), (reg.SETTING_ADDR["jet_thr"], 150),
              (reg.SETTING_ADDR["bcid_step"], 21)]
    writes += [(reg.cal_addr(1, segment), 0x0000_0180) for segment in range(4)]
    for j, (addr, value) in enumerate(writes):
        sc.write(addr, value, at=base + 20 + 3 * j)
    sc.commit(at=base + 50)
    sc.read(reg.ADDR_STATUS, at=base + 51)
    sc.read(ADDR_SPY_EVENT, at=t0s[2] + 2)
    sc.read(ADDR_SPY_STATUS, at=t0s[2] + SLOT_CYCLES + 1)
    done = read_out(2)

    # Round 2: a commit pending at the ARM, and another accepted after the spy event's T0
    spy = next(i for i, t in enumerate(t0s) if t - 40 > done)
    base = t0s[spy]
    sc.write(ADDR_SPY_MATCH, 0, at=base - 53)
    sc.setting("seed_thr", 40, at=base - 50)
    sc.write(reg.cal_addr(1, 2), 0x0000_0100, at=base - 47)
    sc.commit(at=base - 44)
    sc.read(reg.ADDR_STATUS, at=base - 43)
    sc.write(ADDR_SPY_CTRL, ARM, at=base - 40)
    sc.read(ADDR_SPY_STATUS, at=base - 39)
    sc.setting("jet_thr", 90, at=base + 32)
    sc.setting("seed_thr", 60, at=base + 35)
    sc.commit(at=base + 38)
    sc.read(ADDR_SPY_EVENT, at=base + 39)
    sc.read(reg.ADDR_STATUS, at=t0s[spy + 1] + 31)
    done = read_out(spy)
    if done > t0s[-1] + latency:
        raise ValueError("the spy commit case needs more slots")
    sc.finish(t0s[-1])


# RESET IN THE MIDDLE OF A FRAME

def reset_mid_frame_case(sc, count):
    """One reset that cuts an output frame after 20 beats with the next frame queued behind it,
    a lane frame set in the middle of its rows, the spy's input capture, a write response and
    a read response held by their READY. The next header set comes in the last cycle of the
    internal reset and must be ignored. The upstream runs on, the block locks again on the
    header set after it, and the frames after it start with their header beat at event
    number 0."""
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 800))
    for t0 in t0s:
        sc.intended[t0] = 0
    cut = 2
    release = t0s[cut] + latency
    sent = 20
    sc.records.append(Backpressure(release + sent, 200))
    reset = release + sent + SLOT_CYCLES + 5
    # The reset falls inside a lane frame and inside the spy slot's capture
    spy = max(i for i, t in enumerate(t0s) if t < reset)
    phase = (reset - t0s[spy]) % SLOT_CYCLES
    if not 2 <= phase <= 70:
        raise ValueError("the reset misses the rows of a lane frame")
    # The header of the next slot falls in the last cycle of the internal reset
    ignored = t0s[spy + 1] - 1
    length = ignored - RESET_SYNC_CYCLES + 1 - reset
    sc.records.append(Reset(reset, length))
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[spy] - 20)
    sc.write(reg.SETTING_ADDR["nbr_thr"], 12, at=reset - 4, stall=length + 2)
    sc.read(reg.SETTING_ADDR["nbr_thr"], at=reset - 2, stall=length + 2)

    # Accesses as soon as the readies open, in the second cycle after the internal reset
    ready = reset + length + RESET_SYNC_CYCLES
    act = ready + 2
    sc.read(reg.SETTING_ADDR["nbr_thr"], at=act)
    sc.write(reg.SETTING_ADDR["seed_thr"], 48, at=act)
    sc.read(ADDR_SPY_STATUS, at=act + 3)
    sc.read(reg.ADDR_STATUS, at=act + 6)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=act + 9)
    sc.commit(at=act + 3)
    sc.snapshot(at=act + 6)
    sc.read(reg.COUNTER_ADDR["events"], at=act + 12)
    hcycles = [t - 1 for t in t0s]
    relock = next(h for h in hcycles if h - ready >= QUIET_CYCLES)
    if ready != ignored + 1 or relock != ignored + SLOT_CYCLES:
        raise ValueError("the header set in the internal reset is not the one before the lock")
    if len([h for h in hcycles if h > relock]) < 3:
        raise ValueError("the reset mid-frame case needs more slots after the reset")
    sc.locks = [first_h, relock]
    sc.finish(t0s[-1])


# RESPONSES HELD BY READY

def held_responses_case(sc, count):
    """Responses held by BREADY or RREADY low while the state they report changes underneath:
    SLVERR writes to an unmapped address and refused SPY_CTRL commands, an unmapped read, a
    shadow write refused while a commit is pending and held until long after the pending bit
    clears, with a COMMIT presented meanwhile and taken in the cycle after that response, and
    reads of STATUS, a setting, LANE_SKEW, SPY_STATUS and a counter held across a T0, a write
    to the setting, the LANE_SKEW update, an ARM and a SNAPSHOT. Each response must stay as it
    was when its access was taken."""
    first_h = sc.setup(sc.options)
    if count < 12:
        raise ValueError("the held responses case needs at least 12 slots")

    # Before the lock
    sc.write(0x0014, 1, stall=6)
    sc.write(ADDR_SPY_CTRL, ARM | READ_IN, stall=4)
    sc.write(ADDR_SPY_CTRL, READ_IN, stall=3)
    sc.read(0x3000, stall=6)
    sc.read(reg.ADDR_ID, stall=2)
    first_h = max(first_h, sc.write_free + 60, sc.read_free + 60)

    skew_lane = 1
    skew_slot = 6
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 600),
                       mods=lambda i: [LaneMod(skew_lane, 5, 0, 0)] if i == skew_slot else [])
    for t0 in t0s:
        sc.intended[t0] = 0

    # A refused shadow write held across the clearing of the pending bit, and a COMMIT presented
    # meanwhile, taken in the cycle after that response is taken. A STATUS read held the same way.
    sc.setting("seed_thr", 55, at=t0s[1] + 40)
    sc.commit(at=t0s[1] + 50)
    apply = t0s[2]
    refused = sc.write(reg.SETTING_ADDR["seed_thr"], 90, at=apply - 2, stall=45)
    sc.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, at=refused + 48, early=20)
    status = sc.read(reg.ADDR_STATUS, at=apply - 1, stall=45)
    sc.read(reg.ADDR_STATUS, at=status + 48, early=10)

    # A setting read held while it is written
    base = t0s[5]
    sc.read(reg.SETTING_ADDR["seed_thr"], at=base + 10, stall=8)
    sc.setting("seed_thr", 45, at=base + 12)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=base + 21)

    # SPY_STATUS held across an ARM, a refused READ_OUT held, and LANE_SKEW held across its
    # update at T0+90
    base = t0s[skew_slot]
    sc.read(ADDR_SPY_STATUS, at=base + 20, stall=10)
    sc.write(ADDR_SPY_CTRL, ARM, at=base + 22)
    sc.read(ADDR_SPY_STATUS, at=base + 33)
    sc.write(ADDR_SPY_CTRL, DISARM, at=base + 40)
    sc.read(ADDR_SPY_STATUS, at=base + 42)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=base + 50, stall=30)
    sc.read(reg.ADDR_LANE_SKEW + 4 * skew_lane, at=base + 80, stall=15)
    sc.read(reg.ADDR_LANE_SKEW + 4 * skew_lane, at=base + 100)

    # A counter read held across a SNAPSHOT that changes it
    sc.snapshot(at=t0s[8] + 10)
    counter = sc.read(reg.COUNTER_ADDR["events"], at=t0s[9] + 5, stall=20)
    sc.snapshot(at=t0s[9] + 8)
    sc.read(reg.COUNTER_ADDR["events"], at=counter + 25)
    sc.finish(t0s[-1])


# LANE WORDS OUTSIDE A FRAME

def stray_offsets(skew, previous_skew):
    """Cycles from a slot's header cycle for a stray word, in order of preference: the last
    cycle of the slot before, the window ahead of a late header, the cycle after the trailer
    and a few cycles later."""
    offsets = []
    if previous_skew < 16:
        offsets.append(-1)
    if skew > 0:
        offsets += [skew - 1, 0]
    return offsets + [skew + FRAME_WORDS, skew + FRAME_WORDS + 5]


def stray_words_case(sc, count):
    """Valid lane words without a start strobe. Each repeats its lane's header word, so only the
    strobe tells it from a header: in the last cycle before a slot's window, inside the window
    ahead of a late header, right after the trailer and a few cycles later, on every lane of the
    lock frame too. All are ignored. Whole frames sent without the start strobe fail their lane
    as a missing header, leave LANE_SKEW as it was and give the spy 74 zero words. LANE_SKEW is
    read before and after its update at T0+90 in every slot."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 2300)
    slots = count + 1
    hcycles = [first_h + SLOT_CYCLES * i for i in range(slots)]
    skews = [[(7 * i + 3 * k) % 17 for k in range(nl)] for i in range(slots)]
    unstrobed = {i: (i // 3) % nl for i in range(2, count - 1) if i % 3 == 2}

    # Frames first, then one stray word per lane and slot in the first free place
    busy = [set() for _ in range(nl)]
    for i, h in enumerate(hcycles):
        for k in range(nl):
            busy[k].update(range(h + skews[i][k], h + skews[i][k] + FRAME_WORDS))
    mods = {}
    for i, h in enumerate(hcycles):
        mods[i] = []
        for k in range(nl):
            if unstrobed.get(i) == k:
                mods[i].append(LaneMod(k, skews[i][k], MODE_NO_START, 0))
                continue
            previous = skews[i - 1][k] if i else 0
            choices = stray_offsets(skews[i][k], previous)
            rotated = choices[(i + k) % len(choices):] + choices[:(i + k) % len(choices)]
            offset = next(a for a in rotated if h + a not in busy[k])
            busy[k].add(h + offset)
            mods[i].append(LaneMod(k, skews[i][k], MODE_STRAY_WORD, offset))
    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i), mods=mods[i])
    t0s = [h + 1 for h in hcycles[1:]]
    for i, t0 in enumerate(t0s, start=1):
        sc.intended[t0] = 1 << unstrobed[i] if i in unstrobed else 0
    sc.locks = [first_h]

    # LANE_SKEW either side of its update, on a lane that moves and on an unstrobed lane. Reads
    # on one side act three cycles apart at the least, so the read at T0+89 and the one at T0+90
    # go in alternate slots, each with its partner three cycles away.
    for i, t0 in enumerate(t0s[1:-1], start=2):
        lane = unstrobed.get(i, (5 * i) % nl)
        update = t0 + SLOT_CYCLES
        before, after = (update - 1, update + 2) if i % 2 == 0 else (update - 3, update)
        sc.read(reg.ADDR_LANE_SKEW + 4 * lane, at=before)
        sc.read(reg.ADDR_LANE_SKEW + 4 * lane, at=after)

    # The spy takes a slot with an unstrobed lane
    spy = min(unstrobed)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[spy - 1] - 30)
    read_in = t0s[spy - 1] + SLOT_CYCLES + 2
    sc.write(ADDR_SPY_CTRL, READ_IN, at=read_in)
    words = 1 + FRAME_WORDS * nl
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=max(read_in + FIRST_WORD_LATEST + words + 1,
                                              t0s[spy - 1] + latency + FRAME_BEATS + 1))

    # Lane error counters after the last unstrobed slot
    last = max(unstrobed)
    if last + 2 > count:
        raise ValueError("the stray words case needs more slots after its last failure")
    snap = t0s[last] + 20
    sc.snapshot(at=snap)
    read_back_to_back(sc, [reg.ADDR_CNT_LANE_ERR + 8 * k for k in range(nl)], snap + 2)
    sc.finish(t0s[-1])


# ACCESSES HELD OVER THE END OF A RESET

def held_over_reset(sc, reset_at, length, write=None, read=None):
    """A reset, and a write and a read raised in its last cycle, after rst_n has risen, and held
    until the readies open in the second cycle after the internal reset. Returns their act
    cycle."""
    sc.records.append(Reset(reset_at, length))
    act = reset_at + length + RESET_SYNC_CYCLES + 2
    if write is not None:
        sc.records.append(Write(act, write[0], write[1], early=2))
    if read is not None:
        sc.records.append(Read(act, read, early=2))
    sc.write_free = max(sc.write_free, act + 3)
    sc.read_free = max(sc.read_free, act + 3)
    return act


def reset_tail_case(sc, count):
    """Accesses raised in the last cycle of the internal reset and held, each of which must wait
    for the readies to open in the second cycle after it: two resets with the block idle before the first lock, then
    two in traffic. The held writes change a setting, send READ_IN to a spy without buffers,
    disable a lane and ARM the spy, and the held reads return the setting, SPY_STATUS, a
    setting changed before the reset and STATUS. The first reset in traffic cuts a frame on
    the output stream. In the second a header on lane 0 in the first cycle after the internal
    reset restarts the quiet count, so the header set 32 cycles later opens no window."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    seed = reg.SETTING_ADDR["seed_thr"]
    nbr = reg.SETTING_ADDR["nbr_thr"]
    quiet = nl - 1

    # Idle, before the first lock. The setting written before the reset is gone at the read.
    start = sc.write_free + 10
    sc.setting("seed_thr", 70, at=start)
    free = held_over_reset(sc, start + 6, 4, write=(seed, 60), read=seed)
    sc.read(seed, at=free + 3)
    free = held_over_reset(sc, free + 20, 1, write=(ADDR_SPY_CTRL, READ_IN),
                           read=ADDR_SPY_STATUS)
    sc.read(ADDR_SPY_STATUS, at=free + 3)
    sc.read(seed, at=free + 6)

    # Lock, then the upstream runs through both resets
    sc.options.setdefault("settings", {"nbr_thr": 11})
    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 900)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    mods = {}

    # First reset in traffic, 20 beats into the first frame. The lane disabled by the held write
    # fails every slot after the next lock.
    cut = hcycles[1] + 1 + latency + 20
    free = held_over_reset(sc, cut, 3, write=(reg.ADDR_LANE_ENABLE, sc.build.lane_mask
                                              & ~(1 << quiet)), read=nbr)
    sc.read(reg.ADDR_LANE_ENABLE, at=free + 3)
    again = next(h for h in hcycles if h - free >= QUIET_CYCLES)

    # Second reset in traffic. Lane 0 stops short of the cycle after the reset, where a lone
    # header strobe follows, 32 cycles before the next header set.
    j = hcycles.index(again) + 1
    free = hcycles[j + 1] - QUIET_CYCLES
    length = 5
    mods[j] = [LaneMod(0, 0, MODE_DROP, free - hcycles[j])]
    mods[j + 1] = [LaneMod(0, 0, MODE_EXTRA_HEADER, free - hcycles[j + 1])]
    held_over_reset(sc, free - RESET_SYNC_CYCLES - length, length, write=(ADDR_SPY_CTRL, ARM),
                    read=reg.ADDR_STATUS)
    sc.read(ADDR_SPY_STATUS, at=free + 5)
    relock = hcycles[j + 2]

    # The spy armed as the readies open after the reset takes the first slot after the lock
    spy = relock + 1 + SLOT_CYCLES
    sc.read(ADDR_SPY_EVENT, at=spy + 2)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=spy + SLOT_CYCLES + 2)
    words = 1 + FRAME_WORDS * nl
    read_out = max(spy + SLOT_CYCLES + 3 + FIRST_WORD_LATEST + words,
                   spy + latency + FRAME_BEATS + 1)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=read_out)
    if read_out + FIRST_WORD_LATEST + OUT_WORDS > hcycles[-1] + 1 + latency:
        raise ValueError("the reset tail case needs more slots after its last reset")

    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i), mods=mods.get(i, []))
        sc.intended[h + 1] = 1 << quiet if again < h <= hcycles[j] else 0
    sc.intended[hcycles[j] + 1] |= 1
    sc.locks = [first_h, again, relock]
    sc.finish(hcycles[-1] + 1)


# SPY COMMANDS BESIDE DISARM

def spy_disarm_bits_case(sc, count):
    """SPY_CTRL writes that carry DISARM with another command bit are refused in every spy
    state: armed before the spy event, triggered during its capture, with the input buffer
    captured, after both captures and during a readout. None of them changes SPY_STATUS, and
    the output buffer reads out whole. DISARM with reserved bits alone acts as DISARM, and a
    combined write without byte 0 does nothing."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 1700)
    if count < 12:
        raise ValueError("the spy disarm bits case needs at least 12 slots")

    def command(bits, at, strb=0xF):
        sc.write(ADDR_SPY_CTRL, bits, strb=strb, at=at)
        sc.read(ADDR_SPY_STATUS, at=at + 1)

    # Armed, triggered, input captured, both captured
    t0 = t0s[2]
    sc.write(ADDR_SPY_CTRL, ARM, at=t0 - 30)
    command(DISARM | ARM, t0 - 10)
    command(DISARM | READ_IN, t0 + 10)
    command(DISARM | READ_OUT, t0 + SLOT_CYCLES + 5)
    command(DISARM | ARM | READ_IN | READ_OUT, t0 + SLOT_CYCLES + 15, strb=0xE)
    sent = t0 + latency + FRAME_BEATS
    command(DISARM | ARM, sent + 5)

    # A readout runs, and DISARM with READ_IN during it changes nothing
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=sent + 10)
    command(DISARM | READ_IN, sent + 20)
    done = sent + 10 + FIRST_WORD_LATEST + OUT_WORDS + 1

    # DISARM with reserved bits acts, so the next slot is not taken
    later = next(t for t in t0s if t > done + 40)
    sc.write(ADDR_SPY_CTRL, ARM, at=later - 30)
    command(DISARM | 0xFFFF_FFF0, later - 10)
    sc.read(ADDR_SPY_EVENT, at=later + 2)
    sc.read(ADDR_SPY_STATUS, at=later + SLOT_CYCLES + 5)
    if later + SLOT_CYCLES + 10 > t0s[-1]:
        raise ValueError("the spy disarm bits case needs more slots")
    sc.finish(t0s[-1])


PORT_CASES = {
    "address_decode": address_decode_case,
    "counter_wraps": counter_wraps_case,
    "commit_errors": commit_errors_case,
    "spy_commit": spy_commit_case,
    "reset_mid_frame": reset_mid_frame_case,
    "held_responses": held_responses_case,
    "stray_words": stray_words_case,
    "reset_tail": reset_tail_case,
    "spy_disarm_bits": spy_disarm_bits_case,
}
