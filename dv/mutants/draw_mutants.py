#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draws mutant lines once and appends them to the table
# =============================================================================
"""Draws RTL lines with `shuf` from a fixed random source and picks each
line's fault from a fixed list of operators. Rows are only ever appended;
an existing row is never redrawn. Usage:

    draw_mutants.py [--since REV] UNIT COUNT SUITE TARGET_ARGS FILE...

UNIT names the unit, SUITE the make target that runs its tests and
TARGET_ARGS the make variables selecting the killing tests. COUNT is the
unit's total, so a later call with a higher count adds the difference.
--since REV draws only from the lines that were added or changed after the
Git revision REV, for rows of a change to a unit that already has rows."""
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tclass\tfile\tline\toperator\told\tnew\tsuite\ttarget_args\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop-not", r"!(?=[a-z_(])", ""),
    ("drop-invert", r"~(?=[a-z_(])", ""),
]

SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
                  r"typedef|function|endfunction|logic|assert|a_|cover|end|begin|default:)")
CONTROL = re.compile(r"\b(if|case|state|valid|ready|grant|busy|done|_en\b|start|stop)\b|"
                     r"(state|valid|ready|grant|busy|done|start)_")


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_assert = False
    for number, text in enumerate(lines, start=1):
        if "`ifndef SYNTHESIS" in text:
            in_assert = True
        if in_assert:
            if "`endif" in text:
                in_assert = False
            continue
        code = text.split("//", 1)[0]
        if not code.strip() or SKIP.match(code):
            continue
        if "<=" in code and not re.search(r"(if|while|\?|==|&&|\|\|)", code):
            # Non-blocking assignments: only the right-hand side may change
            rhs = code.split("<=", 1)[1]
            if not any(re.search(pattern, rhs) for _, pattern, _ in OPERATORS):
                continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            yield number, text


def mutate(text):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if name in ("lt-to-le", "gt-to-ge") and "<=" in code:
            # Leave the assignment operator alone
            head, _, tail = code.partition("<=")
            match = re.search(pattern, tail)
            if match:
                new_tail = tail[:match.start()] + replacement + tail[match.end():]
                return name, head + "<=" + new_tail + (("//" + comment) if comment else "")
            continue
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + (("//" + comment) if comment else "")
    return None, None


def changed_lines(path, since):
    """Line numbers of the file that differ from the revision."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    for first, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, length = int(first), int(length or "1")
        changed.update(range(first, first + length))
    return changed


def main(argv):
    since = None
    if argv[1] == "--since":
        since = argv[2]
        argv = argv[:1] + argv[3:]
    unit, count, suite, target_args = argv[1], int(argv[2]), argv[3], argv[4]
    files = [Path(f) for f in argv[5:]]
    pool = []
    for f in files:
        keep = changed_lines(f, since) if since else None
        for number, text in candidate_lines(ROOT / f):
            if keep is None or number in keep:
                pool.append(f"{f}:{number}")
    # shuf reads its randomness from a fixed byte stream derived from the unit
    seed = ROOT / "build" / "mutants" / f"random_source_{unit}"
    seed.parent.mkdir(parents=True, exist_ok=True)
    seed.write_bytes(b"".join(hashlib.sha256(f"kinabalu-dft {unit} {i}".encode()).digest()
                              for i in range(4096)))
    drawn = subprocess.run(["shuf", "--random-source", str(seed), "-n", str(len(pool))],
                           input="\n".join(pool) + "\n", capture_output=True, text=True,
                           check=True).stdout.split()
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in rows}
    # Ids follow the highest one, as rows whose line is gone leave gaps
    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1
    control = sum(1 for r in rows if r.split("\t")[1] == unit and r.split("\t")[2] == "control")
    data = sum(1 for r in rows if r.split("\t")[1] == unit and r.split("\t")[2] == "data")
    added = []
    for entry in drawn:
        if control + data >= count:
            break
        f, number = entry.rsplit(":", 1)
        if (f, number) in taken:
            continue
        text = (ROOT / f).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL.search(text.split("//", 1)[0]) else "data"
        # Keep half of each unit's rows in control logic
        if kind == "control" and control >= (count + 1) // 2:
            continue
        if kind == "data" and data >= count // 2:
            continue
        name, new = mutate(text)
        if name is None:
            continue
        control += kind == "control"
        data += kind == "data"
        added.append("\t".join([f"M{next_id:03d}", unit, kind, f, number, name,
                                text.strip(), new.strip(), suite, target_args]))
        next_id += 1
    with TABLE.open("a") as out:
        for row in added:
            out.write(row + "\n")
    print(f"{unit}: {len(added)} rows added")


if __name__ == "__main__":
    main(sys.argv)
