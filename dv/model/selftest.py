import sys
import traceback

import numpy as np

from . import far_selftest, meeting_selftest
from . import registers as reg
from .block import AmbiguousStimulus, BlockModel
from .build import BUILDS, ET_MAX, ID_VALUE, MAX_SEEDS, NUM_PHI
from .centroid_cases import small_seed_image
from .check import CheckReport, check_event, check_seeds, raster_seeds
from .event import (EventSettings, ScheduleError, calibrate, find_seeds, frame_beats,
                    process_event, queue_candidates, pass_order, run_queue, subtract,
                    sweep_schedule)
from .events import candidate_ladder, column_line, deadline_snake, overflow_ladders, side_fan, snake
from .link import crc32_words, frame_words
from .queue_cases import family_image, image_patterns
from .sums import COSINES, SINES, polar
from .spy import ADDR_SPY_CTRL, ARM, READ_IN, READ_OUT
from .stimulus import (CUT, PAIRED, Backpressure, Deposit, End, LaneMod, Read, Reset, Slot,
                       SpyBackpressure, Write, sort_records)

NE = 40
LARGE = BUILDS["large"]


def identity():
    return EventSettings.identity(NE)


def image(cells, ne=NE):
    out = np.zeros((NUM_PHI, ne), dtype=np.int64)
    for (phi, eta), value in cells.items():
        out[phi, eta] = value
    return out


def by_label(result):
    return {c.label: c for c in result.clusters}


# LINK

def test_crc():
    rng = np.random.default_rng(7)
    rows = rng.integers(0, 1 << 16, size=(NUM_PHI, NE)).astype(np.uint16)
    words = frame_words(rows, 3, 0x5A5, LaneMod(3))
    crc = 0xFFFFFFFF
    for word in words[:-1]:
        for bit in range(64):
            feedback = (crc ^ (int(word) >> bit)) & 1
            crc = (crc >> 1) ^ (0xEDB88320 if feedback else 0)
    assert crc ^ 0xFFFFFFFF == int(words[-1]) == crc32_words(words[:-1])
    assert int(words[0]) == 0x5A5 | (3 << 12)
    assert int(words[1]) & 0xFFFF == int(rows[0, 12])


# CALIBRATION AND PILE-UP

def test_calibration():
    settings = identity()
    settings.gain[0, 1] = 0x180
    settings.offset[0, 1] = -5
    settings.gain[1, 15] = 0x120
    settings.offset[2, 0] = -30
    settings.tower_mask[4, 3] = True
    raw = image({(0, 0): 1000, (1, 1): 8000, (2, 2): 20, (3, 3): 0x2000 | 5, (4, 3): 0x2000 | 100,
                 (5, 4): 0xC000 | 77})
    et, sat = calibrate(raw, settings)
    assert et[0, 0] == 1495 and not sat[0, 0]          # (1000 * 384 >> 8) - 5
    assert et[1, 1] == 8191 and sat[1, 1]              # 9000 clamps and saturates
    assert et[2, 2] == 0 and not sat[2, 2]             # 20 - 30 clamps at zero
    assert et[3, 3] == 8191 and sat[3, 3]              # raw saturation bit
    assert et[4, 3] == 0 and not sat[4, 3]             # masked, whatever came before
    assert et[5, 4] == 77                              # quality bits ignored


def test_density():
    et = np.zeros((NUM_PHI, NE), dtype=np.int64)
    sat = np.zeros((NUM_PHI, NE), dtype=bool)
    et[:, 5] = 2
    et[0, 5] = 20
    et[1, 5] = 8191
    sat[1, 5] = True
    et[:, 9] = 3
    failed = np.zeros(NE, dtype=bool)
    failed[8:12] = True
    sub, sub_sat, rho = subtract(et, sat, failed, 16)
    # 70 towers of 2 below the cut: (140 * floor(65536 / 70)) >> 16 = 1, not 2
    assert rho[5] == 1
    assert sub[2, 5] == 1 and sub[0, 5] == 19 and sub[1, 5] == 8191 and sub_sat[1, 5]
    assert rho[9] == 0 and sub[:, 9].sum() == 0
    assert rho[0] == 0


# SEEDS

def test_seeds():
    cells = {(10, 10): 50, (10, 11): 50, (11, 10): 50, (11, 11): 50,
             (71, 20): 60, (0, 20): 60,
             (30, 0): 45,
             (40, 5): 41, (40, 6): 40}
    mask, positions, initial, overflow = find_seeds(image(cells), 8, 40)
    assert positions == [(0, 20), (10, 10), (30, 0), (40, 5)], positions
    assert not overflow
    assert initial[0, 20] == 0 and initial[71, 20] == -1

    peaks = {(2 * (i // 20), 2 * (i % 20)): 100 for i in range(65)}
    _, positions, initial, overflow = find_seeds(image(peaks), 8, 40)
    assert overflow and len(positions) == 65
    assert initial[positions[63]] == 63 and initial[positions[64]] == -1


def seeds_of(cells, ne=NE):
    return find_seeds(image(cells, ne), 8, 40)[1]


def test_seeds_at_seam():
    # The examples of the specification, in both builds
    for ne in (40, 16):
        full = np.full((NUM_PHI, ne), 8191, dtype=np.int64)
        assert find_seeds(full, 8, 40)[1] == [(0, 0)]
        for eta in (0, ne // 2, ne - 1):
            assert seeds_of({(phi, eta): 50 for phi in range(NUM_PHI)}, ne) == [(0, eta)]
        assert seeds_of({(phi, 5): 50 for phi in (70, 71, 0, 1)}, ne) == [(0, 5), (70, 5)]

    # Row 0 may equal its neighbours in row 71, row 71 must beat those in row 0
    for deta in (-1, 0, 1):
        assert seeds_of({(71, 10): 50, (0, 10 + deta): 50}) == [(0, 10 + deta)], deta
        assert seeds_of({(71, 10): 51, (0, 10 + deta): 50}) == [(71, 10)], deta
        assert seeds_of({(71, 10): 50, (0, 10 + deta): 51}) == [(0, 10 + deta)], deta
    # Away from the seam the row above is earlier and the row below later
    for deta in (-1, 0, 1):
        assert seeds_of({(35, 10): 50, (36, 10 + deta): 50}) == [(35, 10)], deta
    assert seeds_of({(36, 10): 50, (36, 11): 50}) == [(36, 10)]

    # A band over every row, two rings next to it, and a ring one count off at one tower
    band = {(phi, eta): 8191 for phi in range(NUM_PHI) for eta in (6, 7)}
    assert seeds_of(band) == [(0, 6)]
    rings = {(phi, eta): 50 for phi in range(NUM_PHI) for eta in (3, 20)}
    assert seeds_of(rings) == [(0, 3), (0, 20)]
    ring = {(phi, 9): 50 for phi in range(NUM_PHI)}
    for row, higher, lower in ((36, [(0, 9), (36, 9)], [(0, 9), (37, 9)]),
                               (0, [(0, 9)], [(1, 9)]), (1, [(1, 9)], [(0, 9), (2, 9)]),
                               (71, [(71, 9)], [(0, 9)])):
        assert seeds_of({**ring, (row, 9): 51}) == higher, row
        assert seeds_of({**ring, (row, 9): 49}) == lower, row


def test_seeds_against_raster_search():
    # Few values and zero thresholds, so that most towers tie with a neighbour
    rng = np.random.default_rng(5)
    for ne in (40, 16):
        for _ in range(20):
            et = rng.integers(0, 3, size=(NUM_PHI, ne)).astype(np.int64)
            if rng.random() < 0.5:
                et[[70, 71, 0, 1]] = 2
            mask, positions, initial, overflow = find_seeds(et, 0, 0)
            assert positions == raster_seeds(et, 0, 0)
            assert overflow == (len(positions) > 64) and (initial >= 0).sum() == min(64, len(positions))


def test_seed_check_can_fail():
    settings = identity()
    ring = image({(phi, 12): 60 for phi in range(NUM_PHI)})
    result = process_event(ring, 0, settings)
    assert result.seed_positions == [(0, 12)] and len(result.clusters) == 1
    assert not check_seeds("clean", result, settings, CheckReport()).failures
    # The rule by relative position finds no seed in the ring
    result.seed_positions = []
    report = check_seeds("old rule", result, settings, CheckReport())
    assert any("raster-order search finds 1" in f for f in report.failures)
    result = process_event(ring, 0, settings)
    result.initial = result.initial.copy()
    result.initial[0, 12] = -1
    result.initial[71, 12] = 0
    report = check_seeds("moved", result, settings, CheckReport())
    assert any("initial labels" in f for f in report.failures)


def test_closed_plateaus():
    # Every tower saturated: one cluster at (0, 0) holds the whole image
    for ne in (40, 16):
        result = process_event(np.full((NUM_PHI, ne), 0x2000, dtype=np.int64), 0,
                               EventSettings.identity(ne))
        assert result.seed_positions == [(0, 0)] and result.unclustered_et == 0
        (cluster,) = result.clusters
        assert cluster.energy == result.total_et == NUM_PHI * ne * 8191
        assert cluster.et == 65535 and cluster.sat and cluster.phi16 == 1144
    # An even ring: towers in rows -36 to 35 of the seed put the centroid half a row before it
    result = process_event(image({(phi, 30): 70 for phi in range(NUM_PHI)}), 0, identity())
    (cluster,) = result.clusters
    assert (cluster.energy, cluster.eta16, cluster.phi16) == (72 * 70, 480, 1144)
    assert result.unclustered_et == 0
    # The plateau over rows 70 to 1: rows 70, 71 and 0 are within two rows of both seeds and
    # are halved, row 1 goes whole to the seed of row 0
    result = process_event(image({(phi, 30): 70 for phi in (70, 71, 0, 1)}), 0, identity())
    assert result.seed_positions == [(0, 30), (70, 30)]
    assert [(c.label, c.energy) for c in result.clusters] == [(0, 3 * 35 + 70), (1, 3 * 35)]
    assert result.unclustered_et == 0


def test_closed_plateaus_at_the_ports():
    # Seed sets one tie away from the plan that give the same frame: the seed's eta in row 0 of
    # the saturated image (the large build's shape rounds to 0 either way), rows 70 and 71 of
    # the even plateau over the seam, and the seed's eta in the bands. The plateau with a lower
    # tower in row 2 and the bands with a ring beside them show each of these at the ports.
    from .path_cases import closed_plateaus, unseen_moves
    assert unseen_moves(40, closed_plateaus(40)) == [
        (0, [(0, 1)]), (12, [(70, 20), (71, 20)]), (15, [(0, 20)]), (17, [(1, 20)])]
    assert unseen_moves(16, closed_plateaus(16)) == [
        (12, [(70, 8), (71, 8)]), (15, [(0, 8)]), (17, [(1, 8)])]


def test_seam_ties_at_the_ports():
    # Only seeds past the 64th of the events at the seed limit can move unseen, because they take
    # no label and the flag is set either way: row 71 at eta 10 joining as the 65th seed, and
    # either seed of row 71 left out of the event with 66.
    from .path_cases import check_seam, seam_ties, unseen_moves
    for ne in (40, 16):
        events = seam_ties(ne)
        check_seam(ne, events)
        plain = [(image, seeds, None) for image, seeds, _ in events]
        moved = [(number, sorted(set(other) ^ set(events[number][1])))
                 for number, other in unseen_moves(ne, plain)]
        assert moved == [(10, [(71, 10)])] * 2 + [(12, [(71, 10)])] * 2 \
            + [(12, [(71, 12)]), (12, [(71, 14)])], moved
        assert events[10][1][MAX_SEEDS:] == [(71, 14)]
        assert events[11][1][-1] == (71, 14) and len(events[11][1]) == MAX_SEEDS
        assert events[12][1][MAX_SEEDS:] == [(71, 12), (71, 14)]


# SWEEPS AND QUEUE

def snake_event(length):
    return snake(NE, 5, 10, length, 2).astype(np.int64)


def test_snake_converges():
    result = process_event(snake_event(5), 0, identity())
    p1, p2, p3, p4 = result.passes
    assert p1[12, 10] == 1 and p1[14, 8] == 1 and p1[12, 8] == -1 and p1[14, 6] == 0
    assert p1[12, 6] == -1 and p1[12, 4] == 0 and p1[13, 2] == 0
    assert p2[11, 8] == 1 and p2[10, 6] == 1 and p2[12, 6] == 0 and p2[14, 5] == 0
    assert p3[13, 6] == 1 and p3[14, 4] == 1 and p3[12, 4] == 0 and p3[10, 3] == 0
    assert p4[11, 4] == 1 and p4[10, 2] == 1 and p4[11, 2] == 0 and p4[14, 2] == 0
    # Row 10 is presented in cycle 20, its candidates are pushed at the end of 22, and row 9 is
    # written from 22. Each step down the last column then takes 4 cycles.
    _, _, trace = run_queue(p4, result.mask)
    assert [c for c, _ in trace.issued] == [23, 24, 27, 31, 35, 39], trace.issued
    assert not result.unconverged
    assert set(result.final[result.mask].tolist()) == {1}


def test_one_column_line():
    result = process_event(column_line(NE, 0, 53, 53).astype(np.int64), 0, identity())
    labelled = [np.flatnonzero(p[:, 20] == 0).tolist() for p in result.passes]
    assert labelled[0] == [53]
    assert labelled[1] == labelled[2] == list(range(31, 54))
    assert labelled[3] == list(range(54))
    assert result.queue_pops == 0 and not result.unconverged


def test_deadline_chain():
    # The last column fills from row 31, presented last (cycle 71). Its candidates at eta 2 and 3
    # issue in 74 and 75, then row 32 + k issues in 78 + 4k, so row 56 is the last pop (cycle
    # 174) and raises row 57.
    result = process_event(deadline_snake(NE).astype(np.int64), 0, identity())
    _, _, trace = run_queue(result.passes[3], result.mask)
    assert trace.issued[:4] == [(74, (31, 2)), (75, (31, 3)), (78, (32, 2)), (82, (33, 2))]
    assert trace.issued[-1] == (174, (56, 2)) and result.queue_pops == 27
    assert not result.unconverged and result.stats["left"] == 1

    result = process_event(deadline_snake(NE, extra_rows=1).astype(np.int64), 0, identity())
    assert result.unconverged and result.queue_pops == 27
    assert result.final[57, 2] == 1 and result.final[58, 2] == 0
    # Row 58 at eta 2 is a far record of label 0, which no seed carries any more
    assert not result.far_drop and result.orphan_pools == 1
    tail = by_label(result)[0]
    assert tail.energy == 60 + 6 * 20 + 20
    assert sum(c.energy for c in result.clusters) + result.unclustered_et == result.total_et


def test_queue_side_buffer():
    mask = np.zeros((NUM_PHI, NE), dtype=bool)
    p4 = np.full((NUM_PHI, NE), -1, dtype=np.int64)
    for (phi, eta), label in {(29, 5): 3, (30, 5): 1, (30, 6): 1, (31, 6): 1}.items():
        mask[phi, eta] = True
        p4[phi, eta] = label
    final, unconverged, trace = run_queue(p4, mask)
    assert [c for c, _ in trace.issued] == [4, 72, 73, 76], trace.issued
    assert not unconverged and set(final[mask].tolist()) == {3}


def test_queue_drops():
    mask = np.zeros((NUM_PHI, NE), dtype=bool)
    p4 = np.full((NUM_PHI, NE), -1, dtype=np.int64)
    for r in range(50, 71):
        mask[r] = True
        p4[r] = 80 - r
    _, unconverged, trace = run_queue(p4, mask)
    assert unconverged and trace.drop

    # The 17th side push is dropped, but its tower was raised, so the labels are final
    fan = process_event(side_fan(NE, 5, 17).astype(np.int64), 0, identity())
    assert fan.queue_drop and fan.stats["side"] == 16 and fan.queue_pops == 51
    assert not fan.unconverged
    fan = process_event(side_fan(NE, 5, 10).astype(np.int64), 0, identity())
    assert not fan.queue_drop and not fan.unconverged and fan.stats["side"] == 10


def test_turn_unit():
    # Seed at (11, 0), lower tower at (10, 1), bridge at (11, 2), upper run from eta 4, wide run
    # from eta 3
    result = process_event(candidate_ladder(NE, 1, first_row=10).astype(np.int64), 0, identity())
    p1, p2, p3, p4 = result.passes
    assert p1[10, 1] == -1 and p2[10, 1] == 0 and p2[11, 2] == -1
    assert p3[11, 2] == 0 and p3[10, 3] == -1
    assert p4[10, 3] == p4[10, NE - 1] == 0 and p4[11, 4] == -1
    candidates = queue_candidates(p4, result.mask, pass_order(4, 30))
    assert candidates[10] == list(range(3, NE))
    assert sum(len(c) for c in candidates.values()) == NE - 3
    assert not result.unconverged and result.queue_pops == 73


def test_queue_overflow_ladders():
    stats = {}
    for ne in (40, 16):
        for name in ("ladder", "two_bands"):
            result = process_event(overflow_ladders(ne)[name].astype(np.int64), 0,
                                   EventSettings.identity(ne))
            assert result.unconverged and result.queue_pops == 80
            stats[ne, name] = (result.stats["staging_drops"], result.stats["fifo_drops"])
    assert stats[40, "ladder"] == (3, 513) and stats[40, "two_bands"] == (9, 350)
    assert stats[16, "ladder"] == (0, 40) and stats[16, "two_bands"] == (0, 0)


def test_queue_situations():
    # One chain raises every tower once and no candidate
    found, _, _ = image_patterns(deadline_snake(NE).astype(np.int64))
    assert found == set(), found
    # The pops of (36, 32) and (36, 34) in cycles 98 and 99 both raise (37, 33)
    found, _, trace = image_patterns(family_image("snakes", 0, NE))
    raises = [(c, detail[0]) for what, c, tower, detail in trace.log
              if what == "raise" and tower == (37, 33)]
    assert "two_raises" in found and raises == [(98, (36, 32)), (99, (36, 34))], raises
    # The side-buffer pop of (30, 8) in cycle 73 raises (31, 8), a candidate still in staging
    found, _, trace = image_patterns(family_image("serpentine", 25, NE))
    staged = [(c, tower) for what, c, tower, detail in trace.log if what == "raise" and detail[2]]
    assert "staged_raised" in found and staged == [(73, (31, 8))], staged


def test_sweep_schedule():
    writes, margins = sweep_schedule()
    firsts = [min(rows) for rows in writes]
    assert [b - a for a, b in zip(firsts, firsts[1:])] == [44, 41, 41], firsts
    assert margins[1:] == [9, 16, 16], margins
    # Read starts count from the first write of the input, so the depth moves writes, not margins
    writes, deeper = sweep_schedule(depth=4)
    assert [min(rows) for rows in writes] == [5, 50, 92, 134] and deeper == margins
    # Passes 2, 3 and 4 one cycle too early, then pass 2 reading after the next event's write
    for starts in ((1, 40, 38, 38), (1, 41, 37, 38), (1, 41, 38, 37), (1, 50, 38, 38)):
        try:
            sweep_schedule(starts=starts)
        except ScheduleError:
            continue
        raise AssertionError(f"schedule {starts} accepted")


# SPLIT AND PROPERTIES

def test_two_way_split():
    # b takes floor(31 * 60 / 160) = 11 of each shared tower, a the other 20
    cells = {(20, 10): 100, (20, 11): 31, (20, 12): 31, (20, 13): 60}
    result = process_event(image(cells), 0, identity())
    a, b = by_label(result)[0], by_label(result)[1]
    assert (a.energy, b.energy) == (140, 82)
    # b weighs 32768 * 31 * 60 / 160 = 380928 (11.625 counts) of each shared tower, so
    # W_b = 2727936 and M_eta = 34320384, which gives 201 (the integer shares gave 202, float
    # is 201.3)
    assert (a.weight, b.weight) == (4546560, 2727936)
    assert (a.meta, b.meta) == (47370240, 34320384)
    assert (a.eta16, b.eta16) == (167, 201)
    assert [c.label for c in result.clusters] == [0, 1]

    cells = {(20, 10): 80, (20, 11): 30, (20, 12): 30, (20, 13): 80}
    result = process_event(image(cells), 0, identity())
    assert (by_label(result)[0].energy, by_label(result)[1].energy) == (110, 110)


def test_floored_weights():
    # Seeds of 100 and 41 two rings apart share all three towers. b weighs
    # floor(32768 * ET * 41 / 141): 952828 of the 100, 123867 of the 13 and 390659 of its own
    # 41, and its integer shares 29, 3 and 11 are those weights over 32768. W_b = 1467354 and
    # M_eta = 15578725 give eta16 = floor(499986554 / 2934708) = 170 (float 169.87).
    cells = {(20, 10): 100, (20, 11): 13, (20, 12): 41}
    result = process_event(image(cells), 0, identity())
    a, b = by_label(result)[0], by_label(result)[1]
    assert (b.energy, b.weight, b.meta, b.eta16) == (43, 1467354, 15578725, 170)
    assert (a.energy, a.weight, a.meta, a.eta16) == (111, 32768 * 154 - 1467354,
                                                     32768 * 1635 - 15578725, 170)


def test_small_seed_centroid():
    # Six counts of shared towers, weighing 9.2 counts. Four fraction bits gave phi16 34.
    result = process_event(small_seed_image(NE), 0, identity())
    cluster = [c for c in result.clusters if (c.phi, c.eta) == (3, 39)][0]
    assert (cluster.energy, cluster.weight, cluster.eta16, cluster.phi16) == (6, 302330, 621, 35)
    report = check_event("small seed", result, CheckReport())
    assert not report.failures and not report.accuracy and not report.centroid_exempt
    assert report.centroid_checked == len(result.clusters)


def test_centroid_exempt_class():
    # The 41 between two large seeds ranks third everywhere but at (23, 12), where it takes
    # floor(32768 * 9 * 41 / 8041) = 1503, below the 1600 of the exempt class. Its cluster is
    # listed but not held to the target.
    cells = {(20, 10): ET_MAX, (22, 10): 8000, (21, 12): 41, (21, 11): 9, (22, 11): 9,
             (23, 12): 9}
    result = process_event(image(cells), 0, identity())
    small = by_label(result)[1]
    assert (small.energy, small.weight, small.eta16, small.phi16) == (0, 1503, 192, 368)
    report = check_event("exempt", result, CheckReport())
    assert report.centroid_exempt == 1 and len(report.exempt) == 1
    assert report.centroid_checked == 2 and not report.accuracy and not report.failures
    assert report.band_clusters == [1, 0, 2]

    # One sixteenth more than the rounded value fails the rounding, two also the target
    result = process_event(small_seed_image(NE), 0, identity())
    cluster = [c for c in result.clusters if (c.phi, c.eta) == (3, 39)][0]
    cluster.phi16 += 1
    report = check_event("off by one", result, CheckReport())
    assert any("not the rounded" in f for f in report.failures) and not report.accuracy
    cluster.phi16 += 1
    report = check_event("off by two", result, CheckReport())
    assert len(report.accuracy) == 1 and "E 6" in report.accuracy[0]


def test_far_records():
    cells = {(30, eta): 20 for eta in range(1, 20)}
    cells[(30, 0)] = 100
    result = process_event(image(cells), 0, identity())
    c = result.clusters[0]
    assert (c.energy, c.eta16, c.phi16, c.shape, c.iso) == (480, 127, 480, 32, 40)

    cells = {(41, eta): 20 for eta in range(5, 30)}
    cells[(41, 30)] = 100
    for eta in (5, 6, 7, 10, 11, 12, 15, 16, 17):
        cells[(40, eta)] = 20
    result = process_event(image(cells), 0, identity())
    c = result.clusters[0]
    assert not result.far_drop and result.unclustered_et == 0 and result.total_et == 780
    # 16 * 13480 / 780 = 276.5 in eta, -16 * 180 / 780 = -3.7 in phi
    assert (c.energy, c.eta16, c.phi16) == (780, 277, 652)

    # A fourth run of the same label in row 40 joins its record. 16 * 14300 / 820 = 279.0 in
    # eta, -16 * 220 / 820 = -4.3 in phi
    cells[(40, 20)] = cells[(40, 21)] = 20
    result = process_event(image(cells), 0, identity())
    c = result.clusters[0]
    assert not result.far_drop and result.unclustered_et == 0 and result.total_et == 820
    assert (c.energy, c.eta16, c.phi16) == (820, 279, 652)


def test_frame_layout():
    settings = identity()
    cells = {(5, 7): 300}
    result = process_event(image(cells), 0, settings)
    beats = frame_beats(result, 0x1234, 0xABC, 0x201, False, True)
    c = result.clusters[0]
    assert c.word == 300 | (112 << 16) | (80 << 26) | (128 << 37) | (1 << 63)
    assert beats[0] == (0xABC | (0x1234 << 12) | (0x201 << 28) | (1 << 43) | (1 << 44)
                        | (1 << 51) | (0xC7 << 120))
    # HT 300, met 300 towards 205 degrees (583.1 units)
    assert beats[1] == 300 | (300 << 50) | (300 << 66) | (583 << 82)
    assert beats[2] == c.word and not any(beats[3:34])
    assert beats[34] == 300 | (7 << 16) | (5 << 22) | (1 << 63) and not any(beats[35:])
    resync = frame_beats(None, 7, 0x10, 0x3FF, True, False)
    assert resync[0] == 0x10 | (7 << 12) | (1 << 42) | (0xC7 << 120) and not any(resync[1:])


def test_checker_can_fail():
    result = process_event(snake_event(5), 0, identity())
    report = check_event("clean", result, CheckReport())
    assert not report.failures
    result.final = result.final.copy()
    result.final[12, 4] = 0
    report = check_event("broken", result, CheckReport())
    assert any("components" in f for f in report.failures)
    assert any("grey dilation" in f for f in report.failures)

    result = process_event(snake_event(5), 0, identity())
    result.unconverged = True
    report = check_event("flag", result, CheckReport())
    assert any("flagged unconverged" in f for f in report.failures)


# JETS

def jets_of(result):
    return [(j.phi, j.eta, j.energy, j.sat) for j in result.jets]


def test_jet_lone_tower():
    # 81 equal window sums and 17 equal cross sums, but the centre ET only at the tower
    result = process_event(image({(10, 20): 300}), 0, identity())
    assert jets_of(result) == [(10, 20, 300, False)]
    assert result.window[6, 16] == result.window[14, 24] == 300 and result.window[5, 16] == 0
    assert result.ht == 300
    assert result.jets[0].word == 300 | (20 << 16) | (10 << 22) | (1 << 63)


def test_jet_seam_and_edges():
    assert jets_of(process_event(image({(2, 10): 300}), 0, identity())) == [(2, 10, 300, False)]
    assert jets_of(process_event(image({(70, 10): 300}), 0, identity())) == [(70, 10, 300, False)]
    assert jets_of(process_event(image({(30, 0): 300}), 0, identity())) == [(30, 0, 300, False)]
    assert jets_of(process_event(image({(30, 39): 300}), 0, identity())) == [(30, 39, 300, False)]
    small = process_event(image({(30, 15): 250}, ne=16), 0, EventSettings.identity(16))
    assert jets_of(small) == [(30, 15, 250, False)]


def test_jet_lone_tower_everywhere():
    # Every eta of both builds, on a middle row and on the rows next to the seam
    for ne in (40, 16):
        settings = EventSettings.identity(ne)
        for eta in range(ne):
            for phi in (36, 68, 69, 70, 71, 0, 1, 2, 3):
                result = process_event(image({(phi, eta): 210 + eta}, ne=ne), 0, settings)
                assert jets_of(result) == [(phi, eta, 210 + eta, False)], (ne, phi, eta)


def test_jet_key_one_row():
    # 40 at eta 10 and 30 at eta 15: W = 70 at rows 29 to 37 and etas 11 to 14, X = 70 only in
    # row 33 and C = 0 at all four, so the tie rule takes the first of them
    settings = identity()
    settings.jet_thr = 50
    result = process_event(image({(33, 10): 40, (33, 15): 30}), 0, settings)
    assert jets_of(result) == [(33, 11, 70, False)]
    # Up to four apart the higher tower's centre holds both, from five on the tie plateau starts
    # four rings before the far tower
    for gap in range(1, 9):
        result = process_event(image({(33, 10): 40, (33, 10 + gap): 30}), 0, settings)
        assert jets_of(result) == [(33, 10 if gap <= 4 else 6 + gap, 70, False)], gap
        result = process_event(image({(33, 10): 40, (33 + gap, 10): 30}), 0, settings)
        assert jets_of(result) == [(33 if gap <= 4 else 29 + gap, 10, 70, False)], gap
    # The same at both eta edges
    result = process_event(image({(33, 0): 40, (33, 5): 30}), 0, settings)
    assert jets_of(result) == [(33, 1, 70, False)]
    result = process_event(image({(33, 34): 30, (33, 39): 40}), 0, settings)
    assert jets_of(result) == [(33, 35, 70, False)]


def test_jet_key_centre_tower():
    # Equal W for both centres, so one count of centre ET beats the tie rule
    assert jets_of(process_event(image({(33, 10): 300, (33, 11): 301}), 0, identity())) == [
        (33, 11, 601, False)]
    assert jets_of(process_event(image({(33, 10): 300, (34, 10): 301}), 0, identity())) == [
        (34, 10, 601, False)]
    assert jets_of(process_event(image({(33, 10): 301, (33, 11): 300}), 0, identity())) == [
        (33, 10, 601, False)]
    # In a flat 3x3 block every tower has the full W, the same C and X = 5 towers, so the tie
    # rule takes its first tower, and across the seam the row bit takes the first one in row 0
    cells = {(phi, eta): 250 for phi in (30, 31, 32) for eta in (37, 38, 39)}
    assert jets_of(process_event(image(cells), 0, identity())) == [(30, 37, 2250, False)]
    cells = {(phi, eta): 250 for phi in (70, 71, 0) for eta in (37, 38, 39)}
    assert jets_of(process_event(image(cells), 0, identity())) == [(0, 37, 2250, False)]
    cells[(71, 38)] = 251
    assert jets_of(process_event(image(cells), 0, identity())) == [(71, 38, 2251, False)]


def test_jet_key_hot_tower():
    # A count or two beside a hot tower raises the cross sum of an empty centre, which must not
    # take the jet off the tower
    settings = identity()
    settings.jet_thr = 50
    for phi, eta in ((14, 12), (11, 9), (7, 10), (14, 4)):
        result = process_event(image({(10, 8): 1000, (phi, eta): 1}), 0, settings)
        assert jets_of(result) == [(10, 8, 1001, False)], (phi, eta)
    # Equal towers on a diagonal: the earlier tower, not the empty corner whose cross holds both
    result = process_event(image({(10, 8): 50, (11, 9): 50}), 0, settings)
    assert jets_of(result) == [(10, 8, 100, False)]


def test_jet_row_bit():
    # Patterns that repeat around phi tie in W, C and X on every row, so without the row bit no
    # centre passes the strict test. The bit gives one jet in row 0.
    for ne, first in ((40, 4), (16, 4)):
        settings = EventSettings.identity(ne)
        full = np.full((NUM_PHI, ne), 0x2000, dtype=np.int64)
        result = process_event(full, 0, settings)
        assert jets_of(result) == [(0, first, 81 * 8191, True)] and result.ht == 65535
        ring = image({(phi, 8): 500 for phi in range(NUM_PHI)}, ne=ne)
        assert jets_of(process_event(ring, 0, settings)) == [(0, 8, 4500, False)]
        fourth = image({(phi, 8): 1000 for phi in range(0, NUM_PHI, 4)}, ne=ne)
        assert jets_of(process_event(fourth, 0, settings)) == [(0, 8, 3000, False)]
    # Equal towers in rows 71 and 0 tie in W, C and X, and the row bit takes row 0
    result = process_event(image({(71, 20): 300, (0, 20): 300}), 0, identity())
    assert jets_of(result) == [(0, 20, 600, False)]


def test_jet_key_against_brute_force():
    # Sparse towers of 20 to 22 counts, above PU_CUT, so that many centres tie in one or two key
    # parts
    from .jet_check import brute_force_jets
    rng = np.random.default_rng(11)
    total = 0
    for ne in (40, 16):
        settings = EventSettings.identity(ne)
        settings.jet_thr = 0
        for _ in range(6):
            cells = {(int(p), int(e)): int(v) for p, e, v in zip(
                rng.integers(0, NUM_PHI, 60), rng.integers(0, ne, 60), rng.integers(20, 23, 60))}
            result = process_event(image(cells, ne=ne), 0, settings)
            _, peak, jets, candidates, _ = brute_force_jets(result.raw_et, result.raw_sat,
                                                             result.rho, 0, 0)
            assert jets_of(result) == jets and result.jet_candidates == candidates
            total += candidates
    assert total > 100


def test_jet_peak_across_seam():
    # Falling by 20 per ring of Chebyshev distance around (0, 20)
    cells = {}
    for dphi in range(-5, 6):
        for deta in range(-5, 6):
            cells[(dphi % NUM_PHI, 20 + deta)] = 120 - 20 * max(abs(dphi), abs(deta))
    result = process_event(image(cells), 0, identity())
    # Chebyshev rings 0 to 4 of the window
    expected = 120 + 8 * 100 + 16 * 80 + 24 * 60 + 32 * 40
    assert result.window[0, 20] == expected
    assert jets_of(result) == [(0, 20, expected, False)]


def test_two_saturated_towers():
    # Towers at phi 20 and 28 share only the centres of row 24, and of those only (24, 20) has
    # both in its cross. Each tower's own centre lies in that box and every centre that sees one
    # tower alone lies in a tower's box, so there is one jet.
    raw = image({(20, 20): 0x2000, (28, 20): 0x2000})
    result = process_event(raw, 0, identity())
    assert jets_of(result) == [(24, 20, 16382, True)]
    assert result.ht == 16382


def test_jet_area_and_thresholds():
    cells = {(phi, 5): 2 for phi in range(NUM_PHI)}
    cells[(40, 8)] = 400
    result = process_event(image(cells), 0, identity())
    # rho of ring 5 is (144 * 910) >> 16 = 1, area 9 * 1 over rings 4 to 12. W = 418 at etas 4
    # to 9, and the centre ET takes the tower, although the cross of (40, 5) holds more.
    assert result.rho[5] == 1 and result.rho.sum() == 1
    assert jets_of(result) == [(40, 8, 418 - 9, False)]

    settings = identity()
    settings.jet_thr = 409
    assert process_event(image(cells), 0, settings).jets == []
    settings.jet_thr = 408
    settings.ht_thr = 409
    result = process_event(image(cells), 0, settings)
    assert len(result.jets) == 1 and result.ht == 0
    settings.ht_thr = 408
    assert process_event(image(cells), 0, settings).ht == 409


def test_jet_ranking():
    # Lone towers 13 apart, each jet on its tower. Equal J ranks by position.
    higher = [(0, 13), (13, 26), (26, 39), (39, 0), (52, 13), (0, 39)]
    equal = [(13, 0), (26, 13), (39, 26), (52, 39), (0, 26), (13, 13), (26, 26), (39, 39)]
    cells = {site: 600 + k for k, site in enumerate(higher)}
    cells.update({site: 500 for site in equal})
    result = process_event(image(cells), 0, identity())
    assert result.jet_candidates == 14 and len(result.jets) == 12
    assert [(j.phi, j.eta, j.energy) for j in result.jets] == [
        (0, 39, 605), (52, 13, 604), (39, 0, 603), (26, 39, 602), (13, 26, 601), (0, 13, 600),
        (0, 26, 500), (13, 0, 500), (13, 13, 500), (26, 13, 500), (26, 26, 500), (39, 26, 500)]
    assert result.ht == 600 * 6 + 15 + 500 * 6


def test_jet_lane_failure():
    cells = {(10, 21): 300, (40, 30): 250}
    result = process_event(image(cells), 1 << 5, identity())
    assert jets_of(result) == [(40, 30, 250, False)]
    assert result.raw_et[10, 21] == 0


def test_jet_full_scale():
    # A 3x3 block at 8191 gives J = 73719, reported as 65535 with sat
    cells = {(phi, eta): 8191 for phi in (30, 31, 32) for eta in (10, 11, 12)}
    result = process_event(image(cells), 0, identity())
    jet = result.jets[0]
    assert (jet.phi, jet.eta, jet.energy, jet.et, jet.sat) == (30, 10, 73719, 65535, True)
    assert result.ht == 65535 and not result.sat_flag


def test_jet_check_can_fail():
    from .jet_check import check_jets_and_sums
    settings = identity()
    result = process_event(image({(10, 20): 300, (50, 3): 260}), 0, settings)
    assert not check_jets_and_sums("clean", result, settings, CheckReport()).failures
    result.jets = result.jets[::-1]
    report = check_jets_and_sums("swapped", result, settings, CheckReport())
    assert any("brute-force jets" in f for f in report.failures)
    result = process_event(image({(10, 20): 300}), 0, settings)
    result.window = result.window.copy()
    result.window[0, 0] += 1
    report = check_jets_and_sums("window", result, settings, CheckReport())
    assert any("window sums" in f for f in report.failures)


# ENERGY SUMS

def test_trig_tables():
    assert (COSINES[0], SINES[0], COSINES[18], SINES[18]) == (1 << 22, 0, 0, 1 << 22)
    # 3801330.38 and 1772589.47
    assert (COSINES[5], SINES[5], COSINES[12]) == (3801330, 1772589, 1 << 21)
    assert all(COSINES[p + 36] == -COSINES[p] and SINES[p + 36] == -SINES[p] for p in range(36))


def test_cordic():
    unit = 1 << 22
    assert polar(0, 0) == (0, 0)
    assert polar(3 * unit, 4 * unit) == (5, 151)          # 53.13 degrees is 151.1 units
    assert polar(-7 * unit, 0) == (7, 512)
    assert polar(9 * unit, 9 * unit) == (13, 128)         # 9 sqrt(2) is 12.73
    assert polar(1000 * unit, -1) == (1000, 0)            # 1024 wraps to 0
    assert polar(1000 * unit, -5 * unit) == (1000, 1023)
    assert polar(1 << 44, 1 << 44) == (65535, 128)

    # Entry at 1/65536 count: both components shift to zero, or -1 >> 6 stays -1. The floored
    # shifts of the unit vector then walk z to -1793, unfolded to 32768 + 1793 = 34561.
    assert polar(63, 63) == (0, 0)
    assert polar(-1, 0) == (0, 540)


def test_missing_et():
    # Rows at phi and phi + 36 cancel exactly, so only the row with the tower is left
    cells = {(phi, 8): 3 for phi in range(NUM_PHI)}
    cells[(40, 8)] = 400
    result = process_event(image(cells), 0, identity())
    # rho of ring 8 is (213 * 923) >> 16 = 2, so row 40 holds 398 and every other row 1
    assert result.rho[8] == 2 and result.sub_et[40, 8] == 398
    assert (result.met_x, result.met_y) == (-397 * COSINES[40], -397 * SINES[40])
    assert (result.met, result.met_angle) == (397, 57)    # 200 + 180 degrees, 56.9 units

    assert process_event(image({(0, 10): 100}), 0, identity()).met_angle == 512
    result = process_event(image({(18, 10): 100, (18, 30): 100}), 0, identity())
    assert (result.met, result.met_angle) == (200, 768)
    result = process_event(image({(18, 10): 100, (54, 30): 100}), 0, identity())
    assert (result.met_x, result.met_y, result.met, result.met_angle) == (0, 0, 0, 0)

    # A failed lane is zero for the sums as well
    result = process_event(image({(18, 10): 100, (54, 30): 100}), 1 << 7, identity())
    assert (result.met, result.met_angle) == (100, 768)


def test_missing_et_check_can_fail():
    from .jet_check import check_jets_and_sums
    settings = identity()
    result = process_event(image({(18, 10): 100}), 0, settings)
    assert not check_jets_and_sums("clean", result, settings, CheckReport()).met_beyond
    result.met += 3
    result.met_angle = (result.met_angle + 15) % 1024
    report = check_jets_and_sums("off", result, settings, CheckReport())
    assert len(report.met_beyond) == 1 and len(report.angle_beyond) == 1


# BLOCK TIMING

def lane_frames(hcycles, bcid, mods=None):
    slots = []
    for i, h in enumerate(hcycles):
        rows = np.zeros((NUM_PHI, NE), dtype=np.uint16)
        rows[10 + i, 7] = 200 + i
        slots.append(Slot(h, (bcid + 9 * i) % 3564, rows, (mods or {}).get(h, [])))
    return slots


def run_block(records, end):
    model = BlockModel(LARGE, records + [End(end)], workers=1)
    frames = model.run()
    return model, frames


def test_lock_and_first_slot():
    records = [Reset(0, 10)] + lane_frames([100, 190, 280], 0x123)
    model, frames = run_block(records, 280 + 1 + 630 + 60)
    attempt = model.attempts[0]
    assert attempt.success and attempt.h0 == 100 and attempt.when == 174
    assert [f.t0 for f in frames] == [191, 281] and all(f.exact for f in frames)
    header = frames[0].beats[0]
    assert header & 0xFFF == 0x12C and (header >> 12) & 0xFFFF == 0
    assert (frames[1].beats[0] >> 12) & 0xFFFF == 1


def test_commit_boundary():
    for commit, changed in ((190, 191), (191, 281)):
        records = [Reset(0, 10)] + lane_frames([100, 190, 280], 0x123)
        records += [Write(commit - 4, reg.SETTING_ADDR["seed_thr"], 8000), Write(commit, 8, 1)]
        model, frames = run_block(records, 280 + 1 + 630 + 60)
        counts = {f.t0: (f.beats[0] >> 44) & 0x7F for f in frames}
        assert counts[changed] == 0 and all(n == 1 for t, n in counts.items() if t < changed)


def test_resync_shift_45():
    upstream = [100, 190, 280, 370, 505, 595, 685, 775]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x100)
    records.append(Write(411, reg.ADDR_CTRL, reg.CTRL_RESYNC))
    model, frames = run_block(records, 776 + 630 + 60)
    assert [f.t0 for f in frames] == [191, 281, 371, 461, 551, 686, 776]
    flags = [(f.beats[0] >> 42) & 1 for f in frames]
    assert flags == [0, 0, 0, 1, 1, 0, 0]
    assert [(f.beats[0] >> 12) & 0xFFFF for f in frames] == list(range(7))
    assert [s.lane_fail for s in model.slots if s.t0 in (686, 776)] == [0, 0]


def test_resync_before_takeover():
    # Written in the cycle before the takeover T0 at 686, the resync acts at the takeover. Its
    # search starts in that cycle and locks on the header there.
    upstream = [100, 190, 280, 370, 505, 595, 685, 775]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x100)
    records += [Write(411, reg.ADDR_CTRL, reg.CTRL_RESYNC),
                Write(685, reg.ADDR_CTRL, reg.CTRL_RESYNC)]
    model, frames = run_block(records, 776 + 630 + 60)
    assert [a.h0 for a in model.attempts if a.success] == [100, 505, 685]
    assert [f.t0 for f in frames] == [191, 281, 371, 461, 551, 686, 776]
    assert [(f.beats[0] >> 42) & 1 for f in frames] == [0, 0, 0, 1, 1, 1, 0]


def test_backpressure_drop():
    upstream = [100 + 90 * i for i in range(7)]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x200)
    records.append(Backpressure(821, 200))
    model, frames = run_block(records, upstream[-1] + 1 + 630 + 60)
    assert [f.t0 for f in frames] == [191, 281, 461, 551, 641]
    assert [f.exact for f in frames] == [False, False, False, True, True]
    assert [(f.beats[0] >> 43) & 1 for f in frames] == [0, 0, 1, 0, 0]
    assert [s.t0 for s in model.slots if s.dropped] == [371]


def test_jet_counter():
    # Lone towers of 201 to 204 against JET_THR 202: two jets, one in the dropped third frame
    upstream = [100 + 90 * i for i in range(5)]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x300)
    records += [Write(20, reg.SETTING_ADDR["jet_thr"], 202), Write(23, reg.ADDR_CTRL, 1),
                Backpressure(821, 200), Write(1100, reg.ADDR_CTRL, reg.CTRL_SNAPSHOT),
                Read(1102, 0x0130), Read(1105, 0x0138), Read(1108, 0x013C), Read(1111, 0x0108)]
    model, frames = run_block(records, 1240)
    reads = [r.data for r in records if isinstance(r, Read)]
    assert reads == [4, 2, 0, 1], reads
    assert [(f.beats[0] >> 51) & 0xF for f in frames] == [0, 0, 1, 0]


def test_reset_access():
    upstream = [100 + 90 * i for i in range(6)]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x300)
    # The readies open in the second cycle after the internal reset (371), and the accesses
    # taken then act in the next
    records += [Reset(364, 4), Write(372, reg.SETTING_ADDR["seed_thr"], 41),
                Read(372, reg.ADDR_ID), Read(375, reg.SETTING_ADDR["seed_thr"])]
    model, frames = run_block(records, 1100)
    reads = [r for r in records if isinstance(r, Read)]
    writes = [w for w in records if isinstance(w, Write)]
    assert (reads[0].data, reads[0].resp, writes[0].resp) == (ID_VALUE, reg.OKAY, reg.OKAY)
    assert reads[1].data == 41
    # Next header at 460 is 90 cycles after the reset ends, so it locks and 551 is first
    assert model.attempts[-1].h0 == 460 and not frames


def test_quiet_after_discard():
    # The discarded attempt at 100 does not restart the quiet count, so 133 opens a window
    silent = [LaneMod(0, 0, 2, 1)] + [LaneMod(k, 0, 5, 0) for k in range(1, 10)]
    records = [Reset(0, 10), Slot(100, 0x100, np.zeros((NUM_PHI, NE), dtype=np.uint16), silent)]
    records += lane_frames([133 + 90 * i for i in range(4)], 0x100)
    model, frames = run_block(records, 133 + 270 + 1 + 630 + 60)
    assert [(a.h0, a.success) for a in model.attempts] == [(100, False), (133, True)]
    assert [f.t0 for f in frames] == [224, 314, 404]


def test_old_slot_at_verdict():
    # New phase 17 cycles later: the verdict at 461 meets the old T0 461, which is still sent
    upstream = [100, 190, 280, 387, 477, 567, 657]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x100)
    records.append(Write(300, reg.ADDR_CTRL, reg.CTRL_RESYNC))
    model, frames = run_block(records, 658 + 630 + 60)
    assert model.attempts[-1].when == 461
    assert [f.t0 for f in frames] == [191, 281, 371, 461, 568, 658]
    assert [(f.beats[0] >> 42) & 1 for f in frames] == [0, 0, 1, 1, 0, 0]


def test_spy_capture_and_refusals():
    upstream = [100 + 90 * i for i in range(12)]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x200)
    records += [Write(200, 0x0300, 1), Write(369, 0x0300, 4), Write(372, 0x0300, 4),
                Write(380, 0x0300, 5), Read(373, 0x0304)]
    model, frames = run_block(records, upstream[-1] + 1 + 630 + 60)
    writes = [w for w in records if isinstance(w, Write)]
    assert [w.resp for w in writes] == [reg.OKAY, reg.SLVERR, reg.OKAY, reg.SLVERR]
    packet = model.spy.packets[0]
    assert packet.kind == "in" and packet.cycle == 372
    assert packet.words[0] == 1 | (0x212 << 16) | (0x3FF << 38) | (0x5A << 56)
    assert packet.headers == [280] * 10
    # Armed, triggered, input captured and reading the input buffer
    assert [r for r in records if isinstance(r, Read)][0].data == 0x27


def test_spy_readout_past_end():
    # The capture of T0 281 is readable from 372 (input) and 951 (output). Each end cycle falls
    # between two output frames, so the readout is the only thing left open at E.
    def records(command, kind, backpressure):
        chosen = [Reset(0, 10)] + lane_frames([100, 190, 280], 0x200)
        chosen += [Write(200, ADDR_SPY_CTRL, ARM), Write(command, ADDR_SPY_CTRL, kind)]
        return chosen + [SpyBackpressure(*b) for b in backpressure]

    for command, kind, backpressure, last in ((392, READ_IN, [], 1136),
                                              (960, READ_OUT, [], 1044),
                                              (960, READ_OUT, [(1000, 30)], 1074),
                                              (392, READ_IN, [(700, 40)], 1176)):
        model, _ = run_block(records(command, kind, backpressure), last)
        packet = model.spy.packets[0]
        assert (packet.cycle, packet.end_late, packet.end_early) == (command, last, last - 3)

        # The last word may come after E, or surely does
        for end in (last - 1, last - 4):
            try:
                run_block(records(command, kind, backpressure), end)
            except AmbiguousStimulus as error:
                assert f"spy readout from {command}" in str(error), str(error)
                continue
            raise AssertionError(f"readout from {command} ending at {last} passed with E {end}")


def test_counter_wrap():
    upstream = [100 + 90 * i for i in range(4)]
    records = [Reset(0, 10)] + lane_frames(upstream, 0x300)
    records += [Deposit(20, "event", 0xFFFF), Deposit(21, "events", 2 ** 64 - 2),
                Write(1000, reg.ADDR_CTRL, reg.CTRL_SNAPSHOT), Read(1002, 0x0100),
                Read(1005, 0x0104)]
    model, frames = run_block(records, upstream[-1] + 1 + 630 + 60)
    assert [(f.beats[0] >> 12) & 0xFFFF for f in frames] == [0xFFFF, 0, 1]
    reads = [r for r in records if isinstance(r, Read)]
    assert [r.data for r in reads] == [0, 0]  # two frames released by 1000


def test_words_without_start():
    # Stray words repeat the header word without its strobe and change nothing. A frame sent
    # without its strobe fails the lane as a missing header and leaves LANE_SKEW as it was.
    upstream = [100 + 90 * i for i in range(5)]
    mods = {100: [LaneMod(0, 0, 9, -1), LaneMod(1, 6, 9, 3)],
            190: [LaneMod(2, 4, 0, 0), LaneMod(3, 2, 9, 76)],
            280: [LaneMod(2, 7, 10, 0), LaneMod(1, 0, 9, 74)]}
    # LANE_SKEW changes at T0+90, so a read acting at T0+89 still returns the slot before. Reads
    # one cycle apart cannot share a run, so the two edges go in two runs.
    for cycles, values in (((280, 371, 460), [0, 4, 4]), ((281, 461), [4, 0])):
        records = [Reset(0, 10)] + lane_frames(upstream, 0x300, mods)
        records += [Read(n, reg.ADDR_LANE_SKEW + 8) for n in cycles]
        model, frames = run_block(records, upstream[-1] + 1 + 630 + 60)
        assert [(a.h0, a.success) for a in model.attempts] == [(100, True)]
        assert [(f.beats[0] >> 28) & 0x3FF for f in frames] == [0, 0b100, 0, 0]
        assert [r.data for r in records if isinstance(r, Read)] == values


def test_access_held_over_reset_end():
    # Raised in the last cycle of the internal reset (35) or the cycle after it, taken when the
    # readies open (37) and acting in the next
    records = [Reset(0, 10), Write(20, reg.SETTING_ADDR["seed_thr"], 50), Reset(30, 4),
               Write(38, reg.SETTING_ADDR["seed_thr"], 60, early=2),
               Read(38, reg.SETTING_ADDR["seed_thr"], early=1),
               Read(41, reg.SETTING_ADDR["seed_thr"])]
    run_block(records, 100)
    assert [r.data for r in records if isinstance(r, Read)] == [40, 60]
    assert refused([Reset(0, 10), Reset(30, 4), Read(37, reg.ADDR_ID)])
    for early in (3, 4):
        try:
            run_block([Reset(0, 10), Reset(30, 4), Read(38, reg.ADDR_ID, early=early)], 100)
        except AmbiguousStimulus:
            continue
        raise AssertionError(f"a read raised {early} cycles before the end of the reset passed")


def refused(records, end=100):
    try:
        run_block(records, end)
    except AmbiguousStimulus:
        return True
    return False


def test_write_held_by_response():
    # The response of the write acting at 20 is valid from 21 and taken at 24, so the next write
    # is taken at 25 and acts at 26. A read acting with it returns the value before it.
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    records = [Reset(0, 10), Write(20, seed_thr, 50, stall=3), Write(26, seed_thr, 51, early=2),
               Read(26, seed_thr), Read(29, seed_thr)]
    run_block(records, 100)
    assert [r.data for r in records if isinstance(r, Read)] == [50, 51]
    assert refused([Reset(0, 10), Write(20, seed_thr, 50, stall=3), Write(25, seed_thr, 51,
                                                                           early=2)])
    assert refused([Reset(0, 10), Write(20, seed_thr, 50, stall=3), Write(27, seed_thr, 51,
                                                                           early=2)])


def test_port_spacing():
    # With no stall an access occupies its side for three cycles, reads and writes apart
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    records = [Reset(0, 10), Write(20, seed_thr, 50), Write(23, seed_thr, 51),
               Read(20, seed_thr), Read(23, seed_thr), Read(26, seed_thr)]
    run_block(records, 100)
    assert [r.data for r in records if isinstance(r, Read)] == [40, 50, 51]
    assert refused([Reset(0, 10), Write(20, seed_thr, 50), Write(22, seed_thr, 51)])
    assert refused([Reset(0, 10), Read(20, seed_thr), Read(22, seed_thr)])
    assert refused([Reset(0, 10), Read(12, seed_thr)])


def test_split_write_held_by_response():
    # The earlier channel of a split write waits for the response before it, and is taken at 25
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    for lead in (2, -2, 5):
        records = [Reset(0, 10), Write(20, seed_thr, 50, stall=3),
                   Write(26 + abs(lead), seed_thr, 51, lead=lead, early=3),
                   Read(27 + abs(lead), seed_thr)]
        run_block(records, 100)
        assert records[-1].data == 51
        assert refused([Reset(0, 10), Write(20, seed_thr, 50, stall=3),
                        Write(27 + abs(lead), seed_thr, 51, lead=lead, early=3)])


def test_write_dropped_by_reset():
    # Accepted at 29, before rst_n falls at 30, a write never acts and gets no response
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    records = [Reset(0, 10), Write(30, seed_thr, 50, resp=CUT), Reset(30, 4),
               Read(38, seed_thr)]
    run_block(records, 100)
    assert records[-1].data == 40
    for cycle in (29, 31):
        try:
            run_block([Reset(0, 10), Write(cycle, seed_thr, 50, resp=CUT), Reset(30, 4)], 100)
        except ValueError:
            continue
        raise AssertionError(f"a whole write cut at {cycle} passed")



def test_long_lead():
    # AW is taken at 13 and W 1,000 cycles later, so the write acts at 1014. The stimulus file
    # lists it ahead of the records of its lead, and a reset in the lead needs a cut write.
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    records = [Reset(0, 10), Backpressure(20, 4), Write(1014, seed_thr, 50, lead=1000),
               Read(500, seed_thr), Read(1014, seed_thr), Read(1017, seed_thr)]
    run_block(records, 1100)
    assert [r.data for r in records if isinstance(r, Read)] == [40, 40, 50]
    order = [type(r) for r in sort_records(records)]
    assert order.index(Write) < order.index(Backpressure) < order.index(Read)
    assert refused([Reset(0, 10), Write(1014, seed_thr, 50, lead=-1000), Reset(500, 4)], 1100)
    run_block([Reset(0, 10), Write(1014, seed_thr, 50, resp=CUT, lead=-1000), Reset(500, 4)],
              1100)


def test_reset_early_in_lead():
    # AW or W is taken alone at 13 for a lead of 1,000 cycles, and rst_n falls in the cycle
    # after it, halfway or three cycles before the act cycle. The next two writes, in the other
    # order and then in the same one, are taken as the readies open after the reset, long
    # before the act cycle of the cut write.
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    nbr_thr = reg.SETTING_ADDR["nbr_thr"]
    jet_thr = reg.SETTING_ADDR["jet_thr"]
    for lead, low in ((1000, 14), (-1000, 514), (1000, 1011)):
        cut = [Reset(0, 10), Write(1014, seed_thr, 4000, resp=CUT, lead=lead), Reset(low, 4)]
        ready = cut[-1].first_act
        other = -2 if lead > 0 else 2
        records = cut + [Write(ready + 2, nbr_thr, 11, lead=other),
                         Write(ready + 7, jet_thr, 230, lead=-other), Read(ready, seed_thr),
                         Read(ready + 3, nbr_thr), Read(ready + 8, jet_thr)]
        if low > 14:
            records.append(Read(low - 3, seed_thr))
        run_block(records, 1100)
        values = [r.data for r in records if isinstance(r, Read)]
        assert values == [40, 11, 230] + [40] * (low > 14), (lead, low, values)
        assert [r.resp for r in records if isinstance(r, Write)] == [CUT, reg.OKAY, reg.OKAY]

        # A channel taken in the last cycle before rst_n falls, or in the cycle after the
        # internal reset, is refused
        for opened in (low - 1, ready - 2):
            assert refused(cut + [Write(opened + 3, nbr_thr, 11, lead=other)], 1100)

    # The spacing of a case keeps the cut write and the writes after its reset where they are
    from .cases import Scenario
    sc = Scenario(LARGE, 1, {})
    sc.records += [Write(1014, seed_thr, 4000, resp=CUT, lead=-1000), Reset(514, 4)]
    ready = Reset(514, 4).first_act
    sc.write(nbr_thr, 11, at=ready + 2, lead=2)
    sc.write(jet_thr, 230, at=ready + 7, lead=-2)
    sc.settle_accesses()
    assert sc.moved == [] and sc.after_reset == 0
    assert [r.cycle for r in sc.records if isinstance(r, Write)] == [1014, ready + 2, ready + 7]


def test_paired_write_with_lead():
    # The commit acting at 200 applies at the T0 at 281, and its pending bit is clear from 312
    # at the latest. A shadow write whose first channel is taken at 203, while the bit is set,
    # is refused when it acts at 281, pairs with its STATUS read in the clearing window, and is
    # accepted from 312. Another write at 312 or later settles the register.
    hcycles = [100 + 90 * i for i in range(5)]
    seed_thr = reg.SETTING_ADDR["seed_thr"]
    for act, resp in ((281, reg.SLVERR), (282, PAIRED), (297, PAIRED), (311, PAIRED),
                      (312, reg.OKAY)):
        for sign in (1, -1):
            records = [Reset(0, 10)] + lane_frames(hcycles, 0x200)
            write = Write(act, seed_thr, 4000, lead=sign * (act - 204))
            settle = Write(act + 3 if act > 308 else 312, seed_thr, 1000 + act)
            records += [Write(200, reg.ADDR_CTRL, 1), write, Read(act, reg.ADDR_STATUS), settle,
                        Read(settle.cycle + 1, seed_thr)]
            model, _ = run_block(records, 900)
            assert (write.resp, settle.resp, records[-1].data) == (resp, reg.OKAY, 1000 + act)
            assert model.slots[1].settings.seed_thr == 40

            # Without the STATUS read of its act cycle a write that may be clearing is refused
            if resp == PAIRED:
                lone = [r for r in records if not (isinstance(r, Read) and r.cycle == act)]
                assert refused(lone, 900)

    # The read after a paired write alone depends on when the bit cleared
    records = [Reset(0, 10)] + lane_frames(hcycles, 0x200)
    records += [Write(200, reg.ADDR_CTRL, 1), Write(290, seed_thr, 4000, lead=-86),
                Read(290, reg.ADDR_STATUS), Read(293, seed_thr)]
    assert refused(records, 900)

    # A COMMIT chain whose first COMMIT comes 81 cycles after its other channel
    records = [Reset(0, 10)] + lane_frames(hcycles, 0x200)
    records += [Write(200, reg.ADDR_CTRL, 1), Write(285, reg.ADDR_CTRL, 1, lead=81)]
    records += [Write(n, reg.ADDR_CTRL, 1) for n in range(288, 313, 3)]
    records += [Read(n, reg.ADDR_STATUS) for n in range(285, 313, 3)]
    records.append(Read(315, reg.ADDR_STATUS))
    model, _ = run_block(records, 900)
    assert (model.commit.accept, model.commit.accept_last, model.commit.apply_t0) == \
        (285, 312, 371)
    assert records[-1].data & 0x2
    assert all(w.resp == PAIRED for w in records if isinstance(w, Write) and w.cycle > 280)


def test_pinned_access_moves_fail():
    # Two reads asked for three cycles apart keep their cycles, two cycles apart fail the
    # expansion, and a read marked free to move is moved and listed with its reason
    from .cases import Scenario
    seed_thr = reg.SETTING_ADDR["seed_thr"]

    def scenario(second, free=None):
        sc = Scenario(LARGE, 1, {})
        sc.read(seed_thr, at=20)
        sc.read(seed_thr, at=second, free=free)
        sc.settle_accesses()
        return sc

    assert scenario(23).moved == []
    for placed_later in (False, True):
        sc = Scenario(LARGE, 1, {})
        cycles = (24, 22) if placed_later else (22, 24)
        try:
            for cycle in cycles:
                sc.read(seed_thr, at=cycle)
            sc.settle_accesses()
        except ValueError:
            continue
        raise AssertionError(f"reads at {cycles} were moved without failing the expansion")
    sc = scenario(22, free="any cycle after the first read")
    assert sc.moved == [("Read", seed_thr, 22, 23, "any cycle after the first read")], sc.moved
    for reason in ("", " ", 1):
        try:
            scenario(22, free=reason)
        except ValueError:
            continue
        raise AssertionError(f"free={reason!r} was taken as a reason")

TESTS = [value for name, value in sorted(globals().items()) if name.startswith("test_")]
for module in (far_selftest, meeting_selftest):
    TESTS += [value for name, value in sorted(vars(module).items()) if name.startswith("test_")]


def main():
    failed = 0
    for test in TESTS:
        try:
            test()
            print(f"pass  {test.__name__}")
        except Exception:
            failed += 1
            print(f"FAIL  {test.__name__}")
            traceback.print_exc()
    print(f"{len(TESTS) - failed} of {len(TESTS)} self-tests pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
