import argparse
import os
import sys
from pathlib import Path

from .block import AmbiguousStimulus, BlockModel
from .stimulus import read_stim, write_expect, write_spy


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.expect")
    parser.add_argument("stim")
    parser.add_argument("expect")
    parser.add_argument("--workers", type=int, default=min(8, os.cpu_count() or 1))
    args = parser.parse_args(argv)

    build, records = read_stim(args.stim)
    model = BlockModel(build, records, workers=args.workers)
    try:
        frames = model.run(check_given=True)
    except AmbiguousStimulus as error:
        print(f"{args.stim}: stimulus leans on open behaviour: {error}", file=sys.stderr)
        return 2
    write_expect(Path(args.expect), build, frames)
    write_spy(Path(args.expect).with_name("spy.txt"), model.spy.packets)
    for line in model.mismatches:
        print(f"mismatch: {line}")
    failures = [f for s in model.slots if s.summary for f in s.summary.check.failures]
    for line in failures:
        print(f"check: {line}")
    print(f"{len(frames)} frames written, {len(model.mismatches)} register mismatches, "
          f"{len(failures)} check failures")
    return 1 if model.mismatches or failures else 0


if __name__ == "__main__":
    sys.exit(main())
