import argparse
import sys

import numpy as np

from .build import NUM_PHI, POP_BUDGET, POP_PUSH_DELAY
from .event import EventSettings, run_queue
from .events import serpentine_event, side_fan, snake, tower_words
from .queue_study import pass_four

PATTERNS = ("two_raises", "staged_raised", "candidate_raised", "raised_in_flight", "budget")


def queue_patterns(trace):
    """Queue situations that the trace of one event goes through.

    two_raises: two pops in a row raise the same tower before it issues.
    staged_raised: a pop raises a candidate that still waits in the staging buffer.
    candidate_raised: a pop raises a candidate that waits in the FIFO.
    raised_in_flight: a tower's own entry issues after a pop that raised it issued and before
    that pop's pushes land.
    budget: the event issues all 80 pops."""
    found = set()
    pop_index = {c: k for k, (c, _) in enumerate(trace.issued)}
    raises = {}
    candidate_waiting = set()
    for what, c, tower, detail in trace.log:
        if what == "push" and detail:
            candidate_waiting.add(tower)
        elif what == "issue":
            candidate_waiting.discard(tower)
            earlier = raises.pop(tower, None)
            if earlier is not None and earlier < c <= earlier + POP_PUSH_DELAY:
                found.add("raised_in_flight")
        elif what == "raise":
            _, _, staged = detail
            earlier = raises.get(tower)
            if earlier is not None and pop_index[c] == pop_index[earlier] + 1:
                found.add("two_raises")
            raises[tower] = c
            if staged:
                found.add("staged_raised")
            if tower in candidate_waiting:
                found.add("candidate_raised")
    if trace.pops == POP_BUDGET:
        found.add("budget")
    return found


# IMAGE FAMILIES
# Each image comes from its own generator seeded by its number, so that a case names an image
# by family and number.

def snakes_image(rng, ne):
    image = np.zeros((NUM_PHI, ne))
    for _ in range(int(rng.integers(2, 4))):
        columns = int(rng.integers(3, min(7, ne // 2)))
        image = np.maximum(image, snake(ne, columns, int(rng.integers(10, 40)),
                                        int(rng.integers(4, 20)),
                                        int(rng.integers(0, ne - 2 * columns + 1)),
                                        source=int(rng.integers(60, 250))))
    return tower_words(rng, image)


def fan_image(rng, ne):
    image = side_fan(ne, int(rng.integers(2, 9)), int(rng.integers(15, 20)) if ne > 20 else 8)
    columns = int(rng.integers(2, 6))
    top = int(rng.integers(31, 45))
    length = int(rng.integers(4, 25))
    image = np.maximum(image, snake(ne, columns, top, length,
                                    int(rng.integers(0, ne - 2 * columns + 1)),
                                    source=int(rng.integers(60, 250))))
    if rng.random() < 0.5:
        image = np.maximum(image, snake(ne, columns, int(rng.integers(20, 45)), length,
                                        int(rng.integers(0, ne - 2 * columns + 1)),
                                        source=int(rng.integers(60, 250))))
    return tower_words(rng, image)


FAMILIES = {
    "snakes": snakes_image,
    "fan": fan_image,
    "serpentine": serpentine_event,
}


def family_image(family, number, ne):
    return FAMILIES[family](np.random.default_rng(number), ne)


def image_patterns(words):
    raw = np.asarray(words).astype(np.int64)
    p4, mask = pass_four(raw, EventSettings.identity(raw.shape[1]))
    _, unconverged, trace = run_queue(p4, mask)
    return queue_patterns(trace), unconverged, trace


def copy_reuse_pushes(images):
    """Indices of the events, taken one per slot, that leave FIFO or side-buffer entries at the
    deadline on towers that the event three later, on the same frame copy, pushes again."""
    left = []
    pushed = []
    for words in images:
        _, _, trace = image_patterns(words)
        waiting = {}
        for what, _, tower, _ in trace.log:
            if what == "push":
                waiting[tower] = waiting.get(tower, 0) + 1
            elif what == "issue":
                waiting[tower] = waiting.get(tower, 0) - 1
        left.append({tower for tower, count in waiting.items() if count > 0})
        pushed.append({tower for what, _, tower, _ in trace.log if what == "push"})
    return [i for i in range(len(images) - 3) if left[i] & pushed[i + 3]]


# Images found by the search below, as (family, number, situations), for the large and small
# builds.
QUEUE_REPEAT_IMAGES = {
    40: [
        ("snakes", 0, ("two_raises",)), ("snakes", 14, ("two_raises",)),
        ("serpentine", 25, ("staged_raised", "raised_in_flight")),
        ("serpentine", 306, ("staged_raised", "raised_in_flight", "budget")),
        ("snakes", 110, ("staged_raised", "budget")),
        ("serpentine", 129, ("candidate_raised", "raised_in_flight", "budget")),
        ("serpentine", 300, ("candidate_raised", "raised_in_flight", "budget")),
    ],
    16: [
        ("snakes", 21, ("two_raises",)), ("snakes", 119, ("two_raises",)),
        ("serpentine", 761, ("staged_raised", "raised_in_flight", "budget")),
        ("serpentine", 822, ("staged_raised", "raised_in_flight", "budget")),
        ("serpentine", 3633, ("candidate_raised", "raised_in_flight", "budget")),
        ("fan", 192, ("candidate_raised", "budget")),
    ],
}


def queue_repeat_images(ne):
    """The listed images, each checked for its situations under the model's queue rules."""
    words = []
    for family, number, situations in QUEUE_REPEAT_IMAGES[ne]:
        image = family_image(family, number, ne)
        found, _, _ = image_patterns(image)
        missing = set(situations) - found
        if missing:
            raise ValueError(f"{family} image {number} no longer shows {', '.join(sorted(missing))}")
        words.append(image)
    return words


def search(family, ne, situation, count):
    found = []
    number = 0
    while len(found) < count:
        patterns, unconverged, trace = image_patterns(family_image(family, number, ne))
        if situation in patterns:
            found.append(number)
            print(f"{family} {number}: unconverged {int(unconverged)}, pops {trace.pops}",
                  flush=True)
        number += 1
    return found


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.queue_cases")
    parser.add_argument("family", choices=sorted(FAMILIES))
    parser.add_argument("situation", choices=PATTERNS)
    parser.add_argument("--eta", type=int, default=40)
    parser.add_argument("--count", type=int, default=3)
    args = parser.parse_args(argv)
    search(args.family, args.eta, args.situation, args.count)
    return 0


if __name__ == "__main__":
    sys.exit(main())
