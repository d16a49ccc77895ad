#!/usr/bin/env python3
"""Run every test of the dv/**/*.tests lists in Poppy, building each testbench model once."""

import argparse
import hashlib
import os
import re
import shlex
import shutil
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


def parse_lists(root, nightly=False):
    """Tests of the dv/**/*.tests lists, and of the dv/**/*.nightly lists that CI leaves out."""
    tests = []
    paths = sorted(root.glob("dv/**/*.tests"))
    if nightly:
        paths += sorted(root.glob("dv/**/*.nightly"))
    for path in paths:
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


class Model:
    """A testbench top with its file list and defines, built once into a Poppy cache that every
    test of the model then runs from. Poppy keeps no cache for a two-state start, so a test with
    init=random is a model of its own and builds as it runs."""

    def __init__(self, test, work_root):
        self.top = test.top
        self.defines = list(test.defines)
        self.tests = []
        self.error = ""
        self.two_state = bool(test.init_modules)
        key = "\0".join([str(test.source.parent), test.top, *test.defines])
        if self.two_state:
            key += "\0" + test.name
        digest = hashlib.sha1(key.encode()).hexdigest()[:10]
        self.folder = work_root / "models" / f"{test.top}-{digest}"
        self.cache = self.folder / "cache"
        self.remaining = 0
        # Long tests start first: the full-size mixed fabric, then other top-level benches. The
        # full-size runs are the longest of all, so they also simulate on more than one thread.
        folder = test.source.parent.name
        self.rank = 0 if test.top == "tb_lbs_mixed" else 1 if folder == "top" else 2
        self.threads = 1
        # Largest resident memory of a run of this model so far, in GiB
        self.peak = 0.0
        self.guess = GUESS_TOP_GIB if folder == "top" else GUESS_UNIT_GIB

    def reserve(self):
        """Memory that a run of this model holds back when it starts."""
        return self.peak * 1.15 + 0.25 if self.peak else self.guess

    def prepare(self):
        flist = self.tests[0].source.parent / f"{self.top}.f"
        if not flist.is_file():
            raise FileNotFoundError(f"file list {flist.relative_to(ROOT)} is missing")
        if self.folder.exists():
            shutil.rmtree(self.folder)
        self.folder.mkdir(parents=True)
        self.files = self.folder / "files.f"
        self.files.write_text("\n".join(expand_filelist(flist, ROOT)) + "\n")


def command_for(test, model, args, workdir, build):
    cmd = [args.simulator, "sim", "-f", str(model.files), "--top", test.top,
           "--seed", str(test.seed), "--status", str(workdir / "status"),
           "--threads", str(model.threads)]
    # A run from the cache still compiles the code paths that the cache lacks, on every core
    # unless told otherwise, so it gets the threads of its own token count
    building = build or model.two_state
    cmd += ["--build-threads", str(args.build_threads if building else model.threads)]
    if not model.two_state:
        cmd += ["--cache", str(model.cache)]
    cmd += test.defines + test.plusargs
    for module in test.init_modules:
        cmd += [f"--two-state=random:{test.seed}", "--two-state-module", module]
    cmd += shlex.split(args.sim_args)
    return cmd


def run_one(test, model, args, build):
    """Run one test; the first test of a model builds it. Returns whether it passed, the reason
    if not, and its wall-clock and processor seconds."""
    try:
        return attempt(test, model, args, build)
    except (OSError, ValueError) as exc:
        return False, f"cannot run: {exc}", 0.0, 0.0


def attempt(test, model, args, build):
    workdir = args.work_root / test.name
    if workdir.exists():
        shutil.rmtree(workdir)
    workdir.mkdir(parents=True)
    log = workdir / "sim.log"
    if test.error or model.error:
        log.write_text((test.error or model.error) + "\n")
        return False, test.error or model.error, 0.0, 0.0
    cmd = command_for(test, model, args, workdir, build)
    (workdir / "command").write_text(shlex.join(cmd) + "\n")
    status = workdir / "status"

    start = time.monotonic()
    with open(log, "w") as out:
        try:
            proc = subprocess.Popen(cmd, cwd=workdir, stdout=out, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as exc:
            return False, f"cannot start {args.simulator}: {exc}", 0.0, 0.0
        RUNNING_GROUPS[threading.get_ident()] = proc.pid
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)
        timer = threading.Timer(args.timeout, expire)
        timer.start()
        _, code, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = code = os.waitstatus_to_exitcode(code)
    elapsed = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    # Linux gives the peak in KiB
    model.peak = max(model.peak, usage.ru_maxrss / 1048576)
    if expired.is_set():
        return False, f"time-out after {args.timeout:.0f} s", elapsed, cpu

    text = log.read_text(errors="replace")
    lines = text.splitlines()
    # The simulator writes "refused" when the sources did not compile or elaborate
    if status.is_file() and status.read_text().startswith("refused"):
        first = next((l for l in lines if "error" in l.lower()), "")
        return False, f"build error {first.strip()}".strip(), elapsed, cpu
    if code != 0:
        first = next((l for l in lines if re.match(r"\s*(%?Error|ERROR|FATAL|%?Fatal)", l)), "")
        return False, f"exit {code} {first.strip()}".strip(), elapsed, cpu
    if not any(line.startswith(PASS_MARK) for line in lines):
        return False, f"no '{PASS_MARK}' line", elapsed, cpu
    return True, "", elapsed, cpu


# Memory. A fabric testbench grows to about 4 GiB in the simulator over its first minutes, so
# the free memory at a job's start says little: several fabric runs started together on a machine
# of 24 GiB ran it out of memory. Each job therefore reserves the peak that its model has shown
# (a guess until the model's first run ends), and a job starts only while the free memory, less
# what the running jobs are still expected to grow by and a margin for the processes that run
# beside the tests, holds its reservation, or when it would run alone.
MEMORY_MARGIN_GIB = 2.0
GUESS_TOP_GIB = 4.5
GUESS_UNIT_GIB = 1.5


def meminfo_gib(field):
    try:
        with open("/proc/meminfo") as meminfo:
            for line in meminfo:
                if line.startswith(field + ":"):
                    return int(line.split()[1]) / 1048576
    except (OSError, ValueError):
        pass
    return float("inf")


def group_rss_gib(pgid):
    """Resident memory of every process in one process group."""
    total = 0
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            with open(f"/proc/{entry.name}/stat") as stat:
                fields = stat.read().rsplit(")", 1)[1].split()
            if int(fields[2]) == pgid:
                total += int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
        except (OSError, ValueError, IndexError):
            continue
    return total / 2**30


# The process group of the simulation that each worker thread runs now
RUNNING_GROUPS = {}


class Scheduler:
    """Worker threads that take the most urgent task first and hold processor tokens while it
    runs, so that the simulator threads of every job together stay within --cpus, and that start
    a job only while memory holds its reservation (see above)."""

    def __init__(self, workers, tokens):
        self.tokens = tokens
        self.queue = []
        self.order = 0
        self.active = {}
        self.cond = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]

    def submit(self, rank, need, task, memory=lambda: 0.0):
        with self.cond:
            self.queue.append((rank, self.order, min(need, self.tokens), task, memory))
            self.order += 1
            self.cond.notify_all()

    def memory_fits(self, reserve):
        growth = 0.0
        for ident, held in self.active.items():
            pgid = RUNNING_GROUPS.get(ident)
            grown = group_rss_gib(pgid) if pgid else 0.0
            growth += max(0.0, held - grown)
        return meminfo_gib("MemAvailable") - growth - MEMORY_MARGIN_GIB >= reserve

    def work(self):
        while True:
            with self.cond:
                while True:
                    entry = next((e for e in sorted(self.queue, key=lambda e: e[:2])
                                  if e[2] <= self.tokens), None)
                    if entry and self.active and not self.memory_fits(entry[4]()):
                        self.cond.wait(timeout=2)
                        continue
                    if entry or (not self.queue and not self.active):
                        break
                    self.cond.wait()
                if entry is None:
                    self.cond.notify_all()
                    return
                self.queue.remove(entry)
                _, _, need, task, memory = entry
                self.tokens -= need
                ident = threading.get_ident()
                self.active[ident] = memory()
            try:
                task()
            finally:
                with self.cond:
                    self.tokens += need
                    del self.active[ident]
                    RUNNING_GROUPS.pop(ident, None)
                    self.cond.notify_all()

    def run(self):
        for thread in self.threads:
            thread.start()
        for thread in self.threads:
            thread.join()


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
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="processors to use: tests at once, and threads of all of them")
    parser.add_argument("--build-threads", type=int, default=0,
                        help="threads of one model build (a quarter of -j, 1 to 4, by default)")
    parser.add_argument("--timeout", type=float, default=120.0,
                        help="wall-clock limit of one test in seconds")
    parser.add_argument("--simulator", default="poppy")
    parser.add_argument("--sim-args", default="",
                        help="more options for every simulation")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--nightly", action="store_true",
                        help="also run the tests of the dv/**/*.nightly lists")
    parser.add_argument("--rtl-root", type=Path, default=None,
                        help="read the files of rtl/ from this copy of the folder")
    parser.add_argument("--work-root", type=Path, default=ROOT / "build" / "sim",
                        help="folder that holds one build folder per test")
    parser.add_argument("--keep-builds", action="store_true",
                        help="keep each model's build once its tests have run")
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
    args.jobs = max(1, args.jobs)
    args.build_threads = args.build_threads or min(4, max(1, args.jobs // 4))

    tests = parse_lists(ROOT, args.nightly)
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

    # One model per testbench, file list and defines
    models = {}
    for test in tests:
        probe = Model(test, args.work_root)
        model = models.setdefault(probe.folder, probe)
        model.tests.append(test)
        if model.rank == 0:
            model.threads = args.build_threads
    for model in models.values():
        model.remaining = len(model.tests)
        try:
            model.prepare()
        except (OSError, ValueError) as exc:
            model.error = str(exc)

    known = known_failures()
    counts = {"passed": 0, "failed": 0, "expected": 0, "build": 0.0, "runs": 0.0}
    lock = threading.Lock()
    width = max((len(t.name) for t in tests), default=10)
    scheduler = Scheduler(args.jobs, args.jobs)

    def report(test, ok, reason, elapsed, cpu):
        with lock:
            timing = f"{elapsed:6.1f} s  cpu {cpu:6.1f} s"
            if ok:
                counts["passed"] += 1
                note = "  (listed as failing in the known issues)" if test.name in known else ""
                print(f"PASS  {test.name:<{width}}  {timing}{note}", flush=True)
            elif test.name in known and not test.error:
                # A listed failure runs every time and is reported, but does not fail the run
                counts["expected"] += 1
                print(f"KNOWN {test.name:<{width}}  {timing}  {reason}  "
                      f"(known issue: {known[test.name]})", flush=True)
            else:
                counts["failed"] += 1
                log = args.work_root / test.name / "sim.log"
                if log.is_relative_to(ROOT):
                    log = log.relative_to(ROOT)
                print(f"FAIL  {test.name:<{width}}  {timing}  {reason}  ({log})", flush=True)
                if args.verbose:
                    print((ROOT / log).read_text(errors="replace"), flush=True)

    def finish(model):
        with lock:
            model.remaining -= 1
            done = model.remaining == 0
        if done and not args.keep_builds:
            shutil.rmtree(model.cache, ignore_errors=True)

    retried = set()

    def killed_outside(test, reason):
        """A run killed by signal 9 that the runner did not send (its time-out reports
        otherwise) was ended by the kernel for memory. It runs once more, reported as such,
        reserving half again its model's peak."""
        if not reason.startswith("exit -9") or test.name in retried:
            return False
        retried.add(test.name)
        print(f"RERUN {test.name}: ended by signal 9 from outside the runner (the kernel's "
              f"memory limit); it runs once more", flush=True)
        return True

    def run_task(test, model):
        ok, reason, elapsed, cpu = run_one(test, model, args, build=False)
        with lock:
            counts["runs"] += cpu
        if not ok and killed_outside(test, reason):
            scheduler.submit((model.rank, 1), model.threads, lambda: run_task(test, model),
                             lambda: model.reserve() * 1.5)
            return
        report(test, ok, reason, elapsed, cpu)
        finish(model)

    def build_task(model):
        # The first test builds the model; a build error fails every test of the model
        first, rest = model.tests[0], model.tests[1:]
        if first.error and rest:
            report(first, False, first.error, 0.0, 0.0)
            model.tests = rest
            finish(model)
            return build_task(model)
        ok, reason, elapsed, cpu = run_one(first, model, args, build=True)
        with lock:
            counts["build"] += cpu
        if not ok and killed_outside(first, reason):
            scheduler.submit((model.rank, 0), args.build_threads, lambda: build_task(model),
                             lambda: model.reserve() * 1.5)
            return
        if reason.startswith("build error"):
            model.error = reason
        report(first, ok, reason, elapsed, cpu)
        if rest and not model.error and not model.two_state and \
                not any(model.cache.glob("*.image")):
            # A run ended before Poppy wrote its build, so the next test builds the model
            model.tests = rest
            finish(model)
            return build_task(model)
        for test in rest:
            scheduler.submit((model.rank, 1), model.threads, lambda t=test: run_task(t, model),
                             model.reserve)
        finish(model)

    for model in models.values():
        scheduler.submit((model.rank, 0), args.build_threads, lambda m=model: build_task(m),
                         model.reserve)
    scheduler.run()

    # A test that reported nothing is a failure, never a skip
    missing = len(tests) - counts["passed"] - counts["failed"] - counts["expected"]
    if missing:
        print(f"FAIL  {missing} tests ended without a result", flush=True)
        counts["failed"] += missing
    if counts["expected"]:
        print(f"{counts['expected']} failing as listed in doc/known_issues.rst", flush=True)
    print(f"{len(models)} models; processor time {counts['build'] / 60:.1f} min in the runs "
          f"that built a model, {counts['runs'] / 60:.1f} min in the others", flush=True)
    print(f"{counts['passed']} passed, {counts['failed']} failed", flush=True)
    return 1 if counts["failed"] or counts["passed"] == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
