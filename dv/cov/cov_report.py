#!/usr/bin/env python3
# =============================================================================
# cov_report.py : merges coverage data and checks it against the targets
# =============================================================================
"""Merges the data files of a coverage run with verilator_coverage and prints
line and branch coverage of rtl/ by unit (rtl/ subfolder) and in total, then
the hit count of every cover point declared under dv/cov/. Every figure is
one PASS or FAIL line. Points named in exclusions.txt are left out of the
figures. A missing data file, unit or cover point, an unparsed line or an
exclusion that matches nothing is a FAIL.

A run of a few suites can be narrowed: --unit keeps the figures and the
exclusion rules of the named units, --points keeps the cover points of the
named dv/cov files, and --by-file adds a table of each file's figures."""
import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
COV_DIR = ROOT / "dv" / "cov"
TARGET = 90.0

# Data file prefixes each suite writes; a suite whose simulator is not built
# with coverage is named with its reason
SUITE_DATA = {
    "ctl-test":     ["ctl-tap", "ctl-regbus"],
    "test-proc":    ["proc-"],
    "test-fuse":    ["fuse-"],
    "test-ra":      ["ra-directed"],
    "test-mbist":   ["mbist-"],
    "test-far":     ["far-router-", "far-ep-"],
    "comp-ci":      ["comp-"],
    "lbist-ci":     ["far-lbist-ref", "far-ep-lbist_"],
    "test-hub":     ["hub-"],
    "test-sched":   ["sched-"],
    "ict-ci":       ["ict-ci", "ict-reset_first", "ict-perf-ci"],
    "perf-ict":     ["perf-ict"],
    "test-top-ctl": ["top-ctl-"],
    "test-lock":    ["lock-"],
    "test-scan":    ["scan-"],
    "scan-long":    ["scan-long-"],
    "perf-net":     ["scan-perf-"],
    "test-mem":     ["mem-"],
    "perf-march":   ["perf-march"],
    "test-ict-top": ["ict-top-"],
    "test-sched-top": ["sched-top-"],
}
UNCOVERED_SUITES = {
    "openocd": "the session is started by its own script with no data-file argument",
    "comp-tables": "it is a Python check of the compression tables and simulates no RTL",
    "lbist-example": "it is a Python check of the logic BIST worked example and simulates no RTL",
}

POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")


def result(ok, name, text):
    print(f"{'PASS' if ok else 'FAIL'} {name} {text}", flush=True)
    return ok


def load_exclusions():
    rules = []
    for number, line in enumerate((COV_DIR / "exclusions.txt").read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        parts = [p for p in parts if p != ""]
        if len(parts) != 3:
            raise ValueError(f"exclusions.txt:{number}: expected file, pattern and reason")
        rules.append({"file": parts[0], "pattern": re.compile(parts[1]), "reason": parts[2],
                      "line": number, "hits": 0})
    return rules


def expected_cover_points(only=None):
    """Cover property labels and covergroup bins declared in dv/cov."""
    names = []
    for path in sorted(COV_DIR.glob("*.sv")):
        if only and path.name not in only:
            continue
        text = path.read_text()
        module = None
        group = None
        bins = {}
        for line in text.splitlines():
            code = line.split("//", 1)[0]
            m = re.match(r"\s*module\s+(\w+)", code)
            if m:
                module = m.group(1)
            m = re.match(r"\s*(\w+)\s*:\s*cover\s+property\b", code)
            if m:
                names.append(f"{module}.{m.group(1)}")
            m = re.match(r"\s*covergroup\s+(\w+)", code)
            if m:
                group, bins, point = m.group(1), {}, None
            m = re.match(r"\s*(\w+)\s*:\s*coverpoint\b", code)
            if m and group:
                point = m.group(1)
                bins[point] = []
            m = re.match(r"\s*bins\s+(\w+)\s*=", code)
            if m and group and point:
                bins[point].append(m.group(1))
                names.append(f"{group}.{point}.{m.group(1)}")
            m = re.match(r"\s*(\w+)\s*:\s*cross\s+([\w\s,]+);", code)
            if m and group:
                parts = [p.strip() for p in m.group(2).split(",")]
                combos = [[]]
                for p in parts:
                    combos = [c + [b] for c in combos for b in bins[p]]
                for c in combos:
                    names.append(f"{group}.{m.group(1)}.{'_x_'.join(c)}")
            if re.match(r"\s*endgroup\b", code):
                group = None
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--unhit", action="store_true", help="list every point never hit")
    parser.add_argument("--unit", action="append", default=[], help="figures of this unit only")
    parser.add_argument("--points", action="append", default=[],
                        help="cover points of this dv/cov file only")
    parser.add_argument("--by-file", action="store_true", help="figures of every file")
    parser.add_argument("suites", nargs="+")
    args = parser.parse_args()
    build = ROOT / args.build if not Path(args.build).is_absolute() else Path(args.build)
    data_dir = build / "dat"
    ok = True

    # Data files of every suite
    files = sorted(data_dir.glob("*.dat")) if data_dir.is_dir() else []
    for suite in args.suites:
        if suite in UNCOVERED_SUITES:
            print(f"note: {suite} carries no coverage data, {UNCOVERED_SUITES[suite]}")
            continue
        if suite not in SUITE_DATA:
            ok &= result(False, f"cov-data-{suite}", "suite has no data file prefix")
            continue
        found = [f for f in files if any(f.name.startswith(p) for p in SUITE_DATA[suite])]
        ok &= result(bool(found), f"cov-data-{suite}", f"{len(found)} data files")
    empty = [f.name for f in files if f.stat().st_size == 0]
    if empty:
        ok &= result(False, "cov-data-empty", " ".join(empty))
    if not files:
        result(False, "cov-merge", f"no data files in {data_dir}")
        return 1

    # Merge
    merged = build / "coverage.dat"
    proc = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0 or not merged.exists():
        print(proc.stdout[-2000:])
        result(False, "cov-merge", f"verilator_coverage exit {proc.returncode}")
        return 1
    result(True, "cov-merge", f"{len(files)} data files into {merged.relative_to(ROOT)}")

    # Parse
    points = collections.defaultdict(int)
    user = collections.defaultdict(int)
    unparsed = 0
    for line in merged.read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        m = POINT.match(line)
        if not m:
            unparsed += 1
            continue
        fields = dict(FIELD.findall(m.group(1)))
        count = int(m.group(2))
        kind = fields.get("t")
        if kind in ("line", "branch"):
            if "f" not in fields or "l" not in fields:
                unparsed += 1
                continue
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] += count
        elif kind == "user":
            # A parameterized module's page carries its parameters after "__"
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            user[f"{module}.{fields.get('o', '')}"] += count
        elif kind == "covergroup":
            user[fields.get("h", "")] += count
        elif kind in ("toggle", "expr") or (kind or "").startswith("fsm"):
            continue
        else:
            unparsed += 1
    ok &= result(unparsed == 0, "cov-parse", f"{unparsed} unparsed lines")

    # Exclusions
    rules = load_exclusions()
    sources = {}
    kept = {}
    excluded = 0
    for key, count in points.items():
        path = key[0]
        if not path.startswith("rtl/"):
            continue
        if args.unit and path.split("/")[1] not in args.unit:
            continue
        if path not in sources:
            source = ROOT / path
            sources[path] = source.read_text().splitlines() if source.exists() else []
        lines = sources[path]
        text = lines[key[1] - 1] if 0 < key[1] <= len(lines) else ""
        rule = next((r for r in rules if r["file"] == path and r["pattern"].search(text)), None)
        if rule:
            rule["hits"] += 1
            excluded += 1
        else:
            kept[key] = count
    for rule in rules:
        if args.unit and rule["file"].split("/")[1] not in args.unit:
            continue
        if rule["hits"] == 0:
            ok &= result(False, f"cov-exclusion-{rule['line']}",
                         f"matches no point ({rule['file']} /{rule['pattern'].pattern}/)")
    print(f"note: {excluded} points excluded by {len(rules)} rules in dv/cov/exclusions.txt")

    # Figures by unit and in total
    units = sorted({p.parent.name for p in (ROOT / "rtl").glob("*/*.sv")
                    if re.search(r"^module\s", p.read_text(), re.M)})
    if args.unit:
        units = [u for u in units if u in args.unit]
        missing = sorted(set(args.unit) - set(units))
        for unit in missing:
            ok &= result(False, f"cov-{unit}", "no such unit under rtl/")
    tally = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _, _, kind, _), count in kept.items():
        unit = path.split("/")[1]
        for name in (unit, "total"):
            index = 0 if kind == "line" else 2
            tally[name][index] += 1
            tally[name][index + 1] += 1 if count > 0 else 0
    print(f"{'unit':<8} {'lines':>15} {'branches':>15}")
    for unit in units + ["total"]:
        lines, lines_hit, branches, branches_hit = tally[unit]
        if lines + branches == 0:
            ok &= result(False, f"cov-{unit}", "no coverage points in the data")
            continue
        for label, total, hit in (("line", lines, lines_hit), ("branch", branches, branches_hit)):
            if total == 0:
                continue
            figure = 100.0 * hit / total
            ok &= result(figure >= TARGET, f"cov-{label}-{unit}",
                         f"{figure:.1f}% ({hit}/{total}, target {TARGET:.0f}%)")

    # Figures by file, for information
    if args.by_file:
        by_file = collections.defaultdict(lambda: [0, 0, 0, 0])
        for (path, _, _, kind, _), count in kept.items():
            index = 0 if kind == "line" else 2
            by_file[path][index] += 1
            by_file[path][index + 1] += 1 if count > 0 else 0
        print(f"{'file':<36} {'lines':<17} branches")
        for path, (lines, lines_hit, branches, branches_hit) in sorted(by_file.items()):
            cells = []
            for total, hit in ((lines, lines_hit), (branches, branches_hit)):
                cells.append(f"{100.0 * hit / total:5.1f}% {hit:>4}/{total:<4}" if total else "-")
            print(f"{path:<36} {cells[0]:<17} {cells[1]:<17}".rstrip())

    # Points never hit, by file and line
    if args.unhit:
        for (path, line, _, kind, arm), count in sorted(kept.items()):
            if count == 0:
                text = sources[path][line - 1].strip() if 0 < line <= len(sources[path]) else ""
                print(f"unhit {path}:{line} {kind} {arm}: {text}")

    # Cover points
    for name in args.points:
        if not (COV_DIR / name).is_file():
            ok &= result(False, f"cover-file-{name}", "no such file in dv/cov")
    for name in expected_cover_points(args.points):
        if name not in user:
            ok &= result(False, f"cover-{name}", "not in the data (never elaborated)")
        else:
            ok &= result(user[name] > 0, f"cover-{name}", f"{user[name]} hits")
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as exc:  # a report that cannot run is a failure
        print(f"FAIL cov-report {type(exc).__name__}: {exc}")
        sys.exit(1)
