#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, in Verilator."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))
from run_tests import PASS_MARK, expand_filelist, known_failures, parse_lists  # noqa: E402

WORK = ROOT / "build" / "coverage"
DV = ROOT / "dv"
BUILDS = ("default", "minimal")
# Warnings do not stop a coverage build; make lint is where they are checked
VERILATOR_OPTIONS = ["--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line",
                     "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
                     "-Wno-fatal", "-Wno-lint", "-Wno-style", "--output-groups", "8"]
results = []
lock = threading.Lock()


def check(ok, name, note=""):
    with lock:
        results.append(ok)
        print(f"{'PASS' if ok else 'FAIL'}  {name}{'  ' + note if note else ''}", flush=True)


def listed(path, fields):
    """Lines of a list file, split at ' | ' into the given number of fields."""
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if raw.strip() and not raw.lstrip().startswith("#"):
            words = [w.strip() for w in raw.split(" | ")]
            if len(words) != fields or not all(words):
                raise ValueError(f"{path.relative_to(ROOT)}:{number}: expected {fields} fields")
            yield f"{path.relative_to(ROOT)}:{number}", words


class Model:
    def __init__(self, test):
        self.top, self.defines, self.tests, self.error = test.top, test.defines, [], ""
        self.name = "__".join([test.top] + [re.sub(r"\W+", "_", d[2:]) for d in test.defines])
        self.work = WORK / "models" / self.name
        self.sources = expand_filelist(test.source.parent / f"{test.top}.f", ROOT) + \
            expand_filelist(DV / "cover" / "cover.f", ROOT)
        # A configuration ending in _MIN stands for the minimal build, any other for the default
        # one, and a testbench without one tests shared modules, which both builds contain
        texts = " ".join(Path(w).read_text() for w in self.sources
                         if w.endswith(".sv") and Path(w).is_relative_to(DV))
        config = next((d.split("=", 1)[1] for d in test.defines if "LBS_TB_CFG=" in d), None) \
            or next(iter(re.findall(r"`define\s+LBS_TB_CFG\s+(\w+)", texts)), None)
        self.builds = BUILDS if config is None else \
            ("minimal",) if config.endswith("_MIN") else ("default",)


def run(command, log, cwd, timeout=None, env=None):
    with open(log, "a") as out:
        try:
            return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout, env=env).returncode
        except subprocess.TimeoutExpired:
            return None


def build(model, args):
    obj = model.work / "obj"
    shutil.rmtree(model.work, ignore_errors=True)
    obj.mkdir(parents=True)
    (model.work / "files.f").write_text("\n".join(model.sources) + "\n")
    log = model.work / "build.log"
    compiler = [f"CXX={args.cxx}", f"OPT_FAST={args.opt}", f"OPT_SLOW={args.opt}", "OPT_GLOBAL=-O1",
                f"OBJCACHE={sys.executable} {ROOT / 'scripts' / 'coverage_cxx.py'}",
                f"COVERAGE_CORO_CXX={args.coro_cxx}"]
    # Verilator's make rules pass GCC's coroutine flag, which Clang refuses; Clang needs C++20
    if "clang" in Path(args.cxx).name:
        compiler.append("CFG_CXXFLAGS_COROUTINES=-std=gnu++20")
    code = run([args.verilator, *VERILATOR_OPTIONS, str(DV / "coverage.vlt"), "--top-module",
                model.top, "-f", "files.f", "-Mdir", "obj", "-o", "sim", *model.defines],
               log, model.work)
    if code == 0:
        # Verilator's run-time library is the same in every model, so it is compiled once and
        # copied in, newer than the makefile that Verilator has just written
        runtime = WORK / "runtime" / hashlib.sha1(" ".join(compiler).encode()).hexdigest()[:12]
        runtime.mkdir(parents=True, exist_ok=True)
        text = (obj / f"V{model.top}_classes.mk").read_text().replace("\\\n", " ")
        objects = [f"{n}.o" for m in re.findall(r"^VM_GLOBAL_\w+ \+=(.*)$", text, re.M)
                   for n in m.split()]
        for name in objects:
            if (runtime / name).is_file():
                shutil.copy(runtime / name, obj / name)
        code = run(["make", "-C", "obj", "-f", f"V{model.top}.mk", *compiler,
                    "VM_PARALLEL_BUILDS=1"], log, model.work,
                   env=dict(os.environ, MAKEFLAGS=args.jobserver))
        for name in objects:
            if code == 0 and not (runtime / name).is_file():
                shutil.copy(obj / name, runtime / f"{name}.{model.name}")
                os.replace(runtime / f"{name}.{model.name}", runtime / name)
    if code != 0 or not (obj / "sim").is_file():
        lines = log.read_text(errors="replace").splitlines()
        model.error = next((l for l in lines if l.startswith("%Error")),
                           next((l for l in lines if "error" in l.lower()), f"exit {code}"))
    return model


def test_run(test, model, args):
    """Run one test under a job-server token, and return why it failed, or ''."""
    folder = WORK / "tests" / test.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    data = folder / "coverage.dat"
    if model.error:
        return f"model {model.name} did not build"
    # init=random names modules of the design, but Verilator can only randomize every variable,
    # the testbench's too, so these tests start from zeros here
    command = [str(model.work / "obj" / "sim"), f"+verilator+seed+{test.seed or 1}",
               f"+verilator+coverage+file+{data}", *test.plusargs]
    (folder / "command").write_text(shlex.join(command) + "\n")
    token = os.read(args.token_reader, 1)
    try:
        code = run(command, folder / "sim.log", folder, timeout=args.timeout)
    finally:
        os.write(args.token_writer, token)
    lines = (folder / "sim.log").read_text(errors="replace").splitlines()
    if code is None:
        return f"time-out after {args.timeout:.0f} s"
    if code != 0:
        return f"exit {code} " + next((l.strip() for l in lines if re.search(r"%(Error|Fatal)", l)), "")
    if not any(l.startswith(PASS_MARK) for l in lines):
        return f"no '{PASS_MARK}' line"
    return "" if data.is_file() else "no coverage data written"


def read_data(path):
    """Records of a Verilator coverage data file as (fields, count)."""
    records = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        items = [i.split("\x02", 1) for i in match.group(1).split("\x01") if i] if match else []
        fields = dict(i for i in items if len(i) == 2)
        if not match or len(fields) != len(items) or not {"f", "l", "t"} <= set(fields) \
                or not fields["l"].isdigit():
            raise ValueError(f"{path.relative_to(ROOT)}:{number}: cannot read '{raw[:80]}'")
        records.append((fields, int(match.group(2))))
    return records


def verilator_coverage(args, *words):
    done = subprocess.run([args.verilator_coverage, *map(str, words)], cwd=WORK,
                          capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"{args.verilator_coverage} exited {done.returncode}: {done.stderr[:300]}")
    return done.stdout


def exclusions():
    """Source lines of every exclusion: those holding its text, or from there to its end text."""
    found = []
    for where, (pattern, text, reason) in listed(DV / "coverage_exclusions.txt", 3):
        start, _, end = (t.strip() for t in text.partition(" .. "))
        lines = {}
        for path in sorted((ROOT / "rtl").rglob("*.sv")):
            rel = str(path.relative_to(ROOT))
            source = path.read_text(errors="replace").splitlines() if fnmatch.fnmatch(rel, pattern) else []
            number = 0
            while number < len(source):
                if start in source[number]:
                    first = number
                    while end and number < len(source) and end not in source[number]:
                        number += 1
                    if number == len(source):
                        raise ValueError(f"{where}: no '{end}' after {rel}:{first + 1}")
                    lines.setdefault(rel, set()).update(range(first + 1, number + 2))
                number += 1
        if not lines:
            raise ValueError(f"{where}: '{start}' is not found in {pattern}")
        found.append({"where": where, "reason": reason, "lines": lines, "reached": 0,
                      "default": 0, "minimal": 0})
    return found


def report(passed, models, args):
    excluded = exclusions()
    out = [f"Line and branch coverage of rtl/, target {args.target:g}%"]
    for build in BUILDS:
        tests = [t for m in models if build in m.builds for t in m.tests if t in passed]
        if not tests:
            check(False, f"coverage.{build}", "no passing test, so no coverage data")
            continue
        verilator_coverage(args, "--write", f"{build}_raw.dat",
                           *[WORK / "tests" / t.name / "coverage.dat" for t in tests])
        # Points are keyed by their place in the source, so that the copies of one point in
        # several instances and parameter sets add up
        kept = {}
        for fields, count in read_data(WORK / f"{build}_raw.dat"):
            path = Path(fields["f"]).resolve()
            if fields["t"] not in ("line", "branch") or not path.is_relative_to(ROOT / "rtl"):
                continue
            rel, line = str(path.relative_to(ROOT)), int(fields["l"])
            hit = next((e for e in excluded if line in e["lines"].get(rel, ())), None)
            if hit:
                hit[build] += 1
                hit["reached"] += count > 0
                continue
            key = tuple(dict(fields, f=str(path), page=f"v_{fields['t']}/{path.stem}",
                             h=path.stem).items())
            kept[key] = kept.get(key, 0) + count
        (WORK / f"{build}.dat").write_text("# SystemC::Coverage-3\n" + "".join(
            "C '" + "".join(f"\x01{k}\x02{v}" for k, v in key) + f"' {count}\n"
            for key, count in kept.items()))
        shutil.rmtree(WORK / f"{build}_annotated", ignore_errors=True)
        verilator_coverage(args, "--annotate", f"{build}_annotated", "--annotate-all", f"{build}.dat")
        figures = {}
        for line in verilator_coverage(args, "--report", "summary", f"{build}.dat").splitlines():
            if line.strip() and line.strip() != "Coverage Summary:":
                match = re.match(r"^\s+(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$", line)
                if not match:
                    raise ValueError(f"cannot read the summary line '{line}'")
                figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
        out.append(f"  {build} ({len(tests)} tests)")
        for kind in ("line", "branch"):
            hit, total = figures.get(kind, (0, 0))
            if total == 0:
                check(False, f"coverage.{build}.{kind}", "no such points in the summary")
                continue
            value = 100.0 * hit / total
            out.append(f"    {kind:<7} {value:5.1f}%  ({hit}/{total})")
            check(value >= args.target, f"coverage.{build}.{kind}",
                  f"{value:.1f}% ({hit}/{total}), target {args.target:g}%")

    # An excluded point that a test reaches was not unreachable
    out += ["", "Exclusions (points left out in the default and minimal builds)"]
    for e in excluded:
        spans = ", ".join(f"{rel}:{min(lines)}" for rel, lines in sorted(e["lines"].items()))
        out.append(f"  {e['default']:>4} {e['minimal']:>4}  {spans}: {e['reason']}")
        if e["reached"]:
            check(False, f"exclusion.{e['where']}", f"{e['reached']} of its points were reached")

    # Cover points: every bin of the cover modules, hit by some passing test
    hits = {}
    if passed:
        verilator_coverage(args, "--write", "all.dat",
                           *[WORK / "tests" / t.name / "coverage.dat" for t in passed])
        for fields, count in read_data(WORK / "all.dat"):
            if fields["t"] == "covergroup":
                hits[fields["h"]] = hits.get(fields["h"], 0) + count
    out += ["", "Cover points (hits over every passing test)"]
    expected = []
    for path in sorted((DV / "cover").glob("*.sv")):
        text, group = path.read_text(), None
        for line in text.splitlines():
            if match := re.match(r"\s*covergroup\s+(\w+)", line):
                group = match.group(1)
            elif match := re.match(r"\s*(\w+):\s*coverpoint\b.*\bbins\s+(\w+)", line):
                expected.append(f"{group}.{match.group(1)}.{match.group(2)}")
        # Verilator frees an instance never sampled after construction, and writes its bins from
        # freed memory
        for match in re.finditer(r"^\s*(\w+)\s+(\w+)\s*=\s*new\(", text, re.M):
            if re.search(rf"covergroup\s+{match.group(1)}\b", text) and \
                    not re.search(rf"\b{match.group(2)}\.sample\(", text):
                check(False, f"cover.{match.group(1)}", f"never sampled ({path.name}), so its "
                      "counts are not valid")
    if not expected:
        check(False, "cover", "no cover points found in dv/cover")
    # A point listed as not hit must stay unhit, so the list cannot outlive its reason
    not_hit = {name: reason for _, (name, reason) in listed(DV / "coverage_not_hit.txt", 2)}
    for name in sorted(set(not_hit) - set(expected)):
        check(False, f"not-hit.{name}", "listed as not hit but in no cover module")
    for name in expected:
        out.append(f"  {name:<56} {hits.get(name, 'missing')}")
        if name in not_hit:
            if hits.get(name):
                check(False, f"cover.{name}", f"listed as not hit but hit {hits[name]} times")
            else:
                print(f"NOT HIT cover.{name}  {not_hit[name]}", flush=True)
            continue
        check(bool(hits.get(name)), f"cover.{name}",
              "not in the coverage data" if name not in hits else f"{hits[name]} hits")
    for name in sorted(set(hits) - set(expected)):
        check(False, f"cover.{name}", "in the coverage data but not in the cover modules")
    (WORK / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-k", "--filter", default="", help="run only tests matching this regex")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="compilers and tests at once, over every model")
    parser.add_argument("--builds", type=int, default=0,
                        help="models built at once (half of -j by default)")
    parser.add_argument("--timeout", type=float, default=900.0, help="limit of one test in s")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--cxx", default="c++", help="C++ compiler of the models")
    parser.add_argument("--coro-cxx", default="g++", help="compiler of the coroutine files")
    parser.add_argument("--opt", default="-O0", help="optimization of the models' C++")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--all", action="store_true", help="every model of the test lists")
    args = parser.parse_args()
    WORK.mkdir(parents=True, exist_ok=True)
    known = known_failures()

    try:
        not_run = {name: reason for _, (name, reason) in listed(DV / "coverage_not_run.txt", 2)}
        tests = parse_lists(ROOT)
        for name in sorted(set(not_run) - {t.name for t in tests}):
            check(False, f"not-run.{name}", "listed as not run but in no test list")
        tests = [t for t in tests if re.search(args.filter, t.name)]
        models = {}
        for test in tests:
            if test.error:
                check(False, f"test.{test.name}", test.error)
            elif test.name in not_run:
                print(f"NOT RUN test.{test.name}  {not_run[test.name]}", flush=True)
            else:
                key = (test.top, test.source.parent, tuple(test.defines))
                models.setdefault(key, Model(test)).tests.append(test)
        if not args.all:
            chosen = {}
            for number, raw in enumerate((DV / "coverage_models.txt").read_text().splitlines(), 1):
                words = raw.split("#", 1)[0].split()
                # A word tests=REGEX keeps only the model's tests whose names match
                only = next((w.split("=", 1)[1] for w in words if w.startswith("tests=")), None)
                words = [w for w in words if not w.startswith("tests=")]
                match = [k for k in models if words and (k[0], sorted(k[2])) == (words[0], sorted(words[1:]))]
                for k in match:
                    if only is not None:
                        models[k].tests = [t for t in models[k].tests if re.search(only, t.name)]
                match = [k for k in match if models[k].tests]
                if words and not match and not args.filter:
                    check(False, f"models.dv/coverage_models.txt:{number}",
                          f"no test of the lists runs {' '.join(words)}"
                          + (f" with a name matching {only}" if only is not None else ""))
                chosen.update((k, models[k]) for k in match)
            print(f"CI set: {len(chosen)} of {len(models)} models, "
                  f"{sum(len(m.tests) for m in chosen.values())} tests", flush=True)
            models = chosen
        # The top-level models take longest to build, so they start first
        models = sorted(models.values(), key=lambda m: (m.tests[0].source.parent.name != "top",
                                                        -len(m.tests), m.name))
        if not models:
            raise ValueError("no tests selected")

        # One pool of job-server tokens for the compilers and the tests; every make holds one
        # job of its own beside the pool
        fifo = WORK / "jobserver"
        fifo.unlink(missing_ok=True)
        os.mkfifo(fifo)
        args.token_reader = os.open(fifo, os.O_RDWR)
        args.token_writer = os.open(fifo, os.O_WRONLY)
        # A build spends much of its time in Verilator's front end, on one processor, so half of
        # the jobs go to builds unless --builds says otherwise
        builds = max(1, min(args.builds or args.jobs // 2, args.jobs - 1))
        os.write(args.token_writer, b"+" * max(1, args.jobs - builds))
        args.jobserver = f"-j{args.jobs} --jobserver-auth=fifo:{fifo}"
        passed, pending = [], []

        def finished(test, future):
            try:
                reason = future.result()
            except (OSError, RuntimeError, ValueError) as exc:
                reason = f"cannot run: {exc}"
            if not reason:
                passed.append(test)
                check(True, f"test.{test.name}")
            elif test.name in known:
                print(f"KNOWN test.{test.name}  {reason}  (known issue: {known[test.name]})")
            else:
                check(False, f"test.{test.name}",
                      f"{reason}  (build/coverage/tests/{test.name}/sim.log)")

        with concurrent.futures.ThreadPoolExecutor(builds) as builders, \
                concurrent.futures.ThreadPoolExecutor(args.jobs) as runners:
            for future in concurrent.futures.as_completed(
                    [builders.submit(build, m, args) for m in models]):
                model = future.result()
                check(not model.error, f"build.{model.name}",
                      model.error or f"{' and '.join(model.builds)} build")
                for test in model.tests:
                    job = runners.submit(test_run, test, model, args)
                    job.add_done_callback(lambda f, t=test: finished(t, f))
                    pending.append(job)
            # The builds are done, so their own jobs go to the tests
            os.write(args.token_writer, b"+" * builds)
            concurrent.futures.wait(pending)
        report(passed, models, args)
    except (OSError, RuntimeError, ValueError) as exc:
        check(False, "coverage", str(exc))

    failed = results.count(False)
    print(f"{len(results) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
