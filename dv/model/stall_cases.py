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


STALL_CASES = {
    "stream_stalls": stream_stalls_case,
}
