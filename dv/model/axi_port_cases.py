from . import registers as reg
from .build import RESET_SYNC_CYCLES, SLOT_CYCLES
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


AXI_PORT_CASES = {
    "axi_port": axi_port_case,
}
