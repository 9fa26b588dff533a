# =============================================================================
# ra_gen.py : seeded fail maps and March-like read streams
# =============================================================================
"""Fail maps for the redundancy analyser cross-check.

Each map is written twice: as its set of failing cells (for the solver) and as
a stream of failing reads (for the testbench). A read carries a row and a
nonempty subset of that row's failing bits. The stream visits the rows in
several passes, ascending or descending like March elements, so every row is
read several times, a cell can fail on some reads only, and some reads repeat
back to back. Hazard maps interleave one- and two-cell reads of a few rows
in random order with no gap, so a read often meets a row or column that the
read before it has just given a spare.

Retired maps model the retest after a chosen spare failed: some spares are
retired and never free, and the map holds the cells of the rows and columns
those spares had replaced besides cells drawn like another kind against the
spares that are left.
"""

import random

KINDS = [
    "sparse", "must_row", "must_col", "boundary", "full_table",
    "overflow", "zero_spares", "wide_row", "dense", "empty", "hazard",
    "retired",
]

# Kinds whose cells a retired map adds against the spares left
RETIRED_BASES = ["sparse", "boundary", "must_row", "must_col", "hazard", "dense"]


def free_mask(rng, total, kind):
    if kind == "zero_spares":
        return 0
    mask = (1 << total) - 1
    # spare-fault style: some spares already used or retired
    if rng.random() < 0.4:
        mask &= rng.randrange(1 << total) if total else 0
    return mask


def popcount(value):
    return bin(value).count("1")


def distinct(rng, count, limit):
    count = min(count, limit)
    return rng.sample(range(limit), count)


def make_cells(rng, kind, width, depth, rows_free, cols_free):
    cells = set()

    def scatter(count):
        for _ in range(count):
            cells.add((rng.randrange(depth), rng.randrange(width)))

    if kind == "sparse":
        scatter(rng.randint(1, 12))
    elif kind == "must_row":
        for r in distinct(rng, rng.randint(1, rows_free + 1), depth):
            for c in distinct(rng, rng.randint(cols_free + 1, min(width, 9)), width):
                cells.add((r, c))
        scatter(rng.randint(0, 6))
    elif kind == "must_col":
        for c in distinct(rng, rng.randint(1, cols_free + 1), width):
            for r in distinct(rng, rng.randint(rows_free + 1, min(depth, 40)), depth):
                cells.add((r, c))
        scatter(rng.randint(0, 6))
    elif kind == "boundary":
        # exactly the free spares, each with cells it alone can cover, then
        # perhaps one more cell
        rows = distinct(rng, rows_free, depth)
        cols = distinct(rng, cols_free, width)
        for r in rows:
            for c in distinct(rng, rng.randint(1, cols_free + 1), width):
                cells.add((r, c))
        for c in cols:
            for r in distinct(rng, rng.randint(1, rows_free + 1), depth):
                cells.add((r, c))
        if rng.random() < 0.5:
            scatter(1)
    elif kind == "full_table":
        # R rows of C cells and C columns of R cells, all distinct: 2RC cells
        # in the table at the end, repairable
        rows = distinct(rng, rows_free * 2 + cols_free * rows_free, depth)
        cols = distinct(rng, cols_free * 2 + rows_free * cols_free, width)
        row_spares, other_rows = rows[:rows_free], rows[rows_free:]
        col_spares, other_cols = cols[:cols_free], cols[cols_free:]
        for i, r in enumerate(row_spares):
            for j in range(cols_free):
                if other_cols:
                    cells.add((r, other_cols[(i * cols_free + j) % len(other_cols)]))
        for i, c in enumerate(col_spares):
            for j in range(rows_free):
                if other_rows:
                    cells.add((other_rows[(i * rows_free + j) % len(other_rows)], c))
        if rng.random() < 0.5:
            scatter(1)
    elif kind == "overflow":
        scatter(rng.randint(2 * rows_free * cols_free + 1, 30))
    elif kind == "zero_spares":
        scatter(rng.randint(0, 3))
    elif kind == "wide_row":
        r = rng.randrange(depth)
        for c in distinct(rng, rng.randint(1, width), width):
            cells.add((r, c))
        scatter(rng.randint(0, 8))
    elif kind == "hazard":
        # few rows and columns, so must-repair decisions land on the read
        # right after one that shares a row or a column
        rows = distinct(rng, rows_free + rng.randint(1, 4), depth)
        cols = distinct(rng, cols_free + rng.randint(1, 3), width)
        for r in rows:
            for c in cols:
                if rng.random() < 0.45:
                    cells.add((r, c))
    elif kind == "dense":
        rows = distinct(rng, rng.randint(1, 8), depth)
        cols = distinct(rng, rng.randint(1, 5), width)
        for r in rows:
            for c in cols:
                if rng.random() < 0.5:
                    cells.add((r, c))
    return cells


def retired_mask(rng, total):
    """One retired spare of this kind, sometimes two, now and then all."""
    if total == 0:
        return 0
    draw = rng.random()
    if draw < 0.15:
        return (1 << total) - 1
    count = 2 if (draw < 0.4 and total > 1) else 1
    mask = 0
    for p in rng.sample(range(total), count):
        mask |= 1 << p
    return mask


def kept_mask(rng, total, retired):
    """Spares still used by fused or earlier repair, so not free either."""
    mask = 0
    for p in range(total):
        if not (retired >> p) & 1 and rng.random() < 0.25:
            mask |= 1 << p
    return mask


def make_retired_cells(rng, width, depth, row_retired, col_retired, rows_free, cols_free):
    """Cells a retest sees once the retired spares are out of use."""
    cells = set()
    # cells of the rows and bits the retired spares had replaced, mostly
    # one each as when a spare covered a lone failing cell
    for _ in range(popcount(row_retired)):
        r = rng.randrange(depth)
        for c in distinct(rng, 1 if rng.random() < 0.6 else rng.randint(2, 3), width):
            cells.add((r, c))
    for _ in range(popcount(col_retired)):
        c = rng.randrange(width)
        for r in distinct(rng, 1 if rng.random() < 0.6 else rng.randint(2, 3), depth):
            cells.add((r, c))
    if rng.random() < 0.4:
        base = rng.choice(RETIRED_BASES)
        cells |= make_cells(rng, base, width, depth, rows_free, cols_free)
    return cells


def make_reads_shuffled(rng, cells):
    """One or two cells per read, all rows interleaved, back to back."""
    reads = []
    for _ in range(rng.randint(1, 3)):
        for r, c in cells:
            bits = 1 << c
            if rng.random() < 0.3:
                other = [d for (q, d) in cells if q == r and d != c]
                if other:
                    bits |= 1 << rng.choice(other)
            reads.append((0, r, bits))
    rng.shuffle(reads)
    return reads


def make_reads(rng, cells):
    by_row = {}
    for r, c in cells:
        by_row.setdefault(r, set()).add(c)
    passes = rng.randint(1, 5)
    per_pass = {p: {} for p in range(passes)}
    for r, bits in by_row.items():
        for c in bits:
            # each cell fails on at least one pass, sometimes on several
            chosen = {rng.randrange(passes)}
            for p in range(passes):
                if rng.random() < 0.3:
                    chosen.add(p)
            for p in chosen:
                per_pass[p].setdefault(r, set()).add(c)
    reads = []
    for p in range(passes):
        order = sorted(per_pass[p], reverse=rng.random() < 0.5)
        if rng.random() < 0.2:
            rng.shuffle(order)
        for r in order:
            bits = sum(1 << c for c in per_pass[p][r])
            repeat = 2 if rng.random() < 0.15 else 1
            for _ in range(repeat):
                gap = 0 if rng.random() < 0.7 else rng.randint(1, 4)
                reads.append((gap, r, bits))
    return reads


def generate(count, seed, width, aw, spare_rows, spare_cols, first_id=0):
    """Return a list of maps: dicts with id, masks, cells and reads."""
    rng = random.Random(seed)
    depth = 1 << aw
    maps = []
    for n in range(count):
        kind = KINDS[n % len(KINDS)] if n < len(KINDS) else rng.choice(KINDS)
        row_retired = 0
        col_retired = 0
        if kind == "retired":
            row_retired = retired_mask(rng, spare_rows)
            col_retired = retired_mask(rng, spare_cols) if rng.random() < 0.5 else 0
            row_free = ((1 << spare_rows) - 1) & ~row_retired
            col_free = ((1 << spare_cols) - 1) & ~col_retired
            row_free &= ~kept_mask(rng, spare_rows, row_retired)
            col_free &= ~kept_mask(rng, spare_cols, col_retired)
            cells = make_retired_cells(rng, width, depth, row_retired, col_retired,
                                       popcount(row_free), popcount(col_free))
        else:
            row_free = free_mask(rng, spare_rows, kind)
            col_free = free_mask(rng, spare_cols, kind)
            cells = set()
            if kind != "empty":
                cells = make_cells(rng, kind, width, depth,
                                   popcount(row_free), popcount(col_free))
        maps.append({
            "id": first_id + n,
            "kind": kind,
            "row_free": row_free,
            "col_free": col_free,
            "row_retired": row_retired,
            "col_retired": col_retired,
            "cells": cells,
            "reads": (make_reads_shuffled(rng, cells) if kind == "hazard"
                      else make_reads(rng, cells)),
        })
    return maps


def write_stream(path, maps):
    with open(path, "w") as out:
        for m in maps:
            out.write(f"M {m['id']} {m['row_free']:x} {m['col_free']:x} {len(m['reads'])}\n")
            for gap, row, bits in m["reads"]:
                out.write(f"R {gap} {row:x} {bits:x}\n")
        out.write("E\n")
