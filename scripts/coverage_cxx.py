#!/usr/bin/env python3
"""Compiler front of the coverage models: GCC for the files that define coroutines, the given
compiler for the rest."""

import os
import re
import resource
import subprocess
import sys
from pathlib import Path

# Clang takes minutes on the testbench's initial blocks, which Verilator writes as one coroutine
# of some 40,000 lines with every task inlined, where GCC takes seconds. Elsewhere Clang is the
# faster one. Both use the same C++ library and coroutine frame layout, so the objects link.
CORO_CXX = os.environ.get("COVERAGE_CORO_CXX", "g++")
CORO_DEF = re.compile(rb"^VlCoroutine \w+\(", re.M)
GROUP_PART = re.compile(rb'^#include "([\w.]+\.cpp)"$', re.M)


def defines_coroutine(path):
    return bool(CORO_DEF.search(Path(path).read_bytes()))


def for_gcc(command):
    """The command with GCC in place of the compiler. The precompiled header is Clang's, so GCC
    reads the header text that the file includes."""
    words = iter(command[1:])
    result = [CORO_CXX, "-fcoroutines"]
    for word in words:
        if word == "-include" and (peek := next(words, "")).endswith((".fast", ".slow")):
            continue
        result.append(word)
        if word == "-include":
            result.append(peek)
    return result


def split_group(command, source):
    """Compile an output group of Verilator that holds a coroutine file in two halves, its
    coroutine files by GCC and the others by the given compiler, and join the two objects."""
    parts = [p.decode() for p in GROUP_PART.findall(Path(source).read_bytes())]
    stem = Path(source).stem
    objects = []
    for tag, gcc in (("plain", False), ("coro", True)):
        chosen = [p for p in parts if defines_coroutine(p) == gcc]
        if not chosen:
            continue
        half = f"{stem}__{tag}.cpp"
        Path(half).write_text("".join(f'#include "{p}"\n' for p in chosen))
        words = [half if w == source else w for w in command] + ["-o", f"{stem}__{tag}.o"]
        code = subprocess.call(for_gcc(words) if gcc else words)
        if code != 0:
            return code
        objects.append(f"{stem}__{tag}.o")
    return subprocess.call(["ld", "-r", "-o", f"{stem}.o", *objects])


def main():
    command = sys.argv[1:]
    sources = [w for w in command if w.endswith(".cpp")]
    name = next((w for w in command if w.endswith((".cpp", ".h"))), "?")
    if len(sources) == 1 and defines_coroutine(sources[0]):
        code = subprocess.call(for_gcc(command))
    elif len(sources) == 1 and "-o" not in command and \
            any(defines_coroutine(p.decode()) for p in
                GROUP_PART.findall(Path(sources[0]).read_bytes())):
        code = split_group(command, sources[0])
    else:
        code = subprocess.call(command)

    # Processor time of each file, for finding the slow ones
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open("compile_times.txt", "a") as log:
        log.write(f"{usage.ru_utime + usage.ru_stime:8.1f} {command[0]} {name}\n")
    sys.exit(code)


if __name__ == "__main__":
    main()
