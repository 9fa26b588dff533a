#!/usr/bin/env python3
# =============================================================================
# read_reports.py : summarise synthesis and timing reports per run
# =============================================================================
"""Read the reports `make synth` leaves under <synth_dir>/<run>/ and print a
table, the ten worst paths per run, the crossings between i_clk and TCK, the
asynchronous inputs and one PASS/FAIL line per run against the 2,604 ps
clock. A missing report, a missing crossing section or a line no rule
matches fails the run.

usage: read_reports.py <synth_dir> <run> [<run> ...]
"""

import re
import sys
from pathlib import Path

CLOCK_PS = 2604.0
N_PATHS = 10

# -----------------------------------------------------------------------------
# Line rules per report
# -----------------------------------------------------------------------------
STAT_RULES = [
    r"^$",
    r"^Found gzip magic in file .*$",
    r"^\d+\. Printing statistics\.$",
    r"^=== \S+ ===$",
    r"^\+-+Local Count, excluding submodules\.$",
    r"^\|\s+\+-Local Area, excluding submodules\.$",
    r"^\|\s+\|$",
    r"^\d+\s+(\S+\s+)?-\s+(wires|wire bits|public wires|public wire bits|ports|port bits|memories|memory bits|processes|cells)$",
    r"^(?P<count>\d+)\s+(?P<area>[0-9.Ee+-]+)\s+cells$",
    r"^\d+\s+[0-9.Ee+-]+\s+\S+$",
    r"^\d+\s+\S+$",
    r"^Chip area for (top )?module '\\?\S+': (?P<chip>[0-9.]+)$",
    r"^of which used for sequential elements: [0-9.]+ \([0-9.]+%\)$",
]

PATH_RULES = [
    r"^$",
    r"^Startpoint: (?P<start>\S+)( \(.*\))?$",
    r"^Endpoint: (?P<end>\S+)( \(.*\))?$",
    r"^\(.*\)$",
    r"^Path Group: \S+( \S+)?$",
    r"^Path Type: (max|min)$",
    r"^Fanout\s+Delay\s+Time\s+Description$",
    r"^-+$",
    r"^(\d+\s+)?-?[0-9.]+\s+-?[0-9.]+\s+[v^]?\s*\S.*$",
    r"^-?[0-9.]+\s+(data (arrival|required) time)$",
    r"^-?[0-9.]+\s+[v^]\s+\S+ \(\S+\)$",
    r"^(?P<slack>-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$",
    r"^No paths found\.$",
]

STA_LOG_RULES = [
    r"^$",
    r"^Found gzip magic in file .*$",
    r"^Warning( \d+)?: .*$",
    r"^\s+\S+$",
]

CHECK_RULES = [
    r"^$",
    r"^Warning: .*$",
    r"^\s+\S+.*$",
]

# crossings.rpt from syn/crossings.tcl
CROSS_RULES = {
    "clocks": re.compile(r"^clocks(?P<clocks>( \S+ [0-9.]+)*)$"),
    "bounded": re.compile(r"^bounded (?P<name>\S+) (?P<src>\S+) (?P<dst>\S+) "
                          r"(paths (?P<paths>\d+) slack (?P<slack>-?[0-9.]+) "
                          r"start (?P<start>\S+) end (?P<end>\S+)|none)$"),
    "sync": re.compile(r"^sync (?P<name>\S+) (?P<src>\S+) (?P<dst>\S+) "
                       r"(first (?P<first>\d+) sources (?P<sources>\d+) timed (?P<timed>\d+) "
                       r"resolve (?P<slack>-?[0-9.]+|none)( start (?P<start>\S+) end (?P<end>\S+))?|none)$"),
    "async": re.compile(r"^async (?P<name>\S+) (?P<port>\S+) "
                        r"(first (?P<first>\d+) timed (?P<timed>\d+) "
                        r"resolve (?P<slack>-?[0-9.]+|none)( start (?P<start>\S+) end (?P<end>\S+))?|none)$"),
    "unlisted": re.compile(r"^unlisted (?P<src>\S+) (?P<dst>\S+) (?P<slack>-?[0-9.]+) "
                           r"(?P<start>\S+) (?P<end>\S+)$"),
    "unbounded": re.compile(r"^unbounded (?P<name>\S+) (?P<slack>-?[0-9.]+) "
                            r"(?P<start>\S+) (?P<end>\S+)$"),
    "end": re.compile(r"^end$"),
}


def match_lines(name, text, rules, errors):
    """Return the match objects per line; record lines that match no rule."""
    compiled = [re.compile(r) for r in rules]
    found = []
    for lineno, raw in enumerate(text.splitlines(), 1):
        line = raw.strip()
        for rule in compiled:
            m = rule.match(line) or rule.match(raw.rstrip())
            if m:
                found.append(m)
                break
        else:
            errors.append(f"unparsed line {name}:{lineno}: {raw.rstrip()}")
    return found


def read(path, errors):
    if not path.is_file():
        errors.append(f"missing report {path}")
        return None
    return path.read_text()


def one_value(path, pattern, errors):
    text = read(path, errors)
    if text is None:
        return None
    m = re.fullmatch(pattern, text.strip())
    if not m:
        errors.append(f"unparsed report {path}: {text.strip()[:80]}")
        return None
    return float(m.group(1))


def read_paths(path, errors):
    """Start point, end point and slack of each path in a report_checks file."""
    paths = []
    text = read(path, errors)
    if text is None:
        return paths
    cur = {}
    for m in match_lines(path.name, text, PATH_RULES, errors):
        d = m.groupdict()
        for key in ("start", "end"):
            if d.get(key):
                cur[key] = d[key]
        if d.get("slack"):
            cur["slack"] = float(d["slack"])
            paths.append(cur)
            cur = {}
    if not paths and "No paths found." not in text:
        errors.append(f"no path in {path.name}")
    return paths


def read_crossings(path, errors):
    """Crossing sections between i_clk and TCK and the asynchronous inputs.
    Every section must be found, bounded paths must meet their bound,
    synchronizer first stages must have a source on the other clock and no
    timed path from it, and an asynchronous input must reach its first stage
    and have no timed path."""
    rows = []
    text = read(path, errors)
    if text is None:
        return rows
    clocks = None
    ended = False
    for lineno, line in enumerate(text.splitlines(), 1):
        for kind, rule in CROSS_RULES.items():
            m = rule.match(line)
            if m:
                break
        else:
            errors.append(f"unparsed line {path.name}:{lineno}: {line}")
            continue
        d = m.groupdict()
        where = f"{path.name}:{lineno}"
        if kind == "clocks":
            clocks = d["clocks"].split()[0::2]
        elif kind == "end":
            ended = True
        elif kind in ("unlisted", "unbounded"):
            errors.append(f"{kind} crossing path {where}: {d['start']} -> {d['end']}")
        elif d.get("slack") is None:
            errors.append(f"crossing {d['name']} matches nothing ({where})")
        else:
            row = {"kind": kind, **d}
            rows.append(row)
            if d["slack"] == "none":
                errors.append(f"crossing {d['name']}: no path after the first stage ({where})")
            elif float(d["slack"]) < 0.0:
                errors.append(f"crossing {d['name']}: negative slack {d['slack']} ps")
            if kind == "sync" and int(d["sources"]) == 0:
                errors.append(f"crossing {d['name']}: no first-stage source on {d['src']}")
            if kind == "sync" and int(d["timed"]) != 0:
                errors.append(f"crossing {d['name']}: {d['timed']} timed paths into the first stage")
            if kind == "async" and int(d["first"]) == 0:
                errors.append(f"crossing {d['name']}: {d['port']} reaches no first-stage flop")
            if kind == "async" and int(d["timed"]) != 0:
                errors.append(f"crossing {d['name']}: {d['timed']} timed paths from {d['port']}")
    if clocks is None:
        errors.append(f"no clocks line in {path.name}")
    elif "tck" in clocks and not rows:
        errors.append(f"no crossing section in {path.name}")
    if not ended:
        errors.append(f"{path.name} ends early")
    return rows


def read_run(run_dir):
    errors = []
    res = {"errors": errors}

    text = read(run_dir / "synth_stat.txt", errors)
    if text is not None:
        for m in match_lines("synth_stat.txt", text, STAT_RULES, errors):
            d = m.groupdict()
            if d.get("count"):
                res["cells"] = int(d["count"])
            if d.get("chip"):
                res["area"] = float(d["chip"])
        macro_lines = [l.split() for l in text.splitlines()
                       if re.match(r"^\s*\d+\s+[0-9.Ee+-]+\s+fake(ram|regfile)", l)]
        res["macros"] = sum(int(f[0]) for f in macro_lines)
        res["macro_area"] = sum(float(f[1]) for f in macro_lines)
        for key in ("cells", "area"):
            if key not in res:
                errors.append(f"no {key} in synth_stat.txt")

    text = read(run_dir / "synth_check.txt", errors)
    if text is not None:
        m = re.search(r"^Found and reported (\d+) problems\.$", text, re.M)
        if not m:
            errors.append("no problem count in synth_check.txt")
        elif int(m.group(1)):
            errors.append(f"synth_check.txt: {m.group(1)} problems")

    res["wns"] = one_value(run_dir / "wns.rpt", r"worst slack(?: max)? (-?[0-9.]+)", errors)
    res["tns"] = one_value(run_dir / "tns.rpt", r"tns(?: max)? (-?[0-9.]+)", errors)
    res["wall"] = one_value(run_dir / "wall_seconds.txt", r"(\d+)", errors)

    res["paths"] = read_paths(run_dir / "paths.rpt", errors)
    res["reg2reg"] = read_paths(run_dir / "reg2reg.rpt", errors)
    res["crossings"] = read_crossings(run_dir / "crossings.rpt", errors)

    text = read(run_dir / "sta.log", errors)
    if text is not None:
        match_lines("sta.log", text, STA_LOG_RULES, errors)
    text = read(run_dir / "check_setup.rpt", errors)
    notes = []
    if text is not None:
        for m in match_lines("check_setup.rpt", text, CHECK_RULES, errors):
            line = m.group(0)
            # Resets are unconstrained on purpose before placement
            if line.startswith("Warning:") and "set_input_delay" not in line:
                notes.append(line)
    res["notes"] = notes
    return res


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip())
        print("FAIL read_reports: no run named")
        return 1
    synth_dir = Path(argv[1])
    runs = argv[2:]
    results = {run: read_run(synth_dir / run) for run in runs}

    def fmt(v, spec):
        return format(v, spec) if v is not None else "-"

    print(f"{'run':26} {'cells':>8} {'area um2':>10} {'macros':>6} {'macro um2':>9} "
          f"{'WNS ps':>8} {'TNS ps':>10} {'wall s':>6}")
    for run, r in results.items():
        print(f"{run:26} {fmt(r.get('cells'), 'd'):>8} {fmt(r.get('area'), '.1f'):>10} "
              f"{fmt(r.get('macros'), 'd'):>6} {fmt(r.get('macro_area'), '.0f'):>9} "
              f"{fmt(r.get('wns'), '.1f'):>8} "
              f"{fmt(r.get('tns'), '.1f'):>10} {fmt(r.get('wall'), '.0f'):>6}")

    for run, r in results.items():
        print(f"\n{run}: ten worst endpoints (slack ps, start -> end)")
        for p in r["paths"][:N_PATHS]:
            print(f"  {p['slack']:8.1f}  {p.get('start', '?')} -> {p.get('end', '?')}")
        print(f"{run}: ten worst register-to-register endpoints")
        for p in r["reg2reg"][:N_PATHS]:
            print(f"  {p['slack']:8.1f}  {p.get('start', '?')} -> {p.get('end', '?')}")
        if r["crossings"]:
            print(f"{run}: crossings between i_clk and TCK, and asynchronous inputs (slack ps)")
            for c in r["crossings"]:
                if c["kind"] == "bounded":
                    print(f"  {c['name']:16} {c['src']}->{c['dst']}  bounded  {c['paths']:>3} paths "
                          f"{float(c['slack']):9.1f}  {c['start']} -> {c['end']}")
                elif c["kind"] == "async":
                    print(f"  {c['name']:16} {c['port']:8}  false    {c['first']:>3} flops "
                          f"{float(c['slack']):9.1f}  {c['start']} -> {c['end']} (first to second stage)")
                else:
                    print(f"  {c['name']:16} {c['src']}->{c['dst']}  false    {c['first']:>3} flops "
                          f"{float(c['slack']):9.1f}  {c['start']} -> {c['end']} (first to second stage)")
        for note in r["notes"]:
            print(f"  note: {note}")
        for err in r["errors"]:
            print(f"  error: {err}")

    print()
    failed = 0
    for run, r in results.items():
        ok = not r["errors"] and r.get("wns") is not None and r["wns"] >= 0.0
        failed += not ok
        why = "; ".join(r["errors"][:3]) if r["errors"] else \
            f"worst slack {fmt(r.get('wns'), '.1f')} ps at {CLOCK_PS:.0f} ps"
        print(f"{'PASS' if ok else 'FAIL'} synth-{run}: {why}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
