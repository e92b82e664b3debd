from dataclasses import dataclass, field

from .build import FRAME_BEATS, FRAME_WORDS, SLOT_CYCLES

ADDR_SPY_CTRL = 0x0300
ADDR_SPY_STATUS = 0x0304
ADDR_SPY_MATCH = 0x0308
ADDR_SPY_EVENT = 0x030C

ARM = 1
DISARM = 2
READ_IN = 4
READ_OUT = 8

MARKER_IN = 0x5A
MARKER_OUT = 0x5B
OUT_WORDS = 1 + 2 * FRAME_BEATS
FIRST_WORD_LATEST = 4  # cycles from the command to the first valid word, at most
DROP_FLAG_LATEST = 4  # OUT_DROPPED is set by T0+L+4
MATCH_BITS = 0x00010FFF
UNSURE_OUT = 2 * FRAME_BEATS  # margin some builders leave after the capture end of a held frame

OKAY = 0
SLVERR = 2


class SpyAmbiguity(Exception):
    """A spy command or read whose outcome depends on a cycle left open."""


@dataclass
class SpyPacket:
    cycle: int  # command cycle
    kind: str  # "in" or "out"
    words: list  # descriptor and, for the output buffer, the 80 frame words
    headers: list = field(default_factory=list)  # per lane, header cycle or -1
    cut: bool = False
    end_early: int = 0
    end_late: int = 0


class Window:
    """A bit that turns on somewhere in [early, late] and then stays on."""

    def __init__(self, early, late=None):
        self.early = early
        self.late = early if late is None else late

    def at(self, n):
        if n >= self.late:
            return True
        if n < self.early:
            return False
        return None


class Capture:
    def __init__(self, slot, headers, header_mask):
        self.slot = slot
        self.headers = headers
        self.header_mask = header_mask
        self.in_set = Window(slot.t0 + SLOT_CYCLES + 1)
        self.out_set = None  # Window once the frame has left
        self.out_dropped = None
        self.out_beats = None


class SpyModel:
    def __init__(self, build, timelines, tready):
        self.build = build
        self.timelines = timelines
        self.tready = tready
        self.packets = []
        self.reset()

    # RESET

    def reset(self, n=None):
        if n is not None and self.reading is not None:
            packet = self.reading
            running = self.reading_at(n)
            if running is None:
                raise SpyAmbiguity(f"reset at {n} may meet the end of the readout from "
                                   f"{packet.cycle}")
            if running:
                packet.cut = True
        self.armed = False
        self.arm_cycle = None
        self.match = 0
        self.armed_match = 0
        self.triggered = None  # Window
        self.capture = None
        self.kept_in = None  # Capture whose input buffer is readable
        self.kept_out = None
        self.dropped_flag = False
        self.event_value = 0
        self.event_old = 0
        self.event_at = None
        self.reading = None

    # SLOTS AND FRAMES

    def slot(self, slot, n):
        if not self.armed or self.capture is not None or slot.resync:
            return
        if n <= self.arm_cycle:
            return
        if self.armed_match >> 16 & 1 and slot.bcid != self.armed_match & 0xFFF:
            return
        headers = []
        mask = 0
        for k, timeline in enumerate(self.timelines):
            found = timeline.headers_between(n - 1, n + SLOT_CYCLES - 2)
            if found and found[0][0] <= n + 15:
                headers.append(found[0][0])
                mask |= 1 << k
            else:
                headers.append(-1)
        self.capture = Capture(slot, headers, mask)
        self.triggered = Window(n, n + 2)
        self.event_old = self.event_value
        self.event_value = (slot.seq & 0xFFFF) | (slot.bcid << 16)
        self.event_at = n

    def frame_sent(self, slot, n, beats):
        c = self.capture
        if c is None or c.slot is not slot:
            return
        c.out_beats = beats
        c.out_set = Window(n + 1)

    def frame_dropped(self, slot, n):
        c = self.capture
        if c is None or c.slot is not slot:
            return
        c.out_dropped = Window(n + 1, n + DROP_FLAG_LATEST)

    # STATE AS SEEN BY AN ACCESS AT CYCLE n

    def in_captured(self, n):
        if self.capture is not None:
            return self.capture.in_set.at(n)
        return self.kept_in is not None

    def out_captured(self, n):
        if self.capture is not None:
            if self.capture.out_set is None:
                return False
            return self.capture.out_set.at(n)
        return self.kept_out is not None

    def out_dropped(self, n):
        if self.capture is not None and self.capture.out_dropped is not None:
            return self.capture.out_dropped.at(n)
        return self.dropped_flag if self.capture is None else False

    def done(self, n):
        """Both captures over, so ARMED and TRIGGERED are clear."""
        if self.capture is None:
            return None if not self.armed else False
        in_done = self.capture.in_set.at(n)
        out_done = self.out_captured(n)
        dropped = self.out_dropped(n)
        out_any = True if (out_done or dropped) else (
            None if out_done is None or dropped is None else False)
        if in_done is False or out_any is False:
            return False
        if in_done is None or out_any is None:
            return None
        return True

    def settle(self, n):
        """Retire a capture whose end is certain before cycle n."""
        c = self.capture
        if c is None:
            return
        if self.done(n) is True:
            self.kept_in = c
            self.kept_out = c if c.out_set is not None else None
            self.dropped_flag = c.out_dropped is not None
            self.capture = None
            self.armed = False
            self.triggered = None

    def reading_at(self, n):
        p = self.reading
        if p is None:
            return False
        if n <= p.end_early:
            return True
        if n <= p.end_late:
            return None
        self.reading = None
        return False

    def status(self, n):
        self.settle(n)
        bits = []
        if self.capture is None:
            armed = self.armed
            triggered = False
        else:
            done = self.done(n)
            armed = None if done is None else not done
            triggered = self.triggered.at(n)
            if done is None:
                triggered = None
            elif done:
                triggered = False
        reading = self.reading_at(n)
        read_sel = None
        if reading:
            read_sel = self.reading.kind == "out"
        elif reading is False:
            read_sel = None
        bits = [armed, triggered, self.in_captured(n), self.out_captured(n),
                self.out_dropped(n), reading, read_sel]
        value = 0
        mask = 0xFFFFFFFF
        for i, bit in enumerate(bits):
            if bit is None:
                mask &= ~(1 << i)
            elif bit:
                value |= 1 << i
        return value, mask

    def event(self, n):
        if self.event_at is not None and n < self.event_at + 2 \
                and self.event_old != self.event_value:
            return self.event_value, 0xFFFFFFFF & ~(self.event_old ^ self.event_value)
        return self.event_value, 0xFFFFFFFF

    # COMMANDS

    def write_match(self, data, strb):
        keep = sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)
        self.match = ((self.match & ~keep) | (data & keep)) & MATCH_BITS

    def command(self, n, data, strb):
        self.settle(n)
        if not strb & 1:
            return OKAY
        bits = data & 0xF
        if bits == 0:
            return OKAY
        if bits & (bits - 1):
            return SLVERR
        if bits == DISARM:
            self.disarm(n)
            return OKAY
        reading = self.reading_at(n)
        if reading is None:
            raise SpyAmbiguity(f"spy command at {n} may meet the end of a readout")
        if reading:
            return SLVERR
        if bits == ARM:
            self.drop_capture(n)
            self.armed = True
            self.arm_cycle = n
            self.armed_match = self.match
            self.kept_in = None
            self.kept_out = None
            self.dropped_flag = False
            return OKAY
        kind = "in" if bits == READ_IN else "out"
        captured = self.in_captured(n) if kind == "in" else self.out_captured(n)
        if captured is None:
            raise SpyAmbiguity(f"spy read command at {n} may meet the end of its capture")
        if not captured:
            return SLVERR
        self.start_readout(n, kind)
        return OKAY

    def drop_capture(self, n):
        """ARM or DISARM stops a capture that has not ended by the cycle before n."""
        c = self.capture
        if c is None:
            return
        in_done = c.in_set.at(n)
        out_done = c.out_set.at(n) if c.out_set is not None else False
        dropped = c.out_dropped.at(n) if c.out_dropped is not None else False
        if None in (in_done, out_done, dropped):
            raise SpyAmbiguity(f"spy ARM or DISARM at {n} meets the end of a capture")
        self.kept_in = c if in_done else None
        self.kept_out = c if out_done else None
        self.dropped_flag = bool(dropped)
        self.capture = None
        self.triggered = None

    def disarm(self, n):
        self.drop_capture(n)
        self.armed = False

    # END OF CASE

    def finish(self, end):
        packet = self.reading
        if packet is not None and self.reading_at(end + 1) is not False:
            raise SpyAmbiguity(f"spy readout from {packet.cycle} may run past the end cycle {end}")

    # READOUT

    def start_readout(self, n, kind):
        c = self.kept_in if kind == "in" else self.kept_out
        if c is None:
            c = self.capture
        slot = c.slot
        if kind == "in":
            words = [(slot.seq & 0xFFFF) | (slot.bcid << 16) | (slot.lane_fail << 28)
                     | (c.header_mask << 38) | (MARKER_IN << 56)]
            count = 1 + FRAME_WORDS * self.build.num_lanes
            packet = SpyPacket(n, kind, words, list(c.headers))
        else:
            words = [(slot.seq & 0xFFFF) | (slot.bcid << 16) | (MARKER_OUT << 56)]
            for beat in c.out_beats:
                words.append(beat & (2 ** 64 - 1))
                words.append(beat >> 64)
            count = OUT_WORDS
            packet = SpyPacket(n, kind, words)
        packet.end_early = self.last_transfer(n + 1, count)
        packet.end_late = self.last_transfer(n + FIRST_WORD_LATEST, count)
        self.packets.append(packet)
        self.reading = packet

    def last_transfer(self, first, count):
        n = first
        while True:
            if n >= len(self.tready):
                return n + count - 1
            if self.tready[n]:
                count -= 1
                if count == 0:
                    return n
            n += 1
