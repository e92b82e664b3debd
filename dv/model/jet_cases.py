from . import registers as reg
from .event import EventSettings, process_event
from .jet_layouts import key_events
from .link import MODE_CRC, MODE_SILENT
from .stimulus import Backpressure, LaneMod


def jet_links_case(sc, count):
    """Every third event loses one lane by a bad CRC or silence, under jets on lane edges."""
    nl = sc.build.num_lanes
    first_h = sc.setup(sc.options)
    plan = {}
    for i in range(0, count, 3):
        lane = int(sc.rng.integers(0, nl))
        mode = MODE_CRC if i % 2 == 0 else MODE_SILENT
        plan[i] = (LaneMod(lane, 0, mode, 0x10 if mode == MODE_CRC else 0), 1 << lane)

    def mods(i):
        return [plan[i][0]] if i in plan else []

    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 900), mods, "lane_jets")
    for i, t0 in enumerate(t0s):
        sc.intended[t0] = plan[i][1] if i in plan else 0
    sc.finish(t0s[-1])


def jet_counter_case(sc, count):
    """CNT_JETS from reset, against a write, over dropped frames and at two snapshots."""
    jets = reg.COUNTER_ADDR["jets"]
    sc.read(jets)
    sc.read(jets + 4)
    sc.write_then_read(jets, 0x5A5A5A5A)
    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, 2500, generator="many_jets")
    for t0 in t0s:
        sc.intended[t0] = 0
    release = [t0 + sc.build.latency for t0 in t0s]

    # Frames 2 and 3 fill the FIFO and frame 4 is dropped, then a snapshot between releases
    sc.records.append(Backpressure(release[2] - 60, 200))
    sc.snapshot(at=release[8] + 40)
    sc.read(jets, at=release[8] + 42)
    sc.read(jets + 4, at=release[8] + 45)
    sc.finish(t0s[-1])


def jet_key_case(sc, count):
    """The peak key patterns of jet_layouts, packed into as few events as they fit. Every event
    must give exactly its planned jet centres in the model, or the case is not built."""
    ne = sc.build.num_eta
    events = key_events(ne, sc.rng)
    if count != len(events):
        raise ValueError(f"the key patterns fill {len(events)} events, the case file asks {count}")
    settings = EventSettings.identity(ne)
    for name, value in sc.options.get("settings", {}).items():
        if hasattr(settings, name):
            setattr(settings, name, value)
    for number, (words, planned) in enumerate(events):
        result = process_event(words, 0, settings)
        found = sorted((jet.phi, jet.eta) for jet in result.jets)
        if found != planned or result.jet_candidates != len(planned):
            raise ValueError(f"key event {number}: jets at {found} of {result.jet_candidates} "
                             f"candidates, planned {planned}")

    first_h = sc.setup(sc.options)
    t0s, _ = sc.stream(first_h, count, sc.options.get("lock_bcid", 1200),
                       images=[words for words, _ in events])
    for t0 in t0s:
        sc.intended[t0] = 0
    sc.finish(t0s[-1])


JET_CASES = {
    "jet_links": jet_links_case,
    "jet_counter": jet_counter_case,
    "jet_key": jet_key_case,
}
