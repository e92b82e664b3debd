from dataclasses import dataclass, field

import numpy as np

from .build import BUILDS, FRAME_BEATS, NUM_PHI

UNCHECKED = "x"


@dataclass
class Reset:
    cycle: int
    length: int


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
    resp: int = None


@dataclass
class Read:
    cycle: int
    addr: int
    data: object = None  # int or UNCHECKED
    resp: int = None


@dataclass
class Backpressure:
    cycle: int
    length: int


@dataclass
class End:
    cycle: int


@dataclass
class ExpectedFrame:
    t0: int
    exact: bool
    beats: list


ORDER = {Reset: 0, Write: 1, Read: 2, Backpressure: 3, Slot: 4, End: 5}


def sort_records(records):
    return sorted(records, key=lambda r: (r.cycle, ORDER[type(r)]))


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
                f.write(f"W {r.cycle} {r.addr:04x} {r.data:08x} {r.strb:x} {r.resp}\n")
            elif isinstance(r, Read):
                data = UNCHECKED if r.data == UNCHECKED else f"{r.data:08x}"
                f.write(f"R {r.cycle} {r.addr:04x} {data} {r.resp}\n")
            elif isinstance(r, Backpressure):
                f.write(f"B {r.cycle} {r.length}\n")
            elif isinstance(r, End):
                f.write(f"E {r.cycle}\n")


def write_expect(path, build, frames):
    lines = [f"L {build.latency}"]
    for frame in frames:
        lines.append(f"F {frame.t0} {int(frame.exact)}")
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
        records.append(Write(int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                             int(fields[4], 16), int(fields[5])))
    elif kind == "R":
        data = UNCHECKED if fields[3] == UNCHECKED else int(fields[3], 16)
        records.append(Read(int(fields[1]), int(fields[2], 16), data, int(fields[4])))
    elif kind == "B":
        records.append(Backpressure(int(fields[1]), int(fields[2])))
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
                frame = ExpectedFrame(int(fields[1]), fields[2] == "1", [])
                frames.append(frame)
            else:
                raise ValueError(f"unexpected expectation line {line.strip()}")
    if frame is not None and len(frame.beats) < FRAME_BEATS:
        raise ValueError("last frame is short")
    return latency, frames
