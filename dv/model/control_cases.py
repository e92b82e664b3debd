import numpy as np

from . import registers as reg
from .build import (FIFO_BEATS, FRAME_BEATS, FRAME_WORDS, NUM_PHI, NUM_SEGMENTS,
                    RESET_SYNC_CYCLES, SLOT_CYCLES)
from .event import EventSettings, process_event
from .events import deadline_snake, showers_event
from .far_cases import far_columns
from .link import (MODE_BCID, MODE_CRC, MODE_DROP, MODE_EXTRA_HEADER, MODE_GAP,
                   MODE_INNER_HEADER, MODE_LANE_NUMBER, MODE_SILENT, build_timelines)
from .slots import SlotRuns, clean_slots, takeover_t0
from .spy import (ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, DISARM,
                  FIRST_WORD_LATEST, OUT_WORDS, READ_IN, READ_OUT, UNSURE_OUT)
from .stimulus import Backpressure, Deposit, LaneMod, Reset, Slot, SpyBackpressure

QUIET_AFTER_RESET = 32
SAT_BIT = 1 << 13


def table_addresses(ne):
    cal = [reg.cal_addr(ring, segment) for ring in range(ne) for segment in range(NUM_SEGMENTS)]
    masks = [reg.mask_addr(phi, high) for phi in range(NUM_PHI) for high in (False, True)]
    return cal + masks


def mark(image, towers):
    for (phi, eta), word in towers.items():
        image[phi % NUM_PHI, eta] = word
    return image


def read_back_to_back(sc, addresses, start):
    for i, addr in enumerate(addresses):
        sc.read(addr, at=start + 3 * i)
    sc.read_free = max(sc.read_free, start + 3 * len(addresses))
    return start + 3 * len(addresses)


# TABLES AND SETTINGS ACROSS A RESET IN TRAFFIC

def reset_tables_case(sc, count):
    """Calibration, mask, settings, LANE_ENABLE, SPY_MATCH, LANE_SKEW and the counter snapshots
    away from their reset values, then a reset of one cycle in traffic that cuts the input
    capture of the spy. Every table entry is read as soon as the readies open after the reset,
    a calibration entry is written and read in that cycle, a mask row is written and both are
    committed before the new lock. The events after the lock must see identity tables apart
    from those two entries."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    latency = sc.build.latency
    everything = sc.build.lane_mask
    first_h = sc.setup(sc.options)
    off_lane = nl - 1
    sc.write(reg.ADDR_LANE_ENABLE, everything & ~(1 << off_lane), at=first_h - 40)

    # Towers that show the tables: masked positions from the setup, segment 3 of ring 1, and
    # the tower that the mask row written after the reset covers
    masked = {}
    for (phi, high), bits in sc.masks.items():
        eta = (bits & -bits).bit_length() - 1 + 32 * high
        masked[(phi, eta)] = 600
    new_gain = (1, 3)
    new_mask = (20, 6)
    idle_gain = (3, 1)
    probes = {**masked, (10, new_gain[0]): 1800, (45, new_gain[0]): 1600, new_mask: 900,
              (60, 2): 3000, (30, ne - 1): 5000, (5, idle_gain[0]): 700}

    before = 3
    skews = [LaneMod(k, min(16, 2 * k + 1), 0, 0) for k in range(nl)]
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 12)]
    t0 = [h + 1 for h in hcycles[1:]]
    reset_at = t0[before - 1] + latency + 45
    first_free = reset_at + 1 + RESET_SYNC_CYCLES
    relock = next(h for h in hcycles if h >= first_free + QUIET_AFTER_RESET)
    after = [t for t in t0 if t > relock + 1]
    if len(after) < count - before:
        raise ValueError("the reset tables case needs more slots")
    last = after[count - before - 1]
    hcycles = [h for h in hcycles if h < last]

    mods = {}
    mods[t0[1]] = [LaneMod(1, 3, MODE_CRC, 0x10)] + [m for m in skews if m.lane != 1]
    for t in t0[:before]:
        sc.intended[t] = (1 << off_lane) | (0x2 if t == t0[1] else 0)
        mods.setdefault(t, skews)
    for t in after[:count - before]:
        sc.intended[t] = 0

    # Snapshot and reads before the reset. SPY_EVENT is read at T0+2 of the spy event, and the
    # other reads fall in around it.
    cut = max(i for i, t in enumerate(t0) if t < reset_at)
    snap = t0[1] + latency + FRAME_BEATS + 1
    sc.snapshot(at=snap)
    counters = [reg.COUNTER_ADDR[name] + 4 * high for name in reg.COUNTERS for high in (0, 1)]
    reads = counters + [reg.ADDR_CNT_LANE_ERR + 8] + [reg.ADDR_LANE_SKEW + 4 * k
                                                       for k in range(nl)] + [ADDR_SPY_MATCH]
    start = snap + 2 + (t0[cut] - snap) % 3
    reads.insert(min(len(reads), (t0[cut] + 2 - start) // 3), ADDR_SPY_EVENT)
    read_back_to_back(sc, reads, start)

    # The spy event is the slot whose input capture the reset cuts, matched by crossing ID
    sc.write(ADDR_SPY_MATCH, (1 << 16) | sc.next_bcid(600, cut + 1), at=t0[cut] - 31)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0[cut] - 28)
    sc.records.append(Reset(reset_at, 1))

    # First accesses after the internal reset, taken when the readies open in its second cycle
    cal = reg.cal_addr(*new_gain)
    mask = reg.mask_addr(new_mask[0], False)
    act = first_free + 2
    sc.write(cal, 0x0000_0180, at=act)
    sc.read(cal, at=act)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=act + 3)
    sc.read(cal, at=act + 3)
    sc.write(mask, 1 << new_mask[1], at=act + 6)
    sc.write(ADDR_SPY_CTRL, ARM, at=act + 9)
    sc.commit(at=act + 12)
    # Not committed, so the events after the lock keep identity there
    sc.write(reg.cal_addr(*idle_gain), 0x0000_0300, at=act + 18)
    start = read_back_to_back(sc, [mask, reg.SETTING_ADDR["seed_thr"],
                                   reg.SETTING_ADDR["pu_cut"], reg.ADDR_LANE_ENABLE,
                                   ADDR_SPY_MATCH, ADDR_SPY_STATUS, ADDR_SPY_EVENT,
                                   reg.COUNTER_ADDR["events"], reg.ADDR_CNT_LANE_ERR + 8]
                              + [reg.ADDR_LANE_SKEW + 4 * k for k in range(nl)],
                              act + 6)
    read_back_to_back(sc, table_addresses(ne), start)

    # The spy armed after the reset takes the first slot after the new lock
    spy_t0 = after[0]
    sc.write(ADDR_SPY_CTRL, READ_IN, at=spy_t0 + SLOT_CYCLES + 1)
    words = 1 + FRAME_WORDS * nl
    sent = spy_t0 + latency + FRAME_BEATS - 1
    sc.write(ADDR_SPY_CTRL, READ_OUT,
             at=max(sent + 2, spy_t0 + SLOT_CYCLES + 2 + FIRST_WORD_LATEST + words))

    # The upstream follows the crossing-ID step of the setup until the reset and the reset
    # value of BCID_STEP after it
    bcid = 600
    for i, h in enumerate(hcycles):
        if h > reset_at and sc.step != 9:
            sc.step, sc.orbit, bcid = 9, 3564, 1000
        image = mark(showers_event(sc.rng, ne), probes)
        sc.frame(h, bcid, image, mods.get(h + 1, []))
        bcid = sc.next_bcid(bcid)
    sc.locks = [first_h, relock]
    sc.finish(last)


# SHADOW TABLES READ WHILE THEY ARE COPIED AND USED

def table_reads_case(sc, count):
    """Shadow table entries read back to back after a commit before the lock, through the copy
    of two commits into the active tables and through the rows of an event, and same-address
    writes and reads in one cycle on the tables, a setting, LANE_ENABLE and SPY_MATCH."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    everything = sc.build.lane_mask
    ring = 5 % ne
    edge = ne - 1
    probes = {(8 + 9 * s, ring): [300, 700, 1200, 1900][s] for s in range(4)}
    probes.update({(12, edge): 6000, (50, edge): 7900, (33, 0): 2500, (66, 9 % ne): 1100})
    mask_rows = {33: 1, 66: 1 << (9 % ne)}

    # Before the lock: a commit acts at once, and the entries are read back to back after it
    sc.read(reg.ADDR_ID)
    for segment in range(4):
        sc.write(reg.cal_addr(ring, segment), 0x0000_0200)
    sc.write(reg.cal_addr(edge, 15), (0x10000 - 100) << 16 | 0x0100)
    sc.write(reg.cal_addr(edge, 11), 0x0000_0140)
    c = sc.commit()
    watched = ([reg.cal_addr(ring, s) for s in range(4)]
               + [reg.cal_addr(edge, 15), reg.cal_addr(edge, 11), reg.cal_addr(0, 0)])
    read_back_to_back(sc, watched + watched, c)
    # Written once the pending bit is clear and never committed before commit 1, so the first
    # events keep a gain of 0x200 there
    sc.write(reg.cal_addr(ring, 2), 0x0000_0400, at=c + 5)
    first_h = max(200, sc.read_free + 60, sc.write_free + 60)

    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 2100),
                       images=[mark(showers_event(sc.rng, ne), probes) for _ in range(count)])
    for t0 in t0s:
        sc.intended[t0] = 0

    # Commit 1 copies new gains, an offset and two mask rows, read back to back from the commit
    # to 40 cycles after its T0. A shadow write on that T0 is still refused.
    base = t0s[1]
    at = base + 20
    for segment in range(4):
        sc.write(reg.cal_addr(ring, segment), 0x0000_0080 + 0x40 * segment, at=at)
        at += 3
    sc.write(reg.cal_addr(edge, 15), 0x0000_0100, at=at)
    for phi, bits in mask_rows.items():
        sc.write(reg.mask_addr(phi, False), bits, at=at + 3)
        at += 3
    commit = sc.commit(at=at + 3)
    apply = t0s[2]
    copied = watched + [reg.mask_addr(phi, False) for phi in mask_rows]
    cycle = commit
    while cycle <= apply + 40:
        sc.read(copied[(cycle - commit) // 3 % len(copied)], at=cycle)
        cycle += 3
    sc.write(reg.cal_addr(ring, 0), 0x0000_0300, at=apply)
    sc.read_free = cycle

    # Calibration entries read back to back through the rows of an event, with a shadow write
    # and a same-cycle read of its entry in the middle
    rows = t0s[3]
    cal_table = [reg.cal_addr(r, s) for r in range(ne) for s in range(NUM_SEGMENTS)]
    read_back_to_back(sc, cal_table[:SLOT_CYCLES // 3], rows + 5)
    sc.write(reg.cal_addr(edge, 11), 0x0000_0180, at=rows + 50)
    sc.write(reg.cal_addr(0, 0), 0x0000_00C0, at=rows + 60)

    # Same-address writes and reads in one cycle: the read returns the value before the write
    same = t0s[4] + 10
    pairs = [(reg.cal_addr(0, 0), 0x0000_0110), (reg.mask_addr(33, False), 0x3),
             (reg.SETTING_ADDR["nbr_thr"], 10), (reg.ADDR_LANE_ENABLE, everything & ~0x4),
             (ADDR_SPY_MATCH, 0x0001_0ABC), (reg.mask_addr(66, True), 0xFFFF_FFFF),
             (reg.cal_addr(edge, 15), 0x8000_00FF)]
    for i, (addr, value) in enumerate(pairs):
        sc.write(addr, value, at=same + 6 * i)
        sc.read(addr, at=same + 6 * i)
        sc.read(addr, at=same + 6 * i + 3)
    sc.intended[t0s[5]] = 0x4
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=t0s[5] + 40)

    # Commit 2 copies those, with the same reads back to back through the copy
    commit = sc.commit(at=t0s[5] + 60)
    copied = [addr for addr, _ in pairs] + watched
    cycle = commit + 1
    while cycle <= t0s[6] + 40:
        sc.read(copied[(cycle - commit) // 3 % len(copied)], at=cycle)
        cycle += 3
    sc.read_free = cycle
    if nl < 3 or t0s[6] + 60 > t0s[-1]:
        raise ValueError("the table reads case needs more slots")
    sc.finish(t0s[-1])


# OUTPUT FIFO EDGES

def fifo_edges_case(sc, count):
    """A release that finds 39 beats free with TREADY low is dropped, one that finds 41 free
    is kept, TREADY toggling every cycle over several frames, and spy events whose frames wait
    in the FIFO behind another frame and are captured when they leave."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 3200)
    release = [t + latency for t in t0s]

    # Frame 2 sends 39 beats and stops, so frame 3 waits behind its last beat and frame 4 finds
    # 39 beats free
    sc.records.append(Backpressure(release[2] + FRAME_BEATS - 1, 200))
    # Frame 7 sends one beat and stops, so frame 8 finds 41 beats free and is kept
    sc.records.append(Backpressure(release[7] + 1, 150))

    # The spy event is slot 3, whose frame leaves behind frame 2 after frame 4 is dropped. With
    # the option the spy stays idle here.
    words = 1 + FRAME_WORDS * nl
    out_free = release[3] + 2 * FRAME_BEATS + 200 + 2 + UNSURE_OUT
    if sc.options.get("spy_behind", True):
        sc.write(ADDR_SPY_CTRL, ARM, at=t0s[3] - 10)
        sc.read(ADDR_SPY_STATUS, at=t0s[3] + SLOT_CYCLES + 1)
        sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[3] + SLOT_CYCLES + 3)
        sc.read(ADDR_SPY_STATUS, at=release[4] + 10)
        sc.write(ADDR_SPY_CTRL, READ_OUT, at=out_free)
        sc.read(ADDR_SPY_STATUS, at=out_free + 1)

    # A second spy event inside a stretch with TREADY low in every other cycle
    arm = out_free + FIRST_WORD_LATEST + OUT_WORDS + 2
    spy = next(i for i, t in enumerate(t0s) if t > arm)
    sc.write(ADDR_SPY_CTRL, ARM, at=arm)
    for n in range(release[spy - 1] + 3, release[spy + 2] + 60, 2):
        sc.records.append(Backpressure(n, 1))
    late = release[spy] + 2 * FRAME_BEATS + 2 + UNSURE_OUT
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=late)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=late + FIRST_WORD_LATEST + OUT_WORDS + 2)
    if late + 2 * (FIRST_WORD_LATEST + 2) + OUT_WORDS + words > t0s[-1] + latency \
            or spy + 3 > len(t0s):
        raise ValueError("the FIFO edges case needs more slots")

    snap = release[9] + 5
    sc.snapshot(at=snap)
    sc.read(reg.COUNTER_ADDR["dropped"], at=snap + 2)
    sc.read(reg.COUNTER_ADDR["events"], at=snap + 5)
    sc.finish(t0s[-1])


# CTRL WRITES WITH SEVERAL COMMAND BITS

def ctrl_bits_case(sc, count):
    """COMMIT, RESYNC and SNAPSHOT written together: refused whole while a commit is pending,
    all three carried out once it is not, with the commit applying at the first resync slot,
    and RESYNC with SNAPSHOT during the search that follows."""
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 1100)
    hcycles = upstream.hcycles
    upstream.run(first_h, 11)
    t0s = [c + 1 for c in hcycles[1:]]
    every = reg.CTRL_COMMIT | reg.CTRL_RESYNC | reg.CTRL_SNAPSHOT
    counters = (reg.COUNTER_ADDR["events"], reg.COUNTER_ADDR["clusters"])

    def counts(at):
        for i, addr in enumerate(counters):
            sc.read(addr, at=at + 3 * i)

    # PHASE in every cycle of a slot and the cycles either side, a third of them in each of
    # three slots
    for k in range(3):
        read_back_to_back(sc, [reg.ADDR_STATUS] * (SLOT_CYCLES // 3 + 2), t0s[1 + 2 * k] - 3 + k)

    # Reserved bits alone do nothing, and beside SNAPSHOT they leave it to act
    sc.write(reg.ADDR_CTRL, 0xFFFF_FFF8, at=t0s[7] + 10)
    sc.write(reg.ADDR_CTRL, 0xFFFF_FFF8 | reg.CTRL_SNAPSHOT, at=t0s[7] + 13)
    counts(t0s[7] + 16)

    # A snapshot, then a commit whose pending bit refuses the write with all three bits
    base = t0s[8]
    sc.snapshot(at=base + 5)
    counts(base + 7)
    sc.setting("seed_thr", 55, at=base + 15)
    sc.commit(at=base + 20)
    sc.write(reg.ADDR_CTRL, every, at=base + 30)
    counts(base + 32)
    sc.read(reg.ADDR_STATUS, at=base + 40)

    # All three together once the pending bit is clear: the commit applies at the first resync
    # slot, and the upstream moves 50 cycles later
    apply = t0s[9]
    sc.setting("seed_thr", 35, at=apply + 31)
    sc.setting("nbr_thr", 6, at=apply + 34)
    command = apply + 40
    sc.write(reg.ADDR_CTRL, every, at=command)
    counts(command + 2)
    resync_t0 = [apply + SLOT_CYCLES, apply + 2 * SLOT_CYCLES]
    sc.read(reg.ADDR_STATUS, at=resync_t0[0] + 31)
    sc.setting("pu_cut", 18, at=resync_t0[0] + 33)

    # RESYNC with SNAPSHOT during the search has no further effect on the search
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC | reg.CTRL_SNAPSHOT, at=resync_t0[0] + 40)
    counts(resync_t0[0] + 42)
    h_new = resync_t0[0] - 1 + 50
    verdict = h_new + FRAME_WORDS
    takeover = takeover_t0(h_new, resync_t0[-1])
    if not resync_t0[-1] < verdict:
        raise ValueError("the new lock is decided before the second resync slot")
    upstream.resume(2)
    upstream.run(h_new, max(6, count - 10))
    upstream.send()
    sc.locks = [first_h, h_new]
    sc.resync_frames = resync_t0
    last = hcycles[-1] + 1
    if takeover + 2 * SLOT_CYCLES > last or base + 5 < t0s[0] + latency:
        raise ValueError("the CTRL bits case needs more slots")
    sc.finish(last)


# LANE HEADERS AND GAPS ON THE EDGES OF THE SLOT PERIOD

def lane_period_case(sc, count):
    """Gaps before the first row, the last row and the trailer and before the header, extra
    headers one cycle either side of the window and of the period, and spy captures of the slot
    with the gaps and of one whose accepted headers are extra headers or come late."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    if nl != 4:
        raise ValueError("the lane period case is laid out for four lanes")
    first_h = sc.setup(sc.options)
    # Offsets of extra headers from the slot's header cycle (T0-1): -1 and 89 fall in the period
    # of the slot before and of this one, 90 opens the next window, and 15 comes one cycle ahead
    # of a lane 16 cycles late
    plan = {
        1: ([LaneMod(0, 0, MODE_GAP, 1), LaneMod(1, 0, MODE_GAP, 72), LaneMod(2, 0, MODE_GAP, 73),
             LaneMod(3, 0, MODE_GAP, 0)], 0x7),
        2: ([LaneMod(0, 15, MODE_GAP, 0), LaneMod(1, 16, MODE_GAP, 0), LaneMod(2, 2, 0, 0)], 0x2),
        3: ([LaneMod(0, 0, MODE_EXTRA_HEADER, 89), LaneMod(1, 16, MODE_EXTRA_HEADER, 15),
             LaneMod(2, 3, MODE_EXTRA_HEADER, 90)], 0x3),
        4: ([LaneMod(2, 5, 0, 0), LaneMod(3, 0, MODE_EXTRA_HEADER, -1)], 0x4),
        5: ([LaneMod(0, 0, MODE_EXTRA_HEADER, 74), LaneMod(1, 16, MODE_EXTRA_HEADER, 0)], 0x3),
        7: ([LaneMod(0, 0, MODE_EXTRA_HEADER, 74), LaneMod(1, 16, MODE_EXTRA_HEADER, 0),
             LaneMod(2, 15, MODE_GAP, 0), LaneMod(3, 0, MODE_EXTRA_HEADER, -2)], 0x3),
    }
    # Slot 4 fails lane 2 through the header of slot 3 at offset 90, and slot 3 fails lane 3
    # through the header of slot 4 at offset -1
    fails = {1: 0x7, 2: 0x2, 3: 0x3 | 0x8, 4: 0x4, 5: 0x3, 6: 0x8, 7: 0x3}
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 2400),
                       mods=lambda i: plan.get(i, ([], 0))[0])
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = fails.get(i, 0)

    # LANE_SKEW after each slot, and the spy on the slot with the gaps
    for i in range(1, 6):
        for k in range(nl):
            sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=t0s[i] + SLOT_CYCLES + 2 + 3 * k)
    for slot in (1, 7):
        sc.write(ADDR_SPY_CTRL, ARM, at=t0s[slot] - 30)
        sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[slot] + SLOT_CYCLES + 20)
    snap = t0s[5] + latency + 5
    sc.snapshot(at=snap)
    for k in range(nl):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k, at=snap + 2 + 3 * k)
    sc.finish(t0s[-1])


# DISARM DURING A READOUT AND READS HELD BY BACKPRESSURE

def spy_readout_case(sc, count):
    """READ_IN in the last cycle of the input capture refused and taken as soon as the port
    allows, DISARM and ARM during that readout held by spy TREADY, READ_OUT during it refused,
    and the readout carried on to its end with ARMED clear. READ_OUT of a later spy event in the
    cycle of its last beat refused and taken as soon as the port allows."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 1600)
    words = 1 + FRAME_WORDS * nl

    # Reserved bits of SPY_CTRL are ignored, alone and beside ARM
    sc.write(ADDR_SPY_CTRL, 0xFFFF_FFF0, at=t0s[1] - 24)
    sc.read(ADDR_SPY_STATUS, at=t0s[1] - 22)
    sc.write(ADDR_SPY_CTRL, 0xFFFF_FFF0 | ARM, at=t0s[1] - 20)
    sc.read(ADDR_SPY_STATUS, at=t0s[1] - 18)
    # The write after a refused READ acts three cycles later at the earliest. The cycle right
    # after a capture ends is left to small_spy_corners, which reads both buffers there.
    sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[1] + SLOT_CYCLES)
    start = t0s[1] + SLOT_CYCLES + 3
    sc.write(ADDR_SPY_CTRL, READ_IN, at=start)
    # Spy TREADY low for 40 cycles from the fifth word on
    sc.records.append(SpyBackpressure(start + FIRST_WORD_LATEST + 5, 40))
    sc.write(ADDR_SPY_CTRL, ARM, at=start + 20)
    sc.write(ADDR_SPY_CTRL, DISARM, at=start + 23)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=start + 26)
    sc.read(ADDR_SPY_STATUS, at=start + 27)
    end = start + FIRST_WORD_LATEST + words + 40
    sc.read(ADDR_SPY_STATUS, at=end + 2)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=end + 4)
    sc.read(ADDR_SPY_STATUS, at=end + 6)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=end + 8)
    end += 4 + FIRST_WORD_LATEST + words

    slot = next(i for i, t in enumerate(t0s) if t - 20 > end)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[slot] - 20)
    last_beat = t0s[slot] + latency + FRAME_BEATS - 1
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=last_beat)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=last_beat + 3)
    sc.read(ADDR_SPY_STATUS, at=last_beat + 4)
    if last_beat + OUT_WORDS + 20 > t0s[-1] + latency:
        raise ValueError("the spy readout case needs more slots")
    sc.finish(t0s[-1])


# RESETS WHILE A COMMIT IS PENDING AND WHILE IT IS COPIED

def reset_pending_case(sc, count):
    """A reset while a commit waits for its T0 and one while a commit is being copied into the
    active tables. After each the pending bit reads clear, a shadow write taken as soon as the
    readies open is accepted, and the tables read as identity apart from that write. Only the events after the
    last lock are sent, and they must run on identity tables."""
    ne = sc.build.num_eta
    first_h = sc.setup(sc.options)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 8)]
    t0 = [h + 1 for h in hcycles]
    probes = {(6 + 8 * s, ring): [300, 700, 1200, 1900][s] for s in range(4) for ring in (2, 3)}
    probes = {(phi + ring, ring): word for (phi, ring), word in probes.items()}

    def table_reads(at, rings):
        addresses = [reg.cal_addr(ring, segment) for ring in rings for segment in range(4)]
        return read_back_to_back(sc, addresses, at)

    # Commit of ring 2 accepted 10 cycles before its T0, reset 5 cycles before it. The header of
    # that slot comes in the first cycle after the internal reset and restarts the quiet count.
    for segment in range(4):
        sc.write(reg.cal_addr(2, segment), 0x0000_0200, at=t0[1] + 30 + 3 * segment)
    sc.commit(at=t0[2] - 10)
    sc.read(reg.ADDR_STATUS, at=t0[2] - 8)
    first = t0[2] - 5
    sc.records.append(Reset(first, 2))
    free = first + 2 + RESET_SYNC_CYCLES
    act = free + 2  # taken when the readies open, a cycle after the internal reset
    sc.read(reg.ADDR_STATUS, at=act)
    sc.write(reg.cal_addr(2, 1), 0x0000_0180, at=act)
    sc.commit(at=act + 3)
    sc.read(reg.ADDR_STATUS, at=act + 3)
    table_reads(act + 6, (2,))
    relock = next(h for h in hcycles if h >= free + QUIET_AFTER_RESET)

    # Commit of ring 3 applying at the second slot after the lock, reset while it is copied
    slot = t0[hcycles.index(relock) + 2]
    for segment in range(4):
        sc.write(reg.cal_addr(3, segment), 0x0000_0080, at=slot - 60 + 3 * segment)
    sc.commit(at=slot - 40)
    second = slot + 20
    sc.records.append(Reset(second, 2))
    free = second + 2 + RESET_SYNC_CYCLES
    act = free + 2
    sc.read(reg.ADDR_STATUS, at=act)
    sc.write(reg.cal_addr(3, 2), 0x0000_0300, at=act)
    sc.write(reg.cal_addr(3, 3), 0x0000_0100, at=act + 3)
    sc.read(reg.SETTING_ADDR["seed_thr"], at=act + 3)
    table_reads(act + 6, (2, 3))
    last_lock = next(h for h in hcycles if h >= free + QUIET_AFTER_RESET)
    sent = [t for t in t0 if t > last_lock + 1][:count]
    if len(sent) < count:
        raise ValueError("the reset pending case needs more slots")
    for t in sent:
        sc.intended[t] = 0
    for i, h in enumerate(hcycles):
        if h < sent[-1]:
            sc.frame(h, sc.next_bcid(2700, i), mark(showers_event(sc.rng, ne), probes))
    sc.locks = [first_h, relock, last_lock]
    sc.finish(sent[-1])


# RESYNC FRAMES BEHIND A DROP AND DROPPED

def resync_drops_case(sc, count):
    """A normal frame dropped just before the first resync frame, which then carries the drop
    bit, and a resync frame dropped, so that the second resync frame carries it. Snapshots in
    the cycle of a drop and the cycle after it."""
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 3300)
    hcycles = upstream.hcycles
    locks = [first_h]
    resync_frames = []

    def resync(last_old, shift, slots):
        """Resync after the slot at T0 last_old. Returns the resync T0s and the takeover."""
        sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=last_old + 20)
        old = [last_old + SLOT_CYCLES, last_old + 2 * SLOT_CYCLES]
        h_new = old[0] - 1 + shift
        verdict = h_new + FRAME_WORDS
        takeover = takeover_t0(h_new, old[-1])
        if not old[-1] < verdict:
            raise ValueError("the second resync slot is not produced")
        locks.append(h_new)
        resync_frames.extend(old)
        upstream.resume(2)
        upstream.run(h_new, slots)
        return old, takeover

    upstream.run(first_h, 9)
    t0s = [h + 1 for h in hcycles[1:]]

    # Frames 5 and 6 wait, frame 7 is dropped and the first resync frame carries bit 43
    sc.records.append(Backpressure(t0s[5] + latency, 200))
    old, takeover = resync(t0s[7], 50, 8)
    # A snapshot in the cycle of the drop leaves it out, and the next one takes it. The second
    # snapshot cannot follow in the next cycle on one write side, and the second drop below
    # snaps in that cycle instead.
    drop = t0s[7] + latency
    for at in (drop, drop + 6):
        sc.snapshot(at=at)
        sc.read(reg.COUNTER_ADDR["dropped"], at=at + 1)
        sc.read(reg.COUNTER_ADDR["resync"], at=at + 4)

    # The last two normal frames before the second resync wait, the first resync frame is
    # dropped and the second carries bit 43
    last_old = hcycles[-1] + 1
    if last_old < takeover + 3 * SLOT_CYCLES:
        raise ValueError("too few normal slots between the two resyncs")
    sc.records.append(Backpressure(last_old - SLOT_CYCLES + latency, 200))
    old, takeover = resync(last_old, 30, 10)
    drop = old[0] + latency
    sc.snapshot(at=drop + 1)
    sc.read(reg.COUNTER_ADDR["dropped"], at=drop + 3)
    sc.read(reg.COUNTER_ADDR["resync"], at=drop + 6)

    upstream.send()
    sc.locks = locks
    sc.resync_frames = resync_frames
    if len(hcycles) < count:
        raise ValueError("the resync drops case needs more slots")
    sc.finish(hcycles[-1] + 1)


# SPY MATCH ON A CROSSING ID OF NEW SETTINGS

def spy_step_case(sc, count):
    """SPY_MATCH on the crossing ID of the slot at which a commit changes BCID_STEP and
    ORBIT_LEN, once with the orbit taken off and once landing on 0 at the orbit itself."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    phases = {3: (500, 3100), 12: (500, 1827)}
    bcid = 3000
    t0s = []
    bcids = []
    sc.frame(first_h, bcid)
    for i in range(count):
        if i in phases:
            sc.step, sc.orbit = phases[i]
        bcid = sc.next_bcid(bcid)
        h = first_h + SLOT_CYCLES * (i + 1)
        sc.frame(h, bcid)
        t0s.append(h + 1)
        bcids.append(bcid)
        sc.intended[h + 1] = 0
    if bcids[12] != 0:
        raise ValueError("the second match does not land on crossing ID 0")
    words = 1 + FRAME_WORDS * nl

    for slot, (step, orbit) in phases.items():
        before = t0s[slot - 1]
        sc.setting("bcid_step", step, at=before + 20)
        sc.setting("orbit_len", orbit, at=before + 23)
        sc.write(ADDR_SPY_MATCH, (1 << 16) | bcids[slot], at=before + 26)
        sc.commit(at=before + 30)
        sc.write(ADDR_SPY_CTRL, ARM, at=before + 40)
        sc.read(ADDR_SPY_EVENT, at=t0s[slot] + 2)
        sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[slot] + SLOT_CYCLES + 1)
        sent = t0s[slot] + latency + FRAME_BEATS - 1
        if sent < t0s[slot] + SLOT_CYCLES + 6 + words:
            raise ValueError("the input readout meets the output capture")
        sc.write(ADDR_SPY_CTRL, READ_OUT, at=sent + 2)
    if t0s[12] - 1 < t0s[3] + latency + FRAME_BEATS + 1 + FIRST_WORD_LATEST + OUT_WORDS + 40:
        raise ValueError("the second spy event comes before the first readout ends")
    sc.finish(t0s[-1])


# SPY FRAMES THAT WAIT IN THE OUTPUT FIFO

def spy_queue_case(sc, count):
    """Spy events whose frames wait in the output FIFO: behind the last beats of the frame
    before, held at the head after ten beats while the next frame queues behind, and behind two
    frames after the frame before it was dropped. Each is captured when its last beat leaves.
    The event number starts at 0xFFFE, so the first spy event is event 0 and the frame ahead of
    it event 0xFFFF."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    sc.records.append(Deposit(first_h - 20, "event", 0xFFFE))
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 800))
    for t0 in t0s:
        sc.intended[t0] = 0
    release = [t + latency for t in t0s]
    words = 1 + FRAME_WORDS * nl

    def capture(slot, last_beat):
        sc.write(ADDR_SPY_CTRL, ARM, at=t0s[slot] - 10)
        sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[slot] + SLOT_CYCLES + 1)
        sc.read(ADDR_SPY_STATUS, at=release[slot] + 5)
        done = last_beat + 2 + UNSURE_OUT
        sc.read(ADDR_SPY_STATUS, at=done)
        sc.write(ADDR_SPY_CTRL, READ_OUT, at=done + 1)
        done += 1 + FIRST_WORD_LATEST + OUT_WORDS + 1
        sc.write(ADDR_SPY_CTRL, READ_IN, at=done)
        return done + FIRST_WORD_LATEST + words + 1

    # Frame 1 stops after 30 beats for 100 cycles, so frame 2 waits behind its last 10 beats
    sc.records.append(Backpressure(release[1] + 30, 100))
    done = capture(2, release[1] + 30 + 100 + 10 + FRAME_BEATS - 1)

    # The spy event's frame stops after ten beats for 120 cycles, and the next frame queues
    slot = next(i for i, t in enumerate(t0s) if t - 10 > done)
    sc.records.append(Backpressure(release[slot] + 10, 120))
    done = capture(slot, release[slot] + 120 + FRAME_BEATS - 1)

    # The two frames three and two slots ahead wait, the one before the spy event is dropped,
    # and the spy event's frame carries header bit 43
    slot = next(i for i, t in enumerate(t0s) if t - 10 > done)
    sc.records.append(Backpressure(release[slot - 3], 200))
    done = capture(slot, release[slot - 3] + 200 + 2 * FRAME_BEATS + FRAME_BEATS - 1)
    if done > t0s[-1] + latency:
        raise ValueError("the spy queue case needs more slots")
    sc.finish(t0s[-1])


# FLAGGED FRAMES DROPPED AT THE OUTPUT FIFO

def many_seeds(ne, rng, count):
    image = np.zeros((NUM_PHI, ne), dtype=np.uint16)
    sites = [(phi, eta) for phi in range(0, NUM_PHI, 2) for eta in range(0, ne, 2)]
    for i in rng.permutation(len(sites))[:count]:
        image[sites[i]] = int(rng.integers(60, 400))
    return image


def flag_drops_case(sc, count):
    """Frames with the seed-overflow, unconverged and (in the large build) far-drop flags, three
    of them dropped at the output FIFO in a row and three sent, with snapshots in the cycle of
    the first and the last drop and in the cycle after the second. The frame counters count the
    dropped frames and their flags."""
    ne = sc.build.num_eta
    latency = sc.build.latency
    rng = sc.rng
    if ne > 32:
        far = far_columns(ne, list(range(0, 36, 4)),
                          [int(rng.integers(0, 3)) + 20 for _ in range(9)],
                          [int(e) for e in rng.integers(60, 400, size=9)])
        flagged = [("seed_overflow", many_seeds(ne, rng, 100)),
                   ("unconverged", deadline_snake(ne, extra_rows=1)), ("far_drop", far)]
    else:
        flagged = [("seed_overflow", many_seeds(ne, rng, 100)),
                   ("unconverged", deadline_snake(ne, extra_rows=1)),
                   ("seed_overflow", many_seeds(ne, rng, 65))]
    identity = EventSettings.identity(ne)
    for flag, image in flagged:
        result = process_event(image.astype(np.int64), 0, identity)
        if not getattr(result, flag):
            raise ValueError(f"an image built for the {flag} flag does not set it")
    images = [showers_event(rng, ne) for _ in range(count)]
    for i, (_, image) in enumerate(flagged):
        images[4 + i] = image
        images[8 + i] = image

    t0s = clean_slots(sc, count, 2000, images)
    release = [t + latency for t in t0s]

    # Frames 2 and 3 wait, frames 4 to 6 are dropped
    sc.records.append(Backpressure(release[2], 380))
    names = ["events", "dropped", "unconverged", "seed_overflow", "far_drop", "clusters"]
    for at in (release[4], release[5] + 1, release[6]):
        sc.snapshot(at=at)
        read_back_to_back(sc, [reg.COUNTER_ADDR[name] for name in names], at + 2)
    if count < 12:
        raise ValueError("the flag drops case needs more slots")
    sc.finish(t0s[-1])


# A DROP FOLLOWED BY A RESET

def reset_drop_case(sc, count):
    """A frame dropped at the output FIFO and a reset once the FIFO has drained, before any
    later frame is sent. The first frame after the new lock must not carry header bit 43."""
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 20)]
    t0 = [h + 1 for h in hcycles[1:]]
    release = [t + latency for t in t0]

    # Frame 1 sends 39 beats and stops, frame 2 queues behind it, frame 3 finds 39 beats free
    stop = release[3] - release[1] - FRAME_BEATS + 2
    sc.records.append(Backpressure(release[1] + FRAME_BEATS - 1, stop))
    drained = release[3] + 1 + FRAME_BEATS + 1
    reset_at = drained + 5
    if not release[3] < reset_at < release[4] - 3:
        raise ValueError("the reset does not fall between the drop and the next release")
    sc.records.append(Reset(reset_at, 1))
    free = reset_at + 1 + RESET_SYNC_CYCLES
    sc.snapshot(at=free)
    sc.read(reg.COUNTER_ADDR["dropped"], at=free + 1)
    relock = next(h for h in hcycles if h >= free + QUIET_AFTER_RESET)
    sent = [t for t in t0 if t > relock + 1][:count - 3]
    for t in t0[:3] + sent:
        sc.intended[t] = 0
    for i, h in enumerate(hcycles):
        if h < sent[-1]:
            sc.frame(h, sc.next_bcid(900, i))
    sc.locks = [first_h, relock]
    sc.finish(sent[-1])


# A RESYNC WITH EVERY LANE DISABLED

def resync_dark_case(sc, count):
    """A resync while every lane is disabled, so no window opens and the old timer sends resync
    frames for eight slots, their crossing IDs wrapping at the orbit. The lanes are enabled
    again, the next frame set locks, and the new timer takes over from the next slot. A spy
    armed during the search takes the takeover slot."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    everything = sc.build.lane_mask
    first_h = sc.setup(sc.options)
    dark = 8
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + dark + 7)]
    t0 = [h + 1 for h in hcycles[1:]]
    bcid = 3500

    sc.write(reg.ADDR_LANE_ENABLE, 0, at=t0[4] + 40)
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=t0[5] + 20)
    resync_t0 = t0[6:6 + dark + 1]
    sc.write(reg.ADDR_LANE_ENABLE, everything, at=resync_t0[-2] + 40)
    lock = resync_t0[-1] - 1
    takeover = resync_t0[-1] + SLOT_CYCLES
    for at in (resync_t0[0] + 10, resync_t0[3] + 50, lock + 30):
        sc.read(reg.ADDR_STATUS, at=at)
    sc.write(ADDR_SPY_CTRL, ARM, at=resync_t0[2] + 10)
    sc.read(ADDR_SPY_EVENT, at=takeover + 2)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=takeover + SLOT_CYCLES + 1)

    sent = [t for t in t0 if t >= takeover]
    for t in t0[:5] + sent:
        sc.intended[t] = 0
    sc.intended[t0[5]] = everything
    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i))
    sc.locks = [first_h, lock]
    sc.resync_frames = resync_t0
    snap = resync_t0[-1] + latency + 5
    sc.snapshot(at=snap)
    sc.read_counters(lanes=True, at=snap + 2)
    if len(sent) < 4 or snap + 40 > sent[-1] + SLOT_CYCLES:
        raise ValueError("the dark resync case needs more slots")
    sc.finish(sent[-1])


# START STROBES INSIDE A FRAME

def inner_header_case(sc, count):
    """Start strobes with valid on a word inside the frame: in the window, on its last cycle and
    the cycle after, on the last row and the trailer, and on a lane 16 cycles late, where the
    trailer falls in the last cycle of the period. Each is a further header in the slot's period
    and fails the lane. A spy capture records the strobed words as ordinary words."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    if nl != 4:
        raise ValueError("the inner header case is laid out for four lanes")
    first_h = sc.setup(sc.options)
    plan = {
        1: ([LaneMod(0, 0, MODE_INNER_HEADER, 1), LaneMod(1, 0, MODE_INNER_HEADER, 16),
             LaneMod(2, 0, MODE_INNER_HEADER, 17), LaneMod(3, 0, MODE_INNER_HEADER, 73)], 0xF),
        2: ([LaneMod(0, 16, MODE_INNER_HEADER, 40), LaneMod(1, 3, 0, 0)], 0x1),
        4: ([LaneMod(2, 0, MODE_INNER_HEADER, 72), LaneMod(3, 16, MODE_INNER_HEADER, 73)], 0xC),
    }
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 2800),
                       mods=lambda i: plan.get(i, ([], 0))[0])
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = plan.get(i, ([], 0))[1]
    for i in (1, 2, 4):
        for k in range(nl):
            sc.read(reg.ADDR_LANE_SKEW + 4 * k, at=t0s[i] + SLOT_CYCLES + 2 + 3 * k)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[1] - 30)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[1] + SLOT_CYCLES + 20)
    # The counters are read once the LANE_SKEW reads of slot 4 are through
    snap = t0s[4] + SLOT_CYCLES + 5
    sc.snapshot(at=snap)
    for k in range(nl):
        sc.read(reg.ADDR_CNT_LANE_ERR + 8 * k, at=snap + 9 + 3 * k)
    if count < 6 or snap + 20 > t0s[-1] + latency:
        raise ValueError("the inner header case needs more slots")
    sc.finish(t0s[-1])


# RANDOM REGISTER TRAFFIC UNDER EVENTS

SOAK_SETTINGS = {
    "seed_thr": (20, 80), "nbr_thr": (4, 16), "pu_cut": (8, 30), "jet_thr": (100, 300),
    "ht_thr": (50, 200),
}


def axi_soak_case(sc, count):
    """Random writes and reads on the shadow settings and tables, LANE_ENABLE and SPY_MATCH
    under traffic: AW and W apart in either order, BREADY and RREADY stalls, accesses and first
    write channels held off while a response waits, random strobes, and a commit about every two slots. Shadow writes
    and commits keep clear of the cycles in which the pending bit may be clearing."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    rng = sc.rng
    everything = sc.build.lane_mask
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 1234))
    start = t0s[0] + 20
    stop = t0s[-1] - 60

    def shadow_target():
        kind = rng.integers(0, 3)
        if kind == 0:
            name = list(SOAK_SETTINGS)[int(rng.integers(0, len(SOAK_SETTINGS)))]
            low, high = SOAK_SETTINGS[name]
            return reg.SETTING_ADDR[name], int(rng.integers(low, high + 1))
        if kind == 1:
            ring, segment = int(rng.integers(0, ne)), int(rng.integers(0, NUM_SEGMENTS))
            gain = int(rng.integers(0x80, 0x200))
            offset = int(rng.integers(-20, 21)) & 0xFFFF
            return reg.cal_addr(ring, segment), gain | offset << 16
        phi = int(rng.integers(0, NUM_PHI))
        return reg.mask_addr(phi, bool(rng.integers(0, 2))), int(rng.integers(0, 1 << 32))

    def other_target():
        if rng.random() < 0.5:
            return reg.ADDR_LANE_ENABLE, everything & ~(1 << int(rng.integers(0, 2 * nl)))
        return ADDR_SPY_MATCH, int(rng.integers(0, 1 << 32))

    def applies(cycle):
        return next(t for t in t0s + [t0s[-1] + SLOT_CYCLES] if t > cycle)

    # Cycles in which a shadow write or a commit leans on the clearing of the pending bit
    blocked = set()
    pending_until = -1
    last_commit = start

    # WRITES
    done = start - 1
    previous = None
    while True:
        lead = int(rng.choice([0, 0, 0, 1, -1, 2, -3, 4]))
        stall = int(rng.choice([0, 0, 0, 1, 3, 7]))
        early = 0
        if previous is not None and previous.stall and rng.random() < 0.3:
            cycle = done + 2 + abs(lead)
            early = int(rng.integers(1, previous.stall + 2))
        else:
            cycle = done + 2 + abs(lead) + int(rng.integers(0, 4))
        if cycle > stop:
            break
        strb = int(rng.choice([0xF, 0xF, 0xF, 0x1, 0x3, 0xC, 0x2, 0x0]))
        if cycle - last_commit > 150 and cycle > pending_until and cycle not in blocked:
            addr, data, strb = reg.ADDR_CTRL, reg.CTRL_COMMIT, 0xF
            last_commit = cycle
            apply = applies(cycle)
            pending_until = apply
            blocked.update(range(apply + 1, apply + 32))
        elif rng.random() < 0.7 and cycle not in blocked:
            addr, data = shadow_target()
        else:
            addr, data = other_target()
        sc.write(addr, data, strb=strb, at=cycle, lead=lead, stall=stall, early=early)
        previous = sc.records[-1]
        done = cycle + 1 + stall

    # READS
    targets = ([reg.SETTING_ADDR[name] for name in SOAK_SETTINGS]
               + [reg.ADDR_LANE_ENABLE, ADDR_SPY_MATCH, reg.ADDR_ID, reg.ADDR_BUILD])
    done = start - 1
    previous = None
    while True:
        stall = int(rng.choice([0, 0, 0, 0, 2, 5]))
        early = 0
        if previous is not None and previous.stall and rng.random() < 0.3:
            cycle = done + 2
            early = int(rng.integers(1, previous.stall + 2))
        else:
            cycle = done + 2 + int(rng.integers(0, 3))
        if cycle > stop:
            break
        if rng.random() < 0.5:
            addr = targets[int(rng.integers(0, len(targets)))]
        else:
            addr = reg.cal_addr(int(rng.integers(0, ne)), int(rng.integers(0, NUM_SEGMENTS))) \
                if rng.random() < 0.6 else reg.mask_addr(int(rng.integers(0, NUM_PHI)),
                                                          bool(rng.integers(0, 2)))
        sc.read(addr, at=cycle, stall=stall, early=early)
        previous = sc.records[-1]
        done = cycle + 1 + stall
    sc.write_free = sc.read_free = stop + 20
    sc.finish(t0s[-1])


# RANDOM OUTPUT BACKPRESSURE

def lean_releases(releases, low, end):
    """Release cycles that find 39 beats free while a beat leaves, which the model refuses."""
    occupancy = 0
    queue = set(releases)
    found = []
    for n in range(min(releases), end):
        if n in queue:
            free = FIFO_BEATS - occupancy
            if free == FRAME_BEATS - 1 and n not in low:
                found.append(n)
            if free >= FRAME_BEATS:
                occupancy += FRAME_BEATS
        if occupancy and n not in low:
            occupancy -= 1
    return found


def fifo_soak_case(sc, count):
    """TREADY low in random bursts of 1 to 250 cycles with random gaps, so that frames wait,
    are dropped alone or in runs, and leave with stalls inside them, with snapshots of the
    frame counters now and then."""
    latency = sc.build.latency
    rng = sc.rng
    t0s = clean_slots(sc, count, 700)
    releases = [t + latency for t in t0s]
    end = releases[-1] + FRAME_BEATS + 1
    low = set()
    n = releases[0] - 20
    while n < releases[-1] - 300:
        n += int(rng.integers(1, 200))
        length = int(rng.integers(1, 250)) if rng.random() < 0.3 else int(rng.integers(1, 8))
        low.update(range(n, n + length))
        n += length
    # A release with 39 beats free while a beat leaves is open, so TREADY is held low there
    while True:
        found = lean_releases(releases, low, end)
        if not found:
            break
        low.update(found)
    for n in sorted(low):
        if n - 1 not in low:
            length = 1
            while n + length in low:
                length += 1
            sc.records.append(Backpressure(n, length))
    # The FIFO must be empty by the end
    if any(c >= releases[-1] for c in low):
        raise ValueError("TREADY is low after the last release")
    for i in range(8, count - 2, 6):
        at = t0s[i] + latency + 45
        sc.snapshot(at=at)
        read_back_to_back(sc, [reg.COUNTER_ADDR["events"], reg.COUNTER_ADDR["dropped"],
                              reg.COUNTER_ADDR["clusters"]], at + 2)
    sc.finish(t0s[-1])


# RANDOM LANE FAULTS

def random_mod(rng, lane):
    mode = int(rng.choice([0, 1, 2, 3, 4, 5, 6, 7, 8]))
    skew = int(rng.choice([0, 0, 0, 1, 5, 15, 16, 16, 17]))
    if mode == MODE_CRC:
        arg = int(rng.integers(1, 1 << 32))
    elif mode == MODE_DROP or mode == MODE_GAP:
        arg = int(rng.integers(0, FRAME_WORDS))
    elif mode == MODE_BCID:
        arg = int(rng.integers(1, 0x1000))
    elif mode == MODE_LANE_NUMBER:
        arg = int(rng.integers(0, 16))
    elif mode == MODE_EXTRA_HEADER:
        arg = int(rng.choice([-2, -1, 0, 15, 16, 17, 74, 88, 89, 90, 95]))
    elif mode == MODE_INNER_HEADER:
        arg = int(rng.integers(1, FRAME_WORDS))
    else:
        arg = 0
    return LaneMod(lane, skew, mode, arg)


def lane_fits(build, slots, lane):
    """Whether the frames and strobes of one lane stay apart in these slots."""
    others = [LaneMod(k, 0, MODE_SILENT, 0) for k in range(build.num_lanes) if k != lane]
    alone = [Slot(s.hcycle, s.bcid, s.rows, [m for m in s.mods if m.lane == lane] + others)
             for s in slots]
    try:
        build_timelines(build, alone)
    except ValueError:
        return False
    return True


def lane_soak_case(sc, count):
    """Random lane faults of every mode with random skews on about a third of the lanes of each
    slot, drawn again where two frames or strobes of a lane would meet, and spy captures of
    the input of a slot every few slots, as often as the readouts allow."""
    nl = sc.build.num_lanes
    rng = sc.rng
    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 3000)
    slots = [Slot(first_h, bcid, showers_event(rng, sc.build.num_eta), [])]
    for i in range(count):
        bcid = sc.next_bcid(bcid)
        h = first_h + SLOT_CYCLES * (i + 1)
        slot = Slot(h, bcid, showers_event(rng, sc.build.num_eta), [])
        # Lanes are drawn one by one, and a lane that meets the slot before is drawn again
        # with a fault, which may skew it clear
        for k in range(nl):
            for attempt in range(50):
                if i == 0 or (attempt == 0 and rng.random() >= 0.35):
                    mod = None
                else:
                    mod = random_mod(rng, k)
                slot.mods = [m for m in slot.mods if m.lane != k] + ([mod] if mod else [])
                if lane_fits(sc.build, slots[-2:] + [slot], k):
                    break
            else:
                raise ValueError(f"no lane faults fit lane {k} of slot {i}")
        slots.append(slot)
    try:
        build_timelines(sc.build, slots)
    except ValueError as error:
        raise ValueError(f"lane faults meet across slots: {error}") from error
    sc.records.extend(slots)
    t0s = [s.hcycle + 1 for s in slots[1:]]
    words = 1 + FRAME_WORDS * nl
    spacing = (2 * SLOT_CYCLES + FIRST_WORD_LATEST + words + 20) // SLOT_CYCLES + 1
    for i in range(2, count - 2, spacing):
        sc.write(ADDR_SPY_CTRL, ARM, at=t0s[i] - 20)
        sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[i] + SLOT_CYCLES + 1)
    sc.finish(t0s[-1])


# RESYNC FRAMES EIGHT EVENTS AFTER FLAGGED ONES

def resync_flags_case(sc, count):
    """Events with every header flag and lane failures eight event numbers before the resync
    frames and just before them, so that a resync frame would show any flag or mask left over
    from an earlier event."""
    ne = sc.build.num_eta
    nl = sc.build.num_lanes
    rng = sc.rng
    saturated = showers_event(rng, ne)
    saturated[10, 9 % ne] = SAT_BIT | 100
    # Event index: image, the flag it must set, failed lane
    plan = {0: (many_seeds(ne, rng, 110), "seed_overflow", nl - 1),
            1: (deadline_snake(ne, extra_rows=1), "unconverged", None),
            6: (saturated, "sat_flag", 0),
            7: (deadline_snake(ne, extra_rows=1), "unconverged", None)}
    identity = EventSettings.identity(ne)
    for image, flag, lane in plan.values():
        fail = 0 if lane is None else 1 << lane
        if not getattr(process_event(image.astype(np.int64), fail, identity), flag):
            raise ValueError(f"an image built for the {flag} flag does not set it")
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 2222)
    hcycles = upstream.hcycles
    upstream.run(first_h, 9)
    t0s = [h + 1 for h in hcycles[1:]]
    images = {t0s[i]: image for i, (image, _, _) in plan.items()}
    mods = {t0s[i]: [LaneMod(lane, 0, MODE_CRC, 0x5)] for i, (_, _, lane) in plan.items()
            if lane is not None}
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=t0s[7] + 20)
    resync_t0 = [t0s[7] + SLOT_CYCLES, t0s[7] + 2 * SLOT_CYCLES]
    h_new = resync_t0[0] - 1 + 60
    upstream.resume(2)
    upstream.run(h_new, max(8, count - 6))
    for c in hcycles:
        sc.frame(c, upstream.bcids[c], images.get(c + 1), mods.get(c + 1, []))
        sc.intended[c + 1] = sum(1 << m.lane for m in mods.get(c + 1, []))
    sc.locks = [first_h, h_new]
    sc.resync_frames = resync_t0
    sc.finish(hcycles[-1] + 1)

# SPY READOUTS HELD FOR LONG

def spy_hold_case(sc, count):
    """An input readout held by spy TREADY for 3,000 cycles after its hundredth word, across
    many slots, and an output readout under spy TREADY low in every other cycle. Commands
    during the hold are refused, and the spy is armed again once the packet is out."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 400)
    words = 1 + FRAME_WORDS * nl
    hold = 3000

    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[1] - 20)
    sent = t0s[1] + latency + FRAME_BEATS - 1
    start = sent + 2
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=start)
    for n in range(start + 1, start + 2 * OUT_WORDS + 10, 2):
        sc.records.append(SpyBackpressure(n, 1))
    start += 2 * OUT_WORDS + 20
    sc.write(ADDR_SPY_CTRL, READ_IN, at=start)
    sc.records.append(SpyBackpressure(start + FIRST_WORD_LATEST + 100, hold))
    for offset in (500, 1500, 2900):
        sc.read(ADDR_SPY_STATUS, at=start + offset)
    sc.write(ADDR_SPY_CTRL, ARM, at=start + 1000)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=start + 1003)
    end = start + FIRST_WORD_LATEST + words + hold
    sc.read(ADDR_SPY_STATUS, at=end + 2)
    slot = next(i for i, t in enumerate(t0s) if t - 20 > end + 4)
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[slot] - 20)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=t0s[slot] + SLOT_CYCLES + 1)
    if t0s[slot] + SLOT_CYCLES + FIRST_WORD_LATEST + words + 10 > t0s[-1] + latency:
        raise ValueError("the spy hold case needs more slots")
    sc.finish(t0s[-1])


# DISARM WHILE THE SPY EVENT'S FRAME WAITS IN THE OUTPUT FIFO

def spy_disarm_wait_case(sc, count):
    """DISARM while the spy event's frame waits in the output FIFO behind the last beat of the
    frame before. The input buffer stays readable and the frame is not captured when it
    leaves. With the option the next frame is dropped after the DISARM, which must leave
    OUT_DROPPED clear."""
    nl = sc.build.num_lanes
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 1900)
    release = [t + latency for t in t0s]
    words = 1 + FRAME_WORDS * nl
    drop = sc.options.get("drop", False)

    # Frame 2 sends 39 beats and stops until after the release of frame 4 (dropped with the
    # option) or until before it
    stop = release[4] - release[2] - FRAME_BEATS + (2 if drop else -30)
    sc.records.append(Backpressure(release[2] + FRAME_BEATS - 1, stop))
    left = release[2] + FRAME_BEATS - 1 + stop + 1 + FRAME_BEATS
    sc.write(ADDR_SPY_CTRL, ARM, at=t0s[3] - 10)
    sc.write(ADDR_SPY_CTRL, DISARM, at=release[3] + 10)
    sc.read(ADDR_SPY_STATUS, at=release[3] + 12)
    sc.read(ADDR_SPY_STATUS, at=release[4] + 10)
    sc.read(ADDR_SPY_STATUS, at=left + 5)
    sc.write(ADDR_SPY_CTRL, READ_OUT, at=left + 7)
    sc.write(ADDR_SPY_CTRL, READ_IN, at=left + 10)
    if left + 10 + FIRST_WORD_LATEST + words > t0s[-1] + latency:
        raise ValueError("the spy disarm wait case needs more slots")
    sc.finish(t0s[-1])


# TABLE COMMITS THAT APPLY AT RESYNC SLOTS

def resync_tables_case(sc, count):
    """Calibration and mask commits that apply at the T0 of the two resync slots, which carry no
    event, each followed by shadow writes to the same entries once the pending bit is clear.
    The events after the takeover must run on the committed tables, not on the later writes."""
    ne = sc.build.num_eta
    ring = 6 % ne
    probes = {(4 + 9 * s, ring): [300, 700, 1200, 1900][s] for s in range(4)}
    probes[(40, 2)] = 800
    first_h = sc.setup(sc.options)
    upstream = SlotRuns(sc, 1750)
    hcycles = upstream.hcycles
    upstream.run(first_h, 8)
    last_old = hcycles[-1] + 1
    resync_t0 = [last_old + SLOT_CYCLES, last_old + 2 * SLOT_CYCLES]
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=last_old + 20)

    # First commit: gains of the ring, applying at the first resync slot
    for segment in range(4):
        sc.write(reg.cal_addr(ring, segment), 0x0000_0200, at=last_old + 28 + 3 * segment)
    sc.commit(at=last_old + 40)
    sc.read(reg.ADDR_STATUS, at=resync_t0[0] + 31)
    for segment in range(4):
        sc.write(reg.cal_addr(ring, segment), 0x0000_0080, at=resync_t0[0] + 31 + 3 * segment)
    # Second commit: a mask row and segment 0 back to 0x200, applying at the second resync
    # slot, then a later write to both
    sc.write(reg.mask_addr(40, False), 1 << 2, at=resync_t0[0] + 44)
    sc.write(reg.cal_addr(ring, 0), 0x0000_0200, at=resync_t0[0] + 47)
    sc.commit(at=resync_t0[0] + 50)
    sc.read(reg.ADDR_STATUS, at=resync_t0[1] + 31)
    sc.write(reg.mask_addr(40, False), 0, at=resync_t0[1] + 31)
    sc.write(reg.cal_addr(ring, 0), 0x0000_0300, at=resync_t0[1] + 34)
    sc.read(reg.cal_addr(ring, 0), at=resync_t0[1] + 35)

    h_new = resync_t0[0] - 1 + 55
    verdict = h_new + FRAME_WORDS
    if not resync_t0[-1] < verdict:
        raise ValueError("the second resync slot is not produced")
    upstream.resume(2)
    upstream.run(h_new, max(8, count - 6))
    for c in hcycles:
        sc.frame(c, upstream.bcids[c], mark(showers_event(sc.rng, ne), probes))
        sc.intended[c + 1] = 0
    sc.locks = [first_h, h_new]
    sc.resync_frames = resync_t0
    sc.finish(hcycles[-1] + 1)


CONTROL_CASES = {
    "reset_tables": reset_tables_case,
    "table_reads": table_reads_case,
    "fifo_edges": fifo_edges_case,
    "ctrl_bits": ctrl_bits_case,
    "lane_period": lane_period_case,
    "spy_readout": spy_readout_case,
    "reset_pending": reset_pending_case,
    "resync_drops": resync_drops_case,
    "spy_step": spy_step_case,
    "spy_queue": spy_queue_case,
    "flag_drops": flag_drops_case,
    "reset_drop": reset_drop_case,
    "resync_dark": resync_dark_case,
    "inner_header": inner_header_case,
    "axi_soak": axi_soak_case,
    "fifo_soak": fifo_soak_case,
    "lane_soak": lane_soak_case,
    "resync_flags": resync_flags_case,
    "spy_hold": spy_hold_case,
    "spy_disarm_wait": spy_disarm_wait_case,
    "resync_tables": resync_tables_case,
}
