import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

from .build import SWEEP_BREAKS
from .event import (EventSettings, QueueVariant, calibrate, failed_rings, find_seeds, mask_runs,
                    run_queue, subtract, sweep)
from .stimulus import Slot

VARIANTS = {
    "fifo": QueueVariant(),
    "queued": QueueVariant(queued=True),
    "queued-free": QueueVariant(queued=True, suppressed_free=True),
    "covered": QueueVariant(covered=True),
    "queued-covered": QueueVariant(queued=True, covered=True),
    "queued-label": QueueVariant(queued=True, by_label=True),
    "label": QueueVariant(by_label=True),
    "bound": QueueVariant(free_empty=True),
    "raising": QueueVariant(raising_budget=True),
    "staged": QueueVariant(queued=True, staged=True),
}


def pass_four(raw, settings):
    num_eta = raw.shape[1]
    cal_et, cal_sat = calibrate(raw, settings)
    sub_et, _, _ = subtract(cal_et, cal_sat, failed_rings(0, num_eta), settings.pu_cut)
    mask, _, labels, _ = find_seeds(sub_et, settings.nbr_thr, settings.seed_thr)
    runs = mask_runs(mask)
    for p in range(1, 5):
        labels = sweep(labels, runs, p, SWEEP_BREAKS[p - 1])
    return labels, mask


def study_event(job):
    raw, names = job
    p4, mask = pass_four(raw.astype(np.int64), EventSettings.identity(raw.shape[1]))
    out = {}
    for name in names:
        _, unconverged, trace = run_queue(p4, mask, variant=VARIANTS[name])
        empty = [r for r in trace.records if r.raised == 0]
        out[name] = {
            "unconverged": unconverged,
            "pops": trace.pops,
            "empty": len(empty),
            "duplicate": sum(r.duplicate for r in empty),
            "candidate": sum(r.candidate for r in empty),
            "candidate_raised": sum(r.candidate and r.neighbour_raised for r in empty),
            "repeat": sum(r.repeat for r in empty),
            "other": sum(not r.candidate and not r.duplicate and not r.repeat for r in empty),
            "suppressed": trace.suppressed,
            "covered": trace.covered,
            "skipped": trace.skipped,
            "drop": trace.drop,
        }
    return out


def events_of(case, sample):
    from .cases import build_case

    spec = json.loads(Path(case).read_text())
    _, scenario = build_case(spec)
    slots = [r for r in scenario.records if isinstance(r, Slot)]
    # The first frame only locks the block, so event n is the frame after it
    images = [s.rows for s in slots[1:]]
    return images[:sample] if sample else images


COUNTS = ("pops", "empty", "duplicate", "repeat", "candidate", "candidate_raised", "other",
          "suppressed", "covered", "skipped")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.queue_study")
    parser.add_argument("--case", default="dv/tests/cases/occupancy_10k.json")
    parser.add_argument("--events", type=int, default=0, help="first N events only")
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--variants", default="fifo,queued,covered,queued-covered",
                        help="comma-separated, from " + ", ".join(VARIANTS))
    args = parser.parse_args(argv)
    names = args.variants.split(",")
    for name in names:
        if name not in VARIANTS:
            parser.error(f"unknown variant {name}")

    images = events_of(args.case, args.events)
    with ProcessPoolExecutor(args.workers) as pool:
        results = list(pool.map(study_event, [(raw, names) for raw in images], chunksize=20))

    total = len(results)
    print(f"case {Path(args.case).stem}, {total} events")
    for name in names:
        rows = [r[name] for r in results]
        failed = [n for n, r in enumerate(rows) if r["unconverged"]]
        print(f"{name}: convergence {total - len(failed)}/{total} = "
              f"{1 - len(failed) / total:.5f}, unconverged {' '.join(map(str, failed)) or 'none'}"
              f", events at the pop budget {sum(r['pops'] == 80 for r in rows)}, with a queue "
              f"drop {sum(r['drop'] for r in rows)}")
        sums = {key: sum(r[key] for r in rows) for key in COUNTS}
        print("  all events: " + ", ".join(f"{key} {value}" for key, value in sums.items()))
        sums = {key: sum(rows[n][key] for n in failed) for key in COUNTS}
        print("  unconverged events: " + ", ".join(f"{key} {value}"
                                                    for key, value in sums.items()))
        for n in failed:
            print(f"    event {n}: " + ", ".join(f"{key} {rows[n][key]}" for key in COUNTS))
        # Events unconverged in the first variant, as each later variant leaves them
        if name != names[0]:
            base = [n for n, r in enumerate(results) if r[names[0]]["unconverged"]]
            print(f"  of the {len(base)} unconverged under {names[0]}, still unconverged "
                  f"{sum(rows[n]['unconverged'] for n in base)}; newly unconverged "
                  f"{' '.join(str(n) for n in failed if n not in base) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
