#!/usr/bin/env python3
# =============================================================================
# run_formal.py : runs the SymbiYosys proofs, one PASS/FAIL line each
# =============================================================================
"""Usage: run_formal.py [--build DIR] [--timeout SECONDS] [proof ...]

A proof passes only when sby finishes with PASS. A failure, an undecided
induction, an error, a missing tool or a time-out is a FAIL, and so is a
cover run in which any cover statement of the design is not reached."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent

# Proof name, sby file, task or None
PROOFS = [
    ("fifo-d1",            "fifo.sby",          "d1"),
    ("fifo-d3",            "fifo.sby",          "d3"),
    ("skid",               "skid.sby",          None),
    ("net-router",         "router.sby",        "order"),
    ("net-router-bound",   "router.sby",        "bound"),
    ("net-router-gap3",    "router.sby",        "bound_gap3"),
    ("net-router-cover",   "router.sby",        "cover"),
    ("regbus",             "regbus.sby",        None),
    ("regacc",             "regacc.sby",        None),
    ("rsp-sink",           "rsp_sink.sby",      None),
    ("pfetch",             "pfetch.sby",        "prove"),
    ("pfetch-cover",       "pfetch.sby",        "cover"),
    ("pfetch-small",       "pfetch.sby",        "small"),
    ("pfetch-small-cover", "pfetch.sby",        "small_cover"),
    ("collar-repair",      "collar_repair.sby", None),
    ("ict-clear",          "ict_clear.sby",     None),
    ("sched-pkt",          "sched_pkt.sby",     None),
    ("sched-sum",          "sched_sum.sby",     "full"),
    ("sched-sum-small",    "sched_sum.sby",     "small"),
    ("sched-budget",       "sched_budget.sby",  None),
    ("fuse-port",          "fuse_port.sby",     None),
]


def sby_settings(path, task):
    section, mode, depth, engine = "", "?", None, "?"
    for line in path.read_text().splitlines():
        line = line.strip()
        # A line that starts with "name ...:" belongs to those tasks only
        prefix = re.match(r"^([\w ]+):\s*(.*)$", line)
        if prefix and not line.startswith("["):
            if task not in prefix.group(1).split():
                continue
            line = prefix.group(2)
        if line.startswith("["):
            section = line
        elif section == "[options]" and line.startswith("mode "):
            mode = line.split()[1]
        elif section == "[options]" and line.startswith("depth "):
            depth = int(line.split()[1])
        elif section == "[engines]" and line:
            engine = line
    return mode, depth, engine


def cover_result(workdir, out):
    """Covers in the design and covers reached, by witness name."""
    design = workdir / "model" / "design.il"
    total = len(re.findall(r'parameter \\FLAVOR "cover"', design.read_text())) if design.exists() else 0
    reached = set(re.findall(r"Reached cover statement .*\((\S+)\)$", out, re.M))
    unreached = set(re.findall(r"Unreached cover statement .*\((\S+)\)$", out, re.M))
    return total, len(reached), len(unreached)


def run_counted(cmd, log, timeout):
    """Runs sby with its output in a log, as (exit code, CPU seconds of sby
    and every process it waited for). The exit code is None after a
    time-out, which stops the whole process group."""
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=HERE, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            _, _, usage = os.wait4(proc.pid, 0)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def run(name, sby, task, build, timeout):
    mode, depth, engine = sby_settings(HERE / sby, task)
    workdir = build / name
    cmd = ["sby", "-f", "-d", str(workdir), sby]
    if task:
        cmd.append(task)
    start = time.time()
    log = build / f"{name}.log"
    code, cpu = run_counted(cmd, log, timeout)
    out = log.read_text(errors="replace")
    seconds = time.time() - start
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", out)
    status = done.group(1) if done else ("TIMEOUT" if code is None else "ERROR")
    ok = code == 0 and status == "PASS"
    if mode == "bmc":
        scope = f"bounded to {depth} cycles"
    elif mode == "cover":
        total, reached, unreached = cover_result(workdir, out)
        scope = f"to {depth} cycles, {reached} of {total} covers reached"
        ok = ok and total > 0 and reached == total and unreached == 0
    else:
        scope = "induction" if depth is None else f"induction, depth {depth}"
    print(f"  {name}: mode {mode}, {scope}, engine {engine}, {seconds:.0f} s, {cpu:.0f} s CPU, "
          f"{status}")
    print(f"{'PASS' if ok else 'FAIL'} {name}")
    sys.stdout.flush()
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(HERE.parent / "build" / "formal"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("proofs", nargs="*")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    selected = [p for p in PROOFS if not args.proofs or p[0] in args.proofs]
    if args.proofs and len(selected) != len(args.proofs):
        known = {p[0] for p in PROOFS}
        for name in args.proofs:
            if name not in known:
                print(f"FAIL {name}")
        return 1
    if shutil.which("sby") is None:
        for name, _, _ in selected:
            print(f"FAIL {name}")
        print("sby not found")
        return 1
    failed = [p[0] for p in selected if not run(*p, build, args.timeout)]
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
