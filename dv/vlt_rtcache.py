#!/usr/bin/env python3
# =============================================================================
# vlt_rtcache.py : shared objects of the Verilator run-time library
# =============================================================================
"""Usage, as Verilator's OBJCACHE: vlt_rtcache.py <compiler> <arguments>

Every bench compiles Verilator's run-time library (verilated.cpp and its
siblings) into its own folder, with the same flags as every other bench of
its kind. A compile of one of those sources takes its object from the cache
when the same command line was seen before with the same compiler and
library files. Every other compile runs the compiler unchanged."""
import hashlib
import os
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CACHE = Path(os.environ.get("KD_RTCACHE_DIR", ROOT / "build" / "rtcache"))


def library_digest(include):
    """Digest of every file of the library folder, so a new Verilator misses."""
    digest = hashlib.sha256()
    for path in sorted(include.rglob("*")):
        if path.is_file():
            digest.update(str(path.relative_to(include)).encode())
            digest.update(path.read_bytes())
    return digest.hexdigest()


def main(argv):
    command = argv[1:]
    sources = [Path(arg) for arg in command if arg.endswith(".cpp")]
    if "-c" not in command or "-o" not in command or len(sources) != 1 \
            or not sources[0].name.startswith("verilated") or not sources[0].is_absolute():
        return subprocess.call(command)

    # Key: the command line without the object name, the compiler's version
    # and the library files
    output = Path(command[command.index("-o") + 1])
    key = hashlib.sha256()
    key.update("\0".join(arg for arg in command if arg != str(output)).encode())
    key.update(subprocess.run([command[0], "--version"], capture_output=True).stdout)
    key.update(library_digest(sources[0].parent).encode())
    cached = CACHE / f"{key.hexdigest()}.o"
    if cached.is_file():
        output.write_bytes(cached.read_bytes())
        return 0

    status = subprocess.call(command)
    if status == 0:
        CACHE.mkdir(parents=True, exist_ok=True)
        with tempfile.NamedTemporaryFile(dir=CACHE, delete=False) as temporary:
            temporary.write(output.read_bytes())
        os.replace(temporary.name, cached)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
