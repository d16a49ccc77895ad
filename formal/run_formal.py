#!/usr/bin/env python3
"""Run the SymbiYosys proofs of formal/ and print one line per task."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
KNOWN_LINE = re.compile(r"^\*\s+``([A-Za-z0-9_.-]+)``\s*[:,-]?\s*(\S.*)$")

# The units keep their own concurrent assertions under `ifndef SYNTHESIS, which the formal front
# end cannot read, so the proofs take a copy of the RTL with those blocks switched off.
UNIT_SVA = re.compile(r"^`ifndef SYNTHESIS$", re.MULTILINE)


def known_failures():
    known = {}
    if not KNOWN_ISSUES.is_file():
        return known
    inside = False
    for line in KNOWN_ISSUES.read_text().splitlines():
        if line.strip() == "Failing tests":
            inside = True
        elif inside and re.match(r"^[A-Z][A-Za-z ]+$", line.strip()) and line.strip() != "Failing tests":
            inside = False
        match = KNOWN_LINE.match(line.strip()) if inside else None
        if match:
            known[match.group(1)] = match.group(2)
    return known


def copy_rtl(source, target):
    if target.exists():
        shutil.rmtree(target)
    for path in sorted(source.rglob("*.sv")):
        out = target / path.relative_to(source)
        out.parent.mkdir(parents=True, exist_ok=True)
        out.write_text(UNIT_SVA.sub("`ifdef LBS_UNIT_SVA", path.read_text()))


def read_faults():
    faults = []
    for line in (ROOT / "formal" / "faults.tsv").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, task, path, old, new = line.split("\t")
            faults.append((name, task, path, old, new))
    return faults


def plant(fault, build):
    """A copy of the RTL with one fault in it, refused unless its line is found exactly once."""
    name, _, path, old, new = fault
    copy_rtl(ROOT / "rtl", build / "rtl")
    target = build / "rtl" / Path(path).relative_to("rtl")
    text = target.read_text()
    if text.count(old) != 1:
        return False
    target.write_text(text.replace(old, new))
    return True


def run_faults(args):
    """Each planted fault must make its proof fail, with an assertion and not an error."""
    caught = missed = 0
    work = []
    for fault in read_faults():
        if args.proofs and fault[0] not in args.proofs:
            continue
        build = (ROOT / args.build / fault[0]).resolve()
        if not plant(fault, build):
            print(f"FAIL  fault {fault[0]:<20} its line is not in {fault[2]}")
            missed += 1
            continue
        proof, _, task = fault[1].partition(".")
        sby = ROOT / "formal" / f"{proof}.sby"
        mode, depth = next((m, d) for t, m, d in read_tasks(sby) if t == task)
        work.append((fault, sby, task, mode, depth, build))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_task, sby, task, mode, depth, build, args.timeout): fault
                   for fault, sby, task, mode, depth, build in work}
        for future in concurrent.futures.as_completed(futures):
            fault = futures[future]
            name, _, depth, status, elapsed, detail, workdir = future.result()
            failed = [d for d in detail if "failed assertion" in d]
            if status == "FAIL" and failed:
                step = re.search(r"step (\d+)", failed[0])
                where = failed[0].split("failed assertion")[1].split(" at ")[0].strip()
                print(f"PASS  fault {fault[0]:<20} caught by {name} at step "
                      f"{step.group(1) if step else '?'} ({where})  {elapsed:6.0f} s", flush=True)
                caught += 1
            else:
                print(f"FAIL  fault {fault[0]:<20} {name} ended {status}  ({workdir})", flush=True)
                missed += 1
    print(f"{caught} passed, {missed} failed")
    return 1 if missed or not caught else 0


def read_tasks(sby):
    """Tasks of an .sby file with the mode and depth each one runs at."""
    text = sby.read_text()
    sections = dict(re.findall(r"^\[(\w+)\]\n(.*?)(?=^\[|\Z)", text, re.MULTILINE | re.DOTALL))
    # A task line names the task and then any tags that option lines may use as prefixes
    tasks = [line.split() for line in sections.get("tasks", "").splitlines() if line.strip()]
    tasks = tasks or [[""]]
    result = []
    for task, *tags in tasks:
        mode, depth = None, None
        for line in sections["options"].splitlines():
            words = line.split()
            if not words:
                continue
            if words[0].endswith(":"):
                if words[0][:-1] not in [task] + tags:
                    continue
                words = words[1:]
            if words[0] == "mode":
                mode = words[1]
            elif words[0] == "depth":
                depth = int(words[1])
        result.append((task, mode, depth))
    return result


def run_task(sby, task, mode, depth, build, timeout):
    name = sby.stem + (f".{task}" if task else "")
    workdir = build / (sby.stem + (f"_{task}" if task else ""))
    command = ["sby", "-f", "-d", str(workdir), str(sby)] + ([task] if task else [])
    start = time.time()
    # SymbiYosys enforces the time limit of the .sby file. This one is a backstop, and it ends the
    # whole process group, because the solvers outlive a killed SymbiYosys.
    process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        output = "wall-clock limit reached"
    elapsed = time.time() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.is_file() else "ERROR"
    detail = [line for line in output.splitlines()
              if re.search(r"failed assertion|unreached cover|ERROR|TIMEOUT|UNKNOWN|error:", line)]
    if status == "ERROR" and not detail:
        detail = output.splitlines()[-5:]
    return name, mode, depth, status, elapsed, detail, workdir


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("proofs", nargs="*", help="proofs or tasks (default: every .sby in formal/)")
    parser.add_argument("--rtl", default="rtl", help="RTL folder to prove")
    parser.add_argument("--build", default="build/formal", help="work folder")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=4000, help="wall-clock limit per task (s)")
    parser.add_argument("--faults", action="store_true",
                        help="run each planted fault of faults.tsv against its proof")
    args = parser.parse_args()
    if args.faults:
        return run_faults(args)

    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    copy_rtl((ROOT / args.rtl).resolve(), build / "rtl")

    # A name selects a proof (lbs_mid) or one of its tasks (lbs_mid.steady)
    def wanted(sby, task):
        return not args.proofs or sby.stem in args.proofs or f"{sby.stem}.{task}" in args.proofs

    files = sorted((ROOT / "formal").glob("*.sby"))
    jobs = [(sby, *task) for sby in files for task in read_tasks(sby) if wanted(sby, task[0])]
    if not jobs:
        print("FAIL  formal: no proofs found")
        print("0 passed, 1 failed")
        return 1

    known = known_failures()
    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, *job, build, args.timeout) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, mode, depth, status, elapsed, detail, workdir = future.result()
            kind = f"{mode} depth {depth}" if mode in ("bmc", "cover") else mode
            line = f"{name:<24} {kind:<16} {elapsed:6.0f} s"
            full = f"formal.{name}"
            if status == "PASS":
                print(f"PASS  {line}", flush=True)
                passed += 1
            elif full in known:
                print(f"KNOWN {line}  {status}  (known issue: {known[full]})", flush=True)
                expected += 1
            else:
                print(f"FAIL  {line}  {status}  ({workdir.relative_to(ROOT)})", flush=True)
                for text in detail[:5]:
                    print(f"      {text.strip()}", flush=True)
                failed += 1
    if expected:
        print(f"{expected} failing as listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
