#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : applies each deliberate test bug to a copy and runs its test
# =============================================================================
"""Every row of mutants.tsv is a deliberate test bug. Each is applied to a copy
of the repository under build/mutants/<id>/ (or the folder given by --build)
and the row's suite, the one bench that targets it, is run there with the
row's make variables and an unoptimized C++ build. The make variables of a
CI row select the test that kills it where the suite can select one. The C++
objects that do not change with the mutation are compiled once per bench and
shared through objcache.py, and the first row of every bench is started
first. A FAIL line from the tests (a check or the cycle watchdog) kills the
mutant. A build error is no kill: such a row is reported as not built, and so
is a suite that reports its own build as failed. A build whose compiler the
kernel stopped runs once more. A wall-clock time-out is no kill either. A
survivor is then checked for equivalence: the mutated module and the
original are elaborated by Yosys (read_slang) and compared with equiv_make,
equiv_simple and equiv_induct over four cycles. When that does not close, a
miter of the two, both starting from the all-zero state, goes to ABC's
dprove (latch correspondence with two-frame induction). A row listed in
proofs.tsv is proved instead against its driver: a SymbiYosys proof that the
design keeps an assumption on the module's inputs, on the original and on
the copy, and dprove of a miter harness that compares the module with the
mutant under that assumption. Only a complete proof counts. Rows listed in
waivers.tsv are reported as waived survivors with their reason."""
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "proofs.tsv"
# Copies, logs and the object cache; --build moves them
WORK = ROOT / "build" / "mutants"
OBJCACHE = ROOT / "dv" / "mutants" / "objcache.py"
PROOF_ROWS = {}
# CPU seconds of the row that the thread runs, proofs included
COUNTED = threading.local()
# A row shares two cores with three other builds in a two-core CI run
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "1800"))
# MUTANT_SPLIT=1 runs every row's suite a second time in its copy, where the
# bench is already built, to give the CPU time of the tests apart from the build
SPLIT = os.environ.get("MUTANT_SPLIT", "0") == "1"

# Verilator flags of every mutant build, in place of the Makefile's light
# build. Verilator's DFG pass numbers its temporaries across the whole model,
# so a one-line mutation renames members of the model class and every object
# of the bench misses the cache. Without it the class headers of a copy match
# those of the unmutated bench, and only the sources of the mutated logic
# are compiled again. Gate wire elimination is left out as well, because it
# took 30 of the 34 s that Verilator spent on the processor bench, and the
# C++ it writes without it is no larger.
LIGHT_VFLAGS = '-fno-dfg -fno-gate -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"'

# Rows that CI runs beside each unit's first four. The far unit's four rows
# in the compressed-mode generator and compactor, the March row in the
# scheduler start handshake, the root rows of the scheduler source and the sink's tap row
# were drawn after their units' first shares and would otherwise never be picked. M096 is
# proved equivalent, so M098, killed by the hub bench's scheduler case, tests the source.
# M100 puts the fuse port back into idle at reset, which lets a read follow a
# pulse cut by the reset before the recovery.
CI_EXTRA_ROWS = ("M065", "M066", "M067", "M068", "M095", "M096", "M097", "M098", "M100")

# Rows of that subset that run in `make regress` instead of CI. Each builds
# an endpoint bench of its own or proves its survivor in context, and its
# unit keeps cheaper rows in CI.
REGRESS_ROWS = ("M025", "M026", "M030", "M057", "M065", "M066", "M067", "M068", "M076", "M077")

# The CI subset must keep this many rows, half of them in control logic,
# and a row of every unit
CI_MIN_ROWS = 39


RESULT = re.compile(r"^\s*(PASS|FAIL)\b", re.M)
KILLED_BUILD = re.compile(r"Verilator threw signal|Killed signal terminated program")
# A suite's own report of a failed build, such as "FAIL sched-top-build"
FAILED_BUILD = re.compile(r"^\s*FAIL\s+\S*build\b", re.M)


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_waivers():
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines()[1:]:
            if line.strip():
                mutant_id, reason = line.split("\t", 1)
                waived[mutant_id] = reason
    return waived


def load_proofs():
    proofs = {}
    if PROOFS.exists():
        for line in PROOFS.read_text().splitlines()[1:]:
            if line.strip():
                mutant_id, driver, harness = line.split("\t")
                proofs[mutant_id] = (driver, harness)
    return proofs


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def ci_subset(rows):
    """Each unit's first two control and first two data rows and the extra
    rows, as (CI rows, rows left to the regression)."""
    per_class = int(os.environ.get("MUTANT_CI_PER_CLASS", "2"))
    seen = {}
    picked = []
    for r in rows:
        key = (r["unit"], r["class"])
        seen[key] = seen.get(key, 0) + 1
        if seen[key] <= per_class or r["id"] in CI_EXTRA_ROWS:
            picked.append(r)
    return ([r for r in picked if r["id"] not in REGRESS_ROWS],
            [r for r in picked if r["id"] in REGRESS_ROWS])


def check_subset(rows, all_rows):
    control = sum(1 for r in rows if r["class"] == "control")
    units = {r["unit"] for r in all_rows} - {r["unit"] for r in rows}
    ok = len(rows) >= CI_MIN_ROWS and 2 * control >= len(rows) and not units
    print(f"{'PASS' if ok else 'FAIL'} mutant-subset {len(rows)} rows, {control} in control logic"
          + (f", no row of {' '.join(sorted(units))}" if units else ""), flush=True)
    return ok


def module_of(path):
    match = re.search(r"^module\s+(\w+)", path.read_text(), re.M)
    return match.group(1) if match else None


def prove_equivalent(row, copy):
    """Yosys equivalence of the mutated module against the original."""
    flist = None
    for f in sorted((ROOT / "rtl").glob("*.f")):
        if row["file"] in f.read_text().split():
            flist = f
            break
    if flist is None:
        return False
    files = flist.read_text().split()
    top = module_of(ROOT / row["file"])
    gold = " ".join(str(ROOT / f) for f in files)
    gate = " ".join(str((copy if f == row["file"] else ROOT) / f) for f in files)
    script = f"""read_slang {gold} --top {top}
hierarchy -top {top}
proc; flatten; opt_clean
rename {top} gold
design -stash gold
read_slang {gate} --top {top}
hierarchy -top {top}
proc; flatten; opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
tee -o {copy}/equiv.status equiv_status -assert
"""
    (copy / "equiv.ys").write_text(script)
    try:
        returncode, _ = run_tool(["yosys", "-q", str(copy / "equiv.ys")], copy / "equiv.log", 600)
    except FileNotFoundError:
        return False
    status = copy / "equiv.status"
    if returncode == 0 and status.exists() and \
            "Equivalence successfully proven" in status.read_text():
        return True
    return prove_sequential(top, gold, gate, copy)


def prove_sequential(top, gold, gate, copy):
    """ABC dprove on a miter of the original and the mutated module.

    A register that differs only right after reset defeats equiv_induct,
    which assumes every matched pair equal; latch correspondence over two
    frames drops that pair and still proves the outputs equal."""
    script = f"""read_slang {gold} --top {top}
hierarchy -top {top}
proc; flatten; opt_clean
rename {top} gold
design -stash gold
read_slang {gate} --top {top}
hierarchy -top {top}
proc; flatten; opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
"""
    return dprove(script, copy)


def dprove(script, copy):
    """Maps the loaded miter to an AIG and proves its output constant zero."""
    script += f"""memory_map; opt -fast
techmap; opt -fast
dffunmap
async2sync
setundef -undriven -zero
setundef -init -zero
aigmap
opt_clean
write_aiger {copy}/miter.aig
"""
    (copy / "miter.ys").write_text(script)
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        returncode, _ = run_tool(["yosys", "-q", str(copy / "miter.ys")], copy / "miter.log", 900,
                                 env)
        if returncode != 0:
            return False
        returncode, out = run_tool(["yosys-abc", "-c",
                                    f"read_aiger {copy}/miter.aig; strash; dprove -F 2"],
                                   copy / "dprove.log", 1200)
    except FileNotFoundError:
        return False
    return returncode == 0 and "Networks are equivalent" in out


def driver_proof(tree, name, build):
    """One SymbiYosys proof of run_formal.py, run on the RTL of one tree."""
    build.mkdir(parents=True, exist_ok=True)
    returncode, out = run_tool([sys.executable, str(tree / "formal" / "run_formal.py"), "--build",
                                str(build), name], build.parent / f"{build.name}.log", 1200)
    return returncode == 0 and bool(re.search(rf"^PASS {re.escape(name)}$", out, re.M))


def prove_in_context(row, copy, driver, harness):
    """Equivalence under the inputs that the module's driver can produce.

    The driver proof shows, in the original and in the mutated design, that
    the driver keeps the assumption of the harness. The harness compares
    every output of the module with the mutant's, renamed <module>_gate, and
    is silent once the assumption breaks. Both parts must close."""
    for tree, tag in ((ROOT, "gold"), (copy, "gate")):
        if not driver_proof(tree, driver, copy / f"formal-{tag}"):
            return False
    top = module_of(ROOT / row["file"])
    gate = copy / f"{top}_gate.sv"
    text = (copy / row["file"]).read_text()
    gate.write_text(re.sub(rf"^module\s+{top}\b", f"module {top}_gate", text, count=1, flags=re.M))
    flist = next((f for f in sorted((ROOT / "rtl").glob("*.f"))
                  if row["file"] in f.read_text().split()), None)
    if flist is None:
        return False
    files = " ".join(str(ROOT / f) for f in flist.read_text().split())
    miter = module_of(ROOT / harness)
    script = f"""read_slang -D SYNTHESIS {files} {gate} {ROOT / harness} --top {miter}
hierarchy -top {miter}
proc; flatten; opt_clean
"""
    return dprove(script, copy)


def run_counted(args, log, timeout, env):
    """Runs a command with its output in a log, as (exit code, CPU seconds).

    The CPU time is the user and system time of the command and of every
    process it waited for. The exit code is None after a time-out, which
    stops the whole process group."""
    with open(log, "w") as out:
        proc = subprocess.Popen(args, stdout=out, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            break
        if time.time() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(proc.pid, 0)
            proc.returncode = -9
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.5)
    proc.returncode = os.waitstatus_to_exitcode(status)
    return proc.returncode, usage.ru_utime + usage.ru_stime


def run_tool(args, log, timeout, env=None):
    """run_counted for one step of a row, as (exit code, output), its CPU
    time added to the row's"""
    returncode, cpu = run_counted(args, log, timeout, env or os.environ)
    COUNTED.cpu += cpu
    return returncode, Path(log).read_text(errors="replace")


def run_one(row):
    start = time.time()
    COUNTED.cpu = 0.0
    row, verdict, out = run_row(row)
    row["cpu"] = COUNTED.cpu
    return row, verdict, time.time() - start


def run_row(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for src in ROOT.iterdir():
        if src.name in ("build", ".git"):
            continue
        if src.is_dir():
            shutil.copytree(src, copy / src.name)
        else:
            shutil.copy(src, copy / src.name)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        shutil.rmtree(copy, ignore_errors=True)
        return row, "line-gone", ""
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    # Unoptimized C++: the build, not the short targeted test, is the cost.
    # Objects whose inputs another copy has compiled come from the cache.
    args = ["make", "--no-print-directory", "-C", str(copy), row["suite"], "BUILD=build", "JOBS=1",
            "LIGHT=1", "COVERAGE=0", f"KD_BUILD_FLAGS={LIGHT_VFLAGS}"]
    args += shlex.split(row["target_args"])
    env = dict(os.environ, OBJCACHE=f"{sys.executable} {OBJCACHE}",
               KD_OBJCACHE_DIR=str(WORK / "objcache"))
    returncode, out = run_tool(args, WORK / f"{row['id']}.log", TIMEOUT, env)
    built = RESULT.search(out) and not FAILED_BUILD.search(out)
    if returncode is not None and not built and KILLED_BUILD.search(out):
        # A compiler stopped by the kernel, as when a shared machine runs out
        # of memory, says nothing about the mutant, so the row runs once more
        returncode, out = run_tool(args, WORK / f"{row['id']}.log", TIMEOUT, env)
    if returncode is None:
        return row, "timeout", ""
    if SPLIT:
        # The bench is built now, so a second run costs the tests alone
        _, row["cpu_run"] = run_counted(args, WORK / f"{row['id']}.rerun.log", TIMEOUT, env)
    results = RESULT.findall(out)
    if FAILED_BUILD.search(out):
        verdict = "not-built"
    elif "FAIL" in results:
        verdict = "killed"
    elif returncode != 0 or not results:
        # The suite stopped before any test ran: a build error is no kill
        verdict = "not-built"
    elif row["id"] in PROOF_ROWS:
        verdict = "equivalent" if prove_in_context(row, copy, *PROOF_ROWS[row["id"]]) else "survived"
    elif prove_equivalent(row, copy):
        verdict = "equivalent"
    else:
        verdict = "survived"
    shutil.rmtree(copy, ignore_errors=True)
    return row, verdict, out


def main(argv):
    global WORK
    rows = load_rows()
    args = argv[1:]
    if "--build" in args:
        at = args.index("--build")
        WORK = Path(args[at + 1]).resolve()
        args = args[:at] + args[at + 2:]
    if args and args[0] in ("--ci", "--regress"):
        # CI runs each unit's first two control rows and first two data rows
        # and the extra rows above, less the regression rows
        ci_rows, regress_rows = ci_subset(rows)
        if args[0] == "--ci":
            check_subset(ci_rows, rows)
            rows = ci_rows
        else:
            rows = regress_rows
        args = args[1:]
    if args:
        rows = [r for r in rows if r["unit"] in args or r["id"] in args]
    waived = load_waivers()
    PROOF_ROWS.update(load_proofs())
    WORK.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(WORK / "objcache", ignore_errors=True)
    # Two rows side by side even on two cores, because a row's bench build
    # is mostly one compiler process
    jobs = int(os.environ.get("MUTANT_JOBS", max(2, cores() // 2)))
    # First rows of every bench go first, so later rows of a bench find its
    # unchanged objects in the cache
    rank = {}
    for r in rows:
        rank[r["id"]] = sum(1 for other in rows[:rows.index(r)] if other["suite"] == r["suite"])
    rows = sorted(rows, key=lambda r: rank[r["id"]])
    results = []
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, verdict, seconds in pool.map(run_one, rows):
            results.append((row, verdict))
            cpu = f"{row.get('cpu', 0):.0f} s CPU"
            if "cpu_run" in row:
                cpu += f", {row['cpu'] - row['cpu_run']:.0f} build and {row['cpu_run']:.0f} run"
            where = f"{row['unit']} {row['file']}:{row['line']}, {seconds:.0f} s, {cpu}"
            if verdict == "killed":
                print(f"PASS mutant-{row['id']} killed ({where})", flush=True)
            elif verdict == "equivalent":
                print(f"PASS mutant-{row['id']} survived, proved equivalent ({where})", flush=True)
            elif verdict == "survived" and row["id"] in waived:
                print(f"PASS mutant-{row['id']} survived, waived: {waived[row['id']]}", flush=True)
            else:
                print(f"FAIL mutant-{row['id']} {verdict} ({where}, {row['operator']})", flush=True)
    killed = sum(1 for _, v in results if v == "killed")
    cpu = sum(r.get("cpu", 0) for r, _ in results)
    print(f"mutants: {killed} of {len(results)} killed, {time.time() - start:.0f} s with {jobs} jobs, "
          f"{cpu:.0f} s CPU in the suites")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
