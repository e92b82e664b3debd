from . import registers as reg
from .build import RESET_SYNC_CYCLES, SLOT_CYCLES
from .spy import ADDR_SPY_CTRL, ADDR_SPY_MATCH, ADDR_SPY_STATUS, READ_OUT
from .stimulus import CUT, PAIRED, UNCHECKED, Backpressure, LaneMod, Read, Reset, Write

MODE_CRC = 1
SEED_HIGH = 8000  # no seed in the showers, so the frame shows which set an event used
CRC_LANE = 2
LONG_HOLD = 240


def paired_write(sc, addr, data, at):
    """A shadow write or COMMIT while the pending bit may be clearing, with its STATUS read."""
    cycle = sc.write(addr, data, at=at)
    sc.records[-1].resp = PAIRED
    sc.read(reg.ADDR_STATUS, at=cycle)
    return cycle


def port_meets_case(sc, count):
    """Writes and reads that act in one cycle on one address or one table, commits next to
    table writes, snapshots in the cycle a counter steps, and responses held for whole slots
    while commits and traffic go on."""
    if count < 16:
        raise ValueError("the port meeting case needs 16 events")
    addr = reg.SETTING_ADDR

    def meet(write_addr, data, reads, strb=0xF):
        cycle = sc.write(write_addr, data, strb, at=max(sc.write_free, sc.read_free))
        for number, read_addr in enumerate(reads):
            sc.read(read_addr, at=cycle + 3 * number)

    # ONE TABLE BEFORE THE LOCK
    # The read acting with a write sees the value before it, also beside it in the same table
    meet(reg.cal_addr(1, 2), 0x00AB0155, [reg.cal_addr(1, 2)] * 2, strb=0x3)
    meet(reg.cal_addr(1, 3), 0xFFF00120, [reg.cal_addr(1, 4), reg.cal_addr(1, 3)])
    meet(reg.mask_addr(5, False), 0x0000F00F, [reg.mask_addr(5, False), reg.mask_addr(5, True),
                                               reg.mask_addr(5, False)], strb=0x1)
    meet(ADDR_SPY_MATCH, 0x00010ABC, [ADDR_SPY_MATCH] * 2)
    meet(reg.ADDR_LANE_ENABLE, sc.build.lane_mask, [reg.ADDR_LANE_ENABLE])

    # BOTH SIDES HELD OFF INTO ONE ACT CYCLE
    # Each side presents its access while its last response waits, and both are taken in the
    # cycle after those responses, so the read of the written setting meets the write
    c = max(sc.write_free, sc.read_free) + 8
    sc.write(addr["ht_thr"], 0x0101, at=c - 8, stall=5)
    sc.read(addr["jet_thr"], at=c - 6, stall=3)
    sc.write(addr["jet_thr"], 0x0155, at=c, early=4)
    sc.read(addr["jet_thr"], at=c, early=2)
    sc.read(addr["jet_thr"], at=c + 3)
    sc.read(addr["ht_thr"], at=c + 6)

    # COMMIT BEFORE THE LOCK
    # It acts at once and may clear in any of the next four cycles, so the shadow write at the
    # earliest next write cycle is paired and repeats the value the register holds
    c = sc.commit(at=max(sc.write_free, sc.read_free))
    sc.read(reg.ADDR_STATUS, at=c)
    paired_write(sc, addr["seed_thr"], 40, c + 3)
    sc.read(addr["seed_thr"], at=c + 6)
    sc.read(reg.cal_addr(1, 3), at=c + 9)

    first_h = sc.setup(sc.options)

    def mods(i):
        return [LaneMod(CRC_LANE, 0, MODE_CRC, 0x10)] if i in (6, 13) else []

    t0s, _ = sc.stream(first_h, count, 2100, mods=mods)
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = 1 << CRC_LANE if i in (6, 13) else 0
    latency = sc.build.latency

    # TABLE WRITE THEN COMMIT
    # The commit follows the table write at the earliest cycle and must carry it. A table write
    # and a read of the same entry at the next free cycle meet the pending bit.
    t0 = t0s[1]
    sc.setting("seed_thr", SEED_HIGH, at=t0 + 20)
    w = sc.write(reg.cal_addr(3, 0), 0x00000180, at=t0 + 23)
    c = sc.commit(at=w + 3)
    sc.read(reg.cal_addr(3, 0), at=c)
    sc.write(reg.cal_addr(3, 1), 0x00000080, at=c + 3)
    sc.read(reg.cal_addr(3, 1), at=c + 3)
    sc.read(reg.ADDR_STATUS, at=c + 6)
    sc.read(reg.cal_addr(3, 1), at=c + 9)

    # COMMIT IN THE CYCLE BEFORE T0
    # It applies at that T0. The shadow write at the next write cycle falls where the bit may
    # be clearing and is paired, and the one after the copy's latest end is accepted.
    t0 = t0s[3]
    sc.setting("seed_thr", 40, at=t0 - 30)
    sc.write(reg.cal_addr(3, 0), 0x00000100, at=t0 - 27)
    c = sc.commit(at=t0 - 1)
    sc.read(reg.ADDR_STATUS, at=c)
    sc.read(reg.ADDR_STATUS, at=c + 3)
    paired_write(sc, addr["nbr_thr"], 8, c + 6)
    sc.setting("nbr_thr", 7, at=t0 + 31)
    sc.read(addr["nbr_thr"], at=t0 + 31)
    sc.read(addr["nbr_thr"], at=t0 + 34)
    sc.setting("nbr_thr", 8, at=t0 + 40)
    sc.commit(at=t0 + 43)

    # TABLE READ HELD ACROSS A WRITE, A COMMIT AND THE COPY
    # The response must keep the word of its act cycle while the entry is written and the
    # tables are copied for the next slot
    t0 = t0s[4]
    held = sc.read(reg.cal_addr(3, 1), at=t0 + 37, stall=150)
    sc.write(reg.cal_addr(3, 1), 0x00030120, at=t0 + 40)
    sc.commit(at=t0 + 43)
    sc.read(reg.cal_addr(3, 1), at=held + 153)

    # SPLIT WRITE ACROSS A T0
    # W is taken 64 cycles before AW, and a read of the setting meets the write's act cycle
    c = t0s[8] + 40
    sc.write(addr["ht_thr"], 0x0150, at=c, lead=-64)
    sc.read(addr["ht_thr"], at=c)
    sc.read(addr["ht_thr"], at=c + 3)

    # LANE_ENABLE WRITTEN AND READ AT A T0
    # The write is seen from the next sampling cycle, and the read acting with it sees the old
    # value
    t0 = t0s[9]
    gone = sc.build.lane_mask & ~(1 << 1)
    sc.write(reg.ADDR_LANE_ENABLE, gone, at=t0)
    sc.read(reg.ADDR_LANE_ENABLE, at=t0)
    sc.write(reg.ADDR_LANE_ENABLE, sc.build.lane_mask, at=t0s[10] + 1)
    sc.read(reg.ADDR_LANE_ENABLE, at=t0s[10] + 1)
    sc.intended[t0s[10]] = 1 << 1

    # SNAPSHOTS IN THE CYCLE A COUNTER STEPS
    # The release of frame 0 meets T0+90 of slot 6, whose lane 2 fails. A snapshot in that
    # cycle leaves both counts out, and a counter read acting with it returns the snapshot
    # before. The snapshot at the next write cycle takes them, and one in the cycle after the
    # release of frame 8 takes that release.
    release = t0s[0] + latency
    if release != t0s[6] + SLOT_CYCLES:
        raise ValueError("the release of frame 0 must meet T0+90 of slot 6")
    cnt_lane = reg.ADDR_CNT_LANE_ERR + 8 * CRC_LANE
    sc.snapshot(at=release - 6)
    sc.snapshot(at=release - 3)
    sc.snapshot(at=release)
    sc.read(reg.COUNTER_ADDR["events"], at=release)
    sc.read(cnt_lane, at=release + 3)
    sc.snapshot(at=release + 3)
    sc.read(reg.COUNTER_ADDR["events"], at=release + 6)
    sc.read(cnt_lane, at=release + 9)
    sc.read(reg.COUNTER_ADDR["clusters"], at=release + 12)

    # RESPONSES HELD FOR WHOLE SLOTS
    # A read of a setting is held across its shadow write, a commit, the applying T0 and the
    # copy, while the commit's own response waits with BREADY low. The next read is presented
    # while the first still waits.
    t0 = t0s[11]
    held = sc.read(addr["pu_cut"], at=t0 + 5, stall=LONG_HOLD)
    sc.setting("pu_cut", 18, at=t0 + 8)
    c = sc.commit(at=t0 + 11)
    sc.records[-1].stall = LONG_HOLD
    sc.write_free = c + 3 + LONG_HOLD
    sc.read(addr["pu_cut"], at=held + 3 + LONG_HOLD, early=60)
    sc.read(reg.ADDR_STATUS, at=held + 6 + LONG_HOLD, stall=SLOT_CYCLES)
    sc.setting("pu_cut", 16, at=c + 3 + LONG_HOLD)
    sc.read(addr["pu_cut"], at=held + 9 + LONG_HOLD + SLOT_CYCLES)
    sc.commit(at=c + 6 + LONG_HOLD)
    sc.records[-1].stall = SLOT_CYCLES

    release = t0s[8] + latency
    sc.snapshot(at=release + 1)
    sc.read(reg.COUNTER_ADDR["events"], at=release + 1)
    sc.read(reg.COUNTER_ADDR["events"], at=release + 4)

    sc.finish(t0s[-1])
    sc.settle_accesses()
    if sc.moved:
        raise ValueError(f"the port meeting case moved accesses off their cycles: {sc.moved[:4]}")


def reset_edges_case(sc, count):
    """Resets of one, two and five cycles that meet accesses: a response due in the cycle rst_n
    falls, a write accepted whole or by one channel before it, and accesses raised in the last
    cycle of the internal reset or the cycle after it."""
    if count < 10:
        raise ValueError("the reset edge case needs 10 events")
    addr = reg.SETTING_ADDR

    def opened(low, length):
        return low + length + RESET_SYNC_CYCLES + 1

    def after_reset(low, length, value, lead=0):
        """The write raised in the last cycle of the internal reset and the read in the cycle
        after it, then read-backs of what the reset restored. A split write takes its earlier
        channel when the readies open and its later one lead cycles on."""
        first = opened(low, length) + 1
        early = 1 if lead < 0 else 2
        sc.records.append(Write(first + abs(lead), addr["jet_thr"], value, lead=lead,
                                early=early))
        sc.records.append(Read(first, addr["seed_thr"], early=1))
        sc.write_free = first + abs(lead) + 3
        sc.read_free = first + 3
        sc.read(addr["jet_thr"])
        sc.read(addr["nbr_thr"])
        sc.write(ADDR_SPY_CTRL, READ_OUT)
        sc.read(ADDR_SPY_STATUS)
        sc.read(ADDR_SPY_MATCH)
        return first

    # RESPONSE DUE AS RST_N FALLS
    # Both accesses act in the cycle before rst_n falls, so their responses never show
    low = sc.write_free + 6
    sc.setting("seed_thr", 55, at=low - 6)
    sc.setting("nbr_thr", 11, at=low - 1)
    sc.read(addr["seed_thr"], at=low - 1)
    sc.records.append(Reset(low, 1))
    after_reset(low, 1, 0x1234)

    # WRITE ACCEPTED WHOLE BEFORE RST_N FALLS
    # A read acting two cycles before has its response withdrawn one cycle after it rose
    low = max(sc.write_free, sc.read_free) + 6
    sc.write(ADDR_SPY_MATCH, 0x00010123, at=low - 4)
    sc.records.append(Write(low, addr["seed_thr"], 77, 0xF, CUT))
    sc.read(addr["seed_thr"], at=low - 2, stall=4)
    sc.records.append(Reset(low, 2))
    after_reset(low, 2, 0x0222, lead=-1)

    # RST_N FALLING AGAIN
    # After one cycle high, in the last cycle of the first internal reset, in the cycle after it
    # where the readies are still low, and in the cycle they would first be high. The readies
    # open only after the second internal reset.
    for length, gap, value in ((1, 2, 0x0666), (1, 3, 0x0777), (2, 5, 0x0888)):
        low = max(sc.write_free, sc.read_free) + 6
        if gap == 2:
            # A write and a read accepted together in the cycle before rst_n falls never act
            sc.records.append(Write(low, addr["nbr_thr"], 0x0013, 0xF, CUT))
            sc.records.append(Read(low, addr["seed_thr"], UNCHECKED, CUT))
        sc.records.append(Reset(low, length))
        sc.records.append(Reset(low + gap, 1))
        after_reset(low + gap, 1, value)

    first_h = sc.setup(sc.options)
    bcid = 600
    hcycles = [first_h + SLOT_CYCLES * i for i in range(count + 8)]
    for h in hcycles:
        sc.frame(h, bcid)
        sc.intended[h + 1] = 0
        bcid = sc.next_bcid(bcid)

    # RESET IN TRAFFIC
    # rst_n falls while frame 0 is held on the stream by TREADY low, one write channel has been
    # taken and a read response waits. A commit in the first cycle after the readies open acts
    # at once.
    release = hcycles[1] + 1 + sc.build.latency
    low = release + 20
    sc.records.append(Backpressure(low - 3, 6))
    sc.records.append(Write(low + 1, addr["ht_thr"], 0x0333, 0xF, CUT, lead=2))
    sc.read(reg.ADDR_STATUS, at=low - 3, stall=6)
    sc.records.append(Reset(low, 5))
    sc.write_free = low + 2
    first = after_reset(low, 5, 0x0444)
    sc.commit(at=sc.write_free)
    sc.read(reg.ADDR_STATUS, at=first + 3 * 6)
    sc.snapshot(at=sc.write_free)
    sc.read(reg.COUNTER_ADDR["events"], at=sc.read_free + 1)
    sc.read(reg.ADDR_LANE_SKEW)

    # RESET OF ONE CYCLE JUST BEFORE A HEADER
    # The header in the last cycle of the internal reset is ignored, and the quiet count starts
    # in the cycle after it
    h = next(c for c in hcycles if c > sc.write_free + 40 + SLOT_CYCLES * 2)
    low = h - RESET_SYNC_CYCLES
    sc.records.append(Reset(low, 1))
    after_reset(low, 1, 0x0555, lead=2)

    last = hcycles[-1] + 1
    sc.finish(last)
    sc.settle_accesses()
    if sc.moved or sc.after_reset:
        raise ValueError(f"the reset edge case moved accesses: {sc.moved[:4]},"
                         f" {sc.after_reset} after a reset")


PORT_MEET_CASES = {
    "port_meets": port_meets_case,
    "reset_edges": reset_edges_case,
}
