import numpy as np

from .build import NUM_PHI
from .event import EventSettings, far_runs, process_event
from .far_cases import far_columns, far_combs, split_tail

NE = 40


def identity(ne=NE):
    return EventSettings.identity(ne)


def test_far_runs_split_on_label_and_gap():
    final = np.full((NUM_PHI, 8), -1, dtype=np.int64)
    final[5] = [0, 0, 1, 1, -1, 1, 2, 2]
    far = final >= 0
    far[5, 7] = False
    rows = far_runs(far, final)
    assert rows[5] == [(0, 0, 1), (1, 2, 3), (1, 5, 5), (2, 6, 6)]
    assert sum(map(len, rows)) == 4


def test_far_worst_images():
    # Twenty records of twenty labels, or of two labels in turn, in all but the seed rows
    columns = far_columns(NE, range(0, NE, 2), [30] * 20, [100] * 20)
    for image, labels in ((columns, 20), (far_combs(NE, 10, 100, 120), 2)):
        result = process_event(image.astype(np.int64), 0, identity())
        rows = far_runs(result.far, result.final)
        assert sum(len(row) == 20 for row in rows) >= 65
        assert max(len({label for label, _, _ in row}) for row in rows) == labels
        assert sum(c.energy for c in result.clusters) + result.unclustered_et == result.total_et


def test_far_touching_labels_when_unconverged():
    result = process_event(split_tail(NE).astype(np.int64), 0, identity())
    rows = far_runs(result.far, result.final)
    assert result.unconverged and result.orphan_pools == 1
    assert rows[57][:2] == [(0, 0, 0), (1, 1, 2)]


def test_far_labels_beyond_eight():
    # Columns on rings 0 to 18 over rows 10 to 24. The column on ring 0 is seeded a row later, so
    # it has the highest label (9) and its far towers start at row 14. Row 13 holds labels 0 to 8
    # and drops label 8 (ring 18). Rows 14 to 24 hold label 9 first and drop labels 7 and 8.
    image = np.zeros((NUM_PHI, NE), dtype=np.int64)
    for eta in range(0, 20, 2):
        image[10:25, eta] = 20
        image[10, eta] = 100 + eta
    image[10, 0] = 20
    image[11, 0] = 150
    result = process_event(image, 0, identity())
    clusters = {c.label: c for c in result.clusters}
    assert result.far_drop and result.unclustered_et == 20 + 11 * 2 * 20
    assert clusters[8].energy == 118 + 2 * 20
    assert clusters[7].energy == 116 + 2 * 20 + 20
    assert clusters[9].energy == 150 + 3 * 20 + 11 * 20
    assert clusters[6].energy == 114 + 2 * 20 + 12 * 20
    assert sum(c.energy for c in result.clusters) + result.unclustered_et == result.total_et


def test_far_label_of_many_runs_is_one_record():
    # Two labels in turn, ten runs each, in rows 2 to 68 of the combs: nothing is dropped
    result = process_event(far_combs(NE, 0, 100, 120).astype(np.int64), 0, identity())
    assert not result.far_drop and result.unclustered_et == 0
    assert sum(c.energy for c in result.clusters) == result.total_et
