#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, and run each against its test."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import random
import re
import shlex
import shutil
import subprocess
import sys
import time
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
         "reasm", "egress", "csr", "bvn_sel", "bvn_check", "cioq_sched", "cioq_arb",
         "cioq_counts", "cioq_agree", "cioq_round"]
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


def line_filter(candidate, rule):
    """Whether a candidate passes one --lines rule, a file pattern with an optional regular
    expression that the line's text must match, as in rtl/lbs_csr*.sv:(?i)cioq."""
    pattern, _, regex = rule.partition(":")
    return fnmatch.fnmatch(candidate["file"], pattern) and \
        (not regex or re.search(regex, candidate["old"]) is not None)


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
    if args.lines:
        pool = [c for c in pool if any(line_filter(c, rule) for rule in args.lines)]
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


# Cells that hold state. A cone proof stops at them, and shares their outputs between the designs.
STATE_CELLS = ["$ff", "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
               "$sdffce", "$dffsr", "$dffsre", "$dlatch", "$adlatch", "$dlatchsr", "$mem",
               "$mem_v2", "$memrd", "$memrd_v2", "$memwr", "$memwr_v2", "$meminit",
               "$meminit_v2"]


def run_step(command, cwd, log, deadline):
    """Run one step of a proof in a session of its own, ended whole at the deadline. Returns its
    output, or None if it failed or ran out of time."""
    left = deadline - time.monotonic()
    try:
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True,
                                   env={**os.environ, "TMPDIR": "/tmp"}, start_new_session=True)
        output, _ = process.communicate(timeout=max(left, 1))
    except OSError as error:
        log.write_text(f"{error}\n")
        return None
    except subprocess.TimeoutExpired:
        # The solvers run in process groups of their own, so the whole session is ended
        subprocess.run(["pkill", "-KILL", "-s", str(process.pid)])
        output = process.communicate()[0] + "\nwall-clock limit of the proof reached\n"
        process.returncode = 1
    log.write_text(output)
    return output if process.returncode == 0 else None


def rtl_sources(root):
    return [str(root / t) for name in ("lbs_common.f", "lbs.f")
            for t in (ROOT / "rtl" / name).read_text().split()
            if t.startswith("rtl/") and t.endswith(".sv")]


def block_targets(text, number):
    """Signals assigned by the always_comb block or assign statement of a line, or None where the
    line is in neither. Every effect of the line leaves its block through these. For a line of a
    function they are the signals of every block that calls it."""
    lines = [l.split("//", 1)[0] for l in text.split("\n")]
    index = number - 1
    callee = function_of(lines, index)
    if callee:
        calls = [i for i, l in enumerate(lines) if re.search(rf"\b{callee}\s*\(", l)
                 and not re.match(r"\s*function\b", l)]
        if not calls or any(function_of(lines, i) for i in calls):
            return None
        found = [block_targets(text, i + 1) for i in calls]
        return None if None in found else sorted(set().union(*found))
    if re.match(r"\s*assign\b", lines[index]):
        return re.findall(r"(?<![\w.$'])([A-Za-z_]\w*)", lines[index].split("=", 1)[0])[1:]
    start = next((i for i in range(index, -1, -1)
                  if re.match(r"\s*(always_comb|always_ff|always_latch|always|assign|initial)\b",
                              lines[i])), None)
    if start is None or not re.match(r"\s*always_comb\b", lines[start]):
        return None
    depth, end = 0, start
    for end in range(start, len(lines)):
        depth += len(re.findall(r"\bbegin\b", lines[end])) - len(re.findall(r"\bend\b", lines[end]))
        if depth <= 0 and end > start:
            break
    if not start <= index <= end:
        return None
    # Every assignment of the block, compound ones included, whatever stands before it on the line
    block = "\n".join(lines[start:end + 1])
    names = set(re.findall(r"(?<![\w.$'])([A-Za-z_]\w*)(?:\s*(?:\.\s*\w+|\[[^\]=]*\]))*"
                           r"\s*(?:[-+*/%|&^]|<<|>>)?=(?!=)", block))
    for group in re.findall(r"\{([^{}]*)\}\s*=(?!=)", block):
        names |= set(re.findall(r"(?<![\w.$'])([A-Za-z_]\w*)", group))
    return sorted(names - {"always_comb"})


def function_of(lines, index):
    """The name of the function whose body holds a line, or None."""
    for i in range(index, -1, -1):
        if re.match(r"\s*endfunction\b", lines[i]) and i < index:
            return None
        if match := re.match(r"\s*function\b.*?(\w+)\s*\(", lines[i]):
            return match.group(1)
    return None


def read_script(root, top, config, models):
    """The command that reads one side of a proof, as synthesis reads the RTL."""
    return (f"read_slang -D SYNTHESIS {' '.join(rtl_sources(root) + models)} --top {top} "
            f"-G CFG=lbs_pkg::LBS_CFG_{config}\n")


def run_eqy(top, scripts, names, work, config, log, deadline):
    # One partition, proved by SymbiYosys: the sat strategy of eqy passed a changed register input
    # in a trial
    job = work / f"{config.lower()}.eqy"
    job.write_text(f"[gold]\n{scripts['gold']}\n[gate]\n{scripts['gate']}\n"
                   f"[match {top}]\nnodefault\n" +
                   "".join(f"gold-match /{re.escape(n)}/\n" for n in names) +
                   f"\n[partition {top}]\nmerge *\n\n"
                   "[strategy formal]\nuse sby\ndepth 1\nengine smtbmc bitwuzla\n")
    return run_step(["eqy", "-f", "-k", "-j", "1", job.name], work, log, deadline) is not None


def top_module(path):
    return next(m for m in json.loads(path.read_text())["modules"].values()
                if int(m.get("attributes", {}).get("top", "0"), 2))


def cone_ends(module, targets):
    """Names of the ports and state inputs that the targets reach through logic, followed bit by
    bit in the netlist, so that wires joined by a plain connection count as one net. None where
    a target is missing or an end has no name."""
    # A name matches with any hierarchy before it and any array index after it
    start = {b for n, net in module["netnames"].items()
             if n.rsplit(".", 1)[-1].split("[")[0] in targets for b in net["bits"]}
    start = {b for b in start if isinstance(b, int)}
    if not start:
        return None
    readers = {}
    for cell in module["cells"].values():
        state = cell["type"] in STATE_CELLS
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "input":
                for b in bits:
                    readers.setdefault(b, []).append((cell, state))
    reach, ends, queue = set(start), set(), list(start)
    while queue:
        for cell, state in readers.get(queue.pop(), []):
            if state:
                ends.update(b for p, bits in cell["connections"].items()
                            if cell["port_directions"].get(p) == "input"
                            for b in bits if isinstance(b, int))
                continue
            for port, bits in cell["connections"].items():
                if cell["port_directions"].get(port) == "output":
                    fresh = [b for b in bits if isinstance(b, int) and b not in reach]
                    reach.update(fresh)
                    queue.extend(fresh)
    ends |= {b for p in module["ports"].values() if p["direction"] == "output"
             for b in p["bits"] if b in reach}
    # Each end is named by an output port where it is one, else by its public names. A bit that
    # has none, such as the data input of a register behind a multiplexer, is taken by its
    # internal name, which the two sides share when their structure agrees (and the proof fails
    # when it does not).
    outputs = {n for n, p in module["ports"].items() if p["direction"] == "output"}
    names, named = set(), set()
    for choose in (lambda n, net: n in outputs, lambda n, net: not net.get("hide_name"),
                   lambda n, net: True):
        found = {n for n, net in module["netnames"].items()
                 if choose(n, net) and (ends - named) & set(net["bits"])}
        names |= found
        named |= {b for n in found for b in module["netnames"][n]["bits"]}
    return sorted(names) if ends <= named else None


def prove_cone(row, top, config, models, folder, work, deadline):
    """eqy on the cone of logic that the line drives: the outputs and state inputs that its block's
    signals reach, back to the inputs and state outputs, which the two designs share by name."""
    log = work / f"{config.lower()}.log"
    targets = block_targets((folder / row["file"]).read_text(), int(row["line"]))
    if not targets:
        log.write_text("the line is in no always_comb block or assign statement\n")
        return False
    stops = ",".join(STATE_CELLS)
    state = " ".join(f"t:{c}" for c in STATE_CELLS) + " %u" * (len(STATE_CELLS) - 1)
    designs = {}
    for side, root in (("gold", ROOT), ("gate", folder)):
        name = f"{config.lower()}-{side}"
        (work / f"{name}-flat.ys").write_text(
            read_script(root, top, config, models) +
            f"hierarchy -top {top}\nproc\nflatten\nopt_clean\n"
            f"write_rtlil {work / name}-flat.il\nwrite_json {work / name}-flat.json\n")
        if run_step(["yosys", "-q", "-s", f"{name}-flat.ys"], work, work / f"{name}-flat.log",
                    deadline) is None:
            log.write_text(f"{side} could not be read\n")
            return False
        ends = cone_ends(top_module(work / f"{name}-flat.json"), targets)
        if not ends:
            log.write_text(f"no cone of {', '.join(targets)} in {side}\n")
            return False
        # Internal names become public ones, because only those can be made ports
        renames = "".join(f"cd {top}\nrename {n} end.{n[1:]}\ncd\n" for n in ends
                          if n.startswith("$"))
        ends = [f"end.{n[1:]}" if n.startswith("$") else n for n in ends]
        designs[side] = work / f"{name}.il"
        (work / f"{name}.ys").write_text(
            f"read_rtlil {work / name}-flat.il\n{renames}"
            f"select -set state {state}\n"
            "select -set ends " + " ".join(f"w:{n}" for n in ends) + " %u" * (len(ends) - 1) +
            f"\nexpose @ends\n"
            f"select -set cone @ends %ci*:-{stops}\n"
            f"select -set leaves @cone @state %co1 w:* %i %i\n"
            f"expose -input @leaves\n"
            f"select -set cone @ends %ci*:-{stops}\n"
            f"delete @cone %n\nopt_clean\nstat\n"
            f"write_rtlil {designs[side]}\nwrite_json {work / side}.json\n")
        if run_step(["yosys", "-s", f"{name}.ys"], work, work / f"{name}.log", deadline) is None:
            log.write_text(f"the cone of {side} could not be made\n")
            return False
    # The mutated line may drop or add a leaf of the cone, so each side gets the inputs of both
    ports = {side: top_module(work / f"{side}.json")["ports"] for side in designs}
    inputs = {n: len(p["bits"]) for side in ports for n, p in ports[side].items()
              if p["direction"] == "input"}
    scripts = {side: f"read_rtlil {designs[side]}\n" +
               "".join(f"add -input {n} {w}\n" for n, w in sorted(inputs.items())
                       if n not in ports[side]) for side in designs}
    return run_eqy(top, scripts, sorted(set(ports["gold"]) | set(ports["gate"])), work, config, log,
                   deadline)


def prove_reset(row, top, config, models, folder, work, deadline):
    """The original and the mutated module side by side in the proof's wrapper, which resets both
    in the first cycle and asserts that their outputs agree. ABC proves the miter from there, by
    signal correspondence and then property directed reachability."""
    log = work / f"{config.lower()}.log"
    renamed = work / (Path(row["file"]).stem + "_mutant.sv")
    renamed.write_text(re.sub(r"^(\s*module\s+)(\w+)", r"\1\2_mutant",
                              (folder / row["file"]).read_text(), flags=re.M))
    miter = work / f"{config.lower()}.aig"
    script = (read_script(ROOT, top, config, models + [str(renamed)]) +
              f"hierarchy -top {top}\nproc\nflatten\nmemory_map\nopt -fast\nasync2sync\n"
              "setundef -undriven -anyseq\nopt_clean\ntechmap\nopt -fast\ndffunmap\n"
              f"aigmap\nopt_clean\nstat\nwrite_aiger -zinit {miter}\n")
    (work / f"{config.lower()}-miter.ys").write_text(script)
    if run_step(["yosys", "-s", f"{config.lower()}-miter.ys"], work,
                work / f"{config.lower()}-miter.log", deadline) is None:
        log.write_text("the miter could not be made\n")
        return False
    # Register pairs that stay equal from the initial state are merged first, which halves the
    # miter and leaves PDR only the registers that the change touches
    output = run_step(["yosys-abc", "-c", f"read_aiger {miter.name}; &get; &scorr; &put; "
                       "scleanup; print_stats; pdr"], work, log, deadline)
    if output is not None and "The network is combinational" in output:
        # Synthesis merged the two copies, or the merge took every register, and PDR needs one.
        # The miter as written is then proved by ABC's general prover.
        output = run_step(["yosys-abc", "-c", f"read_aiger {miter.name}; print_stats; dprove"],
                          work, log, deadline)
        return output is not None and re.search(r"^UNSATISFIABLE\b", output, re.M) is not None
    return output is not None and "Property proved" in output


def prove(row, folder, timeout):
    """Prove the mutant equal to the RTL by the method of its row in proofs.tsv (a cone proof at
    the unit's top module in both configurations for a row without one), at each configuration.
    Returns the configurations that failed and the time of each proof."""
    entry = next((e for e in read_table(PROOFS) if e["id"] == row["id"]), None)
    top = entry["top"] if entry else f"lbs_{row['unit']}"
    configs = entry["configs"].split() if entry else list(PROOF_CONFIGS)
    extra = [str(ROOT / s) for s in entry["sources"].split() if s != "-"] if entry else []
    method = entry["method"] if entry else "cone"
    folder = folder.resolve()
    work = folder / "eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)
    models = [str(p) for p in sorted((ROOT / "dv" / "models").glob("*.sv"))] + extra
    failed, times = [], {}
    for config in configs:
        began = time.monotonic()
        deadline = began + timeout
        if method == "cone":
            proved = prove_cone(row, top, config, models, folder, work, deadline)
        elif method == "reset":
            proved = prove_reset(row, top, config, models, folder, work, deadline)
        else:
            (work / f"{config.lower()}.log").write_text(f"unknown proof method '{method}'\n")
            proved = False
        times[config] = time.monotonic() - began
        if not proved:
            failed.append(config)
    return failed, times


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
            failed, times = prove(row, folder, args.proof_timeout)
            spent = ", ".join(f"{c} {t:.0f} s" for c, t in times.items())
            if failed:
                return "SURVIVED", (f"no proof of equivalence at {', '.join(failed)} ({spent}, "
                                    f"{folder / 'eqy'})")
            return "EQUIVALENT", f"proved again ({spent})"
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
    drawing.add_argument("--lines", action="append", default=[], metavar="GLOB[:REGEX]",
                         help="draw only from files that match GLOB, and there from lines that "
                         "match REGEX; a line may pass any of several rules")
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
