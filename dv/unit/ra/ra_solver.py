# =============================================================================
# ra_solver.py : exhaustive spare allocation and record checks
# =============================================================================
"""Reference solver for the redundancy analyser, written from the
specification (Redundancy analyser, sections 2.3 and 2.4) and not from the RTL.

A map is a set of failing cells (row, bit). A repair is a set of at most R rows
and at most C bits whose union covers every cell. The search enumerates every
set of at most C columns among the failing columns; for each, the rows needed
are exactly the distinct rows with a cell outside the set. A column without a
failing cell covers nothing, so this enumeration is every repair worth trying.

The specification's table-overflow rule declares a map unrepairable only when
the fails seen when it fires already have no repair (section 2.4), so the rule
adds no condition here: the verdict is the exhaustive one.
"""

import itertools

import numpy as np


def solve(cells, rows_free, cols_free):
    """Return (repairable, fewest spares) for a map and free spare counts."""
    if not cells:
        return True, 0
    rows = sorted({r for r, _ in cells})
    cols = sorted({c for _, c in cells})
    row_index = {r: i for i, r in enumerate(rows)}
    col_index = {c: i for i, c in enumerate(cols)}
    fail = np.zeros((len(rows), len(cols)), dtype=np.int16)
    for r, c in cells:
        fail[row_index[r], col_index[c]] = 1
    per_row = fail.sum(axis=1)

    best = None
    for k in range(0, min(cols_free, len(cols)) + 1):
        if k == 0:
            needed = np.array([len(rows)])
        elif k == 1:
            needed = ((per_row[:, None] - fail) > 0).sum(axis=0)
        else:
            left = per_row[:, None, None] - fail[:, :, None] - fail[:, None, :]
            needed = (left > 0).sum(axis=0)
            upper = np.triu(np.ones((len(cols), len(cols)), dtype=bool), 1)
            needed = needed[upper]
        feasible = needed[needed <= rows_free]
        if feasible.size:
            cost = int(feasible.min()) + k
            if best is None or cost < best:
                best = cost
    return best is not None, (best if best is not None else -1)


def solve_retired(cells, row_free, col_free, row_retired, col_retired):
    """Verdict when the retired spares can never be used, whatever the masks
    say; the free masks also leave out spares kept by earlier repair."""
    rows_left = bin(row_free & ~row_retired).count("1")
    cols_left = bin(col_free & ~col_retired).count("1")
    return solve(cells, rows_left, cols_left)


def brute_force(cells, rows_free, cols_free):
    """Slow second opinion over row and column subsets, for small maps."""
    rows = sorted({r for r, _ in cells})
    cols = sorted({c for _, c in cells})
    best = None
    for nr in range(0, min(rows_free, len(rows)) + 1):
        for row_set in itertools.combinations(rows, nr):
            for nc in range(0, min(cols_free, len(cols)) + 1):
                for col_set in itertools.combinations(cols, nc):
                    if all(r in row_set or c in col_set for r, c in cells):
                        if best is None or nr + nc < best:
                            best = nr + nc
    return best is not None, (best if best is not None else -1)


def check_record(cells, row_free, col_free, record, width, aw, row_retired=0, col_retired=0):
    """Return a list of problems with a record; empty when it is valid."""
    problems = []
    row_use, row_addr, col_use, col_bit = record
    rows = []
    for p, used in enumerate(row_use):
        if not used:
            continue
        if (row_retired >> p) & 1:
            problems.append(f"spare row {p} is retired")
        if not (row_free >> p) & 1:
            problems.append(f"spare row {p} not free")
        if row_addr[p] >= (1 << aw):
            problems.append(f"spare row {p} address {row_addr[p]} out of range")
        rows.append(row_addr[p])
    cols = []
    for q, used in enumerate(col_use):
        if not used:
            continue
        if (col_retired >> q) & 1:
            problems.append(f"spare column {q} is retired")
        if not (col_free >> q) & 1:
            problems.append(f"spare column {q} not free")
        if col_bit[q] >= width:
            problems.append(f"spare column {q} bit {col_bit[q]} out of range")
        cols.append(col_bit[q])
    if len(set(rows)) != len(rows):
        problems.append(f"one row on two spares {rows}")
    if len(set(cols)) != len(cols):
        problems.append(f"one bit on two spares {cols}")
    uncovered = [(r, c) for r, c in cells if r not in rows and c not in cols]
    if uncovered:
        problems.append(f"{len(uncovered)} cells uncovered, first {uncovered[0]}")
    return problems, len(rows) + len(cols)
