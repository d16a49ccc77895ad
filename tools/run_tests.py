#!/usr/bin/env python3
"""Run every test of the dv/**/*.tests lists in Poppy, in parallel."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"

# Where rtl/ is read from; --rtl-root points it at a modified copy
RTL_DIR = ROOT / "rtl"
RTL_ROOT = RTL_DIR


def relocate(path):
    """Read a file under rtl/ from the --rtl-root copy instead."""
    path = Path(path)
    if RTL_ROOT != RTL_DIR and path.is_relative_to(RTL_DIR):
        return str(RTL_ROOT / path.relative_to(RTL_DIR))
    return str(path)


class Test:
    def __init__(self, name, top, seed, plusargs, defines, init_modules, source):
        self.name = name
        self.top = top
        self.seed = seed
        self.plusargs = plusargs
        self.defines = defines
        self.init_modules = init_modules
        self.source = source
        self.error = None


def parse_lists(root):
    tests = []
    for path in sorted(root.glob("dv/**/*.tests")):
        rel = path.relative_to(root)
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            where = f"{rel}:{number}"
            words = line.split()
            if len(words) < 3:
                test = Test(words[0], "?", 0, [], [], [], path)
                test.error = f"{where}: expected <name> <tb-top> <seed>"
                tests.append(test)
                continue
            name, top, seed_text = words[:3]
            test = Test(name, top, 0, [], [], [], path)
            try:
                test.seed = int(seed_text, 0)
            except ValueError:
                test.error = f"{where}: seed '{seed_text}' is not a number"
            for word in words[3:]:
                if word.startswith("+"):
                    test.plusargs.append(word)
                elif word.startswith("-D"):
                    test.defines.append(word)
                elif word.startswith("init=random:"):
                    # Random two-state start of the named module's instances
                    test.init_modules.append(word.split(":", 1)[1])
                else:
                    test.error = f"{where}: unknown word '{word}'"
            tests.append(test)
    return tests


def expand_filelist(flist, root, seen=None):
    """Flatten a file list into words with absolute paths.

    File lists name paths from the repository root, but each test runs in
    its own folder, so every path is made absolute here.
    """
    seen = set() if seen is None else seen
    flist = flist.resolve()
    if flist in seen:
        raise ValueError(f"{flist} includes itself")
    seen = seen | {flist}
    words = []
    text = re.sub(r"//[^\n]*|#[^\n]*", "", flist.read_text())
    tokens = iter(shlex.split(text))

    def absolute(path, base=root):
        path = os.path.expandvars(path)
        return relocate(path if os.path.isabs(path) else (base / path).resolve())

    for token in tokens:
        if token in ("-f", "-F"):
            target = next(tokens)
            base = root if token == "-f" else flist.parent
            words += expand_filelist(Path(absolute(target, base)), root, seen)
        elif token in ("-I", "-y", "-v", "-incdir"):
            words += [token, absolute(next(tokens))]
        elif token.startswith("-I") and len(token) > 2:
            words.append("-I" + absolute(token[2:]))
        elif token.startswith("+incdir+"):
            dirs = [d for d in token[len("+incdir+"):].split("+") if d]
            words.append("+incdir+" + "+".join(absolute(d) for d in dirs))
        elif token.startswith(("-", "+")):
            words.append(token)
        else:
            words.append(absolute(token))
    return words


def command_for(test, args, workdir):
    flist = test.source.parent / f"{test.top}.f"
    if not flist.is_file():
        raise FileNotFoundError(f"file list {flist.relative_to(ROOT)} is missing")
    flat = workdir / "files.f"
    flat.write_text("\n".join(expand_filelist(flist, ROOT)) + "\n")
    cmd = [args.simulator, "sim", "-f", str(flat), "--top", test.top,
           "--seed", str(test.seed), "--status", str(workdir / "status")]
    cmd += test.defines + test.plusargs
    for module in test.init_modules:
        cmd += [f"--two-state=random:{test.seed}", "--two-state-module", module]
    cmd += shlex.split(args.sim_args)
    return cmd


def run_one(test, args):
    workdir = args.work_root / test.name
    workdir.mkdir(parents=True, exist_ok=True)
    log = workdir / "sim.log"
    start = time.monotonic()
    if test.error:
        log.write_text(test.error + "\n")
        return False, test.error, 0.0
    try:
        cmd = command_for(test, args, workdir)
    except (OSError, ValueError) as exc:
        log.write_text(f"{exc}\n")
        return False, str(exc), 0.0
    (workdir / "command").write_text(shlex.join(cmd) + "\n")
    status = workdir / "status"
    status.unlink(missing_ok=True)

    with open(log, "w") as out:
        try:
            proc = subprocess.Popen(cmd, cwd=workdir, stdout=out,
                                    stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL,
                                    start_new_session=True)
        except OSError as exc:
            return False, f"cannot start {args.simulator}: {exc}", 0.0
        try:
            code = proc.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return False, f"time-out after {args.timeout} s", args.timeout
    elapsed = time.monotonic() - start

    text = log.read_text(errors="replace")
    passed_line = any(line.startswith(PASS_MARK) for line in text.splitlines())
    if code != 0:
        first = next((l for l in text.splitlines()
                      if re.match(r"\s*(%?Error|ERROR|FATAL|%?Fatal)", l)), "")
        # The simulator writes "refused" when the sources did not compile or elaborate
        if status.is_file() and status.read_text().startswith("refused"):
            first = next((l for l in text.splitlines() if "error" in l.lower()), "")
            return False, f"build error {first.strip()}".strip(), elapsed
        return False, f"exit {code} {first.strip()}".strip(), elapsed
    if not passed_line:
        return False, f"no '{PASS_MARK}' line", elapsed
    return True, "", elapsed


KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
KNOWN_LINE = re.compile(r"^\*\s+``([A-Za-z0-9_.-]+)``\s*[:,-]?\s*(\S.*)$")


def known_failures():
    """Tests listed under the heading "Failing tests" of the known-issues list, with reasons."""
    known = {}
    if not KNOWN_ISSUES.is_file():
        return known
    lines = KNOWN_ISSUES.read_text().splitlines()
    inside = False
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and re.fullmatch(r"[-=~^]{3,}", lines[number + 1])
        if underline:
            inside = line.strip() == "Failing tests"
            continue
        match = KNOWN_LINE.match(line.strip()) if inside else None
        if match:
            known[match.group(1)] = match.group(2)
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", "--filter", default="",
                        help="run only tests whose name matches this regular expression")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=120.0,
                        help="wall-clock limit of one test in seconds")
    parser.add_argument("--simulator", default="poppy")
    parser.add_argument("--sim-args", default="",
                        help="more options for every simulation")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--rtl-root", type=Path, default=None,
                        help="read the files of rtl/ from this copy of the folder")
    parser.add_argument("--work-root", type=Path, default=ROOT / "build" / "sim",
                        help="folder that holds one build folder per test")
    parser.add_argument("-v", "--verbose", action="store_true",
                        help="print the log of every failed test")
    args = parser.parse_args()
    global RTL_ROOT
    if args.rtl_root is not None:
        RTL_ROOT = args.rtl_root.resolve()
        if not RTL_ROOT.is_dir():
            print(f"FAIL  --rtl-root {args.rtl_root} is not a folder")
            print("0 passed, 1 failed")
            return 1
    args.work_root = args.work_root.resolve()

    tests = parse_lists(ROOT)
    names = {}
    for test in tests:
        if test.name in names and not test.error:
            test.error = f"test name {test.name} appears twice"
        names[test.name] = test
    if args.filter:
        pattern = re.compile(args.filter)
        tests = [t for t in tests if pattern.search(t.name)]

    if args.list:
        for test in tests:
            print(test.name)
        return 0

    known = known_failures()
    passed = failed = expected = 0
    lock = threading.Lock()
    width = max((len(t.name) for t in tests), default=10)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, t, args): t for t in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            ok, reason, elapsed = future.result()
            with lock:
                if ok:
                    passed += 1
                    note = "  (listed as failing in the known issues)" if test.name in known else ""
                    print(f"PASS  {test.name:<{width}}  {elapsed:6.1f} s{note}", flush=True)
                elif test.name in known and not test.error:
                    # A listed failure runs every time and is reported, but does not fail the run
                    expected += 1
                    print(f"KNOWN {test.name:<{width}}  {elapsed:6.1f} s  {reason}  "
                          f"(known issue: {known[test.name]})", flush=True)
                else:
                    failed += 1
                    log = args.work_root / test.name / "sim.log"
                    if log.is_relative_to(ROOT):
                        log = log.relative_to(ROOT)
                    print(f"FAIL  {test.name:<{width}}  {elapsed:6.1f} s  {reason}  ({log})",
                          flush=True)
                    if args.verbose:
                        print((ROOT / log).read_text(errors="replace"), flush=True)

    if expected:
        print(f"{expected} failing as listed in doc/known_issues.rst", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
