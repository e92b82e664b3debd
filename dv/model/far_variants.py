import argparse
import json
import sys
import types
from pathlib import Path

import numpy as np

from . import event
from .cases import build_case
from .stimulus import Slot

# Slot select with a label count that stops at eight and no valid bit: slot 7 takes the OR of
# the eighth and later labels, an empty slot holds label 0, and a run goes to every slot that
# holds its label
UNCHECKED_SLOTS = """def unchecked_slots(row):
    labels = [label for label, _ in row_labels(row)]
    slots = labels[:7] + [0] * max(0, 7 - len(labels))
    last = 0
    for label in labels[7:]:
        last |= label
    slots.append(last)
    out = []
    for slot, held in enumerate(slots):
        runs = [(first, end) for label, first, end in row if label == held]
        if runs:
            out.append((slot, (held, runs)))
    for label, runs in row_labels(row):
        if label not in slots:
            out.append((len(slots), (label, runs)))
    return out"""

# Deliberate test bugs in the far stage, each applied to a copy of event.py in memory
VARIANTS = {
    "seven labels": [("if slot < FAR_LABELS_PER_ROW:", "if slot < FAR_LABELS_PER_ROW - 1:")],
    "nine labels": [("if slot < FAR_LABELS_PER_ROW:", "if slot < FAR_LABELS_PER_ROW + 1:")],
    "labels by number": [("return list(labels.items())", "return sorted(labels.items())")],
    "last labels kept": [("return list(labels.items())", "return list(labels.items())[::-1]")],
    "three run records": [
        ("labels.setdefault(label, []).append((first, last))\n    return list(labels.items())",
         "labels[len(labels)] = (label, [(first, last)])\n    return list(labels.values())"),
        ("if slot < FAR_LABELS_PER_ROW:", "if slot < 3:")],
    "pool to its label's seed": [
        ("receiver = min(carriers, key=lambda s: (-seed_et[s], s))", "receiver = label")],
    "phi unwrapped": [("rec_phi = rec_et * wrap_phi(phi - seeds[label][0])",
                       "rec_phi = rec_et * (phi - seeds[label][0])")],
    "slots without valid bits": [
        ("        for slot, (label, runs) in enumerate(row_labels(row)):",
         "        for slot, (label, runs) in unchecked_slots(row):"),
        ("def split_and_collect(", UNCHECKED_SLOTS + "\n\ndef split_and_collect(")],
    "leading seed of the previous event": [
        ("receiver = min(carriers, key=lambda s: (-seed_et[s], s))",
         "receiver = min(carriers, key=lambda s: (-PREVIOUS.get(seeds[s], seed_et[s]), s))")],
}


def variant(patches):
    source = Path(event.__file__).read_text()
    for old, new in patches:
        if source.count(old) != 1:
            raise ValueError(f"variant does not apply: {old!r}")
        source = source.replace(old, new)
    module = types.ModuleType("far_variant")
    module.__package__ = event.__package__
    module.PREVIOUS = {}
    exec(compile(source, "far_variant", "exec"), module.__dict__)
    return module


def differing_frames(spec, modules):
    """Events of a case whose frame under each variant differs from the model's. The cases run
    without calibration, lane faults or settings changes, so each event is taken on its own."""
    build, scenario = build_case(spec)
    settings = event.EventSettings.identity(build.num_eta)
    slots = [r for r in scenario.records if isinstance(r, Slot)][1:]
    counts = dict.fromkeys(modules, 0)
    previous = {}
    for seq, slot in enumerate(slots):
        raw = slot.rows.astype(np.int64)
        result = event.process_event(raw, 0, settings)
        expected = event.frame_beats(result, seq, 0, 0, False, False)
        for name, module in modules.items():
            module.PREVIOUS = previous
            beats = event.frame_beats(module.process_event(raw, 0, settings), seq, 0, 0, False,
                                      False)
            counts[name] += beats != expected
        previous = {tuple(p): int(result.sub_et[p]) for p in result.seed_positions}
    return len(slots), counts


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.far_variants")
    parser.add_argument("cases", nargs="+")
    args = parser.parse_args(argv)
    modules = {name: variant(patches) for name, patches in VARIANTS.items()}
    print("case (events): " + ", ".join(modules))
    for path in args.cases:
        spec = json.loads(Path(path).read_text())
        if spec.get("options"):
            print(f"{Path(path).stem}: has options, not taken event by event", file=sys.stderr)
            return 1
        events, counts = differing_frames(spec, modules)
        print(f"{Path(path).stem} ({events}): " + " ".join(str(n) for n in counts.values()),
              flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
