from .link import MODE_CRC, MODE_SILENT
from .stimulus import LaneMod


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


JET_CASES = {
    "jet_links": jet_links_case,
}
