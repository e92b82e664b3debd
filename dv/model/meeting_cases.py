from . import registers as reg
from .build import COMMIT_LATEST, FRAME_WORDS, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES
from .events import showers_event
from .link import MODE_CRC, MODE_DROP, MODE_GAP
from .spy import ADDR_SPY_CTRL, ADDR_SPY_STATUS, ARM, DISARM, READ_IN
from .stimulus import Backpressure, LaneMod, Reset


# READS BESIDE WRITES TO OTHER ADDRESSES

def read_before_write_case(sc, count):
    """A read accepted with a write in the same cycle returns the state before the write: a
    counter beside SNAPSHOT, STATUS beside COMMIT and RESYNC, SPY_STATUS beside ARM and
    READ_IN."""
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 2100))
    for t0 in t0s:
        sc.intended[t0] = 0
    if count < 10:
        raise ValueError("the read before write case needs at least 10 slots")
    events = reg.COUNTER_ADDR["events"]
    status = reg.ADDR_STATUS

    # Snapshots after three and after five releases
    first = t0s[2] + latency + 45
    sc.snapshot(at=first)
    sc.read(events, at=first + 1)
    second = t0s[4] + latency + 45
    sc.snapshot(at=second)
    sc.read(events, at=second)
    sc.read(events, at=second + 1)

    # COMMIT with no commit pending
    commit = t0s[5] + 30
    sc.setting("seed_thr", 70, at=commit - 4)
    sc.commit(at=commit)
    sc.read(status, at=commit)
    sc.read(status, at=commit + 1)

    # ARM, then READ_IN once the input buffer is captured
    arm = t0s[7] - 5
    sc.write(ADDR_SPY_CTRL, ARM, at=arm)
    sc.read(ADDR_SPY_STATUS, at=arm)
    sc.read(ADDR_SPY_STATUS, at=arm + 1)
    read_in = t0s[7] + SLOT_CYCLES + 5
    sc.write(ADDR_SPY_CTRL, READ_IN, at=read_in)
    sc.read(ADDR_SPY_STATUS, at=read_in)
    sc.read(ADDR_SPY_STATUS, at=read_in + 1)

    # RESYNC after the last driven T0, so no resync frame is released before the end
    resync = t0s[-1] + 20
    sc.write(reg.ADDR_CTRL, reg.CTRL_RESYNC, at=resync)
    sc.read(status, at=resync)
    sc.read(status, at=resync + 4)
    sc.finish(t0s[-1])


MEETING_CASES = {
    "read_before_write": read_before_write_case,
}
