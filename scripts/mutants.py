#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, and run each against its test."""

import argparse
import concurrent.futures
import json
import os
import random
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))
from run_tests import expand_filelist, known_failures, parse_lists  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
PROOFS = ROOT / "dv" / "mutants" / "proofs.tsv"
WORK = ROOT / "build" / "mutants"
SEED = 20261220
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
TABLE_NOTE = ("# Deliberate one-line RTL faults for mutation testing. Each is applied to a copy "
              "of rtl/ under build/mutants/, never to rtl/ itself.")
UNITS = ["pack", "voq", "sched_tbl", "slot_sel", "fab_tx", "fab_rx", "mid", "slot_timer",
         "reasm", "egress", "csr", "bvn_sel", "bvn_check"]
MAX_WAIVED = 2
PROOF_CONFIGS = ("N4", "N4_MIN")

# Operators: pattern and replacement, applied to one match in the expression of a line
NUMBER = r"(?<![\w'\[:])\d+(?![\w'\]:{])"
OPERATORS = {
    "eq": [(r"==", "!="), (r"!=", "==")],
    "rel": [(r"(?<=\s)<(?=\s)", ">="), (r"(?<=\s)>=(?=\s)", "<"), (r"(?<=\s)>(?=\s)", "<="),
            (r"(?<=\s)<=(?=\s)", ">")],
    "logic": [(r"&&", "||"), (r"\|\|", "&&")],
    "not": [(r"!(?!=)", "")],
    "bitwise": [(r"(?<=\s)&(?=\s)", "|"), (r"(?<=\s)\|(?=\s)", "&")],
    "arith": [(r"(?<=\s)\+(?=\s)", "-"), (r"(?<=\s)-(?=\s)", "+")],
    "ternary": [(r"^(.+?)\s\?\s", lambda m: f"!({m.group(1).strip()}) ? ")],
    "const": [(r"1'b0", "1'b1"), (r"1'b1", "1'b0"), (r"'0\b", "'1"), (r"'1\b", "'0")],
    "offbyone": [(NUMBER, lambda m: str(int(m.group()) + 1))],
    "index": [(r"(?<=\w\[)\d+(?=\])", lambda m: str(int(m.group()) ^ 1))],
}
DECLARATION = re.compile(r"^\s*(logic|wire|reg|input|output|inout|localparam|parameter|typedef|"
                         r"genvar|import|module|function|task|for|initial|\.)\b")
CONTROL_NAMES = re.compile(
    r"(^|_)(valid|ready|ok|en|enable|done|hit|fire|busy|empty|armed|stall|due|state)(_q|_d)?$")


def fail_early(message):
    print(f"FAIL  {message}")
    print("0 passed, 1 failed")
    return 1


def read_table(path):
    lines = [l for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, l.split("\t") + [""] * len(header))) for l in lines[1:]]


def write_table(path, rows):
    lines = [TABLE_NOTE, "\t".join(COLUMNS)]
    lines += ["\t".join(str(row.get(c, "")) for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


# Drawing

def expression(line):
    """The part of a code line that a mutant may change, its start, and whether the line is a
    condition; None where the line is no candidate."""
    if DECLARATION.match(line) or re.search(r"\bif\s*\(\s*!\s*rst_n|begin\s*:\s*g_", line):
        return None
    if match := re.match(r"\s*(?:end\s+)?(?:else\s+)?(?:if|case|unique\s+case)\s*\((.*)\)", line):
        return match.group(1), match.start(1), True
    if match := re.match(r"\s*(?:assign\s+)?([\w.\[\]:+\s]+?)\s*(?:<=|=)\s*(.+?);", line):
        return match.group(2), match.start(2), CONTROL_NAMES.search(match.group(1).split("[")[0])
    if match := re.match(r"\s*return\s+(.+?);", line):
        return match.group(1), match.start(1), False
    return None


def candidates():
    result = []
    for path in sorted((ROOT / "rtl").glob("lbs_*.sv")):
        unit = next((u for u in sorted(UNITS, key=len, reverse=True)
                     if path.stem == f"lbs_{u}" or path.stem.startswith(f"lbs_{u}_")), None)
        if unit is None or path.stem.endswith("_pkg"):
            continue
        text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group().count("\n"), path.read_text(),
                      flags=re.S)
        skipped = reset = 0
        for number, line in enumerate(text.split("\n"), 1):
            code = line.split("//", 1)[0]
            # Reset branches are left alone
            if reset or re.search(r"\bif\s*\(\s*!\s*rst_n\w*\s*\)\s*begin", code):
                closing = reset == 1 and re.match(r"\s*end\b", code)
                reset = 0 if closing else \
                    reset + len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                continue
            # The assertions stand under `ifndef SYNTHESIS, and neither branch is drawn
            if re.match(r"\s*`if(n)?def\s+SYNTHESIS", code) or skipped and "`if" in code:
                skipped += 1
            elif skipped and "`endif" in code:
                skipped -= 1
            found = None if skipped else expression(code)
            if not found:
                continue
            expr, start, control = found
            mutations = [(op, start + m.start(), start + m.end(), new(m) if callable(new) else new)
                         for op, rules in OPERATORS.items() for pattern, new in rules
                         for m in re.finditer(pattern, expr)]
            if mutations:
                control = control or "?" in expr or bool(re.search(r"&&|\|\||==|!=|^\s*!", expr))
                result.append({"unit": unit, "file": path.relative_to(ROOT).as_posix(),
                               "line": number, "old": line.rstrip(), "mutations": mutations,
                               "class": "control" if control else "data"})
    return result


def mutate(candidate, seed):
    chooser = random.Random(f"{seed}:{candidate['file']}:{candidate['line']}")
    operator = chooser.choice(sorted({m[0] for m in candidate["mutations"]}))
    _, start, end, new = chooser.choice([m for m in candidate["mutations"] if m[0] == operator])
    return operator, candidate["old"][:start] + new + candidate["old"][end:]


def shuffled(items, seed):
    source = WORK / f"seed-{seed}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(f"{seed}\n".encode() * 100000)
    done = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                          capture_output=True, text=True, check=True)
    return done.stdout.splitlines()


def choose_test(row, tests, files):
    """The unit test whose testbench reads the row's file and whose name shares most words with
    the line and its neighbours."""
    path = str((ROOT / row["file"]).resolve())
    pool = [t for t in tests if t.source.parent.name == "unit" and path in files[t.top]] or \
        [t for t in tests if path in files[t.top]]
    source = (ROOT / row["file"]).read_text().split("\n")
    number = int(row["line"]) - 1
    near = set(re.findall(r"[a-z]+", " ".join(source[max(0, number - 3):number + 4]).lower()))
    scored = [(-len(near & set(t.name.split("_"))), order, t.name) for order, t in enumerate(pool)]
    return min(scored)[2] if scored else ""


def changed_lines(revision):
    """Lines of rtl/ added or changed since a revision, by file; new files count whole."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    changed, path = {}, None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif path and (hunk := re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)):
            first, count = int(hunk.group(1)), int(hunk.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def draw(args):
    out = Path(args.out)
    rows = read_table(out) if out.exists() else []
    if rows and not args.add:
        print(f"{out} exists; a later draw only adds rows (--add)")
        return 1
    taken = {(row["file"], row["old"].strip()) for row in rows}
    pool = [c for c in candidates() if (c["file"], c["old"].strip()) not in taken]
    if args.changed_since:
        changed = changed_lines(args.changed_since)
        pool = [c for c in pool if c["line"] in changed.get(c["file"], ())]
    keys = {f"{c['file']}:{c['line']}": c for c in pool}
    order = [keys[key] for key in shuffled(sorted(keys), args.seed)]
    units = shuffled(sorted({c["unit"] for c in pool}), args.seed)

    # Units take turns in shuffled order, first for control lines and then for data lines
    picked, turn = [], 0
    for line_class, count in (("control", args.control), ("data", args.data)):
        queues = {u: [c for c in order if c["unit"] == u and c["class"] == line_class]
                  for u in units}
        for _ in range(count):
            if not any(queues.values()):
                print(f"only {len(picked)} lines could be drawn")
                return 1
            while not queues[units[turn % len(units)]]:
                turn += 1
            picked.append(queues[units[turn % len(units)]].pop(0))
            turn += 1

    tests = [t for t in parse_lists(ROOT) if not t.error]
    files = {t.top: set(expand_filelist(t.source.parent / f"{t.top}.f", ROOT)) for t in tests}
    number = max([int(row["id"][1:]) for row in rows] or [0])
    for candidate in picked:
        number += 1
        operator, new = mutate(candidate, args.seed)
        row = {"id": f"m{number:02d}", "unit": candidate["unit"], "file": candidate["file"],
               "line": candidate["line"], "class": candidate["class"], "operator": operator,
               "old": candidate["old"].strip(), "new": new.strip(), "status": ""}
        row["test"] = choose_test(row, tests, files)
        rows.append(row)
    write_table(out, rows)
    print(f"{len(picked)} rows drawn into {out} (seed {args.seed}, {len(pool)} candidate lines)")
    return 0


# Running

def run_tests(args, names, work, rtl_root=None, jobs=1):
    """Run tests through the test runner and return whether each passed, and why not."""
    command = shlex.split(args.runner) + [
        "-j", str(jobs), "-k", "^(" + "|".join(map(re.escape, names)) + ")$",
        "--work-root", str(work), "--sim-args", f"+cases={ROOT / 'dv' / 'tests' / 'cases'}"]
    if rtl_root:
        command += ["--rtl-root", str(rtl_root)]
    output = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    work.mkdir(parents=True, exist_ok=True)
    (work / "runner.log").write_text(output.stdout + output.stderr)
    found = {}
    for line in output.stdout.splitlines():
        words = line.split()
        if len(words) > 1 and words[0] in ("PASS", "FAIL", "KNOWN") and words[1] in names:
            found[words[1]] = (words[0] == "PASS", re.sub(r"^\S+\s+\S+\s+[\d.]+ s\s+cpu\s+"
                                                          r"[\d.]+ s\s*", "", line))
    return found


def prove(row, folder, timeout):
    """Prove the mutant equal to the RTL with eqy at the ports and registers of its proof's top
    module, at each configuration of the proof. Returns the configurations that failed."""
    entry = next((e for e in read_table(PROOFS) if e["id"] == row["id"]), None)
    top = entry["top"] if entry else f"lbs_{row['unit']}"
    configs = entry["configs"].split() if entry else list(PROOF_CONFIGS)
    extra = [str(ROOT / s) for s in entry["sources"].split() if s != "-"] if entry else []
    cut = [m for m in entry.get("cut", "").split() if m != "-"] if entry else []
    work = folder / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    mutated = (folder / row["file"]).read_text()
    if any(re.search(rf"^\s*module\s+{m}\b", mutated, re.M) for m in cut):
        return configs
    models = [str(p) for p in sorted((ROOT / "dv" / "models").glob("*.sv"))] + extra
    failed = []
    for config in configs:
        log = work / f"{config.lower()}.log"
        scripts = {}
        for side, root in (("gold", ROOT), ("gate", folder)):
            sources = [str(root / t) for name in ("lbs_common.f", "lbs.f")
                       for t in (ROOT / "rtl" / name).read_text().split()
                       if t.startswith("rtl/") and t.endswith(".sv")]
            # A cut module's instances are taken out: the nets they drive become shared inputs
            # and the nets they read must match, which holds only where it is the same on both
            cuts = "".join(f"expose -input t:{m} %co1 w:* %i\nexpose t:{m} %ci1 w:* %i\n"
                           f"delete t:{m}\n" for m in cut)
            scripts[side] = (
                "read_slang -D SYNTHESIS " + "".join(f"--blackboxed-module {m} " for m in cut) +
                f"{' '.join(sources + models)} --top {top} -G CFG=lbs_pkg::LBS_CFG_{config}\n"
                f"prep -flatten -top {top}\n{cuts}"
                f"{f'hierarchy -top {top} -purge_lib' if cut else ''}\nmemory_map\nopt_clean\n")
        # Only ports and registers are matched, so a change that reaches neither is no difference
        netlist = work / "gold.json"
        read = subprocess.run(["yosys", "-q", "-p", scripts["gold"].replace("\n", "; ") +
                               f"; write_json {netlist}"], cwd=work, capture_output=True,
                              text=True, env={**os.environ, "TMPDIR": "/tmp"})
        if read.returncode != 0:
            log.write_text(read.stdout + read.stderr)
            failed.append(config)
            continue
        module = next(m for m in json.loads(netlist.read_text())["modules"].values()
                      if int(m.get("attributes", {}).get("top", "0"), 2))
        state = {b for c in module["cells"].values() if re.search(r"dff|ff$|latch", c["type"])
                 for b in c["connections"]["Q"] if isinstance(b, int)}
        names = sorted(set(module["ports"]) | {n for n, net in module["netnames"].items()
                                               if not net.get("hide_name")
                                               and state & set(net["bits"])})
        # One partition for the unit, proved by SymbiYosys: the sat strategy of eqy passed a
        # changed register input in a trial
        job = work / f"{config.lower()}.eqy"
        job.write_text(f"[gold]\n{scripts['gold']}\n[gate]\n{scripts['gate']}\n"
                       f"[match {top}]\nnodefault\n" +
                       "".join(f"gold-match /{re.escape(n)}/\n" for n in names) +
                       f"\n[partition {top}]\nmerge *\n\n"
                       "[strategy formal]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
        try:
            process = subprocess.Popen(["eqy", "-f", "-k", "-j", "1", job.name], cwd=work,
                                       stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                       text=True, env={**os.environ, "TMPDIR": "/tmp"},
                                       start_new_session=True)
            output, _ = process.communicate(timeout=timeout)
        except OSError as error:
            output, process = f"{error}\n", None
        except subprocess.TimeoutExpired:
            # The solvers of SymbiYosys run in process groups of their own, so the whole session
            # of eqy is ended
            subprocess.run(["pkill", "-KILL", "-s", str(process.pid)])
            output = process.communicate()[0] + f"\nwall-clock limit of {timeout} s reached\n"
            process.returncode = 1
        log.write_text(output)
        if process is None or process.returncode != 0:
            failed.append(config)
    return failed


def run(args):
    table = Path(args.table)
    if not table.is_file():
        return fail_early(f"mutant table {table} is missing")
    rows = read_table(table)
    units = {u.removeprefix("lbs_") for u in args.units.replace(",", " ").split()}
    if units - set(UNITS):
        return fail_early(f"unknown units: {' '.join(sorted(units - set(UNITS)))}")
    ids = args.ids.replace(",", " ").split()
    selected = [r for r in rows if (not units or r["unit"] in units) and (not ids or r["id"] in ids)]
    if not selected:
        return fail_early("no mutant selected")
    waived = [r for r in rows if r["status"].lower().startswith("waived")]
    if len(waived) > MAX_WAIVED or any(len(r["status"].split(None, 1)) < 2 for r in waived):
        return fail_early(f"mutant table {table}: at most {MAX_WAIVED} rows may be waived, "
                          "each with its reason")
    work = Path(args.work)

    # A kill counts only where the test passes on the unchanged RTL
    names = sorted({r["test"] for r in selected if r["test"]})
    baseline = run_tests(args, names, work / "baseline", jobs=args.jobs)

    def one(row):
        if row["test"] not in baseline:
            return "NO-TEST", f"no test '{row['test']}' ran"
        if not baseline[row["test"]][0]:
            return "NO-BASELINE", f"{row['test']} fails without the mutant: {baseline[row['test']][1]}"
        folder = work / row["id"]
        shutil.rmtree(folder, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", folder / "rtl")
        path = folder / row["file"]
        lines = path.read_text().split("\n")
        number = int(row["line"]) - 1
        if not (0 <= number < len(lines) and lines[number].strip() == row["old"].strip()):
            moved = [str(i + 1) for i, l in enumerate(lines) if l.strip() == row["old"].strip()]
            return "LINE-GONE", (f"'{row['old']}' is not on line {row['line']}" +
                                 (f" (found on line {', '.join(moved)})" if moved else ""))
        if row["new"].strip() == row["old"].strip():
            return "NO-CHANGE", "new text equals old text"
        indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"].strip()
        path.write_text("\n".join(lines))

        result = run_tests(args, [row["test"]], folder / "sim", folder / "rtl")
        passed, reason = result.get(row["test"], (None, "the runner reported no result"))
        # The testbench's cycle watchdog ends a hung test with an error, which is a kill
        if passed is None:
            return "NO-TEST", reason
        if not passed:
            if reason.startswith("build error"):
                return "BUILD-ERROR", reason
            return ("TIMEOUT" if reason.startswith("time-out") else "KILLED"), reason
        status = row["status"].split(None, 1)
        if status and status[0].rstrip(":").lower() == "equivalent":
            failed = prove(row, folder, args.proof_timeout)
            if failed:
                return "SURVIVED", f"no proof of equivalence at {', '.join(failed)} ({folder / 'eqy'})"
            return "EQUIVALENT", "proved again"
        if status and status[0].rstrip(":").lower() == "waived":
            return "WAIVED", status[1]
        return "SURVIVED", "the test passed with the mutant in"

    # Rows with a proof start first, because a proof takes far longer than a test
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(one, row): row for row in sorted(
            selected, key=lambda r: not r["status"].lower().startswith("equivalent"))}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(f"{results[row['id']][0]:<11}  {row['id']}  {row['unit']:<10}  "
                  f"{row['test']:<22}  {results[row['id']][1]}", flush=True)

    # A row named in the known issues as mutants.<id> is reported and not counted
    known = known_failures()
    good = ("KILLED", "EQUIVALENT", "WAIVED")
    listed = {i for i, (v, _) in results.items() if v not in good and f"mutants.{i}" in known}
    for row_id in sorted(listed):
        print(f"KNOWN        {row_id}  (known issue: {known[f'mutants.{row_id}']})")
    print("")
    for row in selected:
        print(f"{row['id']}  {results[row['id']][0]:<11}  {row['file']}:{row['line']}  "
              f"{row['old']}  ->  {row['new']}")
    if args.record:
        for row in rows:
            if row["id"] in results and results[row["id"]][0] not in ("EQUIVALENT", "WAIVED"):
                row["status"] = results[row["id"]][0]
        write_table(table, rows)
    passed = sum(1 for v, _ in results.values() if v in good)
    failed = len(results) - passed - len(listed)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="draw lines into a new table, or add rows")
    drawing.add_argument("--out", default=str(TABLE))
    drawing.add_argument("--seed", type=int, default=SEED)
    drawing.add_argument("--control", type=int, default=15)
    drawing.add_argument("--data", type=int, default=15)
    drawing.add_argument("--add", action="store_true", help="append rows to an existing table")
    drawing.add_argument("--changed-since", metavar="REVISION",
                         help="draw only from rtl/ lines added or changed since this revision")
    running = commands.add_parser("run", help="run every selected mutant against its test")
    running.add_argument("--table", default=str(TABLE))
    running.add_argument("--runner", required=True, help="test runner command")
    running.add_argument("--units", default="")
    running.add_argument("--ids", default="")
    running.add_argument("-j", "--jobs", type=int, default=2, help="mutants at once")
    running.add_argument("--work", default=str(WORK))
    running.add_argument("--record", action="store_true",
                         help="write each verdict into the table's status column")
    running.add_argument("--proof-timeout", type=int, default=1800,
                         help="wall-clock limit of one equivalence proof (s)")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
