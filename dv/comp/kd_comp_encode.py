#!/usr/bin/env python3
# =============================================================================
# kd_comp_encode.py : GF(2) encoder of compressed scan stimulus
# =============================================================================
import argparse
import sys

import numpy as np

# =============================================================================
# Tables of the compressed mode
# =============================================================================
# Feedback taps as (destination cell, source cell)
GEN_TAPS = [(3, 30), (4, 21), (19, 16), (25, 19)]
GEN_POLY_EXPONENTS = [32, 28, 26, 25, 22, 19, 16, 12, 0]
INJECTOR_CELLS = [30, 14, 22, 6, 26, 10, 18, 2]

PHASE_SHIFTER = [
    (15, 18, 21), (1, 3, 14), (22, 23, 31), (3, 13, 21),
    (7, 12, 30), (6, 13, 21), (8, 11, 14), (0, 4, 31),
    (6, 7, 17), (1, 18, 30), (9, 21, 24), (1, 10, 26),
    (4, 5, 23), (9, 12, 18), (8, 14, 27), (1, 5, 30),
    (6, 11, 27), (17, 19, 28), (0, 20, 26), (11, 19, 23),
    (3, 27, 28), (0, 4, 15), (7, 18, 19), (5, 6, 10),
    (10, 15, 26), (7, 10, 25), (11, 26, 29), (9, 17, 19),
    (3, 7, 26), (2, 5, 29), (1, 22, 31), (6, 16, 20),
    (11, 12, 24), (23, 24, 25), (14, 16, 17), (2, 24, 28),
    (15, 29, 30), (0, 23, 30), (3, 5, 22), (0, 11, 27),
    (0, 13, 28), (3, 13, 29), (8, 12, 29), (4, 16, 28),
    (14, 19, 31), (6, 21, 29), (9, 15, 22), (2, 17, 27),
    (8, 9, 27), (2, 13, 16), (12, 15, 20), (4, 5, 17),
    (8, 18, 21), (9, 16, 23), (2, 25, 31), (10, 25, 26),
    (10, 13, 14), (22, 24, 25), (1, 20, 25), (7, 16, 18),
    (8, 12, 22), (19, 20, 31), (4, 20, 28), (2, 24, 30),
]

CHAINS = 64
GEN_W = 32
FULL = (1 << GEN_W) - 1


def cell_mask(cells):
    mask = 0
    for cell in cells:
        mask |= 1 << cell
    return mask


CHAIN_MASKS = [cell_mask(cells) for cells in PHASE_SHIFTER]


# =============================================================================
# Bit-level generator
# =============================================================================
def gen_step(state, ci, s_field):
    nxt = (state >> 1) | ((state & 1) << (GEN_W - 1))
    for dst, src in GEN_TAPS:
        nxt ^= ((state >> src) & 1) << dst
    for i in range(ci):
        nxt ^= ((s_field >> i) & 1) << INJECTOR_CELLS[i]
    return nxt


def parity(value):
    return bin(value).count("1") & 1


def chain_value(state, chain):
    return parity(state & CHAIN_MASKS[chain])


def check_tables():
    """p(A) = 0 on every basis state, and six chains per cell."""
    for cell in range(GEN_W):
        powers = [1 << cell]
        for _ in range(32):
            powers.append(gen_step(powers[-1], 0, 0))
        total = 0
        for exponent in GEN_POLY_EXPONENTS:
            total ^= powers[exponent]
        if total:
            return f"p(A) is not zero on cell {cell}"
    for cell in range(GEN_W):
        uses = sum(cell in cells for cells in PHASE_SHIFTER)
        if uses != 6:
            return f"cell {cell} feeds {uses} chains"
    return None


# =============================================================================
# Linear system
# =============================================================================
def row_times_a(row):
    """Row vector times the generator matrix A, where g_next = A g."""
    out = ((row << 1) | (row >> (GEN_W - 1))) & FULL
    for dst, src in GEN_TAPS:
        out ^= ((row >> dst) & 1) << src
    return out


def chain_rows(ci, depth):
    """rows[c][n, i] = bit of a(c) A^n at injector i's cell."""
    cells = np.array(INJECTOR_CELLS[:ci], dtype=np.uint64)
    rows = np.zeros((CHAINS, depth, ci), dtype=bool)
    for chain in range(CHAINS):
        vec = np.zeros(depth, dtype=np.uint64)
        row = CHAIN_MASKS[chain]
        for n in range(depth):
            vec[n] = row
            row = row_times_a(row)
        rows[chain] = ((vec[:, None] >> cells[None, :]) & np.uint64(1)).astype(bool)
    return rows


def solve(matrix, rhs, rng):
    """Gauss-Jordan over GF(2) on packed rows. Returns the solution with free
    variables drawn from rng, or None when the care bits conflict."""
    count, nvars = matrix.shape
    words = (nvars + 63) // 64
    padded = np.zeros((count, words * 64), dtype=bool)
    padded[:, :nvars] = matrix
    packed = np.packbits(padded, axis=1, bitorder="little").view(np.uint64).copy()
    rhs = rhs.copy()
    pivots = []
    for r in range(count):
        nonzero = np.flatnonzero(packed[r])
        if nonzero.size == 0:
            if rhs[r]:
                return None
            continue
        word = int(nonzero[0])
        value = int(packed[r, word])
        bit = (value & -value).bit_length() - 1
        col = word * 64 + bit
        hit = ((packed[:, word] >> np.uint64(bit)) & np.uint64(1)).astype(bool)
        hit[r] = False
        packed[hit] ^= packed[r]
        rhs[hit] ^= rhs[r]
        pivots.append((r, col))
    solution = rng.integers(0, 2, size=words * 64).astype(bool)
    solution[nvars:] = False
    for _, col in pivots:
        solution[col] = False
    free = np.packbits(solution, bitorder="little").view(np.uint64)
    for r, col in pivots:
        folded = int(np.bitwise_xor.reduce(packed[r] & free))
        solution[col] = bool(rhs[r]) ^ bool(bin(folded).count("1") & 1)
    return solution[:nvars]


def encode(care, ci, warmup, length, rows, rng):
    """S fields of the W+L slices, or None when the pattern does not encode."""
    slices = warmup + length
    matrix = np.zeros((len(care), slices * ci), dtype=bool)
    rhs = np.zeros(len(care), dtype=bool)
    for idx, (chain, pos, value) in enumerate(care):
        last = warmup + pos
        # Slice tau contributes through a(c) A^(W+k-tau)
        matrix[idx, : (last + 1) * ci] = rows[chain][last::-1, :].reshape(-1)
        rhs[idx] = bool(value)
    solution = solve(matrix, rhs, rng)
    if solution is None:
        return None
    fields = solution.reshape(slices, ci)
    weights = 1 << np.arange(ci)
    return [int(v) for v in (fields * weights).sum(axis=1)]


def confirm(fields, care, ci, warmup):
    """Replays the S fields through the bit-level generator."""
    want = {}
    for chain, pos, value in care:
        want.setdefault(pos, []).append((chain, value))
    state = 0
    for slice_index, field in enumerate(fields):
        state = gen_step(state, ci, field)
        pos = slice_index - warmup
        for chain, value in want.get(pos, []):
            if chain_value(state, chain) != value:
                return False
    return True


def random_care(rng, chains, length, density):
    count = int(round(chains * length * density))
    places = rng.choice(chains * length, size=count, replace=False)
    values = rng.integers(0, 2, size=count)
    return [(int(p % chains), int(p // chains), int(v)) for p, v in zip(places, values)]


def read_care(path):
    care = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if line:
                care.append(tuple(int(x) for x in line[:3]))
    return care


def write_pattern(handle, index, seed, args, fields, care):
    handle.write(f"P {index} {seed} {args.ci} {args.w} {args.e} {args.l} {len(care)}\n")
    for field in fields:
        handle.write(f"{field:02x}\n")
    for chain, pos, value in care:
        handle.write(f"{chain} {pos} {value}\n")


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Encode care bits into compressed S fields.")
    parser.add_argument("--ci", type=int, default=4)
    parser.add_argument("--w", type=int, default=8)
    parser.add_argument("--e", type=int, default=64)
    parser.add_argument("--l", type=int, default=1000)
    parser.add_argument("--density", type=float, default=0.01)
    parser.add_argument("--patterns", type=int, default=1000)
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--care", help="one pattern's care bits, chain position value a line")
    parser.add_argument("--out", required=True)
    parser.add_argument("--write", type=int, default=1000)
    parser.add_argument("--min-rate", type=float, default=0.99)
    parser.add_argument("--name", default="comp-encode")
    args = parser.parse_args()

    problem = check_tables()
    if problem:
        print(f"FAIL {args.name}-tables {problem}")
        return 1
    if not (1 <= args.ci <= 8 and 0 <= args.w <= 63 and 1 <= args.e <= 64
            and 1 <= args.l <= 65535):
        print(f"FAIL {args.name} CI, W, E or L out of range")
        return 1

    rows = chain_rows(args.ci, args.w + args.l)
    jobs = []
    if args.care:
        jobs.append((0, read_care(args.care)))
    else:
        for seed in range(args.first_seed, args.first_seed + args.patterns):
            rng = np.random.default_rng(seed)
            jobs.append((seed, random_care(rng, args.e, args.l, args.density)))

    encoded = 0
    wrong = 0
    written = 0
    with open(args.out, "w") as handle:
        for index, (seed, care) in enumerate(jobs):
            bad = [c for c in care if not (0 <= c[0] < args.e and 0 <= c[1] < args.l)]
            if bad:
                print(f"FAIL {args.name} care bit {bad[0]} outside the chains")
                return 1
            fields = encode(care, args.ci, args.w, args.l, rows,
                            np.random.default_rng(seed + 1_000_003))
            if fields is None:
                print(f"not encoded: seed {seed}")
                continue
            if not confirm(fields, care, args.ci, args.w):
                wrong += 1
                print(f"solution wrong: seed {seed}")
                continue
            encoded += 1
            if written < args.write:
                write_pattern(handle, index, seed, args, fields, care)
                written += 1

    total = len(jobs)
    rate = encoded / total if total else 0.0
    print(f"ENCODE {encoded}/{total} CI={args.ci} W={args.w} E={args.e} L={args.l} "
          f"density={args.density}")
    print(f"written {written} patterns to {args.out}")
    if wrong == 0 and rate >= args.min_rate:
        print(f"PASS {args.name}")
        return 0
    print(f"FAIL {args.name} encoded {encoded} of {total}, {wrong} solutions wrong")
    return 1


if __name__ == "__main__":
    sys.exit(main())
