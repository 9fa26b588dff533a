#!/usr/bin/env python3
# =============================================================================
# lbist_example.py : the logic BIST worked example of the endpoint
# specification, section 4.6
# =============================================================================
"""Computes the worked example of section 4.6 of the Network Router and Scan
Endpoint specification from that document alone: the phase-shifter and
compactor tables are read from the specification's tables, and the
generator, MISR and segment sequence are typed from sections 3.4, 4.3 and
4.4. The primitivity test is that of gen_comp_tables.py. It prints the example's table and signature, checks that the
specification holds the same figures, and checks that the MISR polynomial
is primitive. Run from the repository root or anywhere; exits nonzero on
any mismatch."""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent))
from gen_comp_tables import poly_primitive  # noqa: E402
SPEC = ROOT / "doc" / "interface" / "router_endpoint.rst"

GEN_W = 32
CO = 8
GEN_TAPS = ((3, 30), (4, 21), (19, 16), (25, 19))   # section 3.4, destination, source
MISR_POLY = (1 << 32) | (1 << 22) | (1 << 2) | (1 << 1) | 1   # section 4.4
MISR_IN_CELL = tuple(4 * j for j in range(CO))                  # section 4.4
ORDER = (1 << 32) - 1

# The example: seed, chains E, length L, patterns P, stuck-at with D = 0,
# and a core whose every flop captures the inverse of its own value.
SEED, E, L, P = 0x1234_5678, 3, 4, 2


def read_tables(text):
    cells = {int(c): int(m, 16) for c, m in
             re.findall(r"^(\d+)\s+\d+, \d+, \d+\s+0x([0-9A-F]{8})\s*$", text, re.M)}
    cols = {int(c): int(m, 16) for c, m in
            re.findall(r"^(\d+)\s+[\d, ]+?\s+0x([0-9A-F]{2})\s*$", text, re.M)}
    if sorted(cells) != list(range(64)) or sorted(cols) != list(range(64)):
        sys.exit("FAIL lbist-example: phase-shifter or compactor table not found")
    return cells, cols


def gen_step(g):
    nxt = 0
    for i in range(GEN_W):
        nxt |= ((g >> ((i + 1) % GEN_W)) & 1) << i
    for dst, src in GEN_TAPS:
        nxt ^= ((g >> src) & 1) << dst
    return nxt


def misr_step(m, d):
    top = (m >> 31) & 1
    nxt = (m << 1) & ORDER
    if top:
        nxt ^= MISR_POLY & ORDER
    for j in range(CO):
        nxt ^= ((d >> j) & 1) << MISR_IN_CELL[j]
    return nxt


def parity(x):
    return bin(x).count("1") & 1


def main():
    text = SPEC.read_text()
    cells, cols = read_tables(text)
    chains = [[0] * L for _ in range(E)]   # chains[c][pos]
    g, m = SEED, 0
    rows = []
    for load in range(P + 1):
        captured = None
        if load:
            # Capture with D = 0: every flop takes the inverse of its value
            captured = [[1 - b for b in chain] for chain in chains]
            chains = [list(chain) for chain in captured]
        for k in range(L):
            g = gen_step(g)
            ins = [parity(g & cells[c]) for c in range(E)]
            outs = [chains[c][0] for c in range(E)]
            for c in range(E):
                chains[c] = chains[c][1:] + [ins[c]]
            if load:
                # With the inverting core the unload is the inverse of the load
                assert outs == [captured[c][k] for c in range(E)]
                d = 0
                for c in range(E):
                    if outs[c]:
                        d ^= cols[c]
                m = misr_step(m, d)
                rows.append((load, k, g, ins, outs, d, m))
            else:
                rows.append((load, k, g, ins, None, None, None))
    print(f"{'Load':<5} {'Shift':<5} {'PRPG':<11} {'In 0-2':<7} {'Out 0-2':<7} "
          f"{'Compact':<7} MISR")
    table = []
    for load, k, g, ins, outs, d, mv in rows:
        line = (f"{load:<5} {k:<5} 0x{g:08X}  {''.join(map(str, ins)):<7} "
                f"{''.join(map(str, outs)) if outs else '-':<7} "
                f"{f'0x{d:02X}' if d is not None else '-':<7} "
                f"{f'0x{mv:08X}' if mv is not None else '-'}")
        table.append(line)
        print(line)
    saved = SEED
    for _ in range(P * L):
        saved = gen_step(saved)
    print(f"saved PRPG state 0x{saved:08X}, signature 0x{m:08X}")
    ok = poly_primitive(MISR_POLY)
    print(("PASS" if ok else "FAIL") + " lbist-misr-primitive")
    spec_ok = f"0x{m:08X}" in text and f"0x{saved:08X}" in text
    for load, k, g, ins, outs, d, mv in rows:
        spec_ok &= f"0x{g:08X}" in text
        if mv is not None:
            spec_ok &= f"0x{mv:08X}" in text
    print(("PASS" if spec_ok else "FAIL") + " lbist-example-spec")
    return 0 if ok and spec_ok else 1


if __name__ == "__main__":
    sys.exit(main())
