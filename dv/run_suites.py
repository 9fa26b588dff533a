#!/usr/bin/env python3
# =============================================================================
# run_suites.py : runs the test suites and prints the pass/fail summary
# =============================================================================
"""Each suite is a make target whose output carries one line per test case,
"PASS <name>" or "FAIL <name>". A suite that exits nonzero without a FAIL
line, prints no result at all or runs out of time counts as one failure.
Suites joined by "+" share a simulator and run
one after another. An argument VAR=value is passed to make for every suite
after it up to "--then". The suites after "--then" start once all before it
have ended. "--show NAME" prints the whole output of suite NAME, not just
its count, so reports such as the proofs and the coverage reach the log.
Names listed in dv/known_issues.txt are reported as known failures and are
not counted as failures; every one of them is listed in the README."""
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RESULT = re.compile(r"^\s*(PASS|FAIL)\b[:\s]+(\S+)")


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def main(argv):
    timeout = 3600
    stages, make_args, shown = [[]], [], set()
    args = iter(argv[1:])
    for arg in args:
        if arg == "--show":
            name = next(args, None)
            if name is None:
                print("FAIL run-suites --show needs a suite name")
                return 1
            shown.add(name)
        elif arg == "--then":
            stages.append([])
            make_args = []
        elif "=" in arg:
            make_args = make_args + [arg]
        else:
            stages[-1].append((arg, make_args))
    known = known_issues()
    passed, failed, known_failed = [], [], []
    log_dir = ROOT / "build" / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    def run_group(entry):
        # Suites joined by "+" share a simulator, so they run one after another
        group, args = entry
        return [run(suite, args) for suite in group.split("+")]

    def run(suite, args):
        start = time.time()
        try:
            proc = subprocess.run(["make", "--no-print-directory", "-C", str(ROOT), suite] + args,
                                  stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True, timeout=timeout)
            out, code = proc.stdout, proc.returncode
        except subprocess.TimeoutExpired as exc:
            out = exc.stdout.decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
            code = None
        (log_dir / f"{suite}.log").write_text(out)
        return suite, out, code, time.time() - start

    # Suites build their own simulators, so a few run side by side. A
    # whole-quadrant build peaks near 4 GB, so four at once fit in 24 GB.
    workers = int(os.environ.get("SUITE_JOBS", max(2, min(4, (os.cpu_count() or 2) // 2))))

    def results_of(stage):
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            for group in pool.map(run_group, stage):
                yield from group

    for suite, out, code, seconds in (r for stage in stages for r in results_of(stage)):
        if suite in shown:
            print(f"---- {suite}")
            print(out.rstrip())
            print(f"---- end of {suite}", flush=True)
        results = [RESULT.match(line) for line in out.splitlines()]
        results = [m for m in results if m]
        for m in results:
            name = f"{suite}/{m.group(2)}"
            if m.group(1) == "PASS":
                passed.append(name)
            elif m.group(2) in known or name in known:
                known_failed.append(name)
            else:
                failed.append(name)
        has_fail = any(m.group(1) == "FAIL" for m in results)
        if code is None:
            failed.append(f"{suite}/timeout")
        elif code != 0 and not has_fail:
            failed.append(f"{suite}/exit-{code}")
        elif not results:
            failed.append(f"{suite}/no-result")
        print(f"{suite}: {sum(1 for m in results if m.group(1) == 'PASS')} passed, "
              f"{sum(1 for m in results if m.group(1) == 'FAIL')} failed, "
              f"{seconds:.0f} s", flush=True)
    for name in failed:
        print(f"FAILED {name}")
    for name in known_failed:
        print(f"KNOWN  {name}")
    if known_failed:
        print(f"{len(known_failed)} known failures, listed in the README")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
