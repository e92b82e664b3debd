import argparse
import json
import os
import sys
import traceback
from pathlib import Path

from . import make_case


def expand(case_dir, name, out_root, log, workers):
    """Expands one case in a child process and returns its pid."""
    sys.stdout.flush()
    sys.stderr.flush()
    pid = os.fork()
    if pid:
        return pid
    status = 1
    try:
        fd = os.open(log, os.O_WRONLY | os.O_CREAT | os.O_TRUNC, 0o644)
        os.dup2(fd, 1)
        os.dup2(fd, 2)
        os.close(fd)
        status = make_case.main([str(Path(case_dir) / f"{name}.json"), str(Path(out_root) / name),
                                 "--workers", str(workers)])
    except SystemExit as error:
        status = error.code if isinstance(error.code, int) else 1
    except BaseException:
        traceback.print_exc()
    finally:
        sys.stdout.flush()
        sys.stderr.flush()
        os._exit(status)


def fields(case_dir, name):
    try:
        spec = json.loads((Path(case_dir) / f"{name}.json").read_text())
        return str(spec["build"]), str(spec.get("known_issue", ""))
    except (OSError, ValueError, KeyError, TypeError):
        return "", ""


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.model.make_cases")
    parser.add_argument("case_dir")
    parser.add_argument("out_root")
    parser.add_argument("log_dir")
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--workers", type=int, default=1)
    args = parser.parse_args(argv)

    # One line per case as it ends: name, exit status, build and known issue, split by tabs
    pending = list(args.cases)
    running = {}
    while pending or running:
        while pending and len(running) < max(1, args.jobs):
            name = pending.pop(0)
            log = Path(args.log_dir) / f"{name}.expand.log"
            running[expand(args.case_dir, name, args.out_root, log, args.workers)] = name
        pid, wait_status = os.wait()
        if pid not in running:
            continue
        name = running.pop(pid)
        status = os.waitstatus_to_exitcode(wait_status)
        build, issue = fields(args.case_dir, name)
        issue = " ".join(issue.split())
        print(f"{name}\t{status}\t{build}\t{issue}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
