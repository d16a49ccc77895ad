#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, from Verilator runs of
every test in dv/**/*.tests."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))
from run_tests import PASS_MARK, expand_filelist, known_failures, parse_lists  # noqa: E402

WORK = ROOT / "build" / "coverage"
CONFIG = ROOT / "dv" / "coverage.vlt"
COVER_LIST = ROOT / "dv" / "cover" / "cover.f"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
NOT_RUN = ROOT / "dv" / "coverage_not_run.txt"
CI_MODELS = ROOT / "dv" / "coverage_models.txt"
BUILDS = ("default", "minimal")

# Warnings do not stop a coverage build; make lint is where they are checked
VERILATOR_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]

results = []
lock = threading.Lock()
processor = {"verilation": 0.0, "compilation": 0.0, "tests": 0.0}


def timed(command, phase, timeout=None, **options):
    """Run a command to its end and return its exit code, None on a time-out, and the processor
    seconds that it and the children it waited for used, which are added to the phase."""
    proc = subprocess.Popen(command, stdin=subprocess.DEVNULL, start_new_session=True, **options)
    deadline = None if timeout is None else time.monotonic() + timeout
    code = None
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if deadline is not None and time.monotonic() > deadline:
            os.killpg(proc.pid, signal.SIGKILL)
            _, _, usage = os.wait4(proc.pid, 0)
            break
        time.sleep(0.2)
    proc.returncode = -1 if code is None else code
    seconds = usage.ru_utime + usage.ru_stime
    with lock:
        processor[phase] += seconds
    return code, seconds


def check(ok, name, note=""):
    with lock:
        results.append(ok)
        print(f"{'PASS' if ok else 'FAIL'}  {name}{'  ' + note if note else ''}", flush=True)


class Model:
    """One Verilator model: a testbench top with one set of defines, and its tests."""

    def __init__(self, top, folder, defines):
        self.top = top
        self.folder = folder
        self.defines = defines
        words = [top] + [re.sub(r"\W+", "_", d[2:]).strip("_") for d in defines]
        self.name = "__".join(words)
        self.work = WORK / "models" / self.name
        self.tests = []
        self.error = ""
        self.seconds = 0.0
        self.note = ""
        try:
            self.sources = expand_filelist(folder / f"{top}.f", ROOT)
            self.sources += expand_filelist(COVER_LIST, ROOT)
            self.builds = shipped_builds(self, self.sources)
        except (OSError, ValueError) as exc:
            self.error = f"file list: {exc}"
            self.sources = []
            self.builds = ()


def shipped_builds(model, sources):
    """The shipped builds a model stands for. A configuration whose name ends in _MIN is a
    reduced minimal build and any other a reduced default build. A testbench that takes no
    configuration tests shared modules, which both builds contain."""
    config = next((d.split("=", 1)[1] for d in model.defines
                   if d.startswith("-DLBS_TB_CFG=")), None)
    texts = [Path(w).read_text(errors="replace") for w in sources
             if w.endswith(".sv") and Path(w).is_relative_to(ROOT / "dv")]
    if config is None:
        found = [m.group(1) for t in texts
                 for m in re.finditer(r"`define\s+LBS_TB_CFG\s+(\w+)", t)]
        if not found:
            return BUILDS
        config = found[0]
    return ("minimal",) if config.endswith("_MIN") else ("default",)


# Builds and runs

def runtime_objects(obj, prefix):
    text = (obj / f"{prefix}_classes.mk").read_text().replace("\\\n", " ")
    names = []
    for match in re.finditer(r"^VM_GLOBAL_(?:FAST|SLOW) \+=(.*)$", text, re.M):
        names += match.group(1).split()
    return [f"{name}.o" for name in names]


class JobServer:
    """A make job server shared by every model build, so that the compilers of all the builds
    together never exceed --build-jobs. Each running make holds one job of its own, so the pool
    holds what is left after the builds that run at once."""

    def __init__(self, jobs, builds):
        self.path = WORK / "jobserver"
        self.path.unlink(missing_ok=True)
        os.mkfifo(self.path)
        self.reader = os.open(self.path, os.O_RDONLY | os.O_NONBLOCK)
        self.writer = os.open(self.path, os.O_WRONLY)
        os.write(self.writer, b"+" * max(0, jobs - builds))
        self.flags = f"-j{jobs} --jobserver-auth=fifo:{self.path}"

    def close(self):
        os.close(self.writer)
        os.close(self.reader)
        self.path.unlink(missing_ok=True)


def up_to_date(target, depends, folder):
    """Whether the target is newer than every source file Verilator read for it, as its
    dependency file lists them, relative to the folder Verilator ran in."""
    if not depends.is_file():
        return False
    text = depends.read_text().replace("\\\n", " ")
    sources = [folder / word for word in text.partition(":")[2].split()]
    if not sources or not all(p.is_file() for p in sources):
        return False
    return target.stat().st_mtime > max(p.stat().st_mtime for p in sources)


def build(model, args):
    started = time.monotonic()
    obj = model.work / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    if model.error:
        return model
    (model.work / "files.f").write_text("\n".join(model.sources) + "\n")
    verilate = [args.verilator, *VERILATOR_OPTIONS, *args.split, str(CONFIG),
                "--top-module", model.top, "-f", str(model.work / "files.f"), "-Mdir", str(obj),
                "-o", "sim", *model.defines]
    compiler = [f"CXX={args.cxx}", f"OPT_FAST={args.opt_fast}", f"OPT_SLOW={args.opt_slow}",
                f"OPT_GLOBAL={args.opt_global}",
                f"OBJCACHE={shlex.join([sys.executable, str(ROOT / 'scripts' / 'coverage_cxx.py')])}",
                f"COVERAGE_CORO_CXX={args.coro_cxx}"]
    # Verilator's make rules were set up for GCC, whose coroutine flag Clang refuses. Clang has
    # coroutines in C++20 mode, which it does not take by default.
    if "clang" in Path(args.cxx).name:
        compiler.append("CFG_CXXFLAGS_COROUTINES=-std=gnu++20")
    make = ["make", "-C", str(obj), "-f", f"V{model.top}.mk", *compiler, "VM_PARALLEL_BUILDS=1"]
    # A model is built again unless its command is unchanged and it is newer than every source
    command = shlex.join(verilate) + "\n" + shlex.join(make) + "\n"
    stamp = model.work / "command"
    if (obj / "sim").is_file() and stamp.is_file() and stamp.read_text() == command and \
            up_to_date(obj / "sim", obj / f"V{model.top}__ver.d", model.work):
        model.seconds = time.monotonic() - started
        model.note = "kept from an earlier run"
        return model
    stamp.write_text(command)
    shutil.rmtree(obj)
    obj.mkdir()

    with open(model.work / "build.log", "w") as log:
        code, verilate_cpu = timed(verilate, "verilation", cwd=model.work, stdout=log,
                                   stderr=subprocess.STDOUT)
        verilated = time.monotonic()
        compile_cpu = 0.0
        if code == 0:
            # Every model has the same options, so Verilator's run-time library is compiled
            # once and copied into the others, where make finds it newer than its source.
            # The copies are kept per compiler setting.
            key = hashlib.sha1(" ".join(compiler + VERILATOR_OPTIONS).encode()).hexdigest()[:12]
            cache = WORK / "runtime" / key
            cache.mkdir(parents=True, exist_ok=True)
            objects = runtime_objects(obj, f"V{model.top}")
            # The copies take the time of copying, because make compares them with the model's
            # makefile, which Verilator has just written.
            for name in objects:
                if (cache / name).is_file():
                    shutil.copy(cache / name, obj / name)
            log.flush()
            env = dict(os.environ, MAKEFLAGS=args.jobserver.flags)
            code, compile_cpu = timed(make, "compilation", stdout=log, stderr=subprocess.STDOUT,
                                      env=env)
            for name in objects:
                if code == 0 and not (cache / name).is_file():
                    partial = cache / f"{name}.{threading.get_ident()}"
                    shutil.copy2(obj / name, partial)
                    os.replace(partial, cache / name)
        model.note = (f"verilated in {verilated - started:.0f} s ({verilate_cpu:.0f} s of "
                      f"processor time), compiled in {time.monotonic() - verilated:.0f} s "
                      f"({compile_cpu:.0f} s)")
    if code != 0 or not (obj / "sim").is_file():
        lines = (model.work / "build.log").read_text(errors="replace").splitlines()
        model.error = next((l for l in lines if l.startswith("%Error")),
                           next((l for l in lines if "error" in l.lower()), f"exit {code}"))
    model.seconds = time.monotonic() - started
    return model


def run(test, model, args):
    started = time.monotonic()
    reason = outcome(test, model, args)
    return reason, time.monotonic() - started


def outcome(test, model, args):
    folder = WORK / "tests" / test.name
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    data.unlink(missing_ok=True)
    if model.error:
        return f"model {model.name} did not build"
    # init=random names modules of the design, but Verilator can only randomize every variable
    # at once, the testbench's too, so these tests start from zeros here
    cmd = [str(model.work / "obj" / "sim"), f"+verilator+seed+{test.seed or 1}",
           f"+verilator+coverage+file+{data}", *test.plusargs]
    (folder / "command").write_text(shlex.join(cmd) + "\n")
    with open(folder / "sim.log", "w") as log:
        code, _ = timed(cmd, "tests", timeout=args.timeout, cwd=folder, stdout=log,
                        stderr=subprocess.STDOUT)
        if code is None:
            return f"time-out after {args.timeout:.0f} s"
    lines = (folder / "sim.log").read_text(errors="replace").splitlines()
    if code != 0:
        first = next((l.strip() for l in lines if re.search(r"%(Error|Fatal)", l)), "")
        return f"exit {code} {first}".strip()
    if not any(l.startswith(PASS_MARK) for l in lines):
        return f"no '{PASS_MARK}' line"
    if not data.is_file():
        return "no coverage data written"
    return ""


def build_and_run(models, args):
    """Build the models in parallel, biggest first, and run each one's tests once it is built."""
    known = known_failures()
    passed = []
    pending = []

    def finished(test, future):
        reason, seconds = future.result()
        where = f"({(WORK / 'tests' / test.name / 'sim.log').relative_to(ROOT)})"
        if not reason:
            passed.append(test)
            check(True, f"test.{test.name}", f"{seconds:.0f} s")
        elif test.name in known:
            with lock:
                print(f"KNOWN test.{test.name}  {reason}  (known issue: {known[test.name]})",
                      flush=True)
        else:
            check(False, f"test.{test.name}", f"{reason}  {where}")

    with concurrent.futures.ThreadPoolExecutor(args.builds) as builders, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as runners:
        for future in concurrent.futures.as_completed(
                [builders.submit(build, m, args) for m in models]):
            model = future.result()
            check(not model.error, f"build.{model.name}",
                  model.error or f"{model.seconds:.0f} s ({model.note}), "
                  f"{' and '.join(model.builds)} build")
            for test in model.tests:
                job = runners.submit(run, test, model, args)
                job.add_done_callback(lambda f, t=test: finished(t, f))
                pending.append(job)
        concurrent.futures.wait(pending)
    return passed


# Coverage data

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_data(path):
    """Records of a Verilator coverage data file as (fields, count)."""
    records = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = RECORD.match(raw)
        items = [i.split("\x02", 1) for i in match.group(1).split("\x01") if i] if match else []
        fields = dict(i for i in items if len(i) == 2)
        if not match or len(fields) != len(items) or not {"f", "l", "t"} <= set(fields) \
                or not fields["l"].isdigit():
            raise ValueError(f"{path.relative_to(ROOT)}:{number}: cannot read '{raw[:80]}'")
        records.append((fields, int(match.group(2))))
    return records


def write_data(path, records):
    lines = ["# SystemC::Coverage-3"]
    for fields, count in records:
        text = "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
        lines.append(f"C '{text}' {count}")
    path.write_text("\n".join(lines) + "\n")


def verilator_coverage(args, *words):
    cmd = [args.verilator_coverage, *map(str, words)]
    proc = subprocess.run(cmd, cwd=WORK, capture_output=True, text=True)
    if proc.returncode != 0:
        raise RuntimeError(f"{shlex.join(cmd)} exited {proc.returncode}: {proc.stderr[:300]}")
    return proc.stdout


class Exclusion:
    """files | text [.. end text] | reason: the lines holding the text, or from there to the
    next line holding the end text."""

    def __init__(self, raw, where):
        fields = [f.strip() for f in raw.split(" | ")]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{where}: expected 'files | text | reason'")
        self.pattern, text, self.reason = fields
        self.start, _, self.end = (t.strip() for t in text.partition(" .. "))
        self.where = where
        self.lines = {}
        self.points = dict.fromkeys(BUILDS, 0)
        self.reached = 0

    def apply(self):
        for path in sorted((ROOT / "rtl").rglob("*.sv")):
            rel = str(path.relative_to(ROOT))
            if not fnmatch.fnmatch(rel, self.pattern):
                continue
            source = path.read_text(errors="replace").splitlines()
            number = 0
            while number < len(source):
                if self.start in source[number]:
                    first = number
                    while self.end and number < len(source) and self.end not in source[number]:
                        number += 1
                    if number == len(source):
                        raise ValueError(f"{self.where}: no '{self.end}' after {rel}:{first + 1}")
                    self.lines.setdefault(rel, set()).update(range(first + 1, number + 2))
                number += 1
        if not self.lines:
            raise ValueError(f"{self.where}: '{self.start}' is not found in {self.pattern}")


def read_exclusions():
    exclusions = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            exclusion = Exclusion(raw, f"{EXCLUSIONS.relative_to(ROOT)}:{number}")
            exclusion.apply()
            exclusions.append(exclusion)
    return exclusions


def source_points(records, exclusions, build):
    """Line and branch points of rtl/, named by their place in the source, so that the copies
    of one point in several instances and parameter sets add up when merged."""
    kept = {}
    for fields, count in records:
        if fields["t"] not in ("line", "branch"):
            continue
        path = Path(fields["f"]).resolve()
        if not path.is_relative_to(ROOT / "rtl"):
            continue
        rel = str(path.relative_to(ROOT))
        line = int(fields["l"])
        hit = [e for e in exclusions if line in e.lines.get(rel, ())]
        if hit:
            hit[0].points[build] += 1
            hit[0].reached += count > 0
            continue
        module = path.stem
        key = tuple(dict(fields, f=str(path), page=f"v_{fields['t']}/{module}", h=module).items())
        kept[key] = kept.get(key, 0) + count
    return [(dict(key), count) for key, count in kept.items()]


SUMMARY = re.compile(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$")


def summary(text):
    figures = {}
    for line in text.splitlines():
        if line.strip() and line.strip() != "Coverage Summary:":
            match = SUMMARY.match(line)
            if not match:
                raise ValueError(f"cannot read the summary line '{line}'")
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    return figures


def cover_bins():
    """Bins named in the cover modules, as covergroup.coverpoint.bin, and the covergroups
    that are never sampled."""
    names = []
    unsampled = []
    for path in sorted(COVER_LIST.parent.glob("*.sv")):
        text = path.read_text()
        group = None
        for line in text.splitlines():
            if match := re.match(r"\s*covergroup\s+(\w+)", line):
                group = match.group(1)
            elif match := re.match(r"\s*(\w+):\s*coverpoint\b.*\bbins\s+(\w+)", line):
                names.append(f"{group}.{match.group(1)}.{match.group(2)}")
        # Verilator frees an instance that is never sampled after construction, and its bins
        # are then written from freed memory
        for match in re.finditer(r"^\s*(\w+)\s+(\w+)\s*=\s*new\(", text, re.M):
            if re.search(rf"covergroup\s+{match.group(1)}\b", text) and \
                    not re.search(rf"\b{match.group(2)}\.sample\(", text):
                unsampled.append(f"{match.group(1)} ({path.relative_to(ROOT)})")
    return names, unsampled


def report(passed, models, args):
    exclusions = read_exclusions()
    out = []

    # Line and branch figures of each shipped build
    out.append(f"Line and branch coverage of rtl/, target {args.target:g}%")
    for build in BUILDS:
        tests = [t for m in models if build in m.builds for t in m.tests if t in passed]
        data = [WORK / "tests" / t.name / "coverage.dat" for t in tests]
        if not data:
            check(False, f"coverage.{build}", "no passing test, so no coverage data")
            continue
        raw = WORK / f"{build}_raw.dat"
        verilator_coverage(args, "--write", raw, *data)
        merged = WORK / f"{build}.dat"
        write_data(merged, source_points(read_data(raw), exclusions, build))
        shutil.rmtree(WORK / f"{build}_annotated", ignore_errors=True)
        verilator_coverage(args, "--annotate", WORK / f"{build}_annotated", "--annotate-all",
                           merged)
        figures = summary(verilator_coverage(args, "--report", "summary", merged))
        out.append(f"  {build} ({len(tests)} tests)")
        for kind in ("line", "branch"):
            if kind not in figures or figures[kind][1] == 0:
                check(False, f"coverage.{build}.{kind}", "no such points in the summary")
                continue
            hit, total = figures[kind]
            value = 100.0 * hit / total
            out.append(f"    {kind:<7} {value:5.1f}%  ({hit}/{total})")
            check(value >= args.target, f"coverage.{build}.{kind}",
                  f"{value:.1f}% ({hit}/{total}), target {args.target:g}%")

    # An excluded point that a test reaches was not unreachable
    out.append("")
    out.append("Exclusions (points left out in the default and minimal builds)")
    for e in exclusions:
        spans = ", ".join(f"{rel}:{min(lines)}" for rel, lines in sorted(e.lines.items()))
        out.append(f"  {e.points['default']:>4} {e.points['minimal']:>4}  {spans}: {e.reason}")
        if e.reached:
            check(False, f"exclusion.{e.where}", f"{e.reached} of its points were reached")

    # Cover points, counted over every passing test
    data = [WORK / "tests" / t.name / "coverage.dat" for t in passed]
    hits = {}
    if data:
        verilator_coverage(args, "--write", WORK / "all.dat", *data)
        for fields, count in read_data(WORK / "all.dat"):
            if fields["t"] == "covergroup":
                hits[fields["h"]] = hits.get(fields["h"], 0) + count
    out.append("")
    out.append("Cover points (hits over every passing test)")
    expected, unsampled = cover_bins()
    if not expected:
        check(False, "cover", f"no cover points found in {COVER_LIST.parent.relative_to(ROOT)}")
    for name in unsampled:
        check(False, f"cover.{name}", "covergroup instance never sampled, so its counts are not valid")
    for name in expected:
        count = hits.get(name)
        out.append(f"  {name:<56} {'missing' if count is None else count}")
        check(bool(count), f"cover.{name}",
              "not in the coverage data" if count is None else f"{count} hits")
    for name in sorted(set(hits) - set(expected)):
        check(False, f"cover.{name}", "in the coverage data but not in the cover modules")

    (WORK / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out), flush=True)


def earlier_pass(test):
    folder = WORK / "tests" / test.name
    if not (folder / "coverage.dat").is_file() or not (folder / "sim.log").is_file():
        return False
    lines = (folder / "sim.log").read_text(errors="replace").splitlines()
    return any(l.startswith(PASS_MARK) for l in lines)


def read_not_run():
    listed = {}
    for number, raw in enumerate(NOT_RUN.read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            name, _, reason = (f.strip() for f in raw.partition(" | "))
            if not reason:
                raise ValueError(f"{NOT_RUN.relative_to(ROOT)}:{number}: expected 'test | reason'")
            listed[name] = reason
    return listed


def read_ci_models():
    """Models of the CI run as (testbench, defines), each with the line that names it."""
    listed = {}
    for number, raw in enumerate(CI_MODELS.read_text().splitlines(), 1):
        words = raw.split("#", 1)[0].split()
        if words:
            where = f"{CI_MODELS.relative_to(ROOT)}:{number}"
            if not all(w.startswith("-D") for w in words[1:]):
                raise ValueError(f"{where}: expected a testbench and its -D defines")
            listed[(words[0], tuple(sorted(words[1:])))] = where
    return listed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", "--filter", default="", help="run only tests matching this regex")
    parser.add_argument("-m", "--models", default="",
                        help="run only the models whose names match this regex")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--builds", type=int, default=0, help="models built at once")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="Verilator runs and compilers at once, over every model")
    parser.add_argument("--timeout", type=float, default=900.0, help="limit of one test in s")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--cxx", default="c++", help="C++ compiler of the models")
    parser.add_argument("--coro-cxx", default="g++",
                        help="C++ compiler of the files that define coroutines")
    parser.add_argument("--opt-fast", default="-O0", help="optimization of the models' C++")
    parser.add_argument("--opt-slow", default="-O0",
                        help="optimization of the models' initial and rarely run C++")
    parser.add_argument("--opt-global", default="-O1",
                        help="optimization of Verilator's run-time library")
    parser.add_argument("--split", default="--output-groups 8",
                        help="Verilator options that split or group the generated C++")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--all", action="store_true",
                        help=f"every model of the test lists, not only those of {CI_MODELS.name}")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the data files of the last run")
    args = parser.parse_args()
    args.builds = min(args.build_jobs, args.builds or max(1, (args.build_jobs + 1) // 2))
    args.split = shlex.split(args.split)
    started = time.monotonic()
    WORK.mkdir(parents=True, exist_ok=True)

    try:
        not_run = read_not_run()
        tests = parse_lists(ROOT)
        for name in sorted(set(not_run) - {t.name for t in tests}):
            check(False, f"not-run.{name}", "listed as not run but in no test list")
        if args.filter:
            tests = [t for t in tests if re.search(args.filter, t.name)]
        for test in tests:
            if test.error:
                check(False, f"test.{test.name}", test.error)
            elif test.name in not_run:
                print(f"NOT RUN test.{test.name}  {not_run[test.name]}", flush=True)
        models = {}
        for test in tests:
            if not test.error and test.name not in not_run:
                key = (test.top, test.source.parent, tuple(test.defines))
                models.setdefault(key, Model(*key[:2], list(test.defines))).tests.append(test)
        if not args.all:
            listed = read_ci_models()
            chosen = {k: m for k, m in models.items() if (k[0], tuple(sorted(k[2]))) in listed}
            found = {(k[0], tuple(sorted(k[2]))) for k in chosen}
            for key in sorted(set(listed) - found) if not args.filter else ():
                check(False, f"models.{listed[key]}",
                      f"no test of the lists runs {' '.join((key[0], *key[1]))}")
            print(f"CI set: {len(chosen)} of {len(models)} models, "
                  f"{sum(len(m.tests) for m in chosen.values())} tests", flush=True)
            models = chosen
        # The top-level models take longest to build, so they start first
        models = sorted((m for m in models.values() if re.search(args.models, m.name)),
                        key=lambda m: (m.folder.name != "top", -len(m.tests), m.name))
        if not models:
            check(False, "coverage", "no tests selected")
        else:
            if args.report_only:
                passed = [t for m in models for t in m.tests if earlier_pass(t)]
                print(f"Report from the data of {len(passed)} earlier test runs", flush=True)
            else:
                args.jobserver = JobServer(args.build_jobs, args.builds)
                try:
                    passed = build_and_run(models, args)
                finally:
                    args.jobserver.close()
            report(passed, models, args)
    except (OSError, RuntimeError, ValueError) as exc:
        check(False, "coverage", str(exc))

    failed = results.count(False)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"Coverage run took {(time.monotonic() - started) / 60:.1f} min, "
          f"{(usage.ru_utime + usage.ru_stime) / 60:.0f} min of processor time "
          f"({', '.join(f'{k} {v / 60:.0f} min' for k, v in processor.items())})", flush=True)
    print(f"{len(results) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
