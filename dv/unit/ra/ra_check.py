#!/usr/bin/env python3
# =============================================================================
# ra_check.py : analyser map cross-check against the exhaustive solver
# =============================================================================
"""Generates seeded maps for each testbench build, runs the Verilator
testbench on them and compares every verdict and record with ra_solver.

Usage: ra_check.py --maps N --seed S --build DIR
"""

import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ra_gen  # noqa: E402
import ra_solver  # noqa: E402

# name, WIDTH, AW, SPARE_ROWS, SPARE_COLS, share of the maps
CONFIGS = [
    ("w72a12", 72, 12, 4, 2, 0.5),
    ("w144a14", 144, 14, 4, 2, 0.2),
    ("w8a6", 8, 6, 4, 2, 0.15),
    ("w39a9", 39, 9, 3, 1, 0.15),
]

BOUND = 40


def parse_results(path, spare_rows_max=4, spare_cols_max=2):
    results = {}
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            ident, unrep, latency = int(fields[0]), int(fields[1]), int(fields[2])
            row_use_word = int(fields[3], 16)
            row_addr = [int(x, 16) for x in fields[4:4 + spare_rows_max]]
            col_use_word = int(fields[4 + spare_rows_max], 16)
            col_bit = [int(x, 16) for x in fields[5 + spare_rows_max:5 + spare_rows_max + spare_cols_max]]
            row_use = [(row_use_word >> p) & 1 for p in range(spare_rows_max)]
            col_use = [(col_use_word >> q) & 1 for q in range(spare_cols_max)]
            results[ident] = (unrep, latency, (row_use, row_addr, col_use, col_bit))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--maps", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--configs", default="",
                        help="comma-separated configuration names; all when empty")
    args = parser.parse_args()
    configs = CONFIGS
    if args.configs:
        configs = [c for c in CONFIGS if c[0] in args.configs.split(",")]
        if not configs:
            parser.error(f"no configuration named in {args.configs}")

    total = 0
    unrepairable = 0
    small = 0
    worst = 0
    disagreements = []
    retired_maps = 0
    by_kind = {}
    first_id = 0
    for index, (name, width, aw, spare_rows, spare_cols, share) in enumerate(configs):
        count = int(round(args.maps * share))
        if index == len(configs) - 1:
            count = args.maps - total
        maps = ra_gen.generate(count, args.seed * 16 + index, width, aw,
                               spare_rows, spare_cols, first_id)
        first_id += count
        stream = os.path.join(args.build, f"{name}_stream.txt")
        out = os.path.join(args.build, f"{name}_results.txt")
        ra_gen.write_stream(stream, maps)
        binary = os.path.join(args.build, f"tb_{name}", "Vtb_kd_ra")
        run = subprocess.run([binary, f"+stream={stream}", f"+out={out}",
                              f"+seed={args.seed + index}"],
                             capture_output=True, text=True)
        for line in run.stdout.splitlines():
            if line.startswith("TB") or "rror" in line:
                print(f"{name}: {line}")
        if run.returncode != 0:
            sys.stdout.write(run.stderr[-2000:])
            disagreements.append(f"{name}: testbench exit code {run.returncode}")
        results = parse_results(out)

        for m in maps:
            total += 1
            kind_stats = by_kind.setdefault(m["kind"], [0, 0])
            kind_stats[0] += 1
            rows_free = bin(m["row_free"]).count("1")
            cols_free = bin(m["col_free"]).count("1")
            if m["kind"] == "retired":
                retired_maps += 1
                repairable, fewest = ra_solver.solve_retired(m["cells"], m["row_free"],
                                                             m["col_free"], m["row_retired"],
                                                             m["col_retired"])
            else:
                repairable, fewest = ra_solver.solve(m["cells"], rows_free, cols_free)
            rows_seen = {r for r, _ in m["cells"]}
            cols_seen = {c for _, c in m["cells"]}
            if len(rows_seen) <= 10 and len(cols_seen) <= 10:
                small += 1
                if ra_solver.brute_force(m["cells"], rows_free, cols_free) != (repairable, fewest):
                    disagreements.append(f"map {m['id']}: solver and brute force differ")
            if not repairable:
                unrepairable += 1
                kind_stats[1] += 1
            tag = (f"map {m['id']} ({name}, {m['kind']}, R={rows_free} C={cols_free}, "
                   f"{len(m['cells'])} cells)")
            if m["id"] not in results:
                disagreements.append(f"{tag}: no result")
                continue
            unrep, latency, record = results[m["id"]]
            worst = max(worst, latency)
            if latency > BOUND:
                disagreements.append(f"{tag}: latency {latency} > {BOUND}")
            if bool(unrep) == repairable:
                disagreements.append(f"{tag}: analyser says {'un' if unrep else ''}repairable, "
                                     f"solver says {'' if repairable else 'un'}repairable")
                continue
            if repairable:
                problems, used = ra_solver.check_record(m["cells"], m["row_free"], m["col_free"],
                                                        record, width, aw, m["row_retired"],
                                                        m["col_retired"])
                if used != fewest:
                    problems.append(f"{used} spares, fewest is {fewest}")
                for problem in problems:
                    disagreements.append(f"{tag}: {problem}")

    print(f"maps {total} unrepairable {unrepairable} worst latency {worst} cycles")
    print(f"solver checked against brute force on {small} small maps")
    for kind in sorted(by_kind):
        print(f"  {kind:12s} maps {by_kind[kind][0]:6d} unrepairable {by_kind[kind][1]:6d}")
    # The retest maps are the point of the joint re-analysis; none is no check
    if retired_maps == 0:
        disagreements.append("no map with retired spares ran")
    print(f"disagreements {len(disagreements)}")
    for line in disagreements:
        print(f"  {line}")
    return 1 if disagreements else 0


if __name__ == "__main__":
    sys.exit(main())
