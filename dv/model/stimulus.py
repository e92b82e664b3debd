from dataclasses import dataclass, field

import numpy as np

from .build import BUILDS, FRAME_BEATS, NUM_PHI, RESET_SYNC_CYCLES

UNCHECKED = "x"
PAIRED = "p"  # SLVERR exactly when the STATUS read of the same cycle shows COMMIT_PENDING
CUT = "c"  # a reset ends the access before it acts


@dataclass
class Reset:
    cycle: int
    length: int

    @property
    def first_act(self):
        """Act cycle of an access taken in the first cycle the readies are high after it."""
        return self.cycle + self.length + RESET_SYNC_CYCLES + 2


@dataclass
class LaneMod:
    lane: int
    skew: int = 0
    mode: int = 0
    arg: int = 0


@dataclass
class Slot:
    hcycle: int
    bcid: int
    rows: np.ndarray  # (72, NE) tower words
    mods: list = field(default_factory=list)

    @property
    def cycle(self):
        return self.hcycle

    def mod(self, lane):
        for m in self.mods:
            if m.lane == lane:
                return m
        return LaneMod(lane)


@dataclass
class Write:
    cycle: int
    addr: int
    data: int
    strb: int = 0xF
    resp: object = None  # int, PAIRED or CUT
    lead: int = 0  # AW this many cycles before W, or W before AW when negative
    stall: int = 0  # cycles BREADY stays low after BVALID
    early: int = 0  # cycles presented before acceptance while the last response waits


@dataclass
class Read:
    cycle: int
    addr: int
    data: object = None  # int or UNCHECKED
    resp: object = None  # int or CUT
    stall: int = 0  # cycles RREADY stays low after RVALID
    early: int = 0


@dataclass
class Backpressure:
    cycle: int
    length: int


@dataclass
class SpyBackpressure:
    cycle: int
    length: int


@dataclass
class Deposit:
    cycle: int
    name: str  # "event", a frame counter name, or "lane<k>"
    value: int


@dataclass
class End:
    cycle: int


@dataclass
class ExpectedFrame:
    t0: int
    exact: bool
    beats: list
    cut: int = 0  # beats sent before a reset cut the frame, 0 for a whole frame


ORDER = {Reset: 0, Deposit: 1, Write: 2, Read: 3, Backpressure: 4, SpyBackpressure: 5, Slot: 6,
         End: 7}


def first_shown(record):
    if isinstance(record, Write):
        return record.cycle - 1 - abs(record.lead) - record.early
    if isinstance(record, Read):
        return record.cycle - 1 - record.early
    return record.cycle


def opened_cycle(access):
    """Cycle in which the earlier channel of an access is accepted."""
    return access.cycle - 1 - (abs(access.lead) if isinstance(access, Write) else 0)


# The testbench loads a fixed number of cycles ahead, so an access is filed under the cycle in
# which it is first presented. Its cycle field stays the act cycle.
def sort_records(records):
    return sorted(records, key=lambda r: (first_shown(r), ORDER[type(r)]))


# WRITERS

def write_stim(path, build, records):
    with open(path, "w") as f:
        f.write(f"N {build.num_eta} {build.num_lanes}\n")
        for r in sort_records(records):
            if isinstance(r, Reset):
                f.write(f"X {r.cycle} {r.length}\n")
            elif isinstance(r, Slot):
                f.write(f"S {r.hcycle} {r.bcid:03x}\n")
                for phi in range(NUM_PHI):
                    f.write(f"T {phi} " + " ".join(f"{int(w):04x}" for w in r.rows[phi]) + "\n")
                for m in r.mods:
                    f.write(f"K {m.lane} {m.skew} {m.mode} {_arg_text(m)}\n")
            elif isinstance(r, Write):
                timing = f" {r.lead} {r.stall}" if r.lead or r.stall or r.early else ""
                timing += f" {r.early}" if r.early else ""
                f.write(f"W {r.cycle} {r.addr:04x} {r.data:08x} {r.strb:x} {r.resp}{timing}\n")
            elif isinstance(r, Read):
                data = _data_text(r.data)
                timing = f" {r.stall}" if r.stall or r.early else ""
                timing += f" {r.early}" if r.early else ""
                f.write(f"R {r.cycle} {r.addr:04x} {data} {r.resp}{timing}\n")
            elif isinstance(r, Backpressure):
                f.write(f"B {r.cycle} {r.length}\n")
            elif isinstance(r, SpyBackpressure):
                f.write(f"Y {r.cycle} {r.length}\n")
            elif isinstance(r, Deposit):
                f.write(f"D {r.cycle} {r.name} {r.value:x}\n")
            elif isinstance(r, End):
                f.write(f"E {r.cycle}\n")


def _data_text(data):
    if data == UNCHECKED:
        return UNCHECKED
    if isinstance(data, tuple):
        return f"{data[0]:08x}/{data[1]:08x}"
    return f"{data:08x}"


def _data_value(text):
    if text == UNCHECKED:
        return UNCHECKED
    if "/" in text:
        value, mask = text.split("/")
        return int(value, 16), int(mask, 16)
    return int(text, 16)


def write_spy(path, packets):
    lines = [f"Q {len(packets)}"]
    for p in packets:
        lines.append(f"P {p.cycle} {p.kind} {int(p.cut)}")
        lines.append(f"{p.words[0]:016x}")
        if p.kind == "in":
            lines.append("H " + " ".join(str(h) for h in p.headers))
        else:
            lines.extend(f"{w:016x}" for w in p.words[1:])
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def write_expect(path, build, frames):
    lines = [f"L {build.latency}"]
    for frame in frames:
        cut = f" {frame.cut}" if frame.cut else ""
        lines.append(f"F {frame.t0} {int(frame.exact)}{cut}")
        lines.extend(f"{beat:032x}" for beat in frame.beats)
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


# READERS

# Modes 1 and 3 carry an XOR pattern, written in hex
HEX_ARG_MODES = (1, 3)


def _arg_text(mod):
    return f"{mod.arg:x}" if mod.mode in HEX_ARG_MODES else str(mod.arg)


def _lane_mod(fields):
    lane, skew, mode = (int(v) for v in fields[:3])
    arg = int(fields[3], 16) if mode in HEX_ARG_MODES else int(fields[3])
    return LaneMod(lane, skew, mode, arg)


def read_stim(path):
    build = None
    records = []
    slot = None
    with open(path) as f:
        for line in f:
            if line.strip() and not line.startswith("#"):
                slot, build = _stim_line(line.split(), records, slot, build)
    return build, records


def _stim_line(fields, records, slot, build):
    kind = fields[0]
    if kind == "N":
        ne, nl = int(fields[1]), int(fields[2])
        build = next(b for b in BUILDS.values() if (b.num_eta, b.num_lanes) == (ne, nl))
        return slot, build
    if build is None:
        raise ValueError("stimulus does not start with an N line")
    if kind == "T":
        phi = int(fields[1])
        words = [int(w, 16) for w in fields[2:]]
        if slot is None or len(words) != build.num_eta:
            raise ValueError(f"bad T line for row {phi}")
        slot.rows[phi] = words
        return slot, build
    if kind == "K":
        if slot is None or len(fields) != 5:
            raise ValueError("bad K line")
        slot.mods.append(_lane_mod(fields[1:]))
        return slot, build
    slot = None
    if kind == "X":
        records.append(Reset(int(fields[1]), int(fields[2])))
    elif kind == "S":
        slot = Slot(int(fields[1]), int(fields[2], 16),
                    np.zeros((NUM_PHI, build.num_eta), dtype=np.uint16))
        records.append(slot)
    elif kind == "W":
        timing = [int(v) for v in fields[6:9]] or [0, 0]
        resp = fields[5] if fields[5] in (PAIRED, CUT) else int(fields[5])
        records.append(Write(int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                             int(fields[4], 16), resp, *timing))
    elif kind == "R":
        data = _data_value(fields[3])
        timing = [int(v) for v in fields[5:7]]
        resp = CUT if fields[4] == CUT else int(fields[4])
        records.append(Read(int(fields[1]), int(fields[2], 16), data, resp, *timing))
    elif kind == "B":
        records.append(Backpressure(int(fields[1]), int(fields[2])))
    elif kind == "Y":
        records.append(SpyBackpressure(int(fields[1]), int(fields[2])))
    elif kind == "D":
        records.append(Deposit(int(fields[1]), fields[2], int(fields[3], 16)))
    elif kind == "E":
        records.append(End(int(fields[1])))
    else:
        raise ValueError(f"unknown record {kind}")
    return slot, build


def read_expect(path):
    frames = []
    latency = None
    frame = None
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if frame is not None and len(frame.beats) < FRAME_BEATS:
                frame.beats.append(int(fields[0], 16))
            elif fields[0] == "L":
                latency = int(fields[1])
            elif fields[0] == "F":
                cut = int(fields[3]) if len(fields) > 3 else 0
                frame = ExpectedFrame(int(fields[1]), fields[2] == "1", [], cut)
                frames.append(frame)
            else:
                raise ValueError(f"unexpected expectation line {line.strip()}")
    if frame is not None and len(frame.beats) < FRAME_BEATS:
        raise ValueError("last frame is short")
    return latency, frames
