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
cached.

Verilator joins the generated sources of a bench into a few group files
that only include them, so one changed source would miss the whole group.
A group is therefore compiled one source at a time, each through the cache,
and the objects are joined into the group's object by a partial link."""
import hashlib
import os
import re
import subprocess
import sys
from pathlib import Path

CACHE = Path(os.environ.get("KD_OBJCACHE_DIR", "objcache"))


INCLUDE = re.compile(rb'^\s*#\s*include\s+"([^"]+)"', re.M)
# A group file: comment lines and includes of generated sources only
GROUP = re.compile(rb'(?:[ \t]*(?://[^\n]*)?\n|[ \t]*#[ \t]*include[ \t]+"[^"/]+\.cpp"[ \t]*\n)+')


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


def group_members(source):
    """The sources that a Verilator group file includes, or None for any
    other file."""
    text = Path(source).read_bytes()
    if not GROUP.fullmatch(text):
        return None
    members = [name.decode() for name in INCLUDE.findall(text)]
    if not members or not all(Path(name).is_file() for name in members):
        return None
    return members


def compile_group(command, source, output, members):
    """Each member compiled on its own, through the cache, then joined."""
    objects = []
    for member in members:
        part = f"{Path(output).stem}.{Path(member).stem}.o"
        part_command = [member if arg == source else arg for arg in command]
        part_command[part_command.index("-o") + 1] = part
        status = compile_cached(part_command, member, part)
        if status != 0:
            return status
        objects.append(part)
    return subprocess.call([command[0], "-r", "-nostdlib", "-o", output] + objects)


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
    if "-o" not in command:
        command = command + ["-o", Path(source).with_suffix(".o").name]
    output = command[command.index("-o") + 1]
    members = group_members(source) if "c++-header" not in command else None
    if members:
        return compile_group(command, source, output, members)
    return compile_cached(command, source, output)


def compile_cached(command, source, output):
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
