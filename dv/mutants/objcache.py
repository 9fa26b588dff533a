#!/usr/bin/env python3
# =============================================================================
# objcache.py : object cache for the Verilator C++ compiles of mutant copies
# =============================================================================
"""Usage, as Verilator's OBJCACHE: objcache.py <compiler> <arguments>

Every mutant copy builds its bench from scratch, and most of the generated
C++ is the same in all copies of one bench. A compile whose inputs were seen
before takes its object from the cache instead. The key is the command line
with file contents in place of paths, the contents of every header in the
build folder and those of every file that the source includes from it (a
grouped source includes generated ones), so any change to what the compiler
reads misses. The two precompiled headers of a bench are cached the same
way, because GCC takes a precompiled header built in another folder. Dependency
files and sources other than the generated ones and Verilator's own are not
cached."""
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

CACHE = Path(os.environ.get("KD_OBJCACHE_DIR", "objcache"))


INCLUDE = re.compile(rb'^\s*#\s*include\s+"([^"]+)"', re.M)


def digest(path):
    return hashlib.sha256(Path(path).read_bytes()).hexdigest()


def local_includes(source):
    """Every file of the build folder that the source includes, at any depth."""
    found, pending = set(), [Path(source)]
    while pending:
        for name in INCLUDE.findall(pending.pop().read_bytes()):
            path = Path(name.decode())
            if path.is_file() and path not in found:
                found.add(path)
                pending.append(path)
    return sorted(found)


def main(argv):
    command = argv[1:]
    if "-c" not in command:
        return subprocess.call(command)
    if "c++-header" in command:
        # Precompiled header: the file after the language names the header
        sources = [a for a in command[command.index("c++-header") + 1:] if os.path.isfile(a)][:1]
        if "-o" not in command:
            return subprocess.call(command)
    else:
        sources = [a for a in command if a.endswith(".cpp") and os.path.isfile(a)]
    if len(sources) != 1 or not (os.path.dirname(os.path.abspath(sources[0])) == os.getcwd()
                                 or "/verilator/include/" in os.path.abspath(sources[0])):
        return subprocess.call(command)
    source = sources[0]
    if "-o" in command:
        output = command[command.index("-o") + 1]
    else:
        output = Path(source).with_suffix(".o").name

    key = hashlib.sha256()
    for arg in command:
        key.update((digest(arg) if arg == source else arg).encode() + b"\0")
    for header in sorted(set(Path(".").glob("*.h")) | set(local_includes(source))):
        key.update(str(header).encode() + b"\0" + digest(header).encode() + b"\0")
    entry = CACHE / key.hexdigest()

    if entry.is_file():
        data = entry.read_bytes()
        Path(output).write_bytes(data)
        return 0
    status = subprocess.call(command)
    if status == 0 and os.path.isfile(output):
        CACHE.mkdir(parents=True, exist_ok=True)
        temporary = CACHE / f"{key.hexdigest()}.{os.getpid()}"
        temporary.write_bytes(Path(output).read_bytes())
        os.replace(temporary, entry)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
