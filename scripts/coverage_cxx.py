#!/usr/bin/env python3
"""Compiler front of the coverage models: GCC for the files that define coroutines, the given
compiler for the rest."""

import os
import re
import resource
import subprocess
import sys

# Clang takes minutes on the testbench's initial blocks, which Verilator writes as one coroutine
# of some 40,000 lines with every task inlined, where GCC takes seconds. Elsewhere Clang is the
# faster one. Both use the same C++ library and coroutine frame layout, so the objects link.
CORO_CXX = os.environ.get("COVERAGE_CORO_CXX", "g++")
CORO_DEF = re.compile(rb"^VlCoroutine \w+\(", re.M)


def main():
    command = sys.argv[1:]
    sources = [w for w in command if w.endswith(".cpp")]
    name = next((w for w in command if w.endswith((".cpp", ".h"))), "?")
    if len(sources) == 1 and CORO_DEF.search(open(sources[0], "rb").read()):
        # The precompiled header is Clang's, so GCC reads the header text that the file includes
        words = iter(command[1:])
        command = [CORO_CXX, "-fcoroutines"]
        for word in words:
            if word == "-include" and (peek := next(words, "")).endswith((".fast", ".slow")):
                continue
            command.append(word)
            if word == "-include":
                command.append(peek)
    code = subprocess.call(command)

    # Processor time of each file, for finding the slow ones
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open("compile_times.txt", "a") as log:
        log.write(f"{usage.ru_utime + usage.ru_stime:8.1f} {command[0]} {name}\n")
    sys.exit(code)


if __name__ == "__main__":
    main()
