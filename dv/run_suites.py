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
not counted as failures; every one of them is listed in the README.
Each suite's line gives its wall time and the CPU time (user and system) of
its whole process tree, build included."""
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RESULT = re.compile(r"^\s*(PASS|FAIL)\b[:\s]+(\S+)")
RESULT_LINE = re.compile(r"^\s*(PASS|FAIL)\b", re.M)


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def cores():
    """Cores this process may run on, which taskset or a container can limit."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def main(argv):
    # Two hours, because on two cores the mutant subset alone takes about one
    timeout = int(os.environ.get("SUITE_TIMEOUT", "7200"))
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
        # Suites joined by "+" share a simulator, so they run one after another.
        # Once one stops with no result, which is a failed build, the rest of
        # its group fail without starting, so the build is not tried again.
        group, args = entry
        results = []
        for suite in group.split("+"):
            if results and results[-1][2] not in (0, None) and not RESULT_LINE.search(results[-1][1]):
                results.append((suite, f"FAIL {suite} not run, {results[-1][0]} built nothing\n", 1, 0.0,
                                0.0))
                continue
            results.append(run(suite, args))
        return results

    def run(suite, args):
        # The log is written by make itself and the child is reaped with
        # wait4, whose usage counts every process make waited for
        log = log_dir / f"{suite}.log"
        start = time.time()
        with open(log, "wb") as out:
            proc = subprocess.Popen(["make", "--no-print-directory", "-C", str(ROOT), suite] + args,
                                    stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        expired = threading.Event()

        def expire():
            expired.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        code = None if expired.is_set() else proc.returncode
        cpu = usage.ru_utime + usage.ru_stime
        return suite, log.read_text(errors="replace"), code, time.time() - start, cpu

    # Suites build their own simulators, so a few run side by side. A
    # whole-quadrant build peaks near 4 GB, and the scan bench's at 8.5 GB.
    # Three run on two cores, because a suite spends most of its time in one
    # simulator process and a third keeps both cores busy.
    workers = int(os.environ.get("SUITE_JOBS", max(3, min(4, cores() // 2))))

    # Groups start in the order given and are reported as they end
    def results_of(stage):
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            futures = [pool.submit(run_group, entry) for entry in stage]
            for future in concurrent.futures.as_completed(futures):
                yield from future.result()

    run_start = time.time()
    total_cpu = 0.0
    for suite, out, code, seconds, cpu in (r for stage in stages for r in results_of(stage)):
        total_cpu += cpu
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
              f"{seconds:.0f} s wall, {cpu:.0f} s CPU", flush=True)
    for name in failed:
        print(f"FAILED {name}")
    for name in known_failed:
        print(f"KNOWN  {name}")
    if known_failed:
        print(f"{len(known_failed)} known failures, listed in the README")
    print(f"suites: {time.time() - run_start:.0f} s wall, {total_cpu:.0f} s CPU on {cores()} cores")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
