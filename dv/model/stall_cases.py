from . import registers as reg
from .build import FRAME_BEATS, SLOT_CYCLES
from .slots import clean_slots
from .stimulus import Backpressure

# TREADY low (offset from T0+L, cycles) for each stalled frame, every frame released into an
# empty FIFO
STALLS = [
    [(0, 1)], [(1, 1)], [(2, 1)], [(3, 1)], [(5, 1)], [(20, 1)], [(38, 1)], [(39, 1)],
    [(-1, 1)],
    [(0, 2)], [(1, 2)], [(2, 2)], [(-1, 2)],
    [(0, 3)], [(1, 3)], [(2, 3)],
    [(1, 1), (3, 1), (6, 1)],
    [(0, 1), (2, 1), (4, 1)],
]

# A one-cycle stall at T0+L+1, then a stall that ends 40 ready cycles before the release two
# slots on. That release finds exactly 40 beats free and keeps its frame, and one more cycle of
# drain would drop it.
DROP_EDGE_STALLS = [(1, 1), (10, 2 * SLOT_CYCLES - 41)]


def check_plan(stalls):
    for a, b in zip(stalls, stalls[1:]):
        if a[0] + a[1] >= b[0]:
            raise ValueError(f"stalls {a} and {b} are not isolated")


def stream_stalls_case(sc, count):
    """Short TREADY stalls inside frames released into an empty FIFO, one, two and three cycles
    long, and a release kept with exactly 40 beats free after a one-cycle stall."""
    latency = sc.build.latency
    plan = STALLS + [DROP_EDGE_STALLS]
    needed = 2 * len(plan) + 4
    if count < needed:
        raise ValueError(f"the stream stall case needs at least {needed} slots")
    t0s = clean_slots(sc, count, 1800)

    # Every other slot, so each stalled frame finds the FIFO empty
    for number, stalls in enumerate(plan):
        check_plan(stalls)
        release = t0s[1 + 2 * number] + latency
        for offset, length in stalls:
            sc.records.append(Backpressure(release + offset, length))

    # The drop edge holds frames A and B, then drains 40 beats before frame C
    edge = t0s[1 + 2 * (len(plan) - 1)] + latency
    drained = sum(1 for c in range(edge, edge + 2 * SLOT_CYCLES)
                  if not any(edge + o <= c < edge + o + n for o, n in DROP_EDGE_STALLS))
    if drained != FRAME_BEATS:
        raise ValueError(f"the drop edge drains {drained} beats before its third release")
    sc.finish(t0s[-1])


def stall_beats_case(sc, count):
    """A one-cycle stall at each beat of a frame, one frame a slot, then TREADY toggling over a
    frame from low and from high."""
    latency = sc.build.latency
    positions = sc.options.get("positions", list(range(FRAME_BEATS)))
    needed = len(positions) + 3
    if count < needed:
        raise ValueError(f"the stall beat case needs at least {needed} slots")
    t0s = clean_slots(sc, count, 2400)
    for number, beat in enumerate(positions):
        sc.records.append(Backpressure(t0s[number] + latency + beat, 1))
    for number, first in enumerate((0, 1)):
        release = t0s[len(positions) + number] + latency
        for offset in range(first, 2 * FRAME_BEATS, 2):
            sc.records.append(Backpressure(release + offset, 1))
    sc.finish(t0s[-1])


# Stall from T0+L of the first of four frames (cycles), then a stall after the third release
# (start from that release, cycles), and what the fourth release finds. Each chain starts on an
# empty FIFO. A first stall of 140 ends exactly 40 ready cycles before the third release, so the
# first frame's last beat leaves in the cycle before it and the second frame's first beat in
# it, and the second stall leaves exactly 40 ready cycles before the fourth release.
THRESHOLD_CHAINS = [
    (140, (10, 50)),  # 40 beats free at the fourth release, kept
    (140, (10, 51)),  # 39 free, dropped
    (140, (10, 49)),  # 41 free, kept
    (139, (10, 50)),  # 41 free at the third release and at the fourth
    (141, (10, 50)),  # 39 free at the third release, dropped
    (140, (0, 50)),  # 40 free at the fourth release, the second stall from the third release
    (140, (1, 50)),  # the same after one beat of the second frame
    (140, (39, 50)),  # the same with the last beat in the cycle before the fourth release
    (140, (40, 50)),  # the same with TREADY low in the cycle before the fourth release
    (140, (40, 51)),  # and also in the fourth release cycle
]

# A stall of 60 cycles holds the first frame until the second is released, then single stalls
# round the boundary between them (offsets from the first frame's T0+L)
BOUNDARY_STALLS = [[99], [100], [98, 100]]


def stall_chains_case(sc, count):
    """Frames queued back to back: single stalls at the boundary between two frames, TREADY
    toggling or ragged across it, and releases one cycle either side of the drop rule's threshold after a
    boundary that falls in a release cycle."""
    latency = sc.build.latency
    needed = 4 * len(THRESHOLD_CHAINS) + 2 * len(BOUNDARY_STALLS) + 9
    if count < needed:
        raise ValueError(f"the stall chain case needs at least {needed} slots")
    t0s = clean_slots(sc, count, 2700)
    slot = 1

    # BOUNDARY STALLS
    for offsets in BOUNDARY_STALLS:
        release = t0s[slot] + latency
        sc.records.append(Backpressure(release, 60))
        for offset in offsets:
            sc.records.append(Backpressure(release + offset, 1))
        slot += 2

    # TOGGLING ACROSS TWO FRAMES
    # The second release finds exactly 40 beats free, and the third finds the first frame gone
    # with its successor's first beat leaving in the release cycle
    release = t0s[slot] + latency
    sc.records.append(Backpressure(release, 100))
    for offset in range(101, 101 + 4 * FRAME_BEATS, 2):
        sc.records.append(Backpressure(release + offset, 1))
    slot += 4

    # RAGGED STALLS
    # Two frames queued, then stalls of one to three cycles between runs of one or two ready
    # cycles over both frames
    release = t0s[slot] + latency
    sc.records.append(Backpressure(release, 60))
    cycle = release + 61
    while cycle < release + 200:
        length = int(sc.rng.integers(1, 4))
        sc.records.append(Backpressure(cycle, length))
        cycle += length + int(sc.rng.integers(1, 3))
    slot += 3

    # DROP THRESHOLD
    # A snapshot in the cycle of the second chain's drop leaves it out of CNT_DROPPED, and one in
    # the cycle after the last chain's drop takes it
    snapshots = {1: 3 * SLOT_CYCLES, 4: 2 * SLOT_CYCLES + 1}
    for number, (first, (offset, length)) in enumerate(THRESHOLD_CHAINS):
        release = t0s[slot] + latency
        sc.records.append(Backpressure(release, first))
        sc.records.append(Backpressure(release + 2 * SLOT_CYCLES + offset, length))
        if number in snapshots:
            cycle = sc.snapshot(at=release + snapshots[number])
            sc.read(reg.COUNTER_ADDR["dropped"], at=cycle)
            sc.read(reg.COUNTER_ADDR["dropped"], at=cycle + 3)
            sc.read(reg.COUNTER_ADDR["events"], at=cycle + 6)
        slot += 4
    sc.finish(t0s[-1])


def stall_tails_case(sc, count):
    """Releases that find one to five beats of the frame before still in the FIFO, with TREADY
    then high, toggling from the release cycle, or low in the release cycle only."""
    latency = sc.build.latency
    plans = [(left, pattern) for left in range(1, 6) for pattern in ("high", "toggle", "low")]
    needed = 2 * len(plans) + 3
    if count < needed:
        raise ValueError(f"the stall tail case needs at least {needed} slots")
    t0s = clean_slots(sc, count, 2900)
    for number, (left, pattern) in enumerate(plans):
        release = t0s[1 + 2 * number] + latency
        sc.records.append(Backpressure(release, SLOT_CYCLES - FRAME_BEATS + left))
        following = release + SLOT_CYCLES
        if pattern == "toggle":
            for offset in range(0, 2 * FRAME_BEATS, 2):
                sc.records.append(Backpressure(following + offset, 1))
        elif pattern == "low":
            sc.records.append(Backpressure(following, 1))
    sc.finish(t0s[-1])


STALL_CASES = {
    "stall_tails": stall_tails_case,
    "stream_stalls": stream_stalls_case,
    "stall_beats": stall_beats_case,
    "stall_chains": stall_chains_case,
}
