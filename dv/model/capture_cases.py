from .build import FRAME_BEATS, FRAME_WORDS, SLOT_CYCLES
from .link import MODE_CRC
from .slots import clean_slots
from .spy import ADDR_SPY_CTRL, ADDR_SPY_EVENT, ADDR_SPY_MATCH, ADDR_SPY_STATUS, ARM, DISARM, \
    DROP_FLAG_LATEST, FIRST_WORD_LATEST, OUT_WORDS, READ_IN, READ_OUT
from .stimulus import Backpressure, LaneMod, SpyBackpressure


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


# SPY COMMANDS AT RANDOM CYCLES

def spy_soak_case(sc, count):
    """Spy commands at random cycles over slots with late lanes and bad CRCs, bursts of output
    backpressure that hold and drop frames, and random spy TREADY: ARM with and without a
    crossing-ID match, DISARM, READ_IN, READ_OUT and refused pairs of command bits, with
    SPY_STATUS and SPY_EVENT reads. Commands stay clear of the cycles in which a readout may end
    and of those in which OUT_DROPPED may rise, which the specification leaves open."""
    rng = sc.rng
    nl = sc.build.num_lanes
    latency = sc.build.latency
    first_h = sc.setup(sc.options)
    crossing = sc.options.get("lock_bcid", 1700)
    sc.frame(first_h, crossing)
    t0s = []
    bcids = {}
    h = first_h
    for _ in range(count):
        h += SLOT_CYCLES
        crossing = sc.next_bcid(crossing)
        mods = []
        failed = 0
        for k in range(nl):
            draw = rng.random()
            if draw < 0.15:
                mods.append(LaneMod(k, int(rng.integers(0, 17)), 0, 0))
            elif draw < 0.2:
                mods.append(LaneMod(k, int(rng.integers(0, 17)), MODE_CRC, 0x10))
                failed |= 1 << k
        sc.frame(h, crossing, mods=mods)
        t0s.append(h + 1)
        bcids[h + 1] = crossing
        sc.intended[h + 1] = failed
    last = t0s[-1] + latency - 3 * SLOT_CYCLES
    end = t0s[-1] + latency  # the case ends some cycles after this release
    for t0 in t0s[::3]:
        if rng.random() < 0.5 and t0 + latency < last:
            sc.records.append(Backpressure(t0 + latency + int(rng.integers(-10, 40)),
                                           int(rng.integers(1, 200))))

    # Spy TREADY low for 1 to 15 cycles every 2 to 40 cycles
    low = set()
    n = t0s[0]
    while n < end - 40:
        n += int(rng.integers(2, 40))
        length = int(rng.integers(1, 16))
        sc.records.append(SpyBackpressure(n, length))
        low.update(range(n, n + length))
        n += length

    def packet_end(first, words):
        n = first
        while True:
            if n not in low:
                words -= 1
                if words == 0:
                    return n
            n += 1

    # A readout may end anywhere from its end with the first word one cycle after the command
    # to its end with the first word four cycles after it
    ends = []
    drops = [(t + latency + 1, t + latency + DROP_FLAG_LATEST) for t in t0s]

    def clear(at, windows):
        return all(not lo <= at <= hi for lo, hi in windows)

    def command(bits, at):
        """A spy command at the first cycle from at that is clear of the open cycles, and of
        the end of the case for a readout. Returns its cycle, or None where it is left out."""
        at = max(at, sc.write_free)
        while not (clear(at, ends) and clear(at, drops)):
            at += 1
        words = {READ_IN: 1 + FRAME_WORDS * nl, READ_OUT: OUT_WORDS}.get(bits)
        if words and packet_end(at + FIRST_WORD_LATEST, words) + 10 > end:
            return None
        sc.write(ADDR_SPY_CTRL, bits, at=at)
        if words:
            ends.append((packet_end(at + 1, words) - 1,
                         packet_end(at + FIRST_WORD_LATEST, words) + 1))
        return at

    def status(at):
        for addr in (ADDR_SPY_STATUS, ADDR_SPY_EVENT):
            sc.read(addr, at=max(at, sc.read_free))

    # Episodes: an ARM, perhaps on a crossing ID, an upset now and then, and readouts round the
    # ends of the two captures
    n = t0s[0] - 60
    pairs = (ARM | DISARM, READ_IN | READ_OUT, ARM | READ_IN, DISARM | READ_OUT)
    while n < last:
        n = max(n + int(rng.integers(3, 100)), sc.write_free)
        target = [t for t in t0s if t > n + 3]
        if not target:
            break
        wanted = None
        if rng.random() < 0.4:
            pick = target[int(rng.integers(min(3, len(target))))]
            crossing = bcids[pick] if rng.random() < 0.85 else int(rng.integers(4096))
            wanted = crossing
            sc.write(ADDR_SPY_MATCH, (1 << 16) | crossing, at=n)
            n += 3
        else:
            sc.write(ADDR_SPY_MATCH, int(rng.integers(1 << 16)), at=n)
            n += 3
        armed = command(ARM, n)
        if armed is None:
            break
        event = next((t for t in t0s if t > armed and wanted in (None, bcids[t])), None)
        if event is None:
            command(DISARM, armed + int(rng.integers(3, 300)))
            n = sc.write_free
            continue
        status(armed + int(rng.integers(1, 60)))
        if rng.random() < 0.25:
            upset = armed + int(rng.integers(1, latency + 120))
            command([DISARM, ARM, pairs[int(rng.integers(len(pairs)))]][int(rng.integers(3))],
                    upset)
        at = command(READ_IN, event + SLOT_CYCLES + int(rng.choice([-1, 0, 1, 2, 40, 300])))
        if at is None:
            break
        status(at + int(rng.integers(1, 200)))
        if rng.random() < 0.3:
            command(pairs[int(rng.integers(len(pairs)))], at + int(rng.integers(3, 100)))
        at = command(READ_OUT, event + latency + FRAME_BEATS + int(rng.choice([-1, 0, 1, 5, 200])))
        if at is None:
            break
        status(at + int(rng.integers(1, 60)))
        n = at + int(rng.integers(3, 200))
    sc.finish(t0s[-1])


CAPTURE_CASES = {
    "held_capture": held_capture_case,
    "spy_soak": spy_soak_case,
}
