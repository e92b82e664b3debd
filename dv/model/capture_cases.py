from . import registers as reg
from .build import FRAME_BEATS, SLOT_CYCLES
from .slots import clean_slots
from .spy import ADDR_SPY_CTRL, ADDR_SPY_STATUS, ARM, DISARM, FIRST_WORD_LATEST, OUT_WORDS, \
    READ_OUT
from .stimulus import Backpressure


# OUTPUT CAPTURE OF A HELD FRAME AT ITS LAST BEAT

# How the spy frame is held: TREADY low from its release, low inside it, or the frame queued
# behind the frame before, which TREADY holds back
HOLDS = ("release", "inside", "queued")

# What meets the last beat of the spy frame, and whether it acts in that cycle or the next
PROBES = [("status", 0), ("status", 1), ("read", 0), ("read", 1), ("disarm", 0),
          ("disarm", 1), ("arm", 0)]


def held_capture_case(sc, count):
    """The spy event's frame is held by TREADY, so its last beat leaves some cycles after
    T0 + L + 39. SPY_STATUS is read and READ_OUT or DISARM sent in the cycle of that beat, where
    the capture has not ended, and in the cycle after it, where OUT_CAPTURED is set. An ARM in
    the cycle of the beat drops the capture."""
    latency = sc.build.latency
    t0s = clean_slots(sc, count, 2600)
    slot = 2
    for number, (probe, offset) in enumerate(PROBES):
        hold = HOLDS[number % len(HOLDS)]
        t0 = t0s[slot]
        release = t0 + latency
        if hold == "release":
            stall = 5 + number
            sc.records.append(Backpressure(release, stall))
            last_beat = release + stall + FRAME_BEATS - 1
        elif hold == "inside":
            stall = 3 + number
            sc.records.append(Backpressure(release + 10 + number, stall))
            last_beat = release + stall + FRAME_BEATS - 1
        else:
            stall = 60 + number
            sc.records.append(Backpressure(release - SLOT_CYCLES, stall))
            last_beat = release - SLOT_CYCLES + stall + 2 * FRAME_BEATS - 1
        sc.write(ADDR_SPY_CTRL, ARM, at=t0 - 10)
        at = last_beat + offset
        if probe == "status":
            sc.read(ADDR_SPY_STATUS, at=at)
        elif probe == "read":
            sc.write(ADDR_SPY_CTRL, READ_OUT, at=at)
            sc.read(ADDR_SPY_STATUS, at=at + 2)
        else:
            sc.write(ADDR_SPY_CTRL, DISARM if probe == "disarm" else ARM, at=at)
            sc.read(ADDR_SPY_STATUS, at=at + 2)
        done = at + 3
        if probe != "read" or offset == 0:
            sc.write(ADDR_SPY_CTRL, READ_OUT, at=done)
        sc.read(ADDR_SPY_STATUS, at=done + 2)
        done += FIRST_WORD_LATEST + OUT_WORDS + 2
        if probe == "arm":
            # The ARM takes the next slot, and a DISARM ends it before the next probe
            sc.write(ADDR_SPY_CTRL, DISARM, at=done)
            done += 3
        slot = next(i for i, t in enumerate(t0s) if t - 10 > done)
        if slot + 1 >= len(t0s):
            raise ValueError("the held capture case needs more slots")
    sc.finish(t0s[-1])


CAPTURE_CASES = {
    "held_capture": held_capture_case,
}
