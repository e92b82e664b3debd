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
    for image, labels in ((far_columns(NE, 0, 30, [100]), 20), (far_combs(NE, 10, 100, 120), 2)):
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
