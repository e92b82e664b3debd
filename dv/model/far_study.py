import argparse
import json
import os
import sys
import time
from concurrent.futures import Future
from pathlib import Path

import numpy as np

from .block import BlockModel, EventSummary
from .build import BUILDS, NUM_PHI
from .cases import build_case
from .check import CheckReport
from .event import far_runs, process_event

QUANTILE = 0.9999
DRAIN_RATES = (1, 2, 3, 4)
EARLIER_RECORDS = 3  # run records per row of the earlier far stage


def far_event(raw, lane_fail, settings):
    result = process_event(raw.astype(np.int64), lane_fail, settings)
    rows = far_runs(result.far, result.final)
    stats = {
        "records": np.array([len(row) for row in rows], dtype=np.int64),
        "labels": np.array([len({label for label, _, _ in row}) for row in rows],
                           dtype=np.int64),
        "event_labels": len({label for row in rows for label, _, _ in row}),
        "far_et": int(result.sub_et[result.far].sum()),
    }
    return EventSummary(result.clusters, result.seed_overflow, result.unconverged,
                        result.far_drop, result.sat_flag, result.total_et,
                        result.unclustered_et, stats, CheckReport(), result.jets, result.ht,
                        result.met, result.met_angle)


class StudyModel(BlockModel):
    """The block model with each event reduced to its far-record statistics."""

    def submit(self, slot):
        args = (slot.raw, slot.lane_fail, slot.settings)
        slot.raw = None
        if self.executor is not None:
            return self.executor.submit(far_event, *args)
        done = Future()
        done.set_result(far_event(*args))
        return done


def drain_tail(records, rate):
    """Cycles a drain of rate records per cycle still needs after the last row, with the rows'
    records arriving one row per cycle in phi order."""
    backlog = 0
    for count in records:
        backlog = max(0, backlog + int(count) - rate)
    return -(-backlog // rate)


def quantile(values):
    return int(np.quantile(values, QUANTILE, method="inverted_cdf"))


def bounds(num_eta):
    # Equal final labels on touching towers in a converged event, so two records of a row there
    # are at least one tower apart. An unconverged event can change label from tower to tower.
    converged = (num_eta + 1) // 2
    return converged, num_eta


def study(name, spec, workers, limit):
    if limit:
        spec = dict(spec, events=min(limit, spec["events"]))
    build, scenario = build_case(spec)
    model = StudyModel(build, scenario.records, workers=workers, with_check=False)
    model.run()
    events = [s.summary for s in model.slots if s.summary is not None]
    records = [e.stats["records"] for e in events]
    labels = [e.stats["labels"] for e in events]
    rows = np.concatenate(records)
    row_labels = np.concatenate(labels)
    per_event = np.array([r.sum() for r in records])
    merged_event = np.array([r.sum() for r in labels])
    event_labels = np.array([e.stats["event_labels"] for e in events])
    converged_rows, any_rows = bounds(build.num_eta)
    histogram = np.bincount(rows)
    label_histogram = np.bincount(row_labels)

    lines = [
        f"{name}: {len(events)} events of {spec['events']} (seed {spec['seed']}, build "
        f"{build.name}), {sum(e.unconverged for e in events)} unconverged, far drop "
        f"{sum(e.far_drop for e in events)}",
        f"  records per row: max {rows.max()}, 99.99th percentile {quantile(rows)}, mean "
        f"{rows.mean():.3f}",
        f"  records per event: max {per_event.max()}, 99.99th percentile "
        f"{quantile(per_event)}, mean {per_event.mean():.1f}",
        f"  distinct far labels per row: max {row_labels.max()}, 99.99th percentile "
        f"{quantile(row_labels)}; per event: max {event_labels.max()}",
        f"  records per event merged by label in each row: max {merged_event.max()}, 99.99th "
        f"percentile {quantile(merged_event)}",
        "  rows by records: " + ", ".join(f"{n}: {c}" for n, c in enumerate(histogram) if c),
        f"  events with a row of more than {EARLIER_RECORDS} records: "
        f"{sum(int(r.max()) > EARLIER_RECORDS for r in records)}",
        "  rows by far labels: " + ", ".join(f"{n}: {c}"
                                             for n, c in enumerate(label_histogram) if c),
    ]
    for rate in DRAIN_RATES:
        tail = [drain_tail(r, rate) for r in records]
        merged = [drain_tail(r, rate) for r in labels]
        lines.append(f"  drain at {rate} per cycle, cycles after the last row: max {max(tail)}, "
                     f"99.99th percentile {quantile(tail)}; merged by label max {max(merged)}, "
                     f"99.99th percentile {quantile(merged)}")
    lines.append(
        f"  eta width allows per row {converged_rows} records in a converged event and "
        f"{any_rows} in an unconverged one, so {NUM_PHI * converged_rows} and "
        f"{NUM_PHI * any_rows} per event, and at most {min(64, any_rows)} labels per row")
    return lines


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.far_study")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--workers", type=int,
                        default=int(os.environ.get("MODEL_WORKERS", min(8, os.cpu_count() or 1))))
    parser.add_argument("--limit", type=int, default=0, help="study the first N events only")
    args = parser.parse_args(argv)

    for build in BUILDS.values():
        converged_rows, any_rows = bounds(build.num_eta)
        print(f"build {build.name}: {build.num_eta} rings, at most {converged_rows} records per "
              f"row converged and {any_rows} unconverged")
    for path in args.cases:
        start = time.time()
        spec = json.loads(Path(path).read_text())
        lines = study(Path(path).stem, spec, args.workers, args.limit)
        lines.append(f"  {time.time() - start:.0f} s")
        print("\n".join(lines), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
