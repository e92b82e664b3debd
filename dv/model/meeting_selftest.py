import numpy as np

from . import registers as reg
from .block import BlockModel, predict_bcid
from .build import BUILDS, NUM_PHI
from .link import MODE_BCID, MODE_CRC, MODE_DROP, MODE_LANE_NUMBER, MODE_SILENT
from .stimulus import CUT, PAIRED, Backpressure, End, LaneMod, Read, Reset, Slot, Write

SMALL = BUILDS["small"]
LATENCY = SMALL.latency


def upstream(hcycles, bcid, mods=None, step=9):
    slots = []
    for i, h in enumerate(hcycles):
        rows = np.zeros((NUM_PHI, SMALL.num_eta), dtype=np.uint16)
        rows[10 + i, 7] = 200 + i
        slots.append(Slot(h, (bcid + step * i) % 3564, rows, (mods or {}).get(h, [])))
    return slots


def run(records, end):
    model = BlockModel(SMALL, records + [End(end)], workers=1)
    return model, model.run()


def test_verdict_cycle_counts_before_lock():
    records = [Reset(0, 10)] + upstream([100 + 90 * i for i in range(4)], 0x100)
    records += [Write(164, reg.SETTING_ADDR["seed_thr"], 300), Write(174, reg.ADDR_CTRL, 1),
                Read(174, reg.ADDR_STATUS), Read(180, reg.ADDR_STATUS),
                Write(181, reg.SETTING_ADDR["nbr_thr"], 12)]
    model, _ = run(records, 400)
    reads = [r for r in records if isinstance(r, Read)]
    assert model.commit.immediate and model.commit.accept == 174
    assert reads[0].data == (0, 0xFFFF80FF)
    assert reads[1].data & 0x0B == 0x09
    assert records[-1].resp == reg.OKAY
    assert model.slots[0].settings.seed_thr == 300


def test_release_with_39_free_drops():
    hcycles = [100 + 90 * i for i in range(6)]
    for length, dropped in ((141, [371]), (140, [])):
        records = [Reset(0, 10)] + upstream(hcycles, 0x200)
        records.append(Backpressure(191 + LATENCY, length))
        model, _ = run(records, hcycles[-1] + 1 + LATENCY + 60)
        assert [s.t0 for s in model.slots if s.dropped] == dropped, length


def test_failed_attempt_opens_next_cycle():
    cut = [LaneMod(k, 0, MODE_DROP, 40) for k in range(SMALL.num_lanes)]
    records = [Reset(0, 10)] + upstream([100], 0x100, {100: cut})
    records += upstream([140 + 90 * i for i in range(3)], 0x300)
    model, _ = run(records, 500)
    assert [(a.h0, a.success, a.when) for a in model.attempts][:1] == [(100, False, 140)]
    records = [Reset(0, 10)] + upstream([100], 0x100, {100: cut})
    records += upstream([141 + 90 * i for i in range(3)], 0x300)
    model, _ = run(records, 500)
    assert [(a.h0, a.success) for a in model.attempts] == [(100, False), (141, True)]
    bad = {100: [LaneMod(1, 0, MODE_CRC, 0x4)]}
    records = [Reset(0, 10)] + upstream([100], 0x100, bad)
    records += upstream([174 + 90 * i for i in range(3)], 0x300)
    model, _ = run(records, 600)
    assert [(a.h0, a.success, a.when) for a in model.attempts] == \
        [(100, False, 173), (174, True, 248)]

    # A wrong lane number on the opening header fails the attempt in its own cycle
    wrong = {100: [LaneMod(0, 0, MODE_LANE_NUMBER, 3)]}
    records = [Reset(0, 10)] + upstream([100 + 74 * i for i in range(3)], 0x100, wrong)
    model, _ = run(records, 600)
    assert [(a.h0, a.success, a.when) for a in model.attempts][:2] == \
        [(100, False, 100), (174, True, 248)]


def test_crossing_ids_in_lock_window():
    def attempts(mods, later=()):
        records = [Reset(0, 10)] + upstream([100], 0x100, {100: mods})
        records += list(later) + upstream([300 + 90 * i for i in range(3)], 0x300)
        model, _ = run(records, 700)
        return [(a.h0, a.success, a.when) for a in model.attempts]

    # Apart in the opening cycle, and in the last cycle of the window
    assert attempts([LaneMod(2, 0, MODE_BCID, 0x1)])[0] == (100, False, 100)
    assert attempts([LaneMod(3, 16, MODE_BCID, 0x1)])[0] == (100, False, 116)

    # A lone opening header sets the ID, so the three that agree later are the wrong ones
    alone = [LaneMod(0, 0, MODE_SILENT)]
    first = [LaneMod(k, 0, MODE_SILENT) for k in range(1, 4)]
    first += [LaneMod(0, 0, MODE_DROP, 30)]
    later = upstream([95], 0x101, {95: first})
    mods = alone + [LaneMod(k, 0, 0) for k in range(1, 4)]
    assert attempts(mods, later)[0] == (95, False, 100)
    assert attempts(mods, later)[-1][1]


def test_cut_write_has_no_effect():
    seed = reg.SETTING_ADDR["seed_thr"]
    records = [Reset(0, 10), Write(30, seed, 90, 0xF, CUT, lead=2), Reset(30, 4),
               Write(40, seed, 70, lead=-2), Read(38, seed), Read(41, seed)]
    run(records, 100)
    assert [r.data for r in records if isinstance(r, Read)] == [40, 70]
    assert records[1].resp == CUT

    # The reset must start after the taken channel and by the write's act cycle
    for start in (27, 31):
        try:
            run([Reset(0, 10), Write(30, seed, 90, 0xF, CUT, lead=2), Reset(start, 4)], 100)
        except ValueError:
            continue
        raise AssertionError(f"cut write accepted with a reset at {start}")


def test_crossing_id_keeps_12_bits():
    assert predict_bcid(4000, {"bcid_step": 4000, "orbit_len": 100}) == 7900 & 0xFFF
    assert predict_bcid(4095, {"bcid_step": 1, "orbit_len": 0}) == 0
    assert predict_bcid(10, {"bcid_step": 4095, "orbit_len": 0}) == 9


def test_reset_cuts_frame():
    hcycles = [100 + 90 * i for i in range(5)]
    records = [Reset(0, 10)] + upstream(hcycles, 0x200)
    release = 191 + LATENCY
    records += [Backpressure(release + 10, 85), Reset(release + 100, 4)]
    model, frames = run(records, release + 400)
    assert [(f.t0, f.cut) for f in frames] == [(191, 15)]


def test_paired_shadow_writes():
    hcycles = [100 + 90 * i for i in range(5)]
    records = [Reset(0, 10)] + upstream(hcycles, 0x200)
    seed = reg.SETTING_ADDR["seed_thr"]
    records.append(Write(230, reg.ADDR_CTRL, 1))
    for n in range(280, 314, 3):
        records += [Write(n, seed, 1000 + n), Read(n, reg.ADDR_STATUS)]
    records.append(Read(320, seed))
    model, _ = run(records, 700)
    writes = {w.cycle: w.resp for w in records if isinstance(w, Write) and w.addr == seed}
    assert writes[280] == reg.SLVERR and writes[283] == PAIRED and writes[310] == PAIRED
    assert writes[313] == reg.OKAY
    assert records[-1].data == 1313
    assert model.slots[1].settings.seed_thr == 40


def test_paired_commit_chain():
    hcycles = [100 + 90 * i for i in range(5)]
    records = [Reset(0, 10)] + upstream(hcycles, 0x200)
    records.append(Write(230, reg.ADDR_CTRL, 1))
    for n in range(282, 315, 3):
        records += [Write(n, reg.ADDR_CTRL, 1), Read(n, reg.ADDR_STATUS)]
    records.append(Read(330, reg.ADDR_STATUS))
    model, _ = run(records, 700)
    assert (model.commit.accept, model.commit.accept_last, model.commit.apply_t0) == \
        (282, 312, 371)
    assert records[-1].data & 0x2
