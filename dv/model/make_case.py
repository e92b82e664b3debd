import argparse
import json
import os
import sys
from pathlib import Path

import numpy as np

from .block import AmbiguousStimulus, BlockModel, evaluate_event
from .build import MAX_SEEDS, NUM_PHI, WEIGHT_SCALE
from .event import QUEUE_BUFFERS, frame_beats
from .cases import build_case
from .check import EXEMPT_WEIGHT, CheckReport
from .jet_check import ANGLE_TOLERANCE, DEFINED_MAGNITUDE, MET_TOLERANCE, SEAM_ROWS
from .stimulus import (PAIRED, Read, Slot, Write, read_expect, read_stim, write_expect,
                       write_spy, write_stim)

CONVERGENCE_TARGET = 0.999


def same_records(first, second):
    if len(first) != len(second):
        return f"{len(first)} records written, {len(second)} read back"
    key = lambda r: (r.cycle, type(r).__name__)
    for a, b in zip(sorted(first, key=key), sorted(second, key=key)):
        if type(a) is not type(b):
            return f"record type differs at cycle {a.cycle}"
        if isinstance(a, Slot):
            if (a.hcycle, a.bcid, [vars(m) for m in a.mods]) != \
                    (b.hcycle, b.bcid, [vars(m) for m in b.mods]) \
                    or not np.array_equal(a.rows, b.rows):
                return f"slot at {a.hcycle} differs after the round trip"
        elif vars(a) != vars(b):
            return f"{type(a).__name__} at {a.cycle} differs after the round trip"
    return None


def summarise(name, spec, build, model, scenario, frames):
    report = CheckReport()
    evaluated = []
    for slot in model.slots:
        if slot.summary is not None:
            evaluated.append(slot)
            report.merge(slot.summary.check)
    released = [s for s in model.slots if s.released]
    unconverged = [s for s in evaluated if s.summary.unconverged]
    physics = [s for s in evaluated if s.lane_fail == 0]

    def total(key):
        return sum(s.summary.stats[key] for s in evaluated)

    def events_with(test):
        return sum(1 for s in evaluated if test(s.summary))

    lines = [f"case {name}: generator {spec['generator']}, seed {spec['seed']}, "
             f"build {build.name}, end cycle {model.end}"]
    lines.append(f"slots {len(model.slots)}, released {len(released)}, frames listed "
                 f"{len(frames)}, dropped {sum(s.dropped for s in released)}, resync frames "
                 f"{sum(s.resync for s in released)}")
    free = [m for m in scenario.moved if m[4]]
    lines.append(f"accesses moved by the port spacing {len(scenario.moved)}, of them placed at a"
                 f" given cycle and free to move {len(free)}, and moved to the first open cycle"
                 f" after a reset {scenario.after_reset}")
    for kind, addr, asked, placed, reason in free[:20]:
        lines.append(f"  {kind} {addr:04x} asked at {asked}, taken at {placed}: {reason}")
    lines.append(f"lock attempts {len(model.attempts)}, successful "
                 f"{sum(a.success for a in model.attempts)}")
    lines.append(f"events evaluated {len(evaluated)}, with every lane good {len(physics)}")
    if evaluated:
        fraction = 1 - len(unconverged) / len(evaluated)
        verdict = "met" if fraction >= CONVERGENCE_TARGET else "NOT MET"
        lines.append(f"convergence {len(evaluated) - len(unconverged)}/{len(evaluated)} = "
                     f"{fraction:.5f} (target {CONVERGENCE_TARGET}, {verdict})")
    lines.append("unconverged events (event number, T0): "
                 + (" ".join(f"{s.seq}@{s.t0}" for s in unconverged) or "none"))
    lines.append(f"scipy check: {report.scipy_checked} converged events compared, "
                 f"{len(report.failures)} failures")
    lines.append(f"seed check: {report.seed_checked} events against the raster-order search")
    for failure in report.failures[:20]:
        lines.append(f"  FAIL {failure}")
    lines.append(f"centroids: {report.centroid_checked} clusters checked against the float "
                 f"split, largest error eta {report.max_eta_error / 16:.4f} phi "
                 f"{report.max_phi_error / 16:.4f} tower, {len(report.accuracy)} beyond 1/16, "
                 f"{report.centroid_exempt} exempt with a weight below {EXEMPT_WEIGHT}")
    bands = (f"below {EXEMPT_WEIGHT}", f"{EXEMPT_WEIGHT} to {WEIGHT_SCALE - 1}",
             f"{WEIGHT_SCALE} and above")
    lines.append("  weight bands (clusters, largest error against the float split): "
                 + ", ".join(f"{name} {count} ({error / 16:.4f} tower)" for name, count, error
                             in zip(bands, report.band_clusters, report.band_errors)))
    for item in report.accuracy[:10]:
        lines.append(f"  beyond {item}")
    for item in report.exempt[:10]:
        lines.append(f"  exempt {item}")
    if len(report.exempt) > 10:
        lines.append(f"  exempt and not listed: {len(report.exempt) - 10}")
    if evaluated:
        clusters = [len(s.summary.clusters) for s in evaluated]
        lines.append(f"clusters {sum(clusters)} (max {max(clusters)} per event), seeds "
                     f"{total('seeds')}, mask towers {total('mask')}, queue pops "
                     f"{total('pops')}")
        lines.append(
            f"events with seed overflow {events_with(lambda e: e.seed_overflow)}, far drop "
            f"{events_with(lambda e: e.far_drop)}, saturation {events_with(lambda e: e.sat_flag)}"
            f", queue drop {events_with(lambda e: e.stats['queue_drop'])}, orphan pools "
            f"{total('orphan_pools')}, far records {total('far_records')}, shared towers "
            f"{total('shared')}, sat clusters {total('sat_clusters')}, clusters above 65535 "
            f"{total('big_clusters')}, clusters with E 0 {total('zero_clusters')}")
        drops = {kind: [s.summary.stats["queue_drops"][kind] for s in evaluated]
                 for kind in QUEUE_BUFFERS}
        lines.append(
            "queue overflow (events, drops): "
            + ", ".join(f"{kind} {sum(n > 0 for n in counts)} ({sum(counts)})"
                        for kind, counts in drops.items())
            + f"; largest staging {max(s.summary.stats['max_staging'] for s in evaluated)} "
            f"rows, largest FIFO {max(s.summary.stats['max_fifo'] for s in evaluated)} entries")
        lines.append(
            f"jets {total('jets')} (max {max(s.summary.stats['jets'] for s in evaluated)} per "
            f"event), candidates {total('jet_candidates')}, beyond 12 "
            f"{total('jets_over_limit')}, sat jets {total('sat_jets')}, jets above 65535 "
            f"{total('big_jets')}, events with HT {total('ht_nonzero')}, met clamped "
            f"{total('met_clamped')}")
        lines.append(seed_row_line(evaluated, build.num_eta))
        seam = edge = 0
        for s in evaluated:
            seam |= s.summary.stats["seam_rows"]
            edge |= s.summary.stats["edge_rings"]
        lines.append("jet centres on the seam rows 68 to 4: "
                     + " ".join(str(row) for i, row in enumerate(SEAM_ROWS) if seam >> i & 1)
                     + ", within four rings of the eta edges: "
                     + " ".join(str(ring) for i, ring in enumerate(
                         list(range(4)) + list(range(build.num_eta - 4, build.num_eta)))
                         if edge >> i & 1))
    lines.append(f"jet check: {report.jet_events} events against the brute-force finder, "
                 f"{report.jets_compared} jets compared")
    lines += missing_et_lines(report)
    failed = [(s.seq, s.t0, s.lane_fail) for s in model.slots if s.lane_fail and not s.resync]
    lines.append("lane failures (event number@T0:mask): "
                 + (" ".join(f"{q}@{t}:{m:03x}" for q, t, m in failed[:60]) or "none")
                 + (" ..." if len(failed) > 60 else ""))
    if scenario.mix is not None:
        mix = scenario.mix
        lines.append("traffic mix: " + ", ".join(f"{k} {v}" for k, v in mix["kinds"].items())
                     + " events; lane errors " + ", ".join(f"{k} {v}"
                                                          for k, v in mix["errors"].items())
                     + f"; commits {mix['commits']}")
    packets = model.spy.packets
    lines.append(f"spy packets {len(packets)} (input {sum(p.kind == 'in' for p in packets)}, "
                 f"output {sum(p.kind == 'out' for p in packets)}, cut by reset "
                 f"{sum(p.cut for p in packets)})")
    writes = [r for r in scenario.records if isinstance(r, Write)]
    reads = [r for r in scenario.records if isinstance(r, Read)]
    lines.append(f"frames cut by reset {sum(f.cut > 0 for f in frames)}")
    lines.append(f"register writes {len(writes)} ({sum(w.resp == 2 for w in writes)} SLVERR, "
                 f"{sum(w.resp == PAIRED for w in writes)} paired with a STATUS read), "
                 f"reads {len(reads)} ({sum(r.data == 'x' for r in reads)} unchecked)")

    problems = []
    if report.failures:
        problems.append("scipy, seed, jet or invariant check failed")
    slots_by_t0 = {s.t0: s for s in model.slots}
    for t0, mask in sorted(scenario.intended.items()):
        slot = slots_by_t0.get(t0)
        if slot is not None and not slot.resync and slot.lane_fail != mask:
            problems.append(f"slot T0 {t0}: lane failures {slot.lane_fail:03x}, case built for "
                            f"{mask:03x}")
    for t0, (kinds, flag) in sorted(scenario.queue_plan.items()):
        slot = slots_by_t0.get(t0)
        if slot is None or slot.summary is None:
            problems.append(f"slot T0 {t0}: no event for the queue plan")
            continue
        found = {kind for kind, n in slot.summary.stats["queue_drops"].items() if n}
        if found != set(kinds) or slot.summary.unconverged != flag:
            problems.append(f"slot T0 {t0}: queue drops in {sorted(found) or 'none'}, "
                            f"unconverged {int(slot.summary.unconverged)}, case built for "
                            f"{sorted(kinds) or 'none'} and {int(flag)}")
    for t0, positions in sorted(scenario.seed_plan.items()):
        slot = slots_by_t0.get(t0)
        if slot is None or slot.summary is None:
            problems.append(f"slot T0 {t0}: no event for the seed plan")
            continue
        found = list(slot.summary.stats["seed_positions"])
        if found != positions:
            missing = sorted(set(positions) - set(found))[:4]
            extra = sorted(set(found) - set(positions))[:4]
            problems.append(f"slot T0 {t0}: {len(found)} seeds, case built for {len(positions)}"
                            f" (missing {missing or 'none'}, extra {extra or 'none'})")
    if scenario.locks is not None:
        locks = [a.h0 for a in model.attempts if a.success]
        if locks != scenario.locks:
            problems.append(f"locks at {locks}, case built for {scenario.locks}")
    if scenario.attempts is not None:
        attempts = [(a.h0, a.success) for a in model.attempts]
        if attempts != scenario.attempts:
            problems.append(f"lock attempts {attempts}, case built for {scenario.attempts}")
    if scenario.resync_frames is not None:
        resync = [s.t0 for s in released if s.resync]
        if resync != scenario.resync_frames:
            problems.append(f"resync frames at {resync}, case built for "
                            f"{scenario.resync_frames}")
    return lines, problems, (len(evaluated), len(unconverged), len(report.accuracy),
                             len(report.met_beyond) + len(report.angle_beyond))


def seed_row_line(evaluated, num_eta):
    """Labelled seeds per row, and the events at and past the seed limit."""
    per_row = []
    edges = [0, 0]
    every = 0
    for slot in evaluated:
        positions = slot.summary.stats["seed_positions"]
        every += len({p for p, _ in positions}) == NUM_PHI
        labelled = positions[:MAX_SEEDS]
        counts = np.bincount(np.array([p for p, _ in labelled], dtype=int), minlength=NUM_PHI)
        per_row.append(counts)
        edges[0] += sum(e == 0 for _, e in labelled)
        edges[1] += sum(e == num_eta - 1 for _, e in labelled)
    seeds = [slot.summary.stats["seeds"] for slot in evaluated]
    return (f"seed rows: most labelled seeds in one row {max(c.max() for c in per_row)}, rows "
            f"with more than four {sum(int((c > 4).sum()) for c in per_row)}, events with every "
            f"row seeded {every}, events at {MAX_SEEDS} seeds "
            f"{seeds.count(MAX_SEEDS)} and past it {sum(n > MAX_SEEDS for n in seeds)}, labelled "
            f"seeds on eta 0 {edges[0]} and on eta {num_eta - 1} {edges[1]}")


def missing_et_lines(report):
    met_verdict = "met" if not report.met_beyond else "NOT MET"
    angle_verdict = "met" if not report.angle_beyond else "NOT MET"
    lines = [
        f"missing ET magnitude: {report.met_events} events against the float sums, worst error "
        f"{report.met_worst:.3f} counts, {len(report.met_beyond)} beyond {MET_TOLERANCE} "
        f"(target {MET_TOLERANCE} counts, {met_verdict})",
        f"missing ET angle: {report.angle_events} events, worst error {report.angle_worst:.3f} "
        f"units of 1/1024 turn, {len(report.angle_beyond)} beyond {ANGLE_TOLERANCE:.3f} "
        f"(target one table step, {angle_verdict}), {report.angle_undefined} events below "
        f"{DEFINED_MAGNITUDE:.0f} count not compared",
    ]
    for item in (report.met_beyond + report.angle_beyond)[:10]:
        lines.append(f"  {item}")
    return lines


def boundary_check(model):
    """How many settings changes give a different frame one slot early and one slot late."""
    slots = [s for s in model.slots if s.settings is not None and s.raw is not None]

    def beats(slot, settings):
        result = evaluate_event(slot.raw, slot.lane_fail, settings, "boundary", False)
        return frame_beats(result, slot.seq, slot.bcid, slot.lane_fail, False, False)

    changes = late = early = pinned = 0
    for before, after in zip(slots, slots[1:]):
        if before.settings is after.settings:
            continue
        changes += 1
        late_seen = beats(after, before.settings) != beats(after, after.settings)
        early_seen = beats(before, after.settings) != beats(before, before.settings)
        late += late_seen
        early += early_seen
        pinned += late_seen and early_seen
    return (f"settings boundaries: {changes} changes, first new event differs under the old set "
            f"in {late}, last old event differs under the new set in {early}, both in "
            f"{pinned}"), pinned


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.make_case")
    parser.add_argument("case")
    parser.add_argument("outdir")
    parser.add_argument("--workers", type=int,
                        default=int(os.environ.get("MODEL_WORKERS", min(8, os.cpu_count() or 1))))
    parser.add_argument("--strict", action="store_true",
                        help="also fail on unmet convergence or centroid targets")
    args = parser.parse_args(argv)

    spec = json.loads(Path(args.case).read_text())
    name = Path(args.case).stem
    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)

    build, scenario = build_case(spec)
    boundary = spec.get("options", {}).get("boundary_check", False)
    model = BlockModel(build, scenario.records, workers=args.workers, keep_raw=boundary)
    try:
        frames = model.run()
    except AmbiguousStimulus as error:
        print(f"{name}: stimulus leans on open behaviour: {error}", file=sys.stderr)
        return 2

    write_stim(out / "stim.txt", build, scenario.records)
    write_expect(out / "expect.txt", build, frames)
    write_spy(out / "spy.txt", model.spy.packets)

    problems = []
    read_build, read_records = read_stim(out / "stim.txt")
    difference = same_records(scenario.records, read_records)
    if read_build != build or difference:
        problems.append(f"stim.txt round trip: {difference or 'build differs'}")
    latency, read_frames = read_expect(out / "expect.txt")
    if latency != build.latency or [(f.t0, f.exact, f.cut, f.beats) for f in read_frames] != \
            [(f.t0, f.exact, f.cut, f.beats) for f in frames]:
        problems.append("expect.txt round trip differs")

    lines, more, (evaluated, unconverged, inaccurate, missed_met) = summarise(
        name, spec, build, model, scenario, frames)
    problems += more
    if args.strict and evaluated and 1 - unconverged / evaluated < CONVERGENCE_TARGET:
        problems.append("convergence target not met")
    if (args.strict or spec.get("options", {}).get("strict_centroids")) and inaccurate:
        problems.append("centroid target not met")
    if args.strict and missed_met:
        problems.append("missing-ET target not met")
    if boundary:
        line, pinned = boundary_check(model)
        lines.append(line)
        if not pinned:
            problems.append("no settings change is pinned to its event boundary")
    lines.append("result: " + ("FAIL, " + "; ".join(problems) if problems else "pass"))
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
