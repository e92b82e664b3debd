from . import registers as reg
from .build import COMMIT_LATEST, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES
from .spy import ADDR_SPY_MATCH
from .stimulus import CUT, LaneMod, Reset, Write

MODE_CRC = 1
SEED_HIGH = 8000  # no seed in the showers, so the frame shows which set an event used


def axi_port_case(sc, count):
    """Responses held on both sides, early and split accesses, a write dropped by a reset, and
    accesses acting on either side of T0, T0+90 and the release of a frame."""
    if count < 24:
        raise ValueError("the port case needs 24 events")
    addr = reg.SETTING_ADDR
    nl = sc.build.num_lanes

    # HELD RESPONSES
    # The write side is held while reads go on, then both are held together
    c = sc.write(addr["seed_thr"], 41, stall=12)
    sc.read(addr["seed_thr"], at=c)
    sc.read(addr["seed_thr"], at=c + 3)
    sc.read(addr["nbr_thr"], at=c + 6, stall=9)
    r = sc.read(addr["seed_thr"], early=6, at=sc.read_free)
    c = sc.write(addr["nbr_thr"], 9, early=5, at=sc.write_free)
    sc.write(addr["pu_cut"], 17, stall=20)
    sc.read(addr["nbr_thr"], at=max(r + 3, c + 1), stall=20)
    sc.read(addr["pu_cut"], early=15, at=sc.read_free)

    # SPLIT WRITES
    # Both orders with gaps, and the first channel presented while a response waits
    for lead in (1, -1, 4, -6, 13):
        sc.write(reg.cal_addr(1, abs(lead)), 0x100 + lead, lead=lead, stall=abs(lead) % 3)
    for lead, early in ((3, 4), (-5, 2), (2, 1), (-1, 7)):
        sc.write(addr["jet_thr"], 200 + lead, stall=5)
        sc.write(reg.cal_addr(2, abs(lead)), 0x180 + lead, lead=lead, early=early,
                 at=sc.write_free + abs(lead))
        sc.read(reg.cal_addr(2, abs(lead)), at=max(sc.read_free, sc.write_free - 2))

    # RESET
    # A write accepted in the cycle before rst_n falls never acts. Accesses raised in the last
    # cycle of the internal reset wait through the cycle after it, where the readies are still
    # low, and are taken in the next.
    low = max(sc.write_free, sc.read_free) + 5
    sc.records.append(Write(low, addr["ht_thr"], 0x4321, 0xF, CUT))
    sc.records.append(Reset(low, 4))
    opened = low + 4 + RESET_SYNC_CYCLES + 1
    sc.write_free = sc.read_free = opened + 1
    sc.write(addr["ht_thr"], 0x77, early=2)
    sc.read(addr["ht_thr"], early=1)
    sc.read(addr["ht_thr"])

    first_h = sc.setup(sc.options)
    crc = {17: 0x1, 18: 0x2, 19: 0x4}
    skews = {20: 2, 21: 6, 22: 10}

    def mods(i):
        lanes = [LaneMod(2, 0, MODE_CRC, crc[i])] if i in crc else []
        if i in skews:
            lanes.append(LaneMod(0, skews[i], 0, 0))
        return lanes

    t0s, _ = sc.stream(first_h, count, 1800, mods=mods)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = 1 << 2 if i in crc else 0

    # STATUS AROUND T0
    # PHASE reads 89, 0 and 1 in three slots, so that one read side reaches each cycle
    for k, offset in ((2, -1), (3, 0), (4, 1)):
        sc.read(reg.ADDR_STATUS, at=t0s[k] + offset)

    # LANE_ENABLE AROUND THE SAMPLING CYCLE
    # Acting at T0-1 it is sampled at that T0, and acting at T0 or T0+1 from the next slot on
    lanes = sc.build.lane_mask
    gone = lanes & ~(1 << 1)
    sc.write(reg.ADDR_LANE_ENABLE, gone, at=t0s[5] - 1)
    sc.write(reg.ADDR_LANE_ENABLE, lanes, at=t0s[5] + 2)
    sc.intended[t0s[5]] = 1 << 1
    sc.write(reg.ADDR_LANE_ENABLE, gone, at=t0s[7])
    sc.write(reg.ADDR_LANE_ENABLE, lanes, at=t0s[8] + 1)
    sc.intended[t0s[8]] = 1 << 1
    sc.read(reg.ADDR_LANE_ENABLE, at=t0s[7])
    sc.read(reg.ADDR_LANE_ENABLE, at=t0s[7] + 3)

    # COMMITS AROUND T0
    # A commit applies at the first T0 after its act cycle. The STATUS read acting with the
    # commit still shows the pending bit clear, and a shadow write three cycles later is refused.
    # After a commit at T0-1 the bit may already be clearing then, so that write is paired with
    # its STATUS read and repeats the value the register holds.
    plan = ((10, -1, SEED_HIGH), (12, 0, 40), (14, 1, SEED_HIGH), (16, 89, 40))
    for k, offset, seed in plan:
        sc.setting("seed_thr", seed, at=t0s[k - 1] + 45)
        cycle = sc.commit(at=t0s[k] + offset)
        sc.read(reg.ADDR_STATUS, at=cycle)
        sc.read(reg.ADDR_STATUS, at=cycle + 3)
        clearing = (offset + 1) % SLOT_CYCLES == 0
        sc.setting("nbr_thr", 8 if clearing else 7, at=cycle + 3)
        sc.read(addr["nbr_thr"], at=cycle + 6)

    # SNAPSHOTS AROUND T0+90
    # Lane 2 fails slots 17 to 19 and counts at T0+90 of each. A snapshot acting up to T0+90
    # leaves that count out and one from T0+91 takes it. T0+90 is also the release of the frame
    # of six slots before, so the frame count changes at the same edge.
    cnt_lane = reg.ADDR_CNT_LANE_ERR + 8 * 2
    for k, offset in ((17, 89), (18, 90), (19, 91)):
        cycle = sc.snapshot(at=t0s[k] + offset)
        sc.read(cnt_lane, at=cycle + 1)
        sc.read(reg.COUNTER_ADDR["events"], at=cycle + 4)

    # LANE_SKEW AROUND T0+90
    skew = reg.ADDR_LANE_SKEW
    for k, offset in ((20, 89), (21, 90), (22, 91)):
        sc.read(skew, at=t0s[k] + offset)
        sc.read(skew + 4 * (nl - 1), at=t0s[k] + offset + 3)

    sc.finish(t0s[-1])
    sc.settle_accesses()
    if sc.moved:
        raise ValueError(f"the port case moved accesses off their cycles: {sc.moved[:4]}")


# LONG LEADS
# The specification puts no bound on the cycles between the two channels of a write

def long_leads_case(sc, count):
    """Writes whose channels come 65, 100, 300 and 1,000 cycles apart in both orders, across
    slots, a commit's T0 and copy, LANE_ENABLE sampling and a reset, with reads of the written
    register and STATUS all through each lead. The write acts only when its later channel is
    taken, so every read before that returns the old value, a shadow write answers after the
    pending bit of its act cycle, and a channel taken alone before a reset is forgotten."""
    addr = reg.SETTING_ADDR
    status = reg.ADDR_STATUS
    seed = addr["seed_thr"]
    length = 4
    table = reg.cal_addr(2, 5)

    def split(address, data, lead, first, early=0, stall=0):
        """Write whose first channel is taken at first and its other one lead cycles later."""
        act = first + 1 + abs(lead)
        sc.write(address, data, at=act, lead=lead, early=early, stall=stall)
        return act

    def sample(targets, start, stop, every):
        """Reads of the targets in turn from start, every few cycles, the last one three
        cycles or more before stop."""
        cycle = max(start, sc.read_free)
        turn = 0
        while cycle + 3 <= stop:
            sc.read(targets[turn % len(targets)], at=cycle)
            turn += 1
            cycle += every

    def watch(targets, first, act, every):
        """Reads from the cycle after the first channel is taken, then at the act cycle, which
        still returns the old value, and three cycles later."""
        sample(targets, first + 1, act, every)
        sc.read(targets[0], at=act)
        sc.read(targets[0], at=act + 3)

    def cut(address, data, lead, first):
        """Write with only its first channel taken at first, and rst_n low from the cycle in
        which it would have acted."""
        line = first + 1 + abs(lead)
        sc.records.append(Write(line, address, data, 0xF, CUT, lead=lead))
        record = Reset(line, length)
        sc.records.append(record)
        sc.write_free = max(sc.write_free, record.first_act)
        sc.read_free = max(sc.read_free, record.first_act)
        return record.first_act

    # BEFORE THE LOCK
    # AW of a seed threshold write is taken alone and the reset comes 1,000 cycles later. A
    # design that kept the address would write the next W, with the neighbour threshold's
    # data, into the seed threshold.
    first = sc.write_free - 1
    sample([status, seed], first + 1, first + 1001, 97)
    ready = cut(seed, 4000, 1000, first)
    sc.write(addr["nbr_thr"], 11, at=ready + 2, lead=-2)
    sc.read(seed, at=ready)
    sc.read(addr["nbr_thr"], at=ready + 3)
    sc.read(seed, at=ready + 6)

    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 2600)

    def t0(i):
        return first_h + 1 + SLOT_CYCLES * i

    def slot_from(cycle):
        """First slot whose T0 is at or after cycle."""
        return max(0, -(-(cycle - first_h - 1) // SLOT_CYCLES))

    # ACROSS A T0
    first = t0(1) + 40
    act = split(addr["ht_thr"], 0x0155, 65, first)
    watch([addr["ht_thr"], status], first, act, 20)

    # PRESENTED EARLY
    # W waits 100 cycles behind a response that BREADY holds, then AW comes 65 cycles later
    held = sc.write(addr["jet_thr"], 230, at=t0(slot_from(sc.write_free)) + 10, stall=120)
    opened = held + 2 + 120
    act = split(addr["nbr_thr"], 9, -65, opened, early=100)
    watch([addr["nbr_thr"], addr["jet_thr"]], opened, act, 25)

    # WHILE A COMMIT IS PENDING
    # Both writes start while the pending bit is set. The one acting before the applying T0
    # is refused, and the one acting after the copy is taken into the shadow table only.
    commit = sc.commit(at=t0(slot_from(sc.write_free + 85)) - 85)
    first = commit + 2
    act = split(table, 0x00000180, 65, first)
    watch([table, status], first, act, 15)
    commit = sc.commit(at=t0(slot_from(sc.write_free + 20) + 1) - 20)
    first = commit + 2
    act = split(table, 0x00000180, -100, first)
    watch([table, status], first, act, 12)

    # A SPLIT COMMIT
    # W of the commit is taken 300 cycles before AW. STATUS shows no pending bit until the act
    # cycle, and the raised seed threshold and the table entry apply from the next T0 only.
    first = t0(slot_from(sc.write_free)) + 30
    act = split(seed, SEED_HIGH, 100, first)
    watch([seed, status], first, act, 19)
    act = t0(slot_from(sc.write_free + 301)) + 10
    split(reg.ADDR_CTRL, reg.CTRL_COMMIT, -300, act - 301)
    watch([status, seed], act - 301, act, 30)

    # LANE_ENABLE ACROSS ITS SAMPLING
    # Lane 1 is disabled by a write acting at T0-1 and enabled again by one acting at T0+2,
    # so the slots from the first of those T0s to the second see the lane off
    gone = sc.build.lane_mask & ~(1 << 1)
    off = slot_from(sc.write_free + 302)
    act = t0(off) - 1
    split(reg.ADDR_LANE_ENABLE, gone, 300, act - 301)
    watch([reg.ADDR_LANE_ENABLE, status], act - 301, act, 40)
    on = slot_from(sc.write_free + 1001)
    act = t0(on) + 2
    split(reg.ADDR_LANE_ENABLE, sc.build.lane_mask, -1000, act - 1001)
    watch([reg.ADDR_LANE_ENABLE, status, seed], act - 1001, act, 45)

    # A THOUSAND CYCLES TO A SHADOW REGISTER
    first = sc.write_free + 10
    act = split(seed, 40, 1000, first)
    watch([seed, status, table], first, act, 50)
    commit = sc.commit(at=act + 6)
    sc.read(status, at=commit + 3)

    # RESET BETWEEN THE CHANNELS IN TRAFFIC
    # W of a commit is taken alone, and rst_n falls 300 cycles later. A design that kept the
    # data would complete the next AW with it.
    first = t0(slot_from(commit + 1)) + COMMIT_LATEST + 20
    low = first + 301
    sample([status, seed], first + 1, low, 29)
    ready = cut(reg.ADDR_CTRL, reg.CTRL_COMMIT, -300, first)
    sc.write(seed, 45, at=ready + 1, lead=1)
    sc.read(seed, at=ready)
    sc.read(status, at=ready + 3)
    sc.read(seed, at=ready + 6)
    sc.commit(at=ready + 8)

    # SLOTS
    free = low + length + RESET_SYNC_CYCLES
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    relock = next((h for h in hcycles if h - free >= QUIET_CYCLES), None)
    if relock is None or hcycles[-1] < relock + 3 * SLOT_CYCLES:
        raise ValueError("the long lead case needs more slots")
    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i))
        sc.intended[h + 1] = (1 << 1) if off <= i <= on else 0
    sc.locks = [first_h, relock]
    sc.finish(hcycles[-1] + 1)


# RESETS INSIDE A LEAD
# A reset frees the write side wherever it falls in a lead, so the next write comes as the
# readies open, long before the act cycle planned for the cut one

def lead_resets_case(sc, count):
    """Writes with AW or W taken alone and rst_n falling in the cycle after, halfway through
    the planned lead or three cycles before the planned act cycle, for leads of 65, 300 and
    1,000 cycles. Every reset falls in traffic, 20 beats into a frame. The first write after it
    is taken as the readies open with its channels in the other order, and the next one has
    them in the order of the cut write. Reads show the cut register at its reset value, and the
    block locks again and sends its frames."""
    addr = reg.SETTING_ADDR
    status = reg.ADDR_STATUS
    length = 4
    latency = sc.build.latency
    gone = sc.build.lane_mask & ~(1 << 2)

    # Cut register and data, planned lead, cycles from the taken channel to rst_n low, and the
    # register of the first write after the reset
    plan = (
        (reg.ADDR_LANE_ENABLE, gone, 1000, 1, addr["nbr_thr"]),
        (addr["seed_thr"], 4000, -1000, 500, addr["jet_thr"]),
        (reg.ADDR_CTRL, reg.CTRL_COMMIT, 300, 298, addr["seed_thr"]),
        (reg.cal_addr(3, 7), 0x7FFF0200, -65, 1, addr["pu_cut"]),
        (addr["nbr_thr"], 4000, 65, 33, addr["ht_thr"]),
        (reg.ADDR_CTRL, reg.CTRL_RESYNC, -300, 298, reg.ADDR_LANE_ENABLE),
    )

    first_h = sc.setup(sc.options)
    bcid = sc.options.get("lock_bcid", 2900)
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 1)]
    for i, h in enumerate(hcycles):
        sc.frame(h, sc.next_bcid(bcid, i))
        sc.intended[h + 1] = 0
    locks = [first_h]

    for number, (address, data, lead, hold, following) in enumerate(plan):
        # The reset cuts the frame of the second slot after the lock, or a later one when the
        # write side is still busy
        slot = hcycles.index(locks[-1]) + 2
        while slot < count and hcycles[slot] + 1 + latency + 20 - hold < sc.write_free - 1:
            slot += 1
        if slot >= count:
            raise ValueError("the lead reset case needs more slots")
        low = hcycles[slot] + 1 + latency + 20
        first = low - hold
        for turn, cycle in enumerate(range(max(first + 1, sc.read_free), low - 2, 41)):
            sc.read((address, status)[turn % 2], at=cycle)
        sc.records.append(Write(first + 1 + abs(lead), address, data, 0xF, CUT, lead=lead))
        record = Reset(low, length)
        sc.records.append(record)
        ready = record.first_act
        sc.write_free = max(sc.write_free, ready)
        sc.read_free = max(sc.read_free, ready)

        # AFTER THE RESET
        # A design that kept the taken channel would pair it with the other channel of the
        # first write, or hold off the same channel of the second
        value = sc.build.lane_mask if following == reg.ADDR_LANE_ENABLE else 0x40 + number
        other = 2 if lead < 0 else -2
        sc.read(address, at=ready)
        sc.write(following, value, at=ready + 2, lead=other)
        sc.read(following, at=ready + 3)
        sc.write(ADDR_SPY_MATCH, 0x100 * number + 0x21, at=ready + 7, lead=-other)
        sc.read(status, at=ready + 6)
        sc.read(ADDR_SPY_MATCH, at=ready + 9)
        sc.read(address, at=ready + 12)

        free = low + length + RESET_SYNC_CYCLES
        relock = next((h for h in hcycles if h - free >= QUIET_CYCLES), None)
        if relock is None:
            raise ValueError("the lead reset case needs more slots")
        locks.append(relock)

    # The frames of the first three slots after the last lock are sent whole
    if hcycles.index(locks[-1]) + 3 != count:
        raise ValueError(f"the lead reset case takes {hcycles.index(locks[-1]) + 3} events")
    sc.locks = locks
    sc.finish(hcycles[-1] + 1)


# LEADS INTO THE CLEARING OF A COMMIT
# A write with one channel taken while the pending bit is set acts where the bit may be
# clearing. Its answer is decided in its act cycle alone, so it pairs with the STATUS read
# of that cycle like a write with both channels together.

def lead_pairs_case(sc, count):
    """Shadow writes whose first channel is taken right after a commit, while its pending bit
    is set, and whose second comes 65 to 115 cycles later. They act from the cycle before the
    applying T0 to the cycle after the latest end of the copy, with AW first at T0-1 and every
    third cycle from T0+1, and with W first at T0, T0+30 and every third cycle from T0+2. Each
    acts beside a STATUS read, and one acting where the bit may be clearing must be refused
    exactly when that read shows it set. Two COMMIT chains start the same way, one for each
    order, and STATUS after each shows the bit set again. The seed threshold flips at every
    commit, and the boundary check pins each change."""
    addr = reg.SETTING_ADDR
    status = reg.ADDR_STATUS
    seed = addr["seed_thr"]
    table = reg.cal_addr(4, 9)
    leads = (65, 80, 100, 115)

    # Act cycle from the applying T0, order of the channels (AW first when positive) and
    # kind of write
    aw_first = [-1] + list(range(1, COMMIT_LATEST + 2, 3))
    w_first = [0] + list(range(2, COMMIT_LATEST, 3)) + [COMMIT_LATEST]
    plan = [(offset, 1, ("seed", "table")[n % 2]) for n, offset in enumerate(aw_first)]
    plan += [(offset, -1, ("table", "seed")[n % 2]) for n, offset in enumerate(w_first)]
    plan += [(3, 1, "commit"), (6, -1, "commit")]
    plan.sort(key=lambda item: (item[0], -item[1]))

    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 700))
    for t0 in t0s:
        sc.intended[t0] = 0
    value = SEED_HIGH
    sc.setting("seed_thr", value, at=t0s[0] + 10)
    k = 1
    for number, (offset, sign, kind) in enumerate(plan):
        lead = min(leads[number % len(leads)], offset + 86)

        # The commit's response is taken in the cycle after it acts, and the first channel of
        # the write in the next
        while k < len(t0s) and t0s[k] + offset - 3 - lead < max(sc.write_free, t0s[k - 1] + 1):
            k += 1
        if k + 3 >= len(t0s):
            raise ValueError("the lead pair case needs more slots")
        act = t0s[k] + offset
        commit = sc.commit(at=act - 3 - lead)
        cycle = max(commit + 1, sc.read_free)
        while cycle + 3 <= act:
            sc.read(status, at=cycle)
            cycle += 17
        sc.read(status, at=act)
        if kind == "commit":
            sc.write(reg.ADDR_CTRL, reg.CTRL_COMMIT, at=act, lead=sign * lead)
            cycle = act
            while cycle <= t0s[k] + COMMIT_LATEST:
                cycle += 3
                sc.commit(at=cycle)
                sc.read(status, at=cycle)

            # One of the chain was taken, so its commit is pending up to the next T0 at least
            # and a shadow write is refused
            sc.read(status, at=cycle + 3)
            sc.setting("nbr_thr", 4000, at=cycle + 3)
            k += 1
        else:
            target = seed if kind == "seed" else table
            sc.write(target, 4000 + offset if kind == "seed" else 0x00FF0000 | 0x200 + offset,
                     at=act, lead=sign * lead)
            cycle = max(act + 3, t0s[k] + COMMIT_LATEST + 1)
            if kind == "table":
                sc.write(table, 0x100, at=cycle)
                sc.read(table, at=cycle + 1)
                cycle += 3
        value = 40 if value == SEED_HIGH else SEED_HIGH
        cycle = sc.setting("seed_thr", value, at=max(cycle, t0s[k] + COMMIT_LATEST + 1))
        sc.read(seed, at=cycle + 1)
        k += 1
    sc.finish(t0s[-1])


AXI_PORT_CASES = {
    "axi_port": axi_port_case,
    "long_leads": long_leads_case,
    "lead_resets": lead_resets_case,
    "lead_pairs": lead_pairs_case,
}
