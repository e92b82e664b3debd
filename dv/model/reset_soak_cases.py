from . import registers as reg
from .build import FRAME_BEATS, FRAME_WORDS, QUIET_CYCLES, RESET_SYNC_CYCLES, SLOT_CYCLES, \
    WINDOW_CYCLES
from .spy import ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_STATUS, ARM, FIRST_WORD_LATEST, \
    OUT_WORDS, READ_IN, READ_OUT
from .stimulus import Backpressure, LaneMod, Reset

SETTLE = 3  # cycles from an access's act cycle until its response is surely taken


# RESETS AT RANDOM POINTS

class Segment:
    """Accesses of one run between resets, kept only where they end before the next reset."""

    def __init__(self, sc, start, stop, cut):
        self.sc = sc
        self.write_at = start
        self.read_at = start
        self.stop = stop
        self.cut = cut  # a reset at stop may cut a readout, otherwise it must end before

    def write(self, addr, data, at=None, words=0):
        """A write, or a readout command whose packet of words must end clear of the reset."""
        at = max(self.write_at, at or 0)
        end = at + FIRST_WORD_LATEST + words + 1
        clear = self.stop < at + words - 1 if self.cut else self.stop > end
        if at + SETTLE < self.stop and (not words or clear or self.cut and self.stop > end):
            self.sc.write(addr, data, at=at)
            self.write_at = at + 3
            return at
        return None

    def read(self, addr, at=None):
        at = max(self.read_at, at or 0)
        if at + SETTLE < self.stop:
            self.sc.read(addr, at=at)
            self.read_at = at + 3
            return at
        return None


def reset_soak_case(sc, count):
    """Runs of one to nine slots, each ended by a reset at a random cycle: in a lock attempt,
    inside lane frames, while frames wait in the output FIFO or leave it, in a spy capture or
    readout, and with settings, tables and a mask committed. After each reset the settings,
    tables, counters, lane enables and the spy must be back at their reset values, and the lock
    is searched again from 32 quiet cycles after the internal reset."""
    rng = sc.rng
    latency = sc.build.latency
    nl = sc.build.num_lanes
    ne = sc.build.num_eta
    words_in = 1 + FRAME_WORDS * nl
    first = next(r for r in sc.records if isinstance(r, Reset))
    free = first.cycle + first.length + RESET_SYNC_CYCLES
    access = first.first_act
    upstream_free = free
    t0s = []
    locks = []
    last_run = False
    while not last_run:
        slots = int(rng.integers(1, 10))
        last_run = len(t0s) + slots >= count
        if last_run:
            slots = count - len(t0s)
        lock_h = max(free + QUIET_CYCLES + int(rng.integers(0, 30)), upstream_free,
                     access + 40)
        run_t0 = [lock_h + 1 + SLOT_CYCLES * (k + 1) for k in range(slots)]
        if last_run:
            stop = run_t0[-1] + latency - 20
        else:
            stop = int(rng.integers(lock_h + 5, run_t0[-1] + latency + 100))
        seg = Segment(sc, access, stop, not last_run)

        # Reset values, then settings, calibration and a mask row
        seg.read(reg.SETTING_ADDR["seed_thr"])
        seg.read(reg.ADDR_LANE_ENABLE)
        seg.read(ADDR_SPY_STATUS)
        seg.read(ADDR_SPY_EVENT)
        seg.read(reg.COUNTER_ADDR["events"])
        seg.read(reg.cal_addr(int(rng.integers(ne)), 0))
        if rng.random() < 0.7:
            seg.write(reg.SETTING_ADDR["seed_thr"], int(rng.integers(30, 90)))
            seg.write(reg.SETTING_ADDR["pu_cut"], int(rng.integers(8, 40)))
            seg.write(reg.SETTING_ADDR["jet_thr"], int(rng.integers(80, 300)))
            for _ in range(3):
                gain = int(rng.integers(0x80, 0x180))
                offset = int(rng.integers(-20, 21)) & 0xFFFF
                seg.write(reg.cal_addr(int(rng.integers(ne)), int(rng.integers(2))),
                          gain | offset << 16)
            seg.write(reg.mask_addr(int(rng.integers(72)), False),
                      int(rng.integers(1 << min(ne, 31))))
            seg.write(reg.ADDR_CTRL, reg.CTRL_COMMIT)
        if seg.write_at > lock_h - 10 or seg.read_at > lock_h - 10:
            raise ValueError("the settings of a run reach its lock")

        # Lock and slots, the frames that start before the reset
        skews = [int(rng.integers(0, WINDOW_CYCLES)) if rng.random() < 0.3 else 0
                 for _ in range(nl)]
        skews[int(rng.integers(nl))] = 0
        crossing = int(rng.integers(4096))
        sc.frame(lock_h, crossing, mods=[LaneMod(k, skews[k], 0, 0) for k in range(nl)])
        locks.append(lock_h)
        upstream_free = lock_h + SLOT_CYCLES
        for t0 in run_t0:
            if t0 - 1 >= stop and not last_run:
                break
            crossing = sc.next_bcid(crossing)
            sc.frame(t0 - 1, crossing)
            sc.intended[t0] = 0
            upstream_free = t0 - 1 + SLOT_CYCLES
            if t0 + latency < stop or last_run:
                t0s.append(t0)

        # Spy capture of a random slot and its readouts, a burst of backpressure, counters
        if rng.random() < 0.7:
            spy = run_t0[int(rng.integers(slots))]
            seg.write(ADDR_SPY_CTRL, ARM, at=spy - int(rng.integers(2, 60)))
            at = seg.write(ADDR_SPY_CTRL, READ_IN, at=spy + SLOT_CYCLES + int(rng.integers(1, 40)),
                           words=words_in)
            if at is not None:
                seg.write_at = at + FIRST_WORD_LATEST + words_in + 2
                seg.read(ADDR_SPY_STATUS, at=at + int(rng.integers(2, words_in)))
            at = seg.write(ADDR_SPY_CTRL, READ_OUT,
                           at=spy + latency + 2 * FRAME_BEATS + int(rng.integers(0, 200)),
                           words=OUT_WORDS)
            if at is not None:
                seg.write_at = at + FIRST_WORD_LATEST + OUT_WORDS + 2
        if rng.random() < 0.5 and not last_run:
            release = run_t0[int(rng.integers(slots))] + latency
            sc.records.append(Backpressure(release + int(rng.integers(-20, 40)),
                                           int(rng.integers(1, 150))))
        snap = seg.write(reg.ADDR_CTRL, reg.CTRL_SNAPSHOT,
                         at=int(rng.integers(run_t0[0], max(run_t0[0], stop) + 1)))
        if snap is not None:
            seg.read(reg.COUNTER_ADDR["events"], at=snap + 1)
            seg.read(reg.COUNTER_ADDR["dropped"])
            seg.read(reg.COUNTER_ADDR["clusters"])
        seg.read(reg.ADDR_STATUS, at=int(rng.integers(lock_h, stop + 1)))

        if last_run:
            break
        length = int(rng.integers(1, 6))
        cut = Reset(stop, length)
        sc.records.append(cut)
        free = cut.cycle + cut.length + RESET_SYNC_CYCLES
        access = cut.first_act
        sc.step, sc.orbit = 9, 3564
    sc.locks = locks
    sc.finish(t0s[-1])


RESET_SOAK_CASES = {
    "reset_soak": reset_soak_case,
}
